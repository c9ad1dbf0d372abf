// ============================================================================
// frc_refine_patch.sv : 7x5 patch cut from a rotated window
// ============================================================================

`include "frc_assert.svh"

module frc_refine_patch
  import frc_pkg::*;
  import frc_refine_pkg::*;
(
    input logic clk_i,

    // patch origin of the next cycle
    input logic          load_i,
    input frc_win_line_t line_i,
    input frc_win_col_t  col_i,

    input  frc_window_t win_i,
    output frc_patch_t  patch_o
);

  // Lines and columns still needed after each rotation step. Rotations by
  // 16, 8 and 4 lines come first, then by 16, 8 and 4 columns, then the
  // last two of each in turn, which needs the fewest multiplexers.
  localparam int unsigned Lines16 = PatchLines + 15;
  localparam int unsigned Lines8 = PatchLines + 7;
  localparam int unsigned Lines4 = PatchLines + 3;
  localparam int unsigned Lines2 = PatchLines + 1;
  localparam int unsigned Cols16 = PatchCols + 15;
  localparam int unsigned Cols8 = PatchCols + 7;
  localparam int unsigned Cols4 = PatchCols + 3;
  localparam int unsigned Cols2 = PatchCols + 1;

  frc_win_line_t line_q;
  frc_win_col_t  col_q;

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      line_q <= line_i;
      col_q  <= col_i;
    end
  end

  // ==========================================================================
  // Rotation steps
  // ==========================================================================
  frc_win_row_t [   Lines16-1:0]             lines_16;
  frc_win_row_t [    Lines8-1:0]             lines_8;
  frc_win_row_t [    Lines4-1:0]             lines_4;
  frc_sample_t  [    Lines4-1:0][Cols16-1:0] cols_16;
  frc_sample_t  [    Lines4-1:0][ Cols8-1:0] cols_8;
  frc_sample_t  [    Lines4-1:0][ Cols4-1:0] cols_4;
  frc_sample_t  [    Lines2-1:0][ Cols4-1:0] lines_2;
  frc_sample_t  [    Lines2-1:0][ Cols2-1:0] cols_2;
  frc_sample_t  [PatchLines-1:0][ Cols2-1:0] lines_1;

  always_comb begin
    for (int r = 0; r < Lines16; r++) begin
      lines_16[r] = line_q[4] ? win_i[WinLineBits'(r+16)] : win_i[r];
    end
    for (int r = 0; r < Lines8; r++) begin
      lines_8[r] = line_q[3] ? lines_16[r+8] : lines_16[r];
    end
    for (int r = 0; r < Lines4; r++) begin
      lines_4[r] = line_q[2] ? lines_8[r+4] : lines_8[r];
    end

    for (int r = 0; r < Lines4; r++) begin
      for (int c = 0; c < Cols16; c++) begin
        cols_16[r][c] = col_q[4] ? lines_4[r][WinColBits'(c+16)] : lines_4[r][c];
      end
      for (int c = 0; c < Cols8; c++) begin
        cols_8[r][c] = col_q[3] ? cols_16[r][c+8] : cols_16[r][c];
      end
      for (int c = 0; c < Cols4; c++) begin
        cols_4[r][c] = col_q[2] ? cols_8[r][c+4] : cols_8[r][c];
      end
    end

    for (int r = 0; r < Lines2; r++) begin
      lines_2[r] = line_q[1] ? cols_4[r+2] : cols_4[r];
      for (int c = 0; c < Cols2; c++) begin
        cols_2[r][c] = col_q[1] ? lines_2[r][c+2] : lines_2[r][c];
      end
    end

    for (int r = 0; r < PatchLines; r++) begin
      lines_1[r] = line_q[0] ? cols_2[r+1] : cols_2[r];
      for (int c = 0; c < PatchCols; c++) begin
        patch_o[r][c] = col_q[0] ? lines_1[r][c+1] : lines_1[r][c];
      end
    end
  end

  `FRC_ASSERT_INIT(PatchFits, Lines16 <= WinLines && Cols16 <= WinCols)

endmodule
