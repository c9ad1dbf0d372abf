// ============================================================================
// frc_interp.sv : interpolator with output line buffer and rescue
// ============================================================================

`include "frc_assert.svh"

module frc_interp
  import frc_pkg::*;
  import frc_mem_pkg::*;
  import frc_reg_pkg::*;
  import frc_interp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    /* verilator lint_off UNUSEDSIGNAL */
    // The configuration and the descriptor are shared by every unit. The
    // interpolator reads the picture, the rescue mark, the pair and the
    // phase. Only the tile pages of the buffers are read.
    input frc_cfg_t                        cfg_i,
    input logic                            frame_start_i,
    input frc_desc_t                       desc_i,
    input frc_buf_pages_t [MaxBuffers-1:0] buf_pages_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // motion in raster order
    input  logic              motion_valid_i,
    output logic              motion_ready_o,
    input  frc_group_motion_t motion_i,

    // cache windows, port 0 is A and port 1 is B
    output logic         [   NumPorts-1:0] win_req_valid_o,
    input  logic         [   NumPorts-1:0] win_req_ready_i,
    output frc_win_req_t [   NumPorts-1:0] win_req_o,
    input  logic         [   NumPorts-1:0] win_rsp_valid_i,
    input  frc_win_rsp_t [   NumPorts-1:0] win_rsp_i,
    output logic         [TileRowBits-1:0] consume_row_o,

    // rescue reads
    output logic         rd_req_valid_o,
    input  logic         rd_req_ready_i,
    output frc_mem_req_t rd_req_o,
    input  logic         rd_rsp_valid_i,
    input  frc_rd_rsp_t  rd_rsp_i,
    output logic         rescue_first_o,

    // output words
    output logic          out_valid_o,
    input  logic          out_ready_i,
    input  logic          out_low_i,
    input  logic          out_live_i,
    output frc_out_word_t out_o,
    input  logic          active_soon_i,
    input  logic          active_near_i,

    output logic        retire_o,
    output logic        replay_o,
    output frc_events_t events_o
);

  localparam int unsigned BufSelBits = $clog2(MaxBuffers);
  localparam int unsigned RspDepth = 16;
  localparam int unsigned DescDepth = 16;
  localparam int unsigned WrDepth = 12;
  localparam int unsigned FirstWordCycles = 4;
  localparam int unsigned LossDelay = 4;
  localparam int unsigned SoonCountBits = $clog2(FirstWordCycles + 1);

  // ==========================================================================
  // Frame control
  // ==========================================================================
  // Frame starts are counted as they come. A frame begins when the one
  // before it is retired. A start that arrives before then aborts the
  // running frame, and every waiting start but the newest is retired
  // unstarted. A finished frame still waits for the next start before it
  // retires. Its buffers may be freed at the retire, and the cache
  // prefetcher follows the descriptor until that start, so an earlier
  // retire could let a stale tile be refilled under a freed buffer.
  //
  // A frame with A that ends with neither its first word sent nor a give-up
  // is shown black by the raster, so every one of its groups is owed to
  // HARD_UNDERFLOW. This holds for a frame retired unstarted, a frame aborted
  // before its first word and a replay that a frame start cuts off. The
  // drain counts the owed groups before the retire pulse.
  //
  // Reads held by the memory or by CTRL.STOP can keep a frame from retiring
  // for any length of time, so the waiting starts and those of them that
  // owe a count are kept as 64-bit counts, which no hold can fill. Only the
  // number of owing frames is kept, not their order, so the frames retired
  // unstarted that have A are counted first. The has-A flag of a waiting
  // start is taken from desc_i in the cycle of the start after it, the last
  // cycle that still holds its descriptor.
  //
  // An output reset loses the words in the crossing, and the core ignores
  // the first frame start after the raster restarts, so the descriptor does
  // not change. The frame is then replayed from its first word with the
  // parameters it already holds, and it retires only once. A loss with no
  // frame start waiting owes the groups again, because the restarted raster
  // shows the frame only through its replay. A loss after a frame start has
  // come owes nothing new.
  //
  // A frame begun or held while the active enable was clear is never
  // replayed. The raster does not restart from the reset, and after a later
  // enable the frame is stale. Such a frame waits for the next frame start
  // and retires as a cut-off frame.
  typedef enum logic [2:0] {
    ST_IDLE  = 3'd0,
    ST_SETUP = 3'd1,
    ST_RUN   = 3'd2,
    ST_FLUSH = 3'd3,
    ST_SKIP  = 3'd4
  } state_e;

  localparam int unsigned WaitBits = 64;

  typedef logic [WaitBits-1:0] wait_count_t;

  state_e                         state_q;
  logic                           start_seen_q;
  logic                           start_taken_q;
  wait_count_t                    pending_q;
  logic                           pending_above;
  logic                           pending_any_q;
  logic                           pending_many_q;
  logic                           pending_up;
  logic                           pending_down;
  logic                           owed_seen_q;
  logic                           owed_taken_q;
  wait_count_t                    owed_skips_q;
  logic                           owed_skips_above;
  logic                           owed_skips_any_q;
  logic                           owed_skip_added;
  logic                           owed_q;
  logic                           count_q;
  logic                           setup_step_q;
  logic                           begin_q;
  logic                           discard_q;
  logic                           retire_q;
  logic                           replay_q;
  logic                           link_down_q;
  logic                           link_live;
  logic                           link_lost;
  logic                           disabled_q;
  logic                           start_waiting;
  logic                           restart_frame;
  logic                           quiet;
  logic                           ending;
  logic                           drain_done;
  logic                           drain_started;
  logic                           start_frame;
  logic                           skip_frame;
  logic                           skip_owed;
  logic                           count_frame;
  logic                           finish_frame;

  // Frame parameters, latched when the frame begins
  frc_frame_mode_e                mode_q;
  frc_phase_t                     k_q;
  frc_buf_t                       buf_a_q;
  frc_buf_t                       buf_b_q;
  frc_coord_t                     width_q;
  frc_coord_t                     height_q;
  frc_group_idx_t                 line_groups_q;
  logic            [         2:0] mark_q;
  logic            [        27:0] base_page_q;
  logic            [         4:0] row_pages_q;
  frc_frame_mode_e                mode_d;

  always_comb begin
    if (!desc_i.has_a) begin
      mode_d = FRC_FRAME_BLACK;
    end else if (desc_i.copy || !desc_i.has_b || (desc_i.k == '0)) begin
      mode_d = FRC_FRAME_COPY;
    end else begin
      mode_d = FRC_FRAME_INTERP;
    end
  end

  assign ending        = quiet && (((state_q == ST_FLUSH) && discard_q) || (state_q == ST_SKIP));
  assign start_frame   = (state_q == ST_IDLE) && pending_any_q && !pending_many_q && !frame_start_i;
  assign skip_frame    = (state_q == ST_IDLE) && pending_many_q;
  assign skip_owed     = skip_frame && owed_skips_any_q;
  assign start_waiting = pending_any_q || frame_start_i;
  assign restart_frame = ending && replay_q && !disabled_q && !start_waiting;
  assign count_frame   = ending && owed_q && start_waiting;
  assign finish_frame  = ending && !owed_q && start_waiting;

  // The word crossing is live only while both of its resets are released.
  // A frame skipped unstarted has nothing to replay.
  assign link_lost     = !link_live && !link_down_q && !(state_q inside {ST_IDLE, ST_SKIP});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= ST_IDLE;
      setup_step_q <= 1'b0;
      begin_q      <= 1'b0;
      discard_q    <= 1'b0;
      retire_q     <= 1'b0;
      count_q      <= 1'b0;
      replay_q     <= 1'b0;
      link_down_q  <= 1'b1;
    end else begin
      begin_q     <= 1'b0;
      retire_q    <= (skip_frame && !skip_owed) || finish_frame;
      count_q     <= count_frame;
      link_down_q <= !link_live;

      unique case (state_q)
        ST_IDLE: begin
          if (start_frame) begin
            state_q      <= ST_SETUP;
            setup_step_q <= 1'b0;
            discard_q    <= 1'b0;
          end else if (skip_owed) begin
            state_q <= ST_SKIP;
          end
        end
        ST_SKIP: begin
          if (finish_frame) begin
            state_q <= ST_IDLE;
          end
        end
        ST_SETUP: begin
          setup_step_q <= 1'b1;
          if (frame_start_i || link_lost) begin
            state_q   <= ST_FLUSH;
            discard_q <= 1'b1;
            replay_q  <= link_lost;
          end else if (setup_step_q) begin
            state_q <= ST_RUN;
            begin_q <= 1'b1;
          end
        end
        ST_RUN: begin
          if (frame_start_i || link_lost) begin
            state_q   <= ST_FLUSH;
            discard_q <= 1'b1;
            replay_q  <= link_lost;
          end else if (drain_done && !begin_q) begin
            state_q <= ST_FLUSH;
          end
        end
        default: begin
          if (frame_start_i || link_lost) begin
            discard_q <= 1'b1;
          end
          if (link_lost) begin
            replay_q <= 1'b1;
          end
          if (restart_frame) begin
            state_q      <= ST_SETUP;
            setup_step_q <= 1'b0;
            discard_q    <= 1'b0;
            replay_q     <= 1'b0;
          end else if (finish_frame) begin
            state_q  <= ST_IDLE;
            replay_q <= 1'b0;
          end
        end
      endcase
    end
  end

  // The loss is taken LossDelay cycles late. A frame start that crossed
  // before the output reset took hold can still be in the frame timer's four
  // stages, and the crossings resolve the reset a cycle apart, so the delay
  // lets every such start arrive first, in the order the raster sent them.
  logic [LossDelay-1:0] live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else begin
      live_q <= {live_q[LossDelay-2:0], out_live_i};
    end
  end

  assign link_live = live_q[LossDelay-1];

  // Waiting frame starts. The counts take their events a cycle late from
  // registers, because an update in the cycle of the event puts the frame
  // start port on a 64-bit carry chain. The flags pending != 0,
  // pending > 1 and owed skips != 0 are kept in registers and move at once.
  // Where a fall must know more, the compare on the late count is shifted by
  // the event still on its way.
  assign pending_up      = frame_start_i && !skip_frame;
  assign pending_down    = !frame_start_i && (start_frame || skip_frame);
  assign owed_skip_added = frame_start_i && pending_any_q && desc_i.has_a;

  // Whether a late count, with a rise (seen) or a fall (taken) still on its
  // way, is above limit in this cycle
  function automatic logic above_late(wait_count_t count, logic seen, logic taken,
                                      wait_count_t limit);
    unique case ({seen, taken})
      2'b10:   return count >= limit;
      2'b01:   return count > limit + WaitBits'(1);
      default: return count > limit;
    endcase
  endfunction

  assign pending_above    = above_late(pending_q, start_seen_q, start_taken_q, WaitBits'(2));
  assign owed_skips_above = above_late(owed_skips_q, owed_seen_q, owed_taken_q, WaitBits'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_seen_q   <= 1'b0;
      start_taken_q  <= 1'b0;
      pending_q      <= '0;
      pending_any_q  <= 1'b0;
      pending_many_q <= 1'b0;
    end else begin
      start_seen_q  <= frame_start_i;
      start_taken_q <= start_frame || skip_frame;
      if (start_seen_q && !start_taken_q) begin
        pending_q <= pending_q + WaitBits'(1);
      end else if (start_taken_q && !start_seen_q) begin
        pending_q <= pending_q - WaitBits'(1);
      end

      if (pending_up) begin
        pending_any_q  <= 1'b1;
        pending_many_q <= pending_any_q;
      end else if (pending_down) begin
        pending_any_q  <= pending_many_q;
        pending_many_q <= pending_above;
      end
    end
  end

  // Waiting frames with A, the newest excluded
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_seen_q      <= 1'b0;
      owed_taken_q     <= 1'b0;
      owed_skips_q     <= '0;
      owed_skips_any_q <= 1'b0;
    end else begin
      owed_seen_q  <= owed_skip_added;
      owed_taken_q <= skip_owed;
      if (owed_seen_q && !owed_taken_q) begin
        owed_skips_q <= owed_skips_q + WaitBits'(1);
      end else if (owed_taken_q && !owed_seen_q) begin
        owed_skips_q <= owed_skips_q - WaitBits'(1);
      end

      if (owed_skip_added && !skip_owed) begin
        owed_skips_any_q <= 1'b1;
      end else if (skip_owed && !owed_skip_added) begin
        owed_skips_any_q <= owed_skips_above;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= 1'b0;
    end else if (start_frame) begin
      owed_q <= mode_d != FRC_FRAME_BLACK;
    end else if (skip_owed) begin
      owed_q <= 1'b1;
    end else if (link_lost && !disabled_q && !start_waiting) begin
      owed_q <= mode_q != FRC_FRAME_BLACK;
    end else if (count_frame || drain_started) begin
      owed_q <= 1'b0;
    end
  end

  // The flag lags the active enable by a cycle. The enable is cleared only
  // by the copy at a frame start, which reaches this unit a cycle later and
  // aborts any replay that begins in between.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disabled_q <= 1'b1;
    end else if (start_frame) begin
      disabled_q <= !cfg_i.enable;
    end else if (!cfg_i.enable) begin
      disabled_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q      <= FRC_FRAME_BLACK;
      k_q         <= '0;
      buf_a_q     <= '0;
      buf_b_q     <= '0;
      mark_q      <= '0;
      row_pages_q <= '0;
    end else if (start_frame) begin
      mode_q      <= mode_d;
      k_q         <= (mode_d == FRC_FRAME_INTERP) ? desc_i.k : '0;
      buf_a_q     <= desc_i.buf_a;
      buf_b_q     <= desc_i.buf_b;
      mark_q      <= cfg_i.rescue_mark;
      row_pages_q <= frc_row_pages(cfg_i.width);
    end
  end

  // A skipped frame takes the picture size for its count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      width_q       <= frc_coord_t'(MinWidth);
      height_q      <= frc_coord_t'(MinHeight);
      line_groups_q <= frc_group_idx_t'(MinWidth / GroupPixels);
    end else if (start_frame || skip_owed) begin
      width_q       <= cfg_i.width;
      height_q      <= cfg_i.height;
      line_groups_q <= frc_group_idx_t'(cfg_i.width >> 2);
    end
  end

  // The rescue reader starts from the tile page that A was captured with.
  always_ff @(posedge clk_i) begin
    if (state_q == ST_SETUP && !setup_step_q) begin
      base_page_q <= buf_pages_i[BufSelBits'(buf_a_q)].fb_page;
    end
  end

  // ==========================================================================
  // First word deadline
  // ==========================================================================
  // The first active line begins one line after active_soon rises. A first
  // word sent later than FirstWordCycles after the rise could still be in
  // the crossing at the first active beat on a short raster line.
  //
  // The count is held at zero while the word crossing is down. The crossing
  // and the frame timer see an output reset through synchronizers of their
  // own, which can resolve a cycle apart, so the level of the frame before
  // the reset can still arrive after the loss. Counting it would shorten the
  // deadline of the replay, whose level comes from the restarted raster.
  logic                     soon_q;
  logic                     near_q;
  logic [SoonCountBits-1:0] soon_cycles_q;
  logic                     late;

  assign late = soon_cycles_q == SoonCountBits'(FirstWordCycles);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      soon_q        <= 1'b0;
      near_q        <= 1'b0;
      soon_cycles_q <= '0;
    end else begin
      soon_q <= active_soon_i;
      near_q <= active_near_i;
      if (frame_start_i || !out_live_i) begin
        soon_cycles_q <= '0;
      end else if (soon_q && !late) begin
        soon_cycles_q <= soon_cycles_q + SoonCountBits'(1);
      end
    end
  end

  logic run;
  logic black;

  // Units see the frame parameters and their own restart in the begin
  // cycle and start work in the next.
  assign run      = (state_q == ST_RUN) && !begin_q;
  assign black    = mode_q == FRC_FRAME_BLACK;
  assign retire_o = retire_q;

  // The motion path restarts the frame with the interpolator
  assign replay_o = restart_frame;

  // ==========================================================================
  // Units
  // ==========================================================================
  frc_raster_pos_t                  write_pos;
  frc_raster_pos_t                  drain_pos;
  frc_slot_t                        drain_slot;
  logic                             drain_commit;
  logic                             drain_line_done;
  logic                             fetch_busy;
  logic                             fetch_idle;
  logic                             gather_idle;
  logic                             outbuf_idle;
  logic                             rescue_idle;
  logic                             drain_idle;
  logic              [NumPorts-1:0] rsp_pop;
  logic                             desc_valid;
  logic                             desc_ready;
  frc_interp_desc_t                 desc;
  logic                             taps_valid;
  frc_blend_in_t                    taps;
  logic                             group_valid;
  frc_interp_group_t                group;
  logic                             queue_credit;
  frc_tile_row_t                    consume_row;

  frc_interp_fetch #(
      .RspDepth(RspDepth)
  ) u_fetch (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .begin_i        (begin_q),
      .run_i          (run && !black),
      .mode_i         (mode_q),
      .k_i            (k_q),
      .width_i        (width_q),
      .height_i       (height_q),
      .line_groups_i  (line_groups_q),
      .buf_i          ({buf_b_q, buf_a_q}),
      .drain_pos_i    (drain_pos),
      .motion_valid_i (motion_valid_i),
      .motion_ready_o (motion_ready_o),
      .motion_i       (motion_i),
      .win_req_valid_o(win_req_valid_o),
      .win_req_ready_i(win_req_ready_i),
      .win_req_o      (win_req_o),
      .rsp_pop_i      (rsp_pop),
      .desc_valid_o   (desc_valid),
      .desc_ready_i   (desc_ready),
      .desc_o         (desc),
      .consume_row_o  (consume_row),
      .busy_o         (fetch_busy),
      .idle_o         (fetch_idle)
  );

  assign consume_row_o = consume_row;

  frc_interp_gather #(
      .RspDepth (RspDepth),
      .DescDepth(DescDepth),
      .OutCredit(WrDepth)
  ) u_gather (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .desc_valid_i   (desc_valid),
      .desc_ready_o   (desc_ready),
      .desc_i         (desc),
      .win_rsp_valid_i(win_rsp_valid_i),
      .win_rsp_i      (win_rsp_i),
      .rsp_pop_o      (rsp_pop),
      .out_valid_o    (taps_valid),
      .out_o          (taps),
      .out_credit_i   (queue_credit),
      .idle_o         (gather_idle)
  );

  frc_interp_blend u_blend (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (taps_valid),
      .in_i       (taps),
      .out_valid_o(group_valid),
      .out_o      (group)
  );

  frc_rescue_wr_t  [  BeatGroups-1:0] rescue_wr;
  frc_rescue_row_t                    rescue_row;
  frc_buf_entry_t  [    NumBanks-1:0] rd_entry;
  frc_bank_wr_t    [    NumBanks-1:0] bank_wr;
  frc_flag_set_t                      norm_set;
  frc_flag_set_t                      hole_set;
  logic                               rd_en;
  frc_buf_addr_t   [    NumBanks-1:0] rd_addr;
  frc_slot_t                          flag_slot;
  frc_seg_t                           flag_seg;
  logic                               norm_flag;
  logic                               hole_flag;
  logic                               hole_valid;
  logic                               hole_ready;
  frc_hole_req_t                      hole;
  logic                               late_write;
  logic                               group_done;
  logic                               underflow;
  logic            [EventIncBits-1:0] hard_underflow;
  logic                               rescue_read;
  logic                               rescue_err;

  frc_outbuf #(
      .WrDepth(WrDepth)
  ) u_outbuf (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .begin_i          (begin_q),
      .discard_i        (discard_q),
      .line_groups_i    (line_groups_q),
      .in_valid_i       (group_valid),
      .in_i             (group),
      .in_credit_o      (queue_credit),
      .write_pos_o      (write_pos),
      .rescue_wr_i      (rescue_wr),
      .rescue_row_i     (rescue_row),
      .drain_pos_i      (drain_pos),
      .drain_slot_i     (drain_slot),
      .drain_commit_i   (drain_commit),
      .drain_line_done_i(drain_line_done),
      .rd_en_i          (rd_en),
      .rd_addr_i        (rd_addr),
      .rd_entry_o       (rd_entry),
      .flag_slot_i      (flag_slot),
      .flag_seg_i       (flag_seg),
      .norm_flag_o      (norm_flag),
      .hole_flag_o      (hole_flag),
      .bank_wr_o        (bank_wr),
      .norm_set_o       (norm_set),
      .hole_set_o       (hole_set),
      .hole_valid_o     (hole_valid),
      .hole_ready_i     (hole_ready),
      .hole_o           (hole),
      .late_write_o     (late_write),
      .group_done_o     (group_done),
      .idle_o           (outbuf_idle)
  );

  frc_drain u_drain (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .begin_i         (begin_q),
      .run_i           (run),
      .black_i         (black),
      .line_groups_i   (line_groups_q),
      .height_i        (height_q),
      .count_i         (count_q),
      .out_valid_o     (out_valid_o),
      .out_ready_i     (out_ready_i),
      .out_low_i       (out_low_i),
      .out_live_i      (out_live_i),
      .out_o           (out_o),
      .soon_i          (soon_q),
      .near_i          (near_q),
      .late_i          (late),
      .write_pos_i     (write_pos),
      .rd_en_o         (rd_en),
      .rd_addr_o       (rd_addr),
      .rd_entry_i      (rd_entry),
      .flag_slot_o     (flag_slot),
      .flag_seg_o      (flag_seg),
      .norm_flag_i     (norm_flag),
      .hole_flag_i     (hole_flag),
      .bank_wr_i       (bank_wr),
      .norm_set_i      (norm_set),
      .hole_set_i      (hole_set),
      .pos_o           (drain_pos),
      .slot_o          (drain_slot),
      .commit_o        (drain_commit),
      .line_done_o     (drain_line_done),
      .done_o          (drain_done),
      .started_o       (drain_started),
      .idle_o          (drain_idle),
      .underflow_o     (underflow),
      .hard_underflow_o(hard_underflow)
  );

  frc_rescue u_rescue (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .run_i         (run && !black),
      .soon_i        (soon_q),
      .discard_i     (discard_q),
      .line_groups_i (line_groups_q),
      .height_i      (height_q),
      .mark_i        (mark_q),
      .base_page_i   (base_page_q),
      .row_pages_i   (row_pages_q),
      .drain_pos_i   (drain_pos),
      .drain_slot_i  (drain_slot),
      .write_pos_i   (write_pos),
      .hole_valid_i  (hole_valid),
      .hole_ready_o  (hole_ready),
      .hole_i        (hole),
      .rd_req_valid_o(rd_req_valid_o),
      .rd_req_ready_i(rd_req_ready_i),
      .rd_req_o      (rd_req_o),
      .rd_rsp_valid_i(rd_rsp_valid_i),
      .rd_rsp_i      (rd_rsp_i),
      .wr_o          (rescue_wr),
      .row_o         (rescue_row),
      .read_o        (rescue_read),
      .rresp_err_o   (rescue_err),
      .first_band_o  (rescue_first_o),
      .idle_o        (rescue_idle)
  );

  assign quiet = fetch_idle && gather_idle && outbuf_idle && rescue_idle && drain_idle &&
      !hole_valid && !begin_q && !count_q;

  // ==========================================================================
  // Events
  // ==========================================================================
  logic interp_busy;

  assign interp_busy = run && !black && (fetch_busy || !gather_idle || !outbuf_idle);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_o <= '0;
    end else begin
      events_o                          <= '0;
      events_o[FRC_EV_UNDERFLOW]        <= EventIncBits'(underflow);
      events_o[FRC_EV_HARD_UNDERFLOW]   <= hard_underflow;
      events_o[FRC_EV_LATE_WRITE]       <= EventIncBits'(late_write);
      events_o[FRC_EV_RESCUE_READ]      <= EventIncBits'(rescue_read);
      events_o[FRC_EV_RESCUE_RRESP_ERR] <= EventIncBits'(rescue_err);
      events_o[FRC_EV_INTERP_CYCLES]    <= EventIncBits'(interp_busy);
      events_o[FRC_EV_INTERP_GROUPS]    <= EventIncBits'(group_done);
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  wait_count_t started_q;
  wait_count_t retired_q;
  wait_count_t pending;
  wait_count_t owed_skips;
  logic [3:0]  blending_q;
  logic        counted_q;

  assign pending    = pending_q + WaitBits'(start_seen_q) - WaitBits'(start_taken_q);
  assign owed_skips = owed_skips_q + WaitBits'(owed_seen_q) - WaitBits'(owed_taken_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blending_q <= '0;
    end else begin
      blending_q <= blending_q + 4'(taps_valid) - 4'(group_valid);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counted_q <= 1'b0;
    end else if (start_frame || skip_frame) begin
      counted_q <= 1'b0;
    end else if (count_frame) begin
      counted_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= '0;
      retired_q <= '0;
    end else begin
      started_q <= started_q + WaitBits'(frame_start_i);
      retired_q <= retired_q + WaitBits'(retire_o);
    end
  end

  `FRC_ASSERT(RetireAfterStart, retire_o |-> started_q != retired_q)
  `FRC_ASSERT(NoWorkIdle, state_q == ST_IDLE |-> !rd_req_valid_o && (win_req_valid_o == '0))
  `FRC_ASSERT(NoWorkSkip, state_q == ST_SKIP |-> !rd_req_valid_o && (win_req_valid_o == '0))
  `FRC_ASSERT(CountAfterFrame, count_q |-> (state_q == ST_FLUSH) || (state_q == ST_SKIP))
  `FRC_ASSERT(OwedWithA, owed_q && (state_q == ST_RUN) |-> !black)
  `FRC_ASSERT(PendingNoWrap, pending_up |-> pending != '1)
  `FRC_ASSERT(PendingFlags, pending_any_q == (pending != '0) && pending_many_q == (pending > 1))
  `FRC_ASSERT(OwedSkipsFlag, owed_skips_any_q == (owed_skips != '0))
  `FRC_ASSERT(OwedSkipsBound, (owed_skips == '0) || (owed_skips < pending))
  `FRC_ASSERT(EmptyAtBegin, begin_q |-> (blending_q == '0) && !group_valid && !taps_valid)
  `FRC_ASSERT(GroupsInFrame, group_valid |-> (state_q == ST_RUN) || (state_q == ST_FLUSH))
  `FRC_ASSERT(RescueInFrame, rd_rsp_valid_i |-> (state_q == ST_RUN) || (state_q == ST_FLUSH))
  `FRC_ASSERT(LateHeld, late && !frame_start_i && out_live_i |=> late)
  `FRC_ASSERT(ReplayInFlush, replay_q |-> state_q == ST_FLUSH)
  `FRC_ASSERT(CountOnce, count_frame |-> !counted_q)
  `FRC_COVER(AbortRun, (state_q == ST_RUN) && frame_start_i)
  `FRC_COVER(Replay, restart_frame)
  `FRC_COVER(HoldDisabled, ending && replay_q && disabled_q && !start_waiting)
  `FRC_COVER(LostAfterCount, link_lost && counted_q)
  `FRC_COVER(SkipFrame, skip_frame)
  `FRC_COVER(SkipPlainWhileOwed, skip_owed && (owed_skips < pending - WaitBits'(1)))
  `FRC_COVER(ManyWaiting, pending > WaitBits'(16))

endmodule
