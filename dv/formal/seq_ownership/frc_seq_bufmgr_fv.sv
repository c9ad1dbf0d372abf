// ============================================================================
// frc_seq_bufmgr_fv.sv : buffer ownership and frame reference properties
// ============================================================================

`include "frc_assert.svh"

module frc_seq_bufmgr_fv
  import frc_pkg::*;
  import frc_seq_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic [511:0] choice_i
);

  // Frames start freely until ModelDepth of them are started and not
  // retired, which is the proof's own bound. The design sets none below
  // 2^SeqFrameBits frames.
  localparam int unsigned ModelDepth = 32;

  localparam int unsigned BufSelBits = $clog2(MaxBuffers);
  localparam int unsigned QueueBits = $clog2(ModelDepth);

  typedef logic [MaxBuffers-1:0] buf_mask_t;
  typedef logic [BufSelBits-1:0] buf_sel_t;
  typedef logic [QueueBits:0] queue_count_t;
  typedef logic [BufSelBits:0] list_count_t;

  function automatic buf_mask_t refs_mask(frc_seq_refs_t refs);
    buf_mask_t mask;
    mask = '0;
    if (refs.has_a) begin
      mask[BufSelBits'(refs.buf_a)] = 1'b1;
    end
    if (refs.has_b) begin
      mask[BufSelBits'(refs.buf_b)] = 1'b1;
    end
    return mask;
  endfunction

  function automatic logic refs_legal(frc_seq_refs_t refs);
    return (!refs.has_a || refs.buf_a < frc_buf_t'(MaxBuffers))
           && (!refs.has_b || (refs.has_a && refs.buf_b < frc_buf_t'(MaxBuffers)));
  endfunction

  // ==========================================================================
  // Free choices
  // ==========================================================================
  typedef struct packed {
    logic [7:0]              enable;
    logic [BufCountBits-1:0] num_buffers;
    logic                    take;
    logic                    accept;
    buf_sel_t                src_buf;
    logic [1:0]              keep;
    logic                    commit;
    logic [1:0]              has_a;
    buf_sel_t                pos_a;
    logic                    start;
    logic                    retire;
    logic                    inval_ready;
    logic                    late_unlist;
  } choice_t;

  choice_t pick;

  assign pick = choice_t'(choice_i[$bits(choice_t)-1:0]);

  // ==========================================================================
  // Reset at the first cycle only
  // ==========================================================================
`ifdef FORMAL
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  ResetFirst :
  assume property (@(posedge clk_i) first_q == !rst_ni);
