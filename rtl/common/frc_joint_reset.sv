// ============================================================================
// frc_joint_reset.sv : shared reset of a two-clock crossing
// ============================================================================

`include "frc_assert.svh"

module frc_joint_reset (
    input  logic src_clk_i,
    input  logic src_rst_ni,
    output logic src_rst_no,
    output logic src_clear_o,

    input  logic dst_clk_i,
    input  logic dst_rst_ni,
    output logic dst_rst_no,
    output logic dst_clear_o
);

  // A half enters reset at once on its own reset, and on an edge of its own
  // clock, through a synchronizer, on the other side's. Each reset is held
  // until the other half has been seen in reset, so a short one still
  // flushes both halves.
  //
  // The clears empty the state that crosses to the other half. They are
  // synchronous and rise only while the other half is in reset, so it never
  // samples the jump. The half resets are also sampled by the assertions and
  // by the other half.
  /* verilator lint_off SYNCASYNCNET */
  logic src_rst_q;
  logic dst_rst_q;
  /* verilator lint_on SYNCASYNCNET */
  logic src_hold_q;
  logic dst_hold_q;
  logic src_hold_d;
  logic dst_hold_d;
  logic src_peer_hold;
  logic dst_peer_hold;
  logic src_peer_rst_n;
  logic dst_peer_rst_n;

  // ==========================================================================
  // Source half
  // ==========================================================================
  frc_sync_2ff u_src_peer_hold (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_ni),
      .d_i   (dst_hold_q),
      .q_o   (src_peer_hold)
  );

  frc_sync_2ff #(
      .ResetValue(1'b1)
  ) u_src_peer_rst (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_ni),
      .d_i   (dst_rst_q),
      .q_o   (src_peer_rst_n)
  );

  assign src_hold_d = src_hold_q && src_peer_rst_n;

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_hold_q <= 1'b1;
      src_rst_q  <= 1'b0;
    end else begin
      src_hold_q <= src_hold_d;
      src_rst_q  <= !src_hold_d && !src_peer_hold;
    end
  end

  // The own reset is ANDed in again so the half is in reset at once even when
  // its flops start out released, as from a random initial state in
  // simulation.
  assign src_rst_no  = src_rst_q && src_rst_ni;
  assign src_clear_o = (src_hold_q && !src_peer_rst_n) || src_peer_hold;

  // ==========================================================================
  // Destination half
  // ==========================================================================
  frc_sync_2ff u_dst_peer_hold (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   (src_hold_q),
      .q_o   (dst_peer_hold)
  );

  frc_sync_2ff #(
      .ResetValue(1'b1)
  ) u_dst_peer_rst (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   (src_rst_q),
      .q_o   (dst_peer_rst_n)
  );

  assign dst_hold_d = dst_hold_q && dst_peer_rst_n;

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_hold_q <= 1'b1;
      dst_rst_q  <= 1'b0;
    end else begin
      dst_hold_q <= dst_hold_d;
      dst_rst_q  <= !dst_hold_d && !dst_peer_hold;
    end
  end

  assign dst_rst_no  = dst_rst_q && dst_rst_ni;
  assign dst_clear_o = (dst_hold_q && !dst_peer_rst_n) || dst_peer_hold;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  // A clear falls in reset or on the edge that enters it, and a half leaves
  // reset only after its own hold.
  `FRC_ASSERT_CLK(SrcClearInReset, src_clear_o |-> !src_rst_q || src_peer_hold, src_clk_i,
                  src_rst_ni)
  `FRC_ASSERT_CLK(DstClearInReset, dst_clear_o |-> !dst_rst_q || dst_peer_hold, dst_clk_i,
                  dst_rst_ni)
  `FRC_ASSERT_CLK(SrcReleaseAfterHold, $rose(src_rst_q) |-> !src_hold_q, src_clk_i, src_rst_ni)
  `FRC_ASSERT_CLK(DstReleaseAfterHold, $rose(dst_rst_q) |-> !dst_hold_q, dst_clk_i, dst_rst_ni)
  `FRC_COVER_CLK(SrcAloneReset, !src_rst_ni && dst_rst_ni, dst_clk_i, 1'b1)
  `FRC_COVER_CLK(DstAloneReset, !dst_rst_ni && src_rst_ni, src_clk_i, 1'b1)

endmodule
