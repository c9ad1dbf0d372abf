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

  localparam int unsigned Windows = RefineSegs * WinBanks;

  // The select keeps its own one-hot copy of the segment and bank, so that
  // each sample is an AND-OR of the eight windows driven from a flop.
  logic [Windows-1:0] pick_d;
  logic [Windows-1:0] pick_q;

  always_comb begin
    pick_d = '0;
    pick_d[{seg_i, bank_i}] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q <= Windows'(1);
    end else begin
      pick_q <= pick_d;
    end
  end

  always_comb begin
    for (int line = 0; line < WinLines; line++) begin
      win_o[line] = '0;
      for (int seg = 0; seg < RefineSegs; seg++) begin
        for (int bank = 0; bank < WinBanks; bank++) begin
          if (pick_q[seg*WinBanks+bank]) begin
            win_o[line] = win_o[line] | win_i[seg][bank][line];
          end
        end
      end
    end
  end

  `FRC_ASSERT_KNOWN(SelectKnown, {seg_i, bank_i})
  `FRC_ASSERT(OnePick, $onehot(pick_q))

endmodule
