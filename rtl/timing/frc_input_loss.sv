// ============================================================================
// frc_input_loss.sv : frame starts without a new source frame
// ============================================================================

`include "frc_assert.svh"

module frc_input_loss #(
    parameter int unsigned CountBits = 4
) (
    input logic clk_i,
    // Assertions sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic                 run_i,
    input  logic                 accept_i,
    input  logic                 in_valid_i,
    // limit reached by starts_o, from the parent's own compare
    input  logic                 reached_i,
    output logic [CountBits-1:0] starts_o,
    output logic                 lost_o,
    output logic                 loss_o
);

  // The count stops once the loss is declared, so it is declared once.
  logic [CountBits-1:0] starts_q;
  logic                 lost_q;

  assign loss_o = run_i && accept_i && !lost_q && reached_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      starts_q <= '0;
      lost_q   <= 1'b0;
    end else if (!run_i || in_valid_i) begin
      starts_q <= '0;
      lost_q   <= 1'b0;
    end else if (accept_i && !lost_q) begin
      starts_q <= starts_q + CountBits'(1);
      lost_q   <= loss_o;
    end
  end

  assign starts_o = starts_q;
  assign lost_o   = lost_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `FRC_ASSERT(LossHeld, loss_o && !in_valid_i |=> lost_o)
  `FRC_ASSERT(CountHeldWhenLost, lost_o && run_i && !in_valid_i |=> $stable(starts_o))
  `FRC_COVER(LossDeclared, loss_o)

endmodule
