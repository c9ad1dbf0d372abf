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
  // Macro kinds in the order of the instance chain below
  localparam int unsigned NumKinds = 15;
  localparam int unsigned NoKind = NumKinds;
  localparam int unsigned KindWidth[NumKinds] = '{
      256,
      256,
      39,
      34,
      32,
      64,
      128,
      64,
      28,
      25,
      22,
      21,
      20,
      46,
      8
  };
  localparam int unsigned KindDepth[NumKinds] = '{
      256,
      64,
      2048,
      256,
      256,
      128,
      256,
      256,
      64,
      64,
      64,
      64,
      64,
      32,
      512
  };

  function automatic int unsigned tile_count(int unsigned macro_width, int unsigned macro_depth,
                                             int unsigned width);
    return ((width + macro_width - 1) / macro_width) * ((Depth + macro_depth - 1) / macro_depth);
  endfunction

  // The word is either tiled with one kind, or split into whole columns of
  // one kind and a narrower tail of another. The plan with the fewest macros
  // wins, and a tie goes to the one that wastes fewer bits. Field 0 of the
  // result is the main kind, 1 its columns and 2 the tail kind.
  function automatic int unsigned plan(int unsigned field);
    int unsigned best_kind;
    int unsigned best_cols;
    int unsigned best_tail;
    int unsigned best_count;
    int unsigned best_bits;
    int unsigned cols;
    int unsigned tail;
    int unsigned main_count;
    int unsigned tail_count;
    int unsigned count;
    int unsigned bits;
    best_kind  = 0;
    best_cols  = 0;
    best_tail  = NoKind;
    best_count = 0;
    best_bits  = 0;
    for (int unsigned kind = 0; kind < NumKinds; kind++) begin
      for (int unsigned tail_kind = 0; tail_kind <= NumKinds; tail_kind++) begin
        cols  = Width / KindWidth[kind];
        tail  = Width - cols * KindWidth[kind];
        count = 0;
        bits  = 0;
        if (tail_kind == NoKind) begin
          cols  = (Width + KindWidth[kind] - 1) / KindWidth[kind];
          count = tile_count(KindWidth[kind], KindDepth[kind], Width);
          bits  = count * KindWidth[kind] * KindDepth[kind];
        end else if (tail_kind < NumKinds && cols > 0 && tail > 0 &&
                     KindWidth[tail_kind] < KindWidth[kind]) begin
          main_count = tile_count(KindWidth[kind], KindDepth[kind], cols * KindWidth[kind]);
          tail_count = tile_count(KindWidth[tail_kind], KindDepth[tail_kind], tail);
          count = main_count + tail_count;
          bits = main_count * KindWidth[kind] * KindDepth[kind] +
              tail_count * KindWidth[tail_kind] * KindDepth[tail_kind];
        end
        if (count > 0 && (best_count == 0 || count < best_count ||
                          (count == best_count && bits < best_bits))) begin
          best_kind  = kind;
          best_cols  = cols;
          best_tail  = tail_kind;
          best_count = count;
          best_bits  = bits;
        end
      end
    end
    return field == 0 ? best_kind : field == 1 ? best_cols : best_tail;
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
    // Part 0 holds the low bits of the word and part 1 the tail, if any. Each
    // part tiles its kind in width and depth, and unused columns are written
    // with zeros.
    localparam int unsigned MainKind = plan(0);
    localparam int unsigned MainCols = plan(1);
    localparam int unsigned TailKind = plan(2);
    localparam int unsigned MainBits = TailKind == NoKind ? Width : MainCols * KindWidth[MainKind];
    localparam int unsigned NumParts = TailKind == NoKind ? 1 : 2;

    logic [Width-1:0] part_rdata[NumParts];

    for (genvar part = 0; part < NumParts; part++) begin : gen_part
      localparam int unsigned PartKind = part == 0 ? MainKind : TailKind;
      localparam int unsigned PartLow = part == 0 ? 0 : MainBits;
      localparam int unsigned PartBits = part == 0 ? MainBits : Width - MainBits;
      localparam int unsigned MacroWidth = KindWidth[PartKind];
      localparam int unsigned MacroDepth = KindDepth[PartKind];
      localparam int unsigned MacroAddrBits = $clog2(MacroDepth);
      localparam int unsigned Cols = (PartBits + MacroWidth - 1) / MacroWidth;
      localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
      localparam int unsigned RowBits = Rows > 1 ? $clog2(Rows) : 1;
      localparam int unsigned WideBits = Cols * MacroWidth;

      logic [MacroAddrBits-1:0] macro_addr;
      logic [      RowBits-1:0] row;
      logic [      RowBits-1:0] row_q;
      logic [     WideBits-1:0] wdata_wide;
      logic [     WideBits-1:0] rdata_wide [Rows];

      assign macro_addr = MacroAddrBits'(addr_i);
      assign wdata_wide = WideBits'(wdata_i[PartLow+:PartBits]);

      if (Rows > 1) begin : gen_rows
        assign row = RowBits'(addr_i >> MacroAddrBits);
      end else begin : gen_one_row
        assign row = '0;
      end

      // The output row select follows the last read.
      always_ff @(posedge clk_i) begin
        if (req_i && !we_i) begin
          row_q <= row;
        end
      end

      assign part_rdata[part] = Width'(PartBits'(rdata_wide[row_q])) << PartLow;

      for (genvar r = 0; r < Rows; r++) begin : gen_row
        logic enable;

        assign enable = req_i && (Rows == 1 || row == RowBits'(r));

        for (genvar c = 0; c < Cols; c++) begin : gen_col
          logic [MacroWidth-1:0] wdata;
          logic [MacroWidth-1:0] rdata;

          assign wdata = wdata_wide[c*MacroWidth+:MacroWidth];
          assign rdata_wide[r][c*MacroWidth+:MacroWidth] = rdata;

          if (PartKind == 0) begin : gen_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end else if (PartKind == 1) begin : gen_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end else if (PartKind == 2) begin : gen_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end else if (PartKind == 3) begin : gen_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end else if (PartKind == 4) begin : gen_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end else if (PartKind == 5) begin : gen_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end else if (PartKind == 6) begin : gen_256x128
            fakeram_256x128 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end else if (PartKind == 7) begin : gen_256x64
            fakeram_256x64 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end else if (PartKind == 8) begin : gen_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end else if (PartKind == 9) begin : gen_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end else if (PartKind == 10) begin : gen_64x22
            fakeram_64x22 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end else if (PartKind == 11) begin : gen_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end else if (PartKind == 12) begin : gen_64x20
            fakeram_64x20 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end else if (PartKind == 13) begin : gen_32x46
            fakeram_32x46 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end else begin : gen_512x8
            fakeram_512x8 u_macro (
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

    if (NumParts == 1) begin : gen_whole
      assign rdata_o = part_rdata[0];
    end else begin : gen_split
      assign rdata_o = part_rdata[0] | part_rdata[1];
    end

  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `FRC_ASSERT_CLK(AddrInRange, req_i |-> 32'(addr_i) < Depth, clk_i, rst_ni)
  `FRC_ASSERT_KNOWN_CLK(ReqKnown, req_i, clk_i, rst_ni)

endmodule