`endif

  // ==========================================================================
  // Reference model of the buffers
  // ==========================================================================
  // Capture holds the buffers it writes, the list holds the listed ones, and
  // the scheduled frame and every started frame not yet retired hold their
  // references. A buffer that has held a frame is owed a cache invalidation.
  buf_mask_t                      writing_q;
  buf_sel_t      [MaxBuffers-1:0] list_q;
  list_count_t                    list_count_q;
  buf_mask_t                      owed_q;
  logic                           pending_valid_q;
  frc_seq_refs_t                  pending_refs_q;
  frc_seq_refs_t [ModelDepth-1:0] queue_q;
  queue_count_t                   queue_count_q;

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // Frame starts come from the frame timer, which leaves reset with the
  // block, so none arrives in the first cycle after reset.
  logic                            live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  logic          enable;
  logic          free_valid;
  frc_buf_t      free_buf;
  logic          free_take;
  logic          src_accept;
  frc_buf_t      src_buf;
  logic          src_discard;
  logic          unlist_valid;
  buf_mask_t     unlist_mask;
  logic          commit;
  frc_seq_refs_t commit_refs;
  logic          start;
  logic          cancel;
  logic          retire;
  logic          inval_valid;
  frc_buf_t      inval_buf;
  logic          inval_ready;
  buf_mask_t     buf_bank;

  assign enable      = pick.enable != '0;
  assign free_take   = pick.take && free_valid;
  assign src_buf     = frc_buf_t'(pick.src_buf);
  assign src_accept  = pick.accept && writing_q[pick.src_buf];
  assign src_discard = pick.keep == '0;

  // The list keeps frames in capture order. A schedule takes A anywhere in
  // it and B right after A when there is one, and the frames before A leave
  // the list. Disabling empties the list.
  buf_mask_t   listed;
  logic        trim;
  list_count_t trim_count;

  always_comb begin
    listed = '0;
    for (int pos = 0; pos < MaxBuffers; pos++) begin
      if (BufSelBits'(pos) < list_count_q) begin
        listed[list_q[pos]] = 1'b1;
      end
    end
  end

  always_comb begin
    commit_refs       = '0;
    commit_refs.has_a = pick.has_a != '0 && list_count_t'(pick.pos_a) < list_count_q;
    commit_refs.buf_a = frc_buf_t'(list_q[pick.pos_a]);
    commit_refs.has_b = commit_refs.has_a && list_count_t'(pick.pos_a) + 1'b1 < list_count_q;
    commit_refs.buf_b = commit_refs.has_b ? frc_buf_t'(list_q[pick.pos_a+1'b1]) : '0;
    if (!commit_refs.has_a) begin
      commit_refs.buf_a = '0;
    end
  end

  assign trim       = commit && commit_refs.has_a;
  assign trim_count = trim ? list_count_t'(pick.pos_a) : '0;

  always_comb begin
    unlist_mask = '0;
    for (int pos = 0; pos < MaxBuffers; pos++) begin
      if (!enable ? (BufSelBits'(pos) < list_count_q) : (list_count_t'(pos) < trim_count)) begin
        unlist_mask[list_q[pos]] = 1'b1;
      end
    end
  end

  // The list reports removals either at once or a cycle later, as the
  // source list does. A buffer stays listed for the buffer manager until it
  // has been told.
  logic      late_unlist_q;
  logic      unlist_valid_q;
  buf_mask_t unlist_mask_q;
  logic      unlist_now;
  buf_mask_t unlist_now_mask;
  buf_mask_t told;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      late_unlist_q <= pick.late_unlist;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unlist_valid_q <= 1'b0;
      unlist_mask_q  <= '0;
    end else begin
      unlist_valid_q <= unlist_now;
      unlist_mask_q  <= unlist_now_mask;
    end
  end

  assign unlist_now      = trim || !enable;
  assign unlist_now_mask = unlist_mask;
  assign unlist_valid    = late_unlist_q ? unlist_valid_q : unlist_now;
  assign told            = listed | ((late_unlist_q && unlist_valid_q) ? unlist_mask_q : '0);

  assign cancel          = !enable;
  assign start           = pick.start && enable && live_q && 32'(queue_count_q) < ModelDepth;
  assign commit          = pick.commit && enable && !start && !pending_valid_q;
  assign retire          = pick.retire && queue_count_q != '0;
  assign inval_ready     = pick.inval_ready && inval_valid;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  frc_seq_bufmgr u_bufmgr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (enable),
      .num_buffers_i (pick.num_buffers),
      .free_valid_o  (free_valid),
      .free_buf_o    (free_buf),
      .free_take_i   (free_take),
      .src_accept_i  (src_accept),
      .src_buf_i     (src_buf),
      .src_discard_i (src_discard),
      .unlist_valid_i(unlist_valid),
      .unlist_mask_i (late_unlist_q ? unlist_mask_q : unlist_mask),
      .commit_i      (commit),
      .commit_refs_i (commit_refs),
      .start_i       (start),
      .cancel_i      (cancel),
      .retire_i      (retire),
      .inval_valid_o (inval_valid),
      .inval_buf_o   (inval_buf),
      .inval_ready_i (inval_ready),
      .buf_bank_o    (buf_bank)
  );

  // ==========================================================================
  // Model update
  // ==========================================================================
  buf_mask_t inval_mask;

  always_comb begin
    inval_mask = '0;
    if (inval_valid && inval_ready) begin
      inval_mask[BufSelBits'(inval_buf)] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writing_q       <= '0;
      list_q          <= '0;
      list_count_q    <= '0;
      owed_q          <= '0;
      pending_valid_q <= 1'b0;
      pending_refs_q  <= '0;
      queue_q         <= '0;
      queue_count_q   <= '0;
    end else begin
      if (free_take) begin
        writing_q[BufSelBits'(free_buf)] <= 1'b1;
      end
      if (src_accept) begin
        writing_q[pick.src_buf] <= 1'b0;
      end

      if (!enable) begin
        list_count_q <= '0;
      end else begin
        for (int pos = 0; pos < MaxBuffers; pos++) begin
          if (list_count_t'(pos) + trim_count < list_count_t'(MaxBuffers)) begin
            list_q[pos] <= list_q[BufSelBits'(list_count_t'(pos)+trim_count)];
          end
        end
        if (src_accept && !src_discard) begin
          list_q[BufSelBits'(list_count_q-trim_count)] <= pick.src_buf;
        end
        list_count_q <= list_count_q - trim_count + list_count_t'(src_accept && !src_discard);
      end

      owed_q <= owed_q & ~inval_mask;
      if (src_accept && !src_discard) begin
        owed_q[pick.src_buf] <= 1'b1;
      end

      if (commit) begin
        pending_valid_q <= 1'b1;
        pending_refs_q  <= commit_refs;
      end else if (start || cancel) begin
        pending_valid_q <= 1'b0;
        pending_refs_q  <= '0;
      end

      if (retire) begin
        for (int slot = 0; slot < ModelDepth - 1; slot++) begin
          queue_q[slot] <= queue_q[slot+1];
        end
        queue_q[ModelDepth-1] <= '0;
      end
      if (start) begin
        queue_q[QueueBits'(queue_count_q-queue_count_t'(retire))] <= pending_refs_q;
      end
      queue_count_q <= queue_count_q + queue_count_t'(start) - queue_count_t'(retire);
    end
  end

  // ==========================================================================
  // Derived conditions
  // ==========================================================================
  // Buffers named by started frames
  buf_mask_t                     named;
  buf_mask_t                     named_twice;
  queue_count_t [MaxBuffers-1:0] newest;
  buf_mask_t                     referenced;

  always_comb begin
    named       = '0;
    named_twice = '0;
    newest      = '0;
    for (int slot = 0; slot < ModelDepth; slot++) begin
      if (queue_count_t'(slot) < queue_count_q) begin
        named_twice = named_twice | (named & refs_mask(queue_q[slot]));
        named       = named | refs_mask(queue_q[slot]);
        for (int i = 0; i < MaxBuffers; i++) begin
          if (refs_mask(queue_q[slot])[i]) begin
            newest[i] = queue_count_t'(slot);
          end
        end
      end
    end
    referenced = named | (pending_valid_q ? refs_mask(pending_refs_q) : '0);
  end

  buf_mask_t in_range;
  buf_mask_t model_free;
  buf_mask_t released;
  logic      offer_ok;
  logic      inval_ok;
  logic      released_q;

  always_comb begin
    for (int i = 0; i < MaxBuffers; i++) begin
      in_range[i]   = BufCountBits'(i) < pick.num_buffers;
      model_free[i] = !writing_q[i] && !told[i] && !owed_q[i] && !referenced[i];
      released[i]   = !writing_q[i] && !told[i] && owed_q[i] && !referenced[i];
    end
  end

  assign offer_ok = !free_valid || (in_range[BufSelBits'(free_buf)]
                                    && model_free[BufSelBits'(free_buf)]
                                    && free_buf < frc_buf_t'(MaxBuffers));
  assign inval_ok = !inval_valid || (inval_buf < frc_buf_t'(MaxBuffers)
                                     && !writing_q[BufSelBits'(inval_buf)]
                                     && !told[BufSelBits'(inval_buf)]
                                     && !referenced[BufSelBits'(inval_buf)]
                                     && owed_q[BufSelBits'(inval_buf)]);

  // A released buffer is invalidated next, unless one was just answered.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released_q <= 1'b0;
    end else begin
      released_q <= released != '0 && !(inval_valid && inval_ready);
    end
  end

  // Buffers that have been through the list and back to FREE
  buf_mask_t recycled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recycled_q <= '0;
    end else begin
      recycled_q <= recycled_q | inval_mask;
    end
  end

  // ==========================================================================
  // Model and design agree
  // ==========================================================================
  // These link the model to the buffer table, the scheduled frame and the
  // frame numbers, which makes the properties inductive. The frame in queue
  // slot s carries the number retire_number + s. Only differences of frame
  // numbers are tied to the model, so the induction covers every value of
  // the counters, their wrap included.
  logic states_match;
  logic frames_match;
  logic newest_match;
  logic refs_consistent;

  always_comb begin
    states_match    = 1'b1;
    newest_match    = 1'b1;
    refs_consistent = 1'b1;
    for (int i = 0; i < MaxBuffers; i++) begin
      frc_buf_state_e expected;
      if (writing_q[i]) begin
        expected = FRC_BUF_WRITING;
      end else if (told[i]) begin
        expected = FRC_BUF_LISTED;
      end else if (owed_q[i]) begin
        expected = FRC_BUF_UNLISTED;
      end else begin
        expected = FRC_BUF_FREE;
      end
      if (u_bufmgr.state_q[i] != expected || (writing_q[i] && (told[i] || owed_q[i]))
          || (told[i] && !owed_q[i])) begin
        states_match = 1'b0;
      end
      if (named[i] && u_bufmgr.last_q[i]
          != u_bufmgr.retire_number + frc_seq_frame_no_t'(newest[i])) begin
        newest_match = 1'b0;
      end
      if (referenced[i] && !owed_q[i]) begin
        refs_consistent = 1'b0;
      end
    end
    if (32'(list_count_q) > MaxBuffers) begin
      states_match = 1'b0;
    end
    for (int first = 0; first < MaxBuffers; first++) begin
      for (int second = first + 1; second < MaxBuffers; second++) begin
        if (list_count_t'(second) < list_count_q && list_q[first] == list_q[second]) begin
          states_match = 1'b0;
        end
      end
    end

    frames_match = u_bufmgr.start_number - u_bufmgr.retire_number
                   == frc_seq_frame_no_t'(queue_count_q)
                   && u_bufmgr.started_next_q == u_bufmgr.started_q + 1'b1
                   && u_bufmgr.retired_next_q == u_bufmgr.retired_q + 1'b1
                   && 32'(queue_count_q) <= ModelDepth
                   && pending_valid_q == u_bufmgr.pending_valid_q
                   && pending_refs_q == u_bufmgr.pending_refs_q
                   && (pending_valid_q || pending_refs_q == '0) && refs_legal(pending_refs_q);
    for (int slot = 0; slot < ModelDepth; slot++) begin
      if (queue_count_t'(slot) < queue_count_q && !refs_legal(queue_q[slot])) begin
        frames_match = 1'b0;
      end
    end
  end

  // Buffers still named after the next retire
  buf_mask_t kept;

  always_comb begin
    for (int i = 0; i < MaxBuffers; i++) begin
      kept[i] = refs_mask(queue_q[0])[i] && newest[i] != '0;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
`ifdef FORMAL
  OfferOnlyFree :
  assert property (@(posedge clk_i) !rst_ni || offer_ok);

  TakeOnlyFree :
  assert property (@(posedge clk_i) !free_take || model_free[BufSelBits'(free_buf)]);

  FreeOffered :
  assert property (@(posedge clk_i) !rst_ni || (model_free & in_range) == '0 || free_valid);

  InvalOnlyReleased :
  assert property (@(posedge clk_i) !rst_ni || inval_ok);

  InvalIssued :
  assert property (@(posedge clk_i) !released_q || inval_valid);

  NamedExact :
  assert property (@(posedge clk_i) !rst_ni || buf_mask_t'(u_bufmgr.named_q) == named);

  ReferencedExact :
  assert property (@(posedge clk_i) !rst_ni || buf_mask_t'(u_bufmgr.referenced) == referenced);

  NewestExact :
  assert property (@(posedge clk_i) !rst_ni || newest_match);

  ModelStates :
  assert property (@(posedge clk_i) !rst_ni || states_match);

  ModelFrames :
  assert property (@(posedge clk_i) !rst_ni || frames_match);

  ModelRefs :
  assert property (@(posedge clk_i) !rst_ni || refs_consistent);

  CoverQueueFull :
  cover property (@(posedge clk_i) rst_ni && queue_count_q == queue_count_t'(ModelDepth)
                  && named != '0);

  CoverNamedTwice :
  cover property (@(posedge clk_i) rst_ni && named_twice != '0);

  CoverKeptAtRetire :
  cover property (@(posedge clk_i) rst_ni && retire && kept != '0);

  CoverTakeRecycled :
  cover property (@(posedge clk_i)
      free_take && recycled_q[BufSelBits'(free_buf)] && queue_count_q == queue_count_t'(ModelDepth));
`else
  `FRC_ASSERT(OfferOnlyFree, offer_ok)
  `FRC_ASSERT(TakeOnlyFree, free_take |-> model_free[BufSelBits'(free_buf)])
  `FRC_ASSERT(FreeOffered, (model_free & in_range) != '0 |-> free_valid)
  `FRC_ASSERT(InvalOnlyReleased, inval_ok)
  `FRC_ASSERT(InvalIssued, released != '0 && !(inval_valid && inval_ready) |=> inval_valid)
  `FRC_ASSERT(NamedExact, buf_mask_t'(u_bufmgr.named_q) == named)
  `FRC_ASSERT(ReferencedExact, buf_mask_t'(u_bufmgr.referenced) == referenced)
  `FRC_ASSERT(NewestExact, newest_match)
  `FRC_ASSERT(ModelStates, states_match)
  `FRC_ASSERT(ModelFrames, frames_match)
  `FRC_ASSERT(ModelRefs, refs_consistent)

  // ==========================================================================
  // Simulation reach
  // ==========================================================================
  int unsigned seen_full;
  int unsigned seen_twice;
  int unsigned seen_kept;
  int unsigned seen_recycled;

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      if (queue_count_q == queue_count_t'(ModelDepth) && named != '0) begin
        seen_full <= seen_full + 1;
      end
      if (named_twice != '0) begin
        seen_twice <= seen_twice + 1;
      end
      if (retire && kept != '0) begin
        seen_kept <= seen_kept + 1;
      end
      if (free_take && recycled_q[BufSelBits'(free_buf)]
          && queue_count_q == queue_count_t'(ModelDepth)) begin
        seen_recycled <= seen_recycled + 1;
      end
    end
  end

  final begin
    $display("%m: %0d cycles with a full queue, %0d with a buffer named twice,",
             seen_full, seen_twice);
    $display("%m: %0d retires keeping a buffer named, %0d recycled takes with a full queue",
             seen_kept, seen_recycled);
    if (seen_full == 0 || seen_twice == 0 || seen_kept == 0 || seen_recycled == 0) begin
      $error("%m: a checked case never occurred");
    end
  end
`endif

endmodule
