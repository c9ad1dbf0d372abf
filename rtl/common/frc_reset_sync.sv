// ============================================================================
// frc_reset_sync.sv : asynchronous assert, synchronous release reset
// ============================================================================

module frc_reset_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  // The last stage is the reset of other flops and is also sampled by their
  // assertions, so it is both an asynchronous and a synchronous signal.
  /* verilator lint_off SYNCASYNCNET */
  logic [Stages-1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */

  if (Stages < 2) begin : gen_bad_stages
    $error("frc_reset_sync needs at least two stages");
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[Stages-1];

endmodule
