// ============================================================================
// frc_pulse_sync.sv : toggle pulse synchronizer with return acknowledge
// ============================================================================

`include "frc_assert.svh"

module frc_pulse_sync (
    input  logic src_clk_i,
    input  logic src_rst_ni,
    input  logic src_pulse_i,
    output logic src_busy_o,

    input  logic dst_clk_i,
    input  logic dst_rst_ni,
    output logic dst_pulse_o
);

  // ==========================================================================
  // Joint reset
  // ==========================================================================
  // A one-sided reset flushes both halves, so it leaves no toggle edge
  // behind. The toggles hold while their half is in reset and are emptied
  // only by the clears. Both nets are sampled by the assertions too.
  /* verilator lint_off SYNCASYNCNET */
  logic src_rst_n;
  logic dst_rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic src_clear;
  logic dst_clear;

  frc_joint_reset u_joint_rst (
      .src_clk_i  (src_clk_i),
      .src_rst_ni (src_rst_ni),
      .src_rst_no (src_rst_n),
      .src_clear_o(src_clear),
      .dst_clk_i  (dst_clk_i),
      .dst_rst_ni (dst_rst_ni),
      .dst_rst_no (dst_rst_n),
      .dst_clear_o(dst_clear)
  );

  // ==========================================================================
  // Source
  // ==========================================================================
  logic src_live_q;
  logic src_toggle_q;
  logic src_ack;
  logic dst_toggle_q;

  always_ff @(posedge src_clk_i or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_live_q <= 1'b0;
    end else begin
      src_live_q <= 1'b1;
    end
  end

  always_ff @(posedge src_clk_i) begin
    if (src_clear) begin
      src_toggle_q <= 1'b0;
    end else if (src_pulse_i && !src_busy_o) begin
      src_toggle_q <= !src_toggle_q;
    end
  end

  frc_sync_2ff u_ack_sync (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_n),
      .d_i   (dst_toggle_q),
      .q_o   (src_ack)
  );

  assign src_busy_o = !src_live_q || (src_toggle_q != src_ack);

  // ==========================================================================
  // Destination
  // ==========================================================================
  logic dst_live_q;
  logic dst_req;

  frc_sync_2ff u_req_sync (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_n),
      .d_i   (src_toggle_q),
      .q_o   (dst_req)
  );

  always_ff @(posedge dst_clk_i or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_live_q <= 1'b0;
    end else begin
      dst_live_q <= 1'b1;
    end
  end

  always_ff @(posedge dst_clk_i) begin
    if (dst_clear) begin
      dst_toggle_q <= 1'b0;
    end else if (dst_live_q) begin
      dst_toggle_q <= dst_req;
    end
  end

  assign dst_pulse_o = dst_live_q && (dst_req ^ dst_toggle_q);

  // ==========================================================================
  // Assertions
  // ==========================================================================
  // A pulse while the crossing is flushed is dropped by design. Once live, the
  // sender must wait for busy to fall.
  `FRC_ASSERT_CLK(PulseWhileBusy, src_pulse_i |-> !src_busy_o, src_clk_i, src_live_q)
  `FRC_ASSERT_CLK(DstPulseSingle, dst_pulse_o |=> !dst_pulse_o, dst_clk_i, dst_rst_n)
  `FRC_COVER_CLK(PulseSent, src_pulse_i && !src_busy_o, src_clk_i, src_rst_n)
  `FRC_COVER_CLK(PulseSeen, dst_pulse_o, dst_clk_i, dst_rst_n)

endmodule
