// ============================================================================
// frc_ram_1r1w.sv : one-read one-write RAM wrapper
// ============================================================================

`include "frc_assert.svh"

module frc_ram_1r1w #(
    parameter  int unsigned Width    = 32,
    parameter  int unsigned Depth    = 256,
    localparam int unsigned AddrBits = Depth > 1 ? $clog2(Depth) : 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                wr_en_i,
    input  logic [AddrBits-1:0] wr_addr_i,
    input  logic [   Width-1:0] wr_data_i,
    input  logic                rd_en_i,
    input  logic [AddrBits-1:0] rd_addr_i,
    output logic [   Width-1:0] rd_data_o
);

  // ==========================================================================
  // Macro choice
  // ==========================================================================
  localparam int unsigned NumKinds = 3;
  localparam int unsigned KindWidth[NumKinds] = '{64, 64, 46};
  localparam int unsigned KindDepth[NumKinds] = '{128, 64, 32};

  // A remainder of at most FlopTailBits over the whole depth is cheaper in
  // flops than in another column of macros.
  localparam int unsigned FlopTailBits = 256;

  function automatic int unsigned macro_cols(int unsigned macro_width);
    int unsigned tail;
    tail = Width % macro_width;
    if (Width > macro_width && tail > 0 && tail * Depth <= FlopTailBits) begin
      return Width / macro_width;
    end
    return (Width + macro_width - 1) / macro_width;
  endfunction

  // The kind that needs the fewest macros wins, and a tie goes to the one
  // that wastes fewer bits.
  function automatic int unsigned pick_kind();
    int unsigned best;
    int unsigned best_count;
    int unsigned best_bits;
    int unsigned count;
    int unsigned bits;
    best       = 0;
    best_count = 0;
    best_bits  = 0;
    for (int unsigned kind = 0; kind < NumKinds; kind++) begin
      count = macro_cols(KindWidth[kind]) * ((Depth + KindDepth[kind] - 1) / KindDepth[kind]);
      bits  = count * KindWidth[kind] * KindDepth[kind];
      if (kind == 0 || count < best_count || (count == best_count && bits < best_bits)) begin
        best       = kind;
        best_count = count;
        best_bits  = bits;
      end
    end
    return best;
  endfunction

  // The flow keeps arrays up to 4096 bits in flops, which hold their data.
  localparam bit MacroSized = Width * Depth > 4096;

`ifdef FRC_ASAP7_MACROS
  localparam bit MacroLibrary = 1'b1;
`else
  localparam bit MacroLibrary = 1'b0;
`endif

  localparam bit UseMacros = MacroLibrary && MacroSized;

  if (!UseMacros) begin : gen_model

    // ========================================================================
    // Behavioural array
    // ========================================================================
    logic [Width-1:0] mem_q     [Depth];
    logic [Width-1:0] rd_data_q;

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= wr_data_i;
      end
      if (rd_en_i) begin
        rd_data_q <= mem_q[rd_addr_i];
      end
    end

`ifdef FRC_RAM_READ_ONCE
    // The platform's models of the macros drive unknown read data in every
    // cycle after one without a read. This build of the model inverts the
    // data of a macro-sized array then, so a unit that relies on held data
    // fails its tests.
    logic read_q;

    always_ff @(posedge clk_i) begin
      read_q <= rd_en_i;
    end

    assign rd_data_o = (read_q || !MacroSized) ? rd_data_q : ~rd_data_q;
`else
    assign rd_data_o = rd_data_q;
