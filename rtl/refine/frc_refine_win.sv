// ============================================================================
// frc_refine_win.sv : one 32x32 search window in flops
// ============================================================================

`include "frc_assert.svh"

module frc_refine_win
  import frc_pkg::*;
  import frc_refine_pkg::*;
(
    input logic clk_i,

    input logic                             write_i,
    input logic           [WinQuarters-1:0] quarters_i,
    input logic           [    WinCols-1:0] cols_i,
    input frc_win_block_t                   block_i,

    output frc_window_t win_o
);

  // Line 8q + r of every written quarter takes tile line r.
  for (genvar line = 0; line < WinLines; line++) begin : gen_line
    frc_win_row_t line_q;

    always_ff @(posedge clk_i) begin
      if (write_i && quarters_i[line/TileHeight]) begin
        for (int col = 0; col < WinCols; col++) begin
          if (cols_i[col]) begin
            line_q[col] <= block_i[line%TileHeight][col];
          end
        end
      end
    end

    assign win_o[line] = line_q;
  end

  `FRC_ASSERT_INIT(TileQuarters, WinLines == WinQuarters * TileHeight && WinCols == TileWidth)

endmodule
