// ============================================================================
// frc_ram_tb.sv : RAM wrappers against an array model
// ============================================================================

`include "frc_tb_check.svh"
`include "frc_tb_rand.svh"

module frc_ram_tb;

  localparam int unsigned Width = 37;
  localparam int unsigned Depth = 24;
  localparam int unsigned AddrBits = $clog2(Depth);

  int passes = 0;
  int fails = 0;
  int unsigned rng_state = 32'h1234_5679;
  `TB_RAND_FUNCTIONS

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.25 clk = ~clk;

  initial begin
    repeat (2) @(posedge clk);
    rst_n = 1'b1;
  end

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
      .clk_i  (clk),
      .rst_ni  (rst_n),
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
      .clk_i    (clk),
      .rst_ni   (rst_n),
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
  logic [Width-1:0] sp_model               [Depth];
  logic [Width-1:0] dp_model               [Depth];
  bit               sp_known               [Depth];
  bit               dp_known               [Depth];
  logic [Width-1:0] sp_expect;
  logic [Width-1:0] dp_expect;
  bit               sp_expect_known = 1'b0;
  bit               dp_expect_known = 1'b0;
  int               same_address = 0;

  always @(posedge clk) begin
    // outputs show the last read, held
    if (sp_expect_known) begin
      `TB_CHECK(sp_rdata == sp_expect, $sformatf("1p data %h, expected %h", sp_rdata, sp_expect))
    end
    if (dp_expect_known) begin
      `TB_CHECK(dp_rd_data == dp_expect, $sformatf("1r1w data %h, expected %h", dp_rd_data,
                                                   dp_expect))
    end

    // this edge's accesses, reads before writes
    if (sp_req && !sp_we) begin
      sp_expect_known = sp_known[sp_addr];
      sp_expect = sp_model[sp_addr];
    end
    if (sp_req && sp_we) begin
      sp_model[sp_addr] = sp_wdata;
      sp_known[sp_addr] = 1'b1;
    end
    if (dp_rd_en) begin
      dp_expect_known = dp_known[dp_rd_addr];
      dp_expect = dp_model[dp_rd_addr];
      if (dp_wr_en && dp_wr_addr == dp_rd_addr) begin
        same_address++;
      end
    end
    if (dp_wr_en) begin
      dp_model[dp_wr_addr] = dp_wr_data;
      dp_known[dp_wr_addr] = 1'b1;
    end

    sp_req     <= chance(70);
    sp_we      <= chance(40);
    sp_addr    <= AddrBits'(pick(0, Depth - 1));
    sp_wdata   <= {5'(rnd()), rnd()};
    dp_wr_en   <= chance(50);
    dp_wr_addr <= AddrBits'(pick(0, Depth - 1));
    dp_wr_data <= {5'(rnd()), rnd()};
    dp_rd_en   <= chance(60);
    dp_rd_addr <= AddrBits'(pick(0, Depth - 1));
  end

  initial begin
    repeat (20000) @(posedge clk);
    `TB_CHECK(same_address > 50, "too few reads of the address being written")
    $display("%0d passed, %0d failed", passes, fails);
    if (fails != 0) begin
      $fatal(1, "frc_ram_tb failed");
    end
    $finish;
  end

endmodule
