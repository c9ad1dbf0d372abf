// ============================================================================
// frc_output.sv : output timing, frame clock and pixel word crossing
// ============================================================================

`include "frc_assert.svh"

module frc_output
  import frc_pkg::*;
  import frc_reg_pkg::*;
  import frc_timing_pkg::*;
(
    input logic clk_i,
    // Assertions sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic clk_out_i,
    input logic rst_out_ni,

    // Only the enable, latency, raster and servo fields are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input frc_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // source frames as listed by capture
    input logic      in_frame_valid_i,
    input frc_time_t in_frame_stamp_i,

    // frame timing
    output frc_time_t now_o,
    output logic      frame_apply_o,
    output logic      frame_start_o,
    output logic      frame_restart_o,
    output frc_time_t frame_stamp_o,
    output frc_time_t frame_length_o,
    output logic      active_soon_o,
    output logic      active_near_o,

    // pixel words from the interpolator
    input  logic          word_valid_i,
    output logic          word_ready_o,
    input  frc_out_word_t word_i,
    output logic          word_low_o,
    output logic          word_live_o,

    // video out, clk_out
    output logic                 vid_de_o,
    output logic                 vid_hsync_o,
    output logic                 vid_vsync_o,
    output logic [GroupBits-1:0] vid_data_o,

    output frc_lock_status_t lock_status_o,
    output frc_events_t      events_o
);

  localparam int unsigned WordDepth = 32;
  localparam int unsigned WordLowMark = 16;
  localparam int unsigned WordCountBits = $clog2(WordDepth) + 1;

  typedef struct packed {
    logic restart;
    logic frame;
  } line_flags_t;

  // ==========================================================================
  // Link reset
  // ==========================================================================
  // Either reset flushes the crossings, so the core side of the raster link
  // restarts with them. It enters reset with their core halves, at once for
  // a core reset and on a core edge for an output reset.
  // The link reset is also sampled by the assertions.
  /* verilator lint_off SYNCASYNCNET */
  logic link_rst_n;
  /* verilator lint_on SYNCASYNCNET */

  frc_joint_reset u_link_rst (
      .src_clk_i  (clk_i),
      .src_rst_ni (rst_ni),
      .src_rst_no (link_rst_n),
      /* verilator lint_off PINCONNECTEMPTY */
      .src_clear_o(),
      .dst_clk_i  (clk_out_i),
      .dst_rst_ni (rst_out_ni),
      .dst_rst_no (),
      .dst_clear_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ==========================================================================
  // Crossings
  // ==========================================================================
  logic        frame_pulse;
  logic        frame_restart;
  logic        frame_arrive;
  logic        restart_arrive;
  logic        line_pulse;
  logic        line_ready;
  logic        line_busy;
  logic        line_arrive;
  line_flags_t line_send;
  line_flags_t line_recv;
  logic        raster_valid;
  logic        raster_ready;
  frc_raster_t raster_send;
  logic        raster_arrive;
  frc_raster_t raster_recv;

  // The frame start travels as a data bit of the line start of line 0, so
  // the two cannot arrive in different core cycles, as two synchronizers
  // could resolve them, which would count line 0 as line 1. The mark of the
  // first frame start after the raster starts travels with it for the same
  // reason.
  assign line_send = '{restart: frame_restart, frame: frame_pulse};

  frc_reqack_sync #(
      .Width($bits(line_flags_t))
  ) u_line_sync (
      .src_clk_i  (clk_out_i),
      .src_rst_ni (rst_out_ni),
      .src_valid_i(line_pulse),
      .src_ready_o(line_ready),
      .src_data_i (line_send),
      .dst_clk_i  (clk_i),
      .dst_rst_ni (rst_ni),
      .dst_valid_o(line_arrive),
      .dst_data_o (line_recv)
  );

  assign line_busy      = !line_ready;
  assign frame_arrive   = line_arrive && line_recv.frame;
  assign restart_arrive = line_arrive && line_recv.restart;

  frc_reqack_sync #(
      .Width($bits(frc_raster_t))
  ) u_raster_sync (
      .src_clk_i  (clk_i),
      .src_rst_ni (rst_ni),
      .src_valid_i(raster_valid),
      .src_ready_o(raster_ready),
      .src_data_i (raster_send),
      .dst_clk_i  (clk_out_i),
      .dst_rst_ni (rst_out_ni),
      .dst_valid_o(raster_arrive),
      .dst_data_o (raster_recv)
  );

  logic    release_valid;
  logic    release_ready;
  vtotal_t release_send;
  logic    release_arrive;
  vtotal_t release_recv;

  frc_reqack_sync #(
      .Width(VTimeBits)
  ) u_release_sync (
      .src_clk_i  (clk_i),
      .src_rst_ni (rst_ni),
      .src_valid_i(release_valid),
      .src_ready_o(release_ready),
      .src_data_i (release_send),
      .dst_clk_i  (clk_out_i),
      .dst_rst_ni (rst_out_ni),
      .dst_valid_o(release_arrive),
      .dst_data_o (release_recv)
  );

  logic                              word_out_valid;
  logic                              word_out_ready;
  frc_out_word_t                     word_out;
  logic          [WordCountBits-1:0] word_count;

  frc_async_fifo #(
      .Width($bits(frc_out_word_t)),
      .Depth(WordDepth)
  ) u_word_fifo (
      .wr_clk_i  (clk_i),
      .wr_rst_ni (rst_ni),
      .wr_valid_i(word_valid_i),
      .wr_ready_o(word_ready_o),
      .wr_data_i (word_i),
      .wr_count_o(word_count),
      .wr_live_o (word_live_o),
      .rd_clk_i  (clk_out_i),
      .rd_rst_ni (rst_out_ni),
      .rd_valid_o(word_out_valid),
      .rd_ready_i(word_out_ready),
      .rd_data_o (word_out),
      /* verilator lint_off PINCONNECTEMPTY */
      .rd_live_o ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign word_low_o = word_count < WordCountBits'(WordLowMark);

  // ==========================================================================
  // Core side
  // ==========================================================================
  // Each build uses one of the two run levels.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        vrr_run;
  logic        servo_run;
  /* verilator lint_on UNUSEDSIGNAL */
  frc_raster_t raster_cfg;

  assign vrr_run   = IsGaming && cfg_i.enable && cfg_i.servo.vrr;
  assign servo_run = !IsGaming && cfg_i.enable && cfg_i.servo.enable;

  // In variable refresh the configuration carries V_MAX, which a frame
  // without a release then keeps.
  always_comb begin
    raster_cfg = cfg_i.raster;
    if (vrr_run) begin
      raster_cfg.v_total = cfg_i.servo.vrr_max;
    end
  end

  logic        accept;
  // Only variable refresh needs the ignored frame starts.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        ignore;
  /* verilator lint_on UNUSEDSIGNAL */
  period_t     period;
  logic        total_valid;
  vtotal_t     total;
  frc_events_t timer_events;

  frc_frame_timer u_frame_timer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .link_rst_ni    (link_rst_n),
      .enable_i       (cfg_i.enable),
      .raster_i       (raster_cfg),
      .raster_valid_o (raster_valid),
      .raster_ready_i (raster_ready),
      .raster_o       (raster_send),
      .frame_pulse_i  (frame_arrive),
      .frame_restart_i(restart_arrive),
      .line_pulse_i   (line_arrive),
      .total_valid_i  (total_valid),
      .total_i        (total),
      .release_valid_o(release_valid),
      .release_ready_i(release_ready),
      .release_total_o(release_send),
      .accept_o       (accept),
      .ignore_o       (ignore),
      .period_o       (period),
      .now_o          (now_o),
      .frame_apply_o  (frame_apply_o),
      .frame_start_o  (frame_start_o),
      .frame_restart_o(frame_restart_o),
      .frame_stamp_o  (frame_stamp_o),
      .frame_length_o (frame_length_o),
      .active_soon_o  (active_soon_o),
      .active_near_o  (active_near_o),
      .events_o       (timer_events)
  );

  // ==========================================================================
  // Lock servo or variable refresh
  // ==========================================================================
  logic lock_event;
  logic unlock_event;
  logic loss_event;
  logic insert_event;

  if (IsGaming) begin : g_vrr
    frc_vrr u_vrr (
        .clk_i         (clk_i),
        .rst_ni        (link_rst_n),
        .run_i         (vrr_run),
        .v_min_i       (cfg_i.servo.vrr_min),
        .v_max_i       (cfg_i.servo.vrr_max),
        .latency_i     (cfg_i.latency),
        .in_valid_i    (in_frame_valid_i),
        .in_stamp_i    (in_frame_stamp_i),
        .accept_i      (accept),
        .ignore_i      (ignore),
        .start_i       (frame_start_o),
        .stamp_i       (frame_stamp_o),
        .length_i      (frame_length_o),
        .period_i      (period),
        .total_valid_o (total_valid),
        .total_o       (total),
        .insert_event_o(insert_event),
        .loss_event_o  (loss_event)
    );

    assign lock_status_o = '0;
    assign lock_event    = 1'b0;
    assign unlock_event  = 1'b0;
  end else begin : g_servo
    frc_lock_servo u_servo (
        .clk_i         (clk_i),
        .rst_ni        (link_rst_n),
        .run_i         (servo_run),
        .cfg_i         (cfg_i.servo),
        .v_total_i     (cfg_i.raster.v_total),
        .in_valid_i    (in_frame_valid_i),
        .in_stamp_i    (in_frame_stamp_i),
        .accept_i      (accept),
        .start_i       (frame_start_o),
        .stamp_i       (frame_stamp_o),
        .length_i      (frame_length_o),
        .period_i      (period),
        .total_valid_o (total_valid),
        .total_o       (total),
        .lock_status_o (lock_status_o),
        .lock_event_o  (lock_event),
        .unlock_event_o(unlock_event),
        .loss_event_o  (loss_event)
    );

    assign insert_event = 1'b0;
  end

  always_comb begin
    events_o                      = timer_events;
    events_o[FRC_EV_SERVO_LOCK]   = EventIncBits'(lock_event);
    events_o[FRC_EV_SERVO_UNLOCK] = EventIncBits'(unlock_event);
    events_o[FRC_EV_INPUT_LOSS]   = EventIncBits'(loss_event);
    events_o[FRC_EV_VRR_INSERT]   = EventIncBits'(insert_event);
  end

  // ==========================================================================
  // Output side
  // ==========================================================================
  frc_raster u_raster (
      .clk_i          (clk_out_i),
      .rst_ni         (rst_out_ni),
      .cfg_valid_i    (raster_arrive),
      .cfg_i          (raster_recv),
      .release_valid_i(release_arrive),
      .release_total_i(release_recv),
      .frame_pulse_o  (frame_pulse),
      .frame_restart_o(frame_restart),
      .frame_busy_i   (line_busy),
      .line_pulse_o   (line_pulse),
      .line_busy_i    (line_busy),
      .word_valid_i   (word_out_valid),
      .word_ready_o   (word_out_ready),
      .word_i         (word_out),
      .vid_de_o       (vid_de_o),
      .vid_hsync_o    (vid_hsync_o),
      .vid_vsync_o    (vid_vsync_o),
      .vid_data_o     (vid_data_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
  // The interpolator withdraws its words while the word crossing is down.
  `FRC_ASSERT_STABLE_CLK(WordStable, word_valid_i, word_ready_o, word_i, clk_i, word_live_o)
  `FRC_ASSERT_CLK(FrameWithLine, frame_pulse |-> line_pulse, clk_out_i, rst_out_ni)
  `FRC_ASSERT(RasterFollowsEnable, cfg_i.raster.enable == cfg_i.enable)
  `FRC_COVER(WordLow, word_valid_i && word_low_o)
  `FRC_COVER(WordFull, word_valid_i && !word_ready_o)

endmodule
