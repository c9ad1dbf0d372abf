// ============================================================================
// frc_refine_win_select.sv : window of one segment and bank
// ============================================================================

`include "frc_assert.svh"

module frc_refine_win_select
  import frc_pkg::*;
  import frc_refine_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // segment and bank of the next cycle
    input frc_seg_t seg_i,
    input logic     bank_i,

    input  frc_window_t win_i[RefineSegs][WinBanks],
    output frc_window_t win_o
);

  // The select keeps its own copy of the segment and bank, so that the
  // select lines start at a flop next to the multiplexer.
  frc_seg_t seg_q;
  logic     bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_q  <= '0;
      bank_q <= 1'b0;
    end else begin
      seg_q  <= seg_i;
      bank_q <= bank_i;
    end
  end

  assign win_o = win_i[seg_q][bank_q];

  `FRC_ASSERT_KNOWN(SelectKnown, {seg_i, bank_i})

endmodule
