// ============================================================================
// frc_ram_1p.sv : single-port RAM wrapper
// ============================================================================

`include "frc_assert.svh"

module frc_ram_1p #(
    parameter  int unsigned Width    = 32,
    parameter  int unsigned Depth    = 256,
    localparam int unsigned AddrBits = Depth > 1 ? $clog2(Depth) : 1
) (
    input  logic                clk_i,
    // assertions only
    input  logic                rst_ni,
    input  logic                req_i,
    input  logic                we_i,
    input  logic [AddrBits-1:0] addr_i,
    input  logic [   Width-1:0] wdata_i,
    output logic [   Width-1:0] rdata_o
);

  // ==========================================================================
  // Macro choice
  // ==========================================================================
  localparam int unsigned NumKinds = 5;
  localparam int unsigned KindWidth[NumKinds] = '{256, 256, 39, 32, 64};
  localparam int unsigned KindDepth[NumKinds] = '{256, 64, 2048, 256, 128};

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
      count = ((Width + KindWidth[kind] - 1) / KindWidth[kind]) *
          ((Depth + KindDepth[kind] - 1) / KindDepth[kind]);
      bits = count * KindWidth[kind] * KindDepth[kind];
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
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

`ifdef FRC_RAM_READ_ONCE
    // The platform's models of the macros drive unknown read data in every
    // cycle after one without a read. This build of the model inverts the
    // data of a macro-sized array then, so a unit that relies on held data
    // fails its tests.
    logic read_q;

    always_ff @(posedge clk_i) begin
      read_q <= req_i && !we_i;
    end

    assign rdata_o = (read_q || !MacroSized) ? rdata_q : ~rdata_q;
`else
    assign rdata_o = rdata_q;
`endif

  end else begin : gen_macros

    // ========================================================================
    // ASAP7 macro tiling
    // ========================================================================
    // The chosen macro is tiled in width and depth. Unused columns are
    // written with zeros.
    localparam int unsigned Kind = pick_kind();
    localparam int unsigned MacroWidth = KindWidth[Kind];
    localparam int unsigned MacroDepth = KindDepth[Kind];
    localparam int unsigned MacroAddrBits = $clog2(MacroDepth);
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned RowBits = Rows > 1 ? $clog2(Rows) : 1;
    localparam int unsigned WideBits = Cols * MacroWidth;

    logic [MacroAddrBits-1:0] macro_addr;
    logic [      RowBits-1:0] row;
    logic [      RowBits-1:0] row_q;
    logic [     WideBits-1:0] wdata_wide;
    logic [     WideBits-1:0] rdata_wide [Rows];

    assign macro_addr = MacroAddrBits'(addr_i);
    assign row        = RowBits'(addr_i >> MacroAddrBits);
    assign wdata_wide = WideBits'(wdata_i);

    // The output row select follows the last read.
    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        row_q <= row;
      end
    end

    assign rdata_o = Width'(rdata_wide[row_q]);

    for (genvar r = 0; r < Rows; r++) begin : gen_row
      logic enable;

      assign enable = req_i && (Rows == 1 || row == RowBits'(r));

      for (genvar c = 0; c < Cols; c++) begin : gen_col
        logic [MacroWidth-1:0] wdata;
        logic [MacroWidth-1:0] rdata;

        assign wdata = wdata_wide[c*MacroWidth+:MacroWidth];
        assign rdata_wide[r][c*MacroWidth+:MacroWidth] = rdata;

        if (Kind == 0) begin : gen_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata),
              .rd_out (rdata)
          );
        end else if (Kind == 1) begin : gen_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata),
              .rd_out (rdata)
          );
        end else if (Kind == 2) begin : gen_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata),
              .rd_out (rdata)
          );
        end else if (Kind == 3) begin : gen_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata),
              .rd_out (rdata)
          );
        end else begin : gen_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata),
              .rd_out (rdata)
          );
        end
      end
    end

  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `FRC_ASSERT_CLK(AddrInRange, req_i |-> 32'(addr_i) < Depth, clk_i, rst_ni)
  `FRC_ASSERT_KNOWN_CLK(ReqKnown, req_i, clk_i, rst_ni)

endmodule
