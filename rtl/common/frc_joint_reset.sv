// ============================================================================
// frc_joint_reset.sv : shared reset of a two-clock crossing
// ============================================================================

`include "frc_assert.svh"

module frc_joint_reset (
    input  logic src_clk_i,
    input  logic src_rst_ni,
    output logic src_rst_no,

    input  logic dst_clk_i,
    input  logic dst_rst_ni,
    output logic dst_rst_no
);

  // Either reset holds both halves, and each half is released on its own
  // clock. The joint reset is also sampled by the assertions.
  /* verilator lint_off SYNCASYNCNET */
  logic both_rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic src_rst_sync_n;
  logic dst_rst_sync_n;

  assign both_rst_n = src_rst_ni & dst_rst_ni;

  frc_reset_sync u_src_rst (
      .clk_i (src_clk_i),
      .rst_ni(both_rst_n),
      .rst_no(src_rst_sync_n)
  );

  frc_reset_sync u_dst_rst (
      .clk_i (dst_clk_i),
      .rst_ni(both_rst_n),
      .rst_no(dst_rst_sync_n)
  );

  // The joint reset is ANDed in again so each half is in reset at once even
  // when its synchronizer starts out released, as from a random initial state
  // in simulation.
  assign src_rst_no = src_rst_sync_n & both_rst_n;
  assign dst_rst_no = dst_rst_sync_n & both_rst_n;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  // A half is released only after both resets were high at its last edge.
  `FRC_ASSERT_CLK(SrcReleaseSync, $past(both_rst_n), src_clk_i, src_rst_no)
  `FRC_ASSERT_CLK(DstReleaseSync, $past(both_rst_n), dst_clk_i, dst_rst_no)
  `FRC_COVER_CLK(SrcAloneReset, !src_rst_ni && dst_rst_ni, dst_clk_i, 1'b1)
  `FRC_COVER_CLK(DstAloneReset, !dst_rst_ni && src_rst_ni, src_clk_i, 1'b1)

endmodule
