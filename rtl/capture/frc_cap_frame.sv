// ============================================================================
// frc_cap_frame.sv : capture frame control, slots and hand-off
// ============================================================================

`include "frc_assert.svh"

module frc_cap_frame
  import frc_pkg::*;
  import frc_mem_pkg::*;
  import frc_reg_pkg::*;
  import frc_cap_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input frc_page_t        fb_base_i,
    input logic      [19:0] fb_stride_i,
    input frc_page_t        qtr_base_i,
    input logic      [19:0] qtr_stride_i,
    input frc_time_t        now_i,
    input logic             in_live_i,

    // capture FIFO, read in every cycle
    input logic           entry_valid_i,
    input frc_cap_entry_t entry_i,

    // buffer take and hand-off
    input  logic        free_valid_i,
    input  frc_buf_t    free_buf_i,
    output logic        free_take_o,
    output logic        src_valid_o,
    input  logic        src_ready_i,
    output logic        src_discard_o,
    output frc_source_t src_o,

    // pages of each taken buffer
    output logic           pages_valid_o,
    output frc_buf_t       pages_buf_o,
    output frc_buf_pages_t pages_o,

    // beats of taken frames
    output logic          beat_valid_o,
    output frc_cap_beat_t beat_o,

    // slot state
    output frc_cap_layout_t [SlotCount-1:0] layout_o,
    output logic            [SlotCount-1:0] killed_o,

    // bookkeeping from the write paths
    input frc_cap_slot_ev_t                   band_overflow_i,
    input frc_cap_slot_ev_t                   qtr_overflow_i,
    input frc_cap_slot_ev_t                   band_job_i,
    input frc_cap_slot_ev_t                   qtr_job_i,
    input frc_cap_slot_ev_t                   tile_done_i,
    input frc_cap_slot_ev_t                   qtr_done_i,
    input frc_cap_slot_ev_t                   grant_i,
    input frc_cap_rsp_ev_t                    rsp_i,
    input frc_cap_slot_ev_t                   diff_valid_i,
    input logic             [DiffSumBits-1:0] diff_i,

    output frc_events_t events_o,
    output logic        quiet_o
);

  localparam int unsigned ProductBits = BufBits + 20;

  typedef logic [2:0] count_t;

  // Tile columns and rows of a frame, compared between neighbours
  typedef struct packed {
    frc_tile_col_t cols;
    frc_tile_row_t rows;
  } shape_t;

  // ==========================================================================
  // Entry register
  // ==========================================================================
  // The stamp is the timebase in the cycle the start of frame leaves the
  // capture FIFO, which is read in every cycle.
  logic           entry_valid_q;
  frc_cap_entry_t entry_q;
  frc_time_t      stamp_q;
  logic           in_live_q;
  logic           in_was_live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= 1'b0;
      in_live_q     <= 1'b0;
      in_was_live_q <= 1'b0;
    end else begin
      entry_valid_q <= entry_valid_i;
      in_live_q     <= in_live_i;
      in_was_live_q <= in_live_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (entry_valid_i) begin
      entry_q <= entry_i;
    end
    if (entry_valid_i && entry_i.kind == FRC_CAP_SOF) begin
      stamp_q <= now_i;
    end
  end

  logic           is_sof;
  logic           is_beat;
  logic           is_abort;
  logic           is_extra;
  logic           in_drop;
  frc_cap_cause_e end_cause;

  assign is_sof   = entry_valid_q && entry_q.kind == FRC_CAP_SOF;
  assign is_beat  = entry_valid_q && entry_q.kind == FRC_CAP_BEAT;
  assign is_abort = entry_valid_q && entry_q.kind == FRC_CAP_ABORT;
  assign is_extra = entry_valid_q && entry_q.kind == FRC_CAP_EXTRA;

  // The input domain went into reset, so the open frame can never end. The
  // live level is registered with the entry, so its fall is seen after the
  // last entry that the FIFO's read half handed out.
  assign in_drop  = in_was_live_q && !in_live_q;

  always_comb begin
    end_cause = FRC_CAP_FORMAT;
    if (!in_drop && entry_valid_q && entry_q.cause == FRC_CAP_OVERFLOW) begin
      end_cause = FRC_CAP_OVERFLOW;
    end
  end

  // ==========================================================================
  // Slot table
  // ==========================================================================
  logic            [SlotCount-1:0]                  busy_q;
  logic            [SlotCount-1:0]                  closed_q;
  logic            [SlotCount-1:0]                  killed_q;
  logic            [SlotCount-1:0]                  diff_done_q;
  logic            [SlotCount-1:0]                  force_q;
  frc_buf_t        [SlotCount-1:0]                  buf_q;
  frc_frame_no_t   [SlotCount-1:0]                  frame_no_q;
  frc_time_t       [SlotCount-1:0]                  stamp_slot_q;
  logic            [SlotCount-1:0][DiffSumBits-1:0] diff_q;
  frc_cap_work_t   [SlotCount-1:0]                  work_q;
  frc_cap_layout_t [SlotCount-1:0]                  layout_q;
  frc_tile_row_t   [SlotCount-1:0]                  rows_q;
  frc_cap_slot_t                                    alloc_q;
  frc_cap_slot_t                                    head_q;

  assign layout_o = layout_q;
  assign killed_o = killed_q;

  // ==========================================================================
  // Stream state
  // ==========================================================================
  // open_q covers the beats of a frame from its start to its end. owned_q is
  // cleared as soon as the frame's slot stops taking beats.
  logic              open_q;
  logic              owned_q;
  frc_cap_slot_t     cur_slot_q;
  frc_cap_beat_idx_t beat_q;
  frc_coord_t        line_q;
  logic              bank_q;
  logic              chain_broken_q;
  frc_frame_no_t     next_frame_q;

  logic              slot_free;
  logic              take;
  logic              no_slot;
  logic              no_buf;
  logic              end_bad;
  logic              end_good;
  logic              cur_kill;
  logic              close_push;
  logic              forward;

  assign slot_free = !busy_q[alloc_q];
  assign take = is_sof && slot_free && free_valid_i;
  assign no_slot = is_sof && !slot_free;
  assign no_buf = is_sof && slot_free && !free_valid_i;
  assign free_take_o = take;

  assign end_bad = open_q && (is_sof || is_abort || in_drop);
  assign end_good = open_q && is_beat && entry_q.eof;

  // An overflow or write error on the slot that takes beats ends its capture.
  assign cur_kill = (band_overflow_i.valid && band_overflow_i.slot == cur_slot_q) ||
                    (qtr_overflow_i.valid && qtr_overflow_i.slot == cur_slot_q) ||
                    (rsp_i.valid && rsp_i.error && rsp_i.slot == cur_slot_q);

  assign close_push = owned_q && (end_good || end_bad || cur_kill);
  assign forward = take || (is_beat && owned_q && !cur_kill && !in_drop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q         <= 1'b0;
      owned_q        <= 1'b0;
      cur_slot_q     <= '0;
      beat_q         <= '0;
      line_q         <= '0;
      bank_q         <= 1'b0;
      chain_broken_q <= 1'b1;
      next_frame_q   <= '0;
    end else begin
      if (close_push) begin
        owned_q <= 1'b0;
      end
      if (end_good || end_bad) begin
        open_q <= 1'b0;
      end

      if (is_sof) begin
        open_q       <= 1'b1;
        owned_q      <= take;
        beat_q       <= frc_cap_beat_idx_t'(1);
        line_q       <= '0;
        next_frame_q <= next_frame_q + frc_frame_no_t'(1);
        if (take) begin
          cur_slot_q     <= alloc_q;
          bank_q         <= !bank_q;
          chain_broken_q <= 1'b0;
        end else begin
          chain_broken_q <= 1'b1;
        end
      end else if (is_beat && open_q) begin
        beat_q <= entry_q.eol ? '0 : beat_q + frc_cap_beat_idx_t'(1);
        line_q <= line_q + frc_coord_t'(entry_q.eol);
      end
    end
  end

  // ==========================================================================
  // Forwarded beat
  // ==========================================================================
  logic          beat_valid_q;
  frc_cap_beat_t beat_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= forward;
    end
  end

  always_ff @(posedge clk_i) begin
    if (forward) begin
      beat_out_q.sof  <= is_sof;
      beat_out_q.eol  <= entry_q.eol && !is_sof;
      beat_out_q.eof  <= entry_q.eof && !is_sof;
      beat_out_q.line <= is_sof ? '0 : line_q;
      beat_out_q.beat <= is_sof ? '0 : beat_q;
      beat_out_q.slot <= is_sof ? alloc_q : cur_slot_q;
      beat_out_q.bank <= is_sof ? !bank_q : bank_q;
      beat_out_q.data <= entry_q.data;
    end
  end

  assign beat_valid_o = beat_valid_q;
  assign beat_o       = beat_out_q;

  // ==========================================================================
  // Close delay
  // ==========================================================================
  // Beats already forwarded can still push a job for the slot, so the slot
  // counts as closed only after the longest path has run dry.
  frc_cap_slot_ev_t [CloseDelay-1:0] close_pipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_pipe_q <= '0;
    end else begin
      close_pipe_q[0].valid <= close_push;
      close_pipe_q[0].slot  <= cur_slot_q;
      for (int unsigned i = 1; i < CloseDelay; i++) begin
        close_pipe_q[i] <= close_pipe_q[i-1];
      end
    end
  end

  // ==========================================================================
  // Kills
  // ==========================================================================
  logic           [SlotCount-1:0] kill_new;
  frc_cap_cause_e [SlotCount-1:0] kill_cause;

  always_comb begin
    for (int unsigned s = 0; s < SlotCount; s++) begin
      kill_new[s]   = 1'b0;
      kill_cause[s] = FRC_CAP_NONE;
      if (busy_q[s] && !killed_q[s]) begin
        if (owned_q && cur_slot_q == frc_cap_slot_t'(s) && end_bad) begin
          kill_new[s]   = 1'b1;
          kill_cause[s] = end_cause;
        end else if ((band_overflow_i.valid && band_overflow_i.slot == frc_cap_slot_t'(s)) ||
                     (qtr_overflow_i.valid && qtr_overflow_i.slot == frc_cap_slot_t'(s))) begin
          kill_new[s]   = 1'b1;
          kill_cause[s] = FRC_CAP_OVERFLOW;
        end else if (rsp_i.valid && rsp_i.error && rsp_i.slot == frc_cap_slot_t'(s)) begin
          kill_new[s]   = 1'b1;
          kill_cause[s] = FRC_CAP_WRESP;
        end
      end
    end
  end

  // ==========================================================================
  // Work counters
  // ==========================================================================
  frc_cap_work_t [SlotCount-1:0] work_d;
  logic          [SlotCount-1:0] rsp_hit;

  function automatic frc_cap_work_t hit(frc_cap_slot_ev_t event_in, frc_cap_slot_t slot);
    return frc_cap_work_t'(event_in.valid && event_in.slot == slot);
  endfunction

  always_comb begin
    for (int unsigned s = 0; s < SlotCount; s++) begin
      frc_cap_slot_t slot;
      slot       = frc_cap_slot_t'(s);
      rsp_hit[s] = rsp_i.valid && rsp_i.slot == slot;
      work_d[s]  = work_q[s] + hit(band_job_i, slot) + hit(qtr_job_i, slot) + hit(grant_i, slot);
      work_d[s]  = work_d[s] - hit(tile_done_i, slot) - hit(qtr_done_i, slot);
      work_d[s]  = work_d[s] - frc_cap_work_t'(rsp_hit[s]);
    end
  end

  // ==========================================================================
  // Layout pages
  // ==========================================================================
  // The buffer's pages are formed over two cycles after the take. The first
  // tile or quarter line is written several lines later.
  logic                            page_valid_q;
  frc_cap_slot_t                   page_slot_q;
  logic          [ProductBits-1:0] fb_product_q;
  logic          [ProductBits-1:0] qtr_product_q;
  frc_page_t                       fb_base_q;
  frc_page_t                       qtr_base_q;
  logic                            line_one_done;
  frc_tile_col_t                   first_cols;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_valid_q <= 1'b0;
    end else begin
      page_valid_q <= take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      page_slot_q   <= alloc_q;
      fb_product_q  <= ProductBits'(free_buf_i) * ProductBits'(fb_stride_i);
      qtr_product_q <= ProductBits'(free_buf_i) * ProductBits'(qtr_stride_i);
      fb_base_q     <= fb_base_i;
      qtr_base_q    <= qtr_base_i;
    end
  end

  frc_buf_pages_t pages;

  assign pages.fb_page  = fb_base_q + frc_page_t'(fb_product_q);
  assign pages.qtr_page = qtr_base_q + frc_page_t'(qtr_product_q);

  assign pages_valid_o  = page_valid_q;
  assign pages_buf_o    = buf_q[page_slot_q];
  assign pages_o        = pages;

  assign line_one_done  = is_beat && owned_q && entry_q.eol && line_q == '0;
  assign first_cols     = frc_tile_col_t'((11'(beat_q) + 11'd1) >> 3);

  // ==========================================================================
  // Slot updates
  // ==========================================================================
  logic        out_valid_q;
  logic        out_discard_q;
  frc_source_t out_q;
  logic        last_discard_q;
  logic        handshake;
  logic        drained;

  assign handshake = out_valid_q && src_ready_i;
  assign drained   = busy_q[head_q] && closed_q[head_q] && work_q[head_q] == '0 &&
                     (killed_q[head_q] || diff_done_q[head_q]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= '0;
      closed_q    <= '0;
      killed_q    <= '0;
      diff_done_q <= '0;
      work_q      <= '0;
      alloc_q     <= '0;
      head_q      <= '0;
    end else begin
      work_q   <= work_d;
      killed_q <= killed_q | kill_new;

      if (close_pipe_q[CloseDelay-1].valid) begin
        closed_q[close_pipe_q[CloseDelay-1].slot] <= 1'b1;
      end
      if (diff_valid_i.valid) begin
        diff_done_q[diff_valid_i.slot] <= 1'b1;
      end

      if (take) begin
        alloc_q              <= alloc_q + frc_cap_slot_t'(1);
        busy_q[alloc_q]      <= 1'b1;
        closed_q[alloc_q]    <= 1'b0;
        killed_q[alloc_q]    <= 1'b0;
        diff_done_q[alloc_q] <= 1'b0;
      end

      if (handshake) begin
        busy_q[head_q] <= 1'b0;
        head_q         <= head_q + frc_cap_slot_t'(1);
      end
    end
  end

  // ==========================================================================
  // Quiet flag
  // ==========================================================================
  // A frame stops writing once it is closed and every job and burst of it is
  // done. Its hand-off may still wait for the sequencer. A start of frame
  // that finds no buffer or slot never writes, so only a take lowers the flag.
  logic [SlotCount-1:0] slot_quiet;
  logic                 quiet_q;

  always_comb begin
    for (int unsigned s = 0; s < SlotCount; s++) begin
      slot_quiet[s] = !busy_q[s] || (closed_q[s] && work_q[s] == '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q <= 1'b1;
    end else begin
      quiet_q <= &slot_quiet && !take;
    end
  end

  assign quiet_o = quiet_q;

  always_ff @(posedge clk_i) begin
    if (take) begin
      buf_q[alloc_q]        <= free_buf_i;
      frame_no_q[alloc_q]   <= next_frame_q;
      stamp_slot_q[alloc_q] <= stamp_q;
      force_q[alloc_q]      <= chain_broken_q;
    end
    if (diff_valid_i.valid) begin
      diff_q[diff_valid_i.slot] <= diff_i;
    end
    if (page_valid_q) begin
      layout_q[page_slot_q].fb_page  <= pages.fb_page;
      layout_q[page_slot_q].qtr_page <= pages.qtr_page;
    end
    if (end_good && owned_q) begin
      rows_q[cur_slot_q] <= frc_tile_row_t'((13'(line_q) + 13'd1) >> TileSubRowBits);
    end
    if (line_one_done) begin
      layout_q[cur_slot_q].tile_cols <= first_cols;
      layout_q[cur_slot_q].row_pages <= frc_row_pages(frc_coord_t'({first_cols, 5'd0}));
    end
  end

  // ==========================================================================
  // Hand-off
  // ==========================================================================
  // A frame after a core reset, after a discarded frame or after a frame of
  // another size has nothing to be compared with, so its difference reads
  // all ones.
  shape_t head_shape;
  shape_t last_shape_q;

  assign head_shape.cols = layout_q[head_q].tile_cols;
  assign head_shape.rows = rows_q[head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q    <= 1'b0;
      out_discard_q  <= 1'b0;
      out_q          <= '0;
      last_discard_q <= 1'b0;
      last_shape_q   <= '0;
    end else begin
      if (handshake) begin
        out_valid_q    <= 1'b0;
        last_discard_q <= out_discard_q;
        last_shape_q   <= head_shape;
      end else if (!out_valid_q && drained) begin
        out_valid_q <= 1'b1;
        out_discard_q <= killed_q[head_q];
        out_q.buf_idx <= buf_q[head_q];
        out_q.frame_no <= frame_no_q[head_q];
        out_q.stamp <= stamp_slot_q[head_q];
        out_q.diff <= (force_q[head_q] || last_discard_q || head_shape != last_shape_q) ?
            '1 : diff_q[head_q];
      end
    end
  end

  assign src_valid_o   = out_valid_q;
  assign src_discard_o = out_discard_q;
  assign src_o         = out_q;

  // ==========================================================================
  // Events
  // ==========================================================================
  count_t drop_format;
  count_t drop_overflow;
  count_t drop_wresp;

  always_comb begin
    drop_format   = '0;
    drop_overflow = count_t'(no_slot);
    drop_wresp    = '0;
    for (int unsigned s = 0; s < SlotCount; s++) begin
      if (kill_new[s]) begin
        case (kill_cause[s])
          FRC_CAP_OVERFLOW: drop_overflow = drop_overflow + count_t'(1);
          FRC_CAP_WRESP:    drop_wresp = drop_wresp + count_t'(1);
          default:          drop_format = drop_format + count_t'(1);
        endcase
      end
    end
  end

  always_comb begin
    events_o                          = '0;
    events_o[FRC_EV_IN_FRAME]         = EventIncBits'(handshake && !out_discard_q);
    events_o[FRC_EV_IN_DROP_FORMAT]   = EventIncBits'(drop_format);
    events_o[FRC_EV_IN_DROP_NOBUF]    = EventIncBits'(no_buf);
    events_o[FRC_EV_IN_DROP_OVERFLOW] = EventIncBits'(drop_overflow);
    events_o[FRC_EV_IN_DROP_WRESP]    = EventIncBits'(drop_wresp);
    events_o[FRC_EV_IN_EXTRA_LINES]   = EventIncBits'(is_extra);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  logic [SlotCount-1:0] work_underflow;

  always_comb begin
    for (int unsigned s = 0; s < SlotCount; s++) begin
      work_underflow[s] = work_q[s] == '0 && work_d[s] == '1;
    end
  end

  `FRC_ASSERT(TakeOnlyOffered, free_take_o |-> free_valid_i)
  `FRC_ASSERT(PagesOfBusySlot, pages_valid_o |-> busy_q[page_slot_q])
  `FRC_ASSERT_STABLE(SrcStable, src_valid_o, src_ready_i, {src_o, src_discard_o})
  `FRC_ASSERT(HandOffDrained,
              src_valid_o |-> busy_q[head_q] && closed_q[head_q] && work_q[head_q] == '0)
  `FRC_ASSERT(HandOffKillStable, src_valid_o |-> killed_q[head_q] == src_discard_o)
  `FRC_ASSERT(WorkNoUnderflow, work_underflow == '0)
  `FRC_ASSERT(BandJobOpenSlot,
              band_job_i.valid |-> busy_q[band_job_i.slot] && !closed_q[band_job_i.slot])
  `FRC_ASSERT(QtrJobOpenSlot,
              qtr_job_i.valid |-> busy_q[qtr_job_i.slot] && !closed_q[qtr_job_i.slot])
  `FRC_ASSERT(GrantOpenSlot, grant_i.valid |-> busy_q[grant_i.slot])
  `FRC_ASSERT(ResponseBusySlot, rsp_i.valid |-> busy_q[rsp_i.slot] && work_q[rsp_i.slot] != '0)
  `FRC_ASSERT(OwnedNotKilled,
              owned_q |-> busy_q[cur_slot_q] && !killed_q[cur_slot_q] && !closed_q[cur_slot_q])
  `FRC_ASSERT(DiffOpenSlot,
              diff_valid_i.valid |-> busy_q[diff_valid_i.slot] && !closed_q[diff_valid_i.slot])
  `FRC_ASSERT(QuietNotOwned, owned_q |-> !quiet_o)
  `FRC_ASSERT(AbortHasCause, is_abort |-> entry_q.cause != FRC_CAP_NONE)
  `FRC_ASSERT(EntryWhileLive, entry_valid_i |-> in_live_i)
  `FRC_ASSERT(DropAfterEntries, in_drop |-> !entry_valid_q)
  `FRC_ASSERT(EventsFit, drop_overflow <= count_t'(3) && drop_format <= count_t'(3))
  `FRC_COVER(NoBuffer, no_buf)
  `FRC_COVER(NoSlot, no_slot)
  `FRC_COVER(Discard, src_valid_o && src_ready_i && src_discard_o)
  `FRC_COVER(InputDrop, in_drop && owned_q)

endmodule