`endif

  end else begin : gen_macros

    // ========================================================================
    // ASAP7 register-file tiling
    // ========================================================================
    // The one-port fakeram7 macros cannot read and write in one cycle, so
    // this wrapper tiles the 1R1W fakeregfile macros with a full write mask.
    // Bits above the last whole column may be kept in flops instead.
    localparam int unsigned Kind = pick_kind();
    localparam int unsigned MacroWidth = KindWidth[Kind];
    localparam int unsigned MacroDepth = KindDepth[Kind];
    localparam int unsigned MacroAddrBits = $clog2(MacroDepth);
    localparam int unsigned Cols = macro_cols(MacroWidth);
    localparam int unsigned MacroBits = Cols * MacroWidth < Width ? Cols * MacroWidth : Width;
    localparam int unsigned TailBits = Width - MacroBits;
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned RowBits = Rows > 1 ? $clog2(Rows) : 1;
    localparam int unsigned WideBits = Cols * MacroWidth;

    logic [MacroAddrBits-1:0] wr_macro_addr;
    logic [MacroAddrBits-1:0] rd_macro_addr;
    logic [      RowBits-1:0] wr_row;
    logic [      RowBits-1:0] rd_row;
    logic [      RowBits-1:0] rd_row_q;
    logic [     WideBits-1:0] wr_data_wide;
    logic [     WideBits-1:0] rd_data_wide  [Rows];

    assign wr_macro_addr = MacroAddrBits'(wr_addr_i);
    assign rd_macro_addr = MacroAddrBits'(rd_addr_i);
    assign wr_data_wide  = WideBits'(wr_data_i);

    if (Rows > 1) begin : gen_rows
      assign wr_row = RowBits'(wr_addr_i >> MacroAddrBits);
      assign rd_row = RowBits'(rd_addr_i >> MacroAddrBits);
    end else begin : gen_one_row
      assign wr_row = '0;
      assign rd_row = '0;
    end

    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_row_q <= rd_row;
      end
    end

    if (TailBits == 0) begin : gen_whole
      assign rd_data_o = Width'(rd_data_wide[rd_row_q]);
    end else begin : gen_flop_tail
      logic [TailBits-1:0] tail_q   [Depth];
      logic [TailBits-1:0] tail_rd_q;

      always_ff @(posedge clk_i) begin
        if (wr_en_i) begin
          tail_q[wr_addr_i] <= wr_data_i[Width-1-:TailBits];
        end
        if (rd_en_i) begin
          tail_rd_q <= tail_q[rd_addr_i];
        end
      end

      assign rd_data_o = {tail_rd_q, MacroBits'(rd_data_wide[rd_row_q])};
    end

    for (genvar r = 0; r < Rows; r++) begin : gen_row
      logic wr_enable;
      logic rd_enable;

      assign wr_enable = wr_en_i && (Rows == 1 || wr_row == RowBits'(r));
      assign rd_enable = rd_en_i && (Rows == 1 || rd_row == RowBits'(r));

      for (genvar c = 0; c < Cols; c++) begin : gen_col
        logic [MacroWidth-1:0] wdata;
        logic [MacroWidth-1:0] rdata;

        assign wdata = wr_data_wide[c*MacroWidth+:MacroWidth];
        assign rd_data_wide[r][c*MacroWidth+:MacroWidth] = rdata;

        if (Kind == 0) begin : gen_128x64
          fakeregfile_128x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (wr_enable),
              .waddr_in (wr_macro_addr),
              .wdata_in (wdata),
              .wmask_in ('1),
              .rclk     (clk_i),
              .ren_in   (rd_enable),
              .raddr_in (rd_macro_addr),
              .rdata_out(rdata)
          );
        end else if (Kind == 1) begin : gen_64x64
          fakeregfile_64x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (wr_enable),
              .waddr_in (wr_macro_addr),
              .wdata_in (wdata),
              .wmask_in ('1),
              .rclk     (clk_i),
              .ren_in   (rd_enable),
              .raddr_in (rd_macro_addr),
              .rdata_out(rdata)
          );
        end else begin : gen_32x46
          fakeregfile_32x46 u_macro (
              .wclk     (clk_i),
              .wen_in   (wr_enable),
              .waddr_in (wr_macro_addr),
              .wdata_in (wdata),
              .wmask_in ('1),
              .rclk     (clk_i),
              .ren_in   (rd_enable),
              .raddr_in (rd_macro_addr),
              .rdata_out(rdata)
          );
        end
      end
    end

  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `FRC_ASSERT_CLK(WrAddrInRange, wr_en_i |-> 32'(wr_addr_i) < Depth, clk_i, rst_ni)
  `FRC_ASSERT_CLK(RdAddrInRange, rd_en_i |-> 32'(rd_addr_i) < Depth, clk_i, rst_ni)
  `FRC_ASSERT_KNOWN_CLK(EnableKnown, {wr_en_i, rd_en_i}, clk_i, rst_ni)

endmodule
