// ============================================================================
// frc_ram_macro_check.sv : one pair of macro-mapped RAMs against a model
// ============================================================================

`include "frc_tb_check.svh"
`include "frc_tb_rand.svh"

module frc_ram_macro_check #(
    parameter  int unsigned Width    = 640,
    parameter  int unsigned Depth    = 512,
    parameter  int unsigned Seed     = 1,
    localparam int unsigned AddrBits = $clog2(Depth),
    localparam int unsigned Chunks   = (Width + 31) / 32
) (
    input  logic clk_i,
    input  logic rst_ni,
    output int   passes_o,
    output int   fails_o,
    output int   reads_o
);

  int passes = 0;
  int fails = 0;
  int reads = 0;
  int unsigned rng_state = Seed;
  `TB_RAND_FUNCTIONS

  assign passes_o = passes;
  assign fails_o  = fails;
  assign reads_o  = reads;

  function automatic logic [Width-1:0] random_word();
    logic [Chunks*32-1:0] word;
    for (int chunk = 0; chunk < Chunks; chunk++) begin
      word[chunk*32+:32] = rnd();
    end
    return Width'(word);
  endfunction

  // ==========================================================================
  // Single port
  // ==========================================================================
  logic                sp_req = 1'b0;
  logic                sp_we = 1'b0;
  logic [AddrBits-1:0] sp_addr = '0;
  logic [   Width-1:0] sp_wdata = '0;
  logic [   Width-1:0] sp_rdata;

  frc_ram_1p #(
      .Width(Width),
      .Depth(Depth)
  ) u_ram_1p (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (sp_req),
      .we_i   (sp_we),
      .addr_i (sp_addr),
      .wdata_i(sp_wdata),
      .rdata_o(sp_rdata)
  );

  // ==========================================================================
  // One read, one write
  // ==========================================================================
  logic                dp_wr_en = 1'b0;
  logic [AddrBits-1:0] dp_wr_addr = '0;
  logic [   Width-1:0] dp_wr_data = '0;
  logic                dp_rd_en = 1'b0;
  logic [AddrBits-1:0] dp_rd_addr = '0;
  logic [   Width-1:0] dp_rd_data;

  frc_ram_1r1w #(
      .Width(Width),
      .Depth(Depth)
  ) u_ram_1r1w (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (dp_wr_en),
      .wr_addr_i(dp_wr_addr),
      .wr_data_i(dp_wr_data),
      .rd_en_i  (dp_rd_en),
      .rd_addr_i(dp_rd_addr),
      .rd_data_o(dp_rd_data)
  );

  // ==========================================================================
  // Models
  // ==========================================================================
  // Read data is checked only in the cycle after the read, and a read of the
  // address written in the same cycle is left unchecked, because the macros
  // define neither.
  logic [Width-1:0] sp_model        [Depth];
  logic [Width-1:0] dp_model        [Depth];
  bit               sp_known        [Depth];
  bit               dp_known        [Depth];
  logic [Width-1:0] sp_expect;
  logic [Width-1:0] dp_expect;
  bit               sp_check = 1'b0;
  bit               dp_check = 1'b0;

  always @(posedge clk_i) begin
    if (sp_check) begin
      `TB_CHECK(sp_rdata == sp_expect, $sformatf("1p %0dx%0d data %h, expected %h", Width, Depth,
                                                 sp_rdata, sp_expect))
    end
    if (dp_check) begin
      `TB_CHECK(dp_rd_data == dp_expect, $sformatf("1r1w %0dx%0d data %h, expected %h", Width,
                                                   Depth, dp_rd_data, dp_expect))
    end

    // this edge's accesses
    sp_check  = sp_req && !sp_we && sp_known[sp_addr];
    sp_expect = sp_model[sp_addr];
    if (sp_req && sp_we) begin
      sp_model[sp_addr] = sp_wdata;
      sp_known[sp_addr] = 1'b1;
    end
    dp_check  = dp_rd_en && dp_known[dp_rd_addr] && !(dp_wr_en && dp_wr_addr == dp_rd_addr);
    dp_expect = dp_model[dp_rd_addr];
    if (dp_wr_en) begin
      dp_model[dp_wr_addr] = dp_wr_data;
      dp_known[dp_wr_addr] = 1'b1;
    end
    if (sp_check || dp_check) begin
      reads++;
    end

    // next accesses
    sp_req     <= chance(80);
    sp_we      <= chance(45);
    sp_addr    <= AddrBits'(pick(0, Depth - 1));
    sp_wdata   <= random_word();
    dp_wr_en   <= chance(60);
    dp_wr_addr <= AddrBits'(pick(0, Depth - 1));
    dp_wr_data <= random_word();
    dp_rd_en   <= chance(60);
    dp_rd_addr <= AddrBits'(pick(0, Depth - 1));
  end

endmodule
