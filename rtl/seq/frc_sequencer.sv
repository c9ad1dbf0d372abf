// ============================================================================
// frc_sequencer.sv : output frame schedule and buffer ownership
// ============================================================================

`include "frc_assert.svh"

module frc_sequencer
  import frc_pkg::*;
  import frc_reg_pkg::*;
  import frc_seq_pkg::*;
(
    input logic     clk_i,
    // Assertions sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the sequencer fields of the configuration are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input frc_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // frame timing
    input logic      frame_start_i,
    input logic      frame_restart_i,
    input frc_time_t frame_stamp_i,
    input frc_time_t frame_length_i,

    // capture
    output logic        free_valid_o,
    output frc_buf_t    free_buf_o,
    input  logic        free_take_i,
    input  logic        src_valid_i,
    output logic        src_ready_o,
    input  logic        src_discard_i,
    input  frc_source_t src_i,

    // estimator
    input logic field_ready_i,

    // descriptors
    output frc_desc_t desc_o,
    output frc_desc_t next_desc_o,
    output logic      next_desc_valid_o,
    input  logic      retire_i,

    // cache
    output logic                      inval_valid_o,
    output frc_buf_t                  inval_buf_o,
    input  logic                      inval_ready_i,
    output logic     [MaxBuffers-1:0] buf_bank_o,

    output frc_events_t events_o
);

  function automatic logic frame_before(frc_frame_no_t frame, frc_frame_no_t reference);
    frc_frame_no_t diff;
    diff = frame - reference;
    return diff[FrameNoBits-1];
  endfunction

  logic enable;
  logic start;
  logic restart;
  logic started_q;

  // Disabling cancels the scheduled frame and empties the list, so every
  // buffer drains back to FREE and the next enable starts from frame 0.
  // A frame start is accepted under the ENABLE that is active when it
  // arrives, but the copy it makes one cycle before it reaches this block
  // may already have cleared ENABLE. Its own cycle is kept enabled so that
  // frame n is shown and retired as usual, and the disable acts a cycle later.
  assign enable  = cfg_i.enable || frame_start_i;
  assign start   = frame_start_i;

  // An ignored frame start after frame 0 begins a raster that starts again
  // after an output reset. The next frame is then formed again from it, so
  // its phase fits the instant at which it will be shown. The one before
  // frame 0 is left alone because frame 0 is black by definition.
  assign restart = frame_restart_i && enable && started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else if (!enable) begin
      started_q <= 1'b0;
    end else if (start) begin
      started_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Source handshake
  // ==========================================================================
  logic ready_q;
  logic list_full;
  logic src_accept;
  logic append;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign src_ready_o = ready_q && !list_full;
  assign src_accept  = src_valid_i && src_ready_o;
  assign append      = src_accept && !src_discard_i && enable;

  // ==========================================================================
  // Source list
  // ==========================================================================
  logic        [  SeqPosBits-1:0] list_head;
  logic        [SeqCountBits-1:0] list_count;
  frc_source_t [    SeqSlots-1:0] list_entries;
  logic                           unlist_valid;
  logic        [  MaxBuffers-1:0] unlist_mask;
  logic                           trim;
  logic        [SeqCountBits-1:0] trim_count;

  frc_seq_list u_list (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .append_i      (append),
      .append_src_i  (src_i),
      .trim_i        (trim),
      .trim_count_i  (trim_count),
      .flush_i       (!enable),
      .head_o        (list_head),
      .count_o       (list_count),
      .full_o        (list_full),
      .entries_o     (list_entries),
      .unlist_valid_o(unlist_valid),
      .unlist_mask_o (unlist_mask)
  );

  // ==========================================================================
  // Scheduler
  // ==========================================================================
  logic           [OutSeqBits-1:0] seq_q;
  frc_seq_shown_t                  shown_q;
  logic                            sched_valid;
  frc_desc_t                       sched_desc;
  frc_time_t                       advance_num;
  logic                            commit;
  frc_seq_refs_t                   commit_refs;

  frc_seq_sched u_sched (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (enable),
      .start_i        (start),
      .restart_i      (restart),
      .stamp_i        (frame_stamp_i),
      .length_i       (frame_length_i),
      .latency_i      (cfg_i.latency),
      .step_i         (cfg_i.phase_step),
      .cut_threshold_i(cfg_i.cut_threshold),
      .seq_i          (seq_q),
      .list_head_i    (list_head),
      .list_count_i   (list_count),
      .list_entries_i (list_entries),
      .shown_i        (shown_q),
      .valid_o        (sched_valid),
      .desc_o         (sched_desc),
      .advance_num_o  (advance_num),
      .commit_o       (commit),
      .refs_o         (commit_refs),
      .trim_o         (trim),
      .trim_count_o   (trim_count)
  );

  // ==========================================================================
  // Buffer manager
  // ==========================================================================
  // The buffer count is registered, so the offer to capture starts at local
  // flops. A new count limits the offer one cycle after it becomes active.
  logic [BufCountBits-1:0] num_buffers_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      num_buffers_q <= '0;
    end else begin
      num_buffers_q <= cfg_i.num_buffers;
    end
  end

  frc_seq_bufmgr u_bufmgr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (enable),
      .num_buffers_i (num_buffers_q),
      .free_valid_o  (free_valid_o),
      .free_buf_o    (free_buf_o),
      .free_take_i   (free_take_i),
      .src_accept_i  (src_accept),
      .src_buf_i     (src_i.buf_idx),
      .src_discard_i (src_discard_i),
      .unlist_valid_i(unlist_valid),
      .unlist_mask_i (unlist_mask),
      .commit_i      (commit),
      .commit_refs_i (commit_refs),
      .start_i       (start),
      .cancel_i      (!enable || restart),
      .retire_i      (retire_i),
      .inval_valid_o (inval_valid_o),
      .inval_buf_o   (inval_buf_o),
      .inval_ready_i (inval_ready_i),
      .buf_bank_o    (buf_bank_o)
  );

  // ==========================================================================
  // Estimator-late rule
  // ==========================================================================
  // A late field is replaced by the field of the last interpolated frame,
  // if that frame had its field in time and shows the same pair. After a
  // late frame no field is taken as complete, because the late one may
  // still be written over the older one.
  logic          field_kept_q;
  frc_frame_no_t field_frame_a_q;
  frc_frame_no_t field_frame_b_q;
  logic          interpolated;
  logic          late;
  logic          same_field_a;
  logic          same_field_b;
  logic          reuse;
  logic          shown_moved;
  frc_desc_t     desc_d;
  frc_desc_t     desc_q;

  assign interpolated = sched_valid && sched_desc.has_a && !sched_desc.copy;
  assign late         = interpolated && !field_ready_i;
  assign same_field_a = field_frame_a_q == sched_desc.frame_a;
  assign same_field_b = field_frame_b_q == sched_desc.frame_b;
  assign reuse        = field_kept_q && same_field_a && same_field_b;
  assign shown_moved  = shown_q.valid && shown_q.frame_a == sched_desc.frame_a && shown_q.k != '0;

  always_comb begin
    if (sched_valid) begin
      desc_d = sched_desc;
    end else begin
      desc_d     = '0;
      desc_d.seq = seq_q;
    end

    if (late) begin
      desc_d.estimator_late = 1'b1;
      if (!reuse) begin
        desc_d.k    = '0;
        desc_d.copy = 1'b1;

        // Copy of B, since a phase past A has already been shown
        if (shown_moved) begin
          desc_d.buf_a   = sched_desc.buf_b;
          desc_d.frame_a = sched_desc.frame_b;
          desc_d.t_a     = sched_desc.t_b;
          desc_d.num     = advance_num;
          desc_d.has_b   = 1'b0;
          desc_d.buf_b   = '0;
          desc_d.frame_b = '0;
          desc_d.t_b     = '0;
          desc_d.den     = '0;
        end
      end
    end
  end

  // ==========================================================================
  // Frame start
  // ==========================================================================
  logic ev_source_late_q;
  logic ev_estimator_late_q;
  logic ev_scene_cut_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_q <= '0;
    end else if (start) begin
      desc_q <= desc_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q           <= '0;
      shown_q         <= '0;
      field_kept_q    <= 1'b0;
      field_frame_a_q <= '0;
      field_frame_b_q <= '0;
    end else if (!enable) begin
      seq_q        <= '0;
      shown_q      <= '0;
      field_kept_q <= 1'b0;
    end else if (start) begin
      seq_q <= seq_q + OutSeqBits'(1);
      if (desc_d.has_a) begin
        shown_q <= '{
            valid: 1'b1,
            has_b: desc_d.has_b,
            k: desc_d.k,
            buf_a: desc_d.buf_a,
            buf_b: desc_d.buf_b,
            frame_a: desc_d.frame_a,
            frame_b: desc_d.frame_b,
            t_a: desc_d.t_a,
            t_b: desc_d.t_b
        };
      end
      if (interpolated) begin
        field_kept_q <= field_ready_i;
        if (field_ready_i) begin
          field_frame_a_q <= sched_desc.frame_a;
          field_frame_b_q <= sched_desc.frame_b;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_source_late_q    <= 1'b0;
      ev_estimator_late_q <= 1'b0;
      ev_scene_cut_q      <= 1'b0;
    end else begin
      ev_source_late_q    <= start && desc_d.source_late;
      ev_estimator_late_q <= start && desc_d.estimator_late;
      ev_scene_cut_q      <= start && desc_d.scene_cut;
    end
  end

  always_comb begin
    events_o                        = '0;
    events_o[FRC_EV_SOURCE_LATE]    = EventIncBits'(ev_source_late_q);
    events_o[FRC_EV_ESTIMATOR_LATE] = EventIncBits'(ev_estimator_late_q);
    events_o[FRC_EV_SCENE_CUT]      = EventIncBits'(ev_scene_cut_q);
  end

  assign desc_o            = desc_q;
  assign next_desc_o       = sched_desc;
  assign next_desc_valid_o = sched_valid;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `FRC_ASSERT(StartEnabled, frame_start_i |-> $past(cfg_i.enable))
  `FRC_ASSERT(RestartApart, !(frame_start_i && frame_restart_i))
  `FRC_ASSERT_STABLE(SourceStable, src_valid_i, src_ready_o, {src_discard_i, src_i})
  `FRC_ASSERT(DescStable, !start |=> $stable(desc_o))
  `FRC_ASSERT(NextDescSeq, next_desc_valid_o |-> next_desc_o.seq == seq_q)
  `FRC_ASSERT(ShownMonotonic, start && desc_d.has_a && shown_q.valid |-> !frame_before(
                              desc_d.frame_a, shown_q.frame_a
                              ) && !(desc_d.frame_a == shown_q.frame_a && desc_d.k < shown_q.k))
  `FRC_ASSERT(ShownBanks, start && desc_d.has_b |-> buf_bank_o[desc_d.buf_a[$clog2(MaxBuffers)
                          -1:0]] != buf_bank_o[desc_d.buf_b[$clog2(MaxBuffers)-1:0]])
  `FRC_COVER(EstimatorReuse, start && late && reuse)
  `FRC_COVER(EstimatorCopyA, start && late && !reuse && !shown_moved)
  `FRC_COVER(EstimatorCopyB, start && late && !reuse && shown_moved)
  `FRC_COVER(LateSchedule, start && !sched_valid && seq_q != '0)
  `FRC_COVER(RestartScheduled, restart && sched_valid)

endmodule
