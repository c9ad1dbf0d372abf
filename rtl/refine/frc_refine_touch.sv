// ============================================================================
// frc_refine_touch.sv : touches ahead of the window fill of one frame
// ============================================================================

`include "frc_assert.svh"

module frc_refine_touch
  import frc_pkg::*;
  import frc_refine_pkg::*;
(
    input logic       clk_i,
    // Assertions sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic       flush_i,
    input frc_buf_t   buf_i,
    input frc_coord_t width_i,
    input frc_coord_t height_i,

    // steps ahead of the fill
    input  logic                           step_valid_i,
    output logic                           step_ready_o,
    input  frc_reach_t    [RefineSegs-1:0] step_reach_i,
    input  frc_tile_row_t                  step_rank_i,

    // tile reads of the window fill
    input  logic          fill_req_valid_i,
    output logic          fill_req_ready_o,
    // The fill names a tag and a tile. Op, rank and way are set here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  frc_tile_req_t fill_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          fill_rsp_valid_o,
    output frc_tile_rsp_t fill_rsp_o,

    // cache tile port
    output logic          tile_req_valid_o,
    input  logic          tile_req_ready_i,
    output frc_tile_req_t tile_req_o,
    input  logic          tile_rsp_valid_i,
    input  frc_tile_rsp_t tile_rsp_i
);

  localparam int unsigned Pins = TilePinCredit;
  localparam int unsigned PinBits = $clog2(Pins);
  localparam int unsigned Entries = 2 * Pins;
  localparam int unsigned EntryBits = $clog2(Entries);
  localparam int unsigned QueueDepth = RefineTakeTags;
  localparam int unsigned TakeTags = RefineTakeTags;
  localparam int unsigned TakeTagBits = $clog2(TakeTags);
  localparam int unsigned TouchTags = TileTags - TakeTags;
  localparam int unsigned TouchTagBits = $clog2(TouchTags);
  localparam int unsigned Buckets = 256;
  localparam int unsigned BucketBits = 8;
  localparam int unsigned TilePins = 7;
  localparam int unsigned TilePinBits = 3;

  typedef logic [EntryBits-1:0] pin_t;
  typedef logic [BucketBits-1:0] bucket_t;

  // Neighbouring tiles fall in different buckets. Tiles that share a bucket
  // only make the limit stricter. Column bits 5 and 6 are folded into bits 3
  // and 4, because the four segments of a 3840-wide picture lie 30 tile
  // columns apart and the low column bits alone would lay them on each other.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bucket_t bucket(frc_tile_row_t row, frc_tile_col_t col);
    return {row[2:0], col[4:0] ^ {col[6:5], 3'b000}};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Step buffer
  // ==========================================================================
  // Steps wait in a buffer of two entries, so that step_ready_o comes from a
  // register. The plan's ready depends on the bucket and ring selects below,
  // which leave no room for the port budget.
  localparam int unsigned BufferBits = $bits(frc_reach_t) * RefineSegs + $bits(frc_tile_row_t);

  logic                           buffer_valid;
  logic                           buffer_ready;
  frc_reach_t    [RefineSegs-1:0] buffer_reach;
  frc_tile_row_t                  buffer_rank;

  frc_fifo #(
      .Width(BufferBits),
      .Depth(2)
  ) u_step_buffer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (step_valid_i),
      .in_ready_o (step_ready_o),
      .in_data_i  ({step_reach_i, step_rank_i}),
      .out_valid_o(buffer_valid),
      .out_ready_i(buffer_ready),
      .out_data_o ({buffer_reach, buffer_rank}),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ==========================================================================
  // Plan of the touched tiles
  // ==========================================================================
  // The plan is the same as that of the window fill, so the fill asks for
  // the touched tiles one for one and in the same order.
  logic                                            slot_valid;
  // Only the tile of a slot is touched. Its window target is the fill's.
  /* verilator lint_off UNUSEDSIGNAL */
  frc_refine_slot_t                                slot;
  /* verilator lint_on UNUSEDSIGNAL */
  frc_tile_row_t                                   slot_rank;
  logic                                            slot_take;
  logic                                            touch;
  logic                                            share;
  // Nothing is written here, so no tile is ever marked bad.
  /* verilator lint_off UNUSEDSIGNAL */
  logic             [WinBanks-1:0][RefineSegs-1:0] unused_bad;
  /* verilator lint_on UNUSEDSIGNAL */

  frc_refine_plan u_plan (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .width_i        (width_i),
      .height_i       (height_i),
      .step_valid_i   (buffer_valid),
      .step_ready_o   (buffer_ready),
      .step_reach_i   (buffer_reach),
      .step_rank_i    (buffer_rank),
      /* verilator lint_off PINCONNECTEMPTY */
      // Touches need neither banks nor the end of each plan.
      .next_bank_o    (),
      .slot_valid_o   (slot_valid),
      .slot_o         (slot),
      .slot_rank_o    (slot_rank),
      .slot_take_i    (slot_take),
      .done_o         (),
      .done_bank_o    (),
      .done_seg_o     (),
      .done_count_o   (),
      /* verilator lint_on PINCONNECTEMPTY */
      .mark_valid_i   (1'b0),
      .mark_bank_i    (1'b0),
      .mark_seg_i     ('0),
      .mark_quarters_i('0),
      .mark_parts_i   ('0),
      .mark_err_i     (1'b0),
      .bad_o          (unused_bad)
  );

  // ==========================================================================
  // Pin ring
  // ==========================================================================
  // Entry n holds the nth tile of the frame from its touch until its take.
  // The fill asks for the entries in order, and an entry is taken once it
  // is both asked for and answered, whichever comes last. A tile that an
  // entry still waiting for the fill has pinned gets no second touch. Its
  // entry is shared and read without a pin once the fill asks for it, while
  // the other entry still holds the line or shortly after.
  frc_tile_row_t [Entries-1:0]                  ring_row_q;
  frc_tile_col_t [Entries-1:0]                  ring_col_q;
  frc_tile_way_t [Entries-1:0]                  ring_way_q;
  logic          [Entries-1:0]                  ring_err_q;
  logic          [Entries-1:0][TakeTagBits-1:0] ring_tag_q;
  logic          [Entries-1:0]                  busy_q;
  logic          [Entries-1:0]                  done_q;
  logic          [Entries-1:0]                  asked_q;
  logic          [Entries-1:0]                  shared_q;
  pin_t                                         wr_q;
  pin_t                                         next_q;
  logic          [  PinBits:0]                  pins_q;

  // Requests left on the fill's port from before a frame start are answered
  // here, without the cache.
  logic                                         old_q;
  logic                                         ask;
  logic                                         ask_old;
  logic                                         out_free;
  logic                                         take;
  pin_t                                         take_pin;
  logic                                         touch_rsp;
  pin_t                                         rsp_pin;

  // Ready does not wait for the fill's valid. The ask strobes hang below
  // it, so their high fanout stays off the path from flush_i to the port.
  assign fill_req_ready_o = !flush_i && (old_q || busy_q[next_q] && !asked_q[next_q]);
  assign ask = fill_req_valid_i && fill_req_ready_o && !old_q;
  assign ask_old = fill_req_valid_i && fill_req_ready_o && old_q;
  assign out_free = !tile_req_valid_o || tile_req_ready_i;

  // ==========================================================================
  // Take queues
  // ==========================================================================
  // One queue takes entries answered before they were asked for, the other
  // entries asked for before their answer. Each holds at most one entry per
  // take tag. An entry already answered when the fill asks for it skips
  // the queues if they are empty, which makes up for the cycle that the
  // fill's answers spend in the answer register.
  logic [            1:0] push;
  pin_t [            1:0] push_pin;
  logic [            1:0] queue_ready;
  logic [            1:0] queue_valid;
  logic [            1:0] pop;
  pin_t [            1:0] head_pin;
  logic                   take_head;
  logic                   take_now;
  logic [TakeTagBits-1:0] take_tag;
  logic [TakeTagBits-1:0] ask_tag;

  assign ask_tag     = fill_req_i.tag[TakeTagBits-1:0];
  assign push[0]     = ask && (done_q[next_q] || touch_rsp && rsp_pin == next_q) && !take_now;
  assign push_pin[0] = next_q;
  assign push[1]     = touch_rsp && asked_q[rsp_pin];
  assign push_pin[1] = rsp_pin;

  for (genvar queue = 0; queue < 2; queue++) begin : gen_queue
    frc_fifo #(
        .Width(EntryBits),
        .Depth(QueueDepth)
    ) u_take_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush_i),
        .in_valid_i (push[queue]),
        .in_ready_o (queue_ready[queue]),
        .in_data_i  (push_pin[queue]),
        .out_valid_o(queue_valid[queue]),
        .out_ready_i(pop[queue]),
        .out_data_o (head_pin[queue]),
        /* verilator lint_off PINCONNECTEMPTY */
        // A take tag is held by at most one entry, so neither queue fills.
        .count_o    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  assign take_head = !flush_i && out_free && queue_valid != '0;
  assign take_now  = ask && done_q[next_q] && queue_valid == '0 && out_free;
  assign take      = take_head || take_now;
  assign pop[0]    = take_head && queue_valid[0];
  assign pop[1]    = take_head && !queue_valid[0];

  always_comb begin
    if (take_now) begin
      take_pin = next_q;
      take_tag = ask_tag;
    end else begin
      take_pin = queue_valid[0] ? head_pin[0] : head_pin[1];
      take_tag = ring_tag_q[take_pin];
    end
  end

  // ==========================================================================
  // Touch issue
  // ==========================================================================
  logic    [   TouchTags-1:0]                  touch_busy_q;
  pin_t    [   TouchTags-1:0]                  touch_pin_q;
  logic    [TouchTagBits-1:0]                  touch_tag;
  logic                                        touch_tag_any;
  logic    [     Buckets-1:0][TilePinBits-1:0] bucket_q;
  pin_t    [     Buckets-1:0]                  bucket_last_q;
  logic    [     Buckets-1:0]                  bucket_live_q;
  bucket_t                                     touch_bucket;
  bucket_t                                     take_bucket;
  pin_t                                        last;
  logic                                        slot_open;
  logic                                        share_hit;
  logic                                        touch_room;
  logic                                        take_pinned;
  logic                                        held_valid_q;

  always_comb begin
    touch_tag     = '0;
    touch_tag_any = 1'b0;
    for (int tag = TouchTags - 1; tag >= 0; tag--) begin
      if (!touch_busy_q[tag]) begin
        touch_tag     = TouchTagBits'(tag);
        touch_tag_any = 1'b1;
      end
    end
  end

  assign touch_bucket = bucket(slot.row, slot.col);
  assign take_bucket = bucket(ring_row_q[take_pin], ring_col_q[take_pin]);

  // The last touch of the tile's bucket is shared when it names the same
  // tile and the fill has not asked for it yet.
  assign last = bucket_last_q[touch_bucket];
  assign slot_open = slot_valid && !busy_q[wr_q];
  assign share_hit = bucket_live_q[touch_bucket] && busy_q[last] && !asked_q[last]
                     && !shared_q[last] && ring_row_q[last] == slot.row
                     && ring_col_q[last] == slot.col;

  // A take has the port first, because it frees a pin. A touch is chosen
  // without the port's ready and the fill's request, which keeps both off
  // the path through the plan to the step buffer, and waits in the held
  // register while a take or a stalled port keeps it off the port.
  assign touch_room = queue_valid == '0 && !held_valid_q && touch_tag_any
                      && pins_q < (PinBits + 1)'(Pins)
                      && bucket_q[touch_bucket] < TilePinBits'(TilePins);
  assign share = !flush_i && slot_open && share_hit;
  assign touch = !flush_i && slot_open && !share_hit && touch_room;
  assign take_pinned = take && !shared_q[take_pin];

  // The plan's take leaves out flush_i to keep a frame start off the path
  // to the step buffer. The plan ignores a take in a frame start cycle.
  assign slot_take = slot_open && (share_hit || touch_room);

  // ==========================================================================
  // Port
  // ==========================================================================
  // A touch still waiting at a frame start is withdrawn and a take waiting
  // there turns into a read, because the frame start has dropped the pins.
  logic          req_valid_q;
  frc_tile_req_t req_q;
  frc_tile_req_t held_q;
  frc_tile_req_t take_req;
  frc_tile_req_t touch_req;
  logic          send_held;
  logic          send_touch;

  assign tile_req_valid_o = req_valid_q;
  assign tile_req_o       = req_q;

  assign send_held        = !flush_i && held_valid_q && out_free && !take;
  assign send_touch       = touch && out_free && !take;

  always_comb begin
    take_req               = '0;
    take_req.tag           = {1'b1, take_tag};
    take_req.op            = shared_q[take_pin] ? TileRead : TileTake;
    take_req.way           = ring_way_q[take_pin];
    take_req.tile.buf_idx  = buf_i;
    take_req.tile.row      = ring_row_q[take_pin];
    take_req.tile.col      = ring_col_q[take_pin];

    touch_req              = '0;
    touch_req.tag          = frc_tile_tag_t'(touch_tag);
    touch_req.op           = TileTouch;
    touch_req.rank         = slot_rank;
    touch_req.tile.buf_idx = buf_i;
    touch_req.tile.row     = slot.row;
    touch_req.tile.col     = slot.col;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q  <= 1'b0;
      req_q        <= '0;
      held_valid_q <= 1'b0;
      held_q       <= '0;
    end else begin
      if (tile_req_valid_o && tile_req_ready_i) begin
        req_valid_q <= 1'b0;
      end else if (flush_i && req_q.op == TileTouch) begin
        req_valid_q <= 1'b0;
      end else if (flush_i) begin
        req_q.op <= TileRead;
      end
      if (take) begin
        req_valid_q <= 1'b1;
        req_q       <= take_req;
      end
      if (send_held) begin
        req_valid_q <= 1'b1;
        req_q       <= held_q;
      end
      if (send_touch) begin
        req_valid_q <= 1'b1;
        req_q       <= touch_req;
      end

      // Held touch
      if (flush_i || send_held) begin
        held_valid_q <= 1'b0;
      end
      if (touch && !send_touch) begin
        held_valid_q <= 1'b1;
        held_q       <= touch_req;
      end
    end
  end

  // ==========================================================================
  // Ring and tag state
  // ==========================================================================
  // A frame start drops every touch not yet answered and every pin, so the
  // ring and the touch tags start empty. A touch answer in that cycle is
  // for the frame that ends. Reads that the fill asked for and that were
  // not taken yet are answered here instead.
  logic [    TakeTags-1:0] pending_q;
  logic [    TakeTags-1:0] orphan_q;
  logic [    TakeTags-1:0] take_err_q;
  logic [ TakeTagBits-1:0] orphan_tag;
  logic                    inject;
  logic [TouchTagBits-1:0] rsp_tag;

  assign touch_rsp = tile_rsp_valid_i && tile_rsp_i.op == TileTouch && !flush_i;
  assign rsp_tag   = tile_rsp_i.tag[TouchTagBits-1:0];
  assign rsp_pin   = touch_pin_q[rsp_tag];

  always_comb begin
    orphan_tag = '0;
    for (int tag = TakeTags - 1; tag >= 0; tag--) begin
      if (orphan_q[tag]) begin
        orphan_tag = TakeTagBits'(tag);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q        <= '0;
      done_q        <= '0;
      asked_q       <= '0;
      shared_q      <= '0;
      bucket_live_q <= '0;
      bucket_last_q <= '0;
      wr_q          <= '0;
      next_q        <= '0;
      pins_q        <= '0;
      touch_busy_q  <= '0;
      old_q         <= 1'b0;
      pending_q     <= '0;
      orphan_q      <= '0;
      take_err_q    <= '0;
      for (int b = 0; b < Buckets; b++) begin
        bucket_q[b] <= '0;
      end
    end else if (flush_i) begin
      busy_q        <= '0;
      done_q        <= '0;
      asked_q       <= '0;
      bucket_live_q <= '0;
      wr_q          <= '0;
      next_q        <= '0;
      pins_q        <= '0;
      touch_busy_q  <= '0;
      old_q         <= fill_req_valid_i;
      pending_q     <= '0;
      orphan_q      <= (orphan_q | pending_q) & ~(TakeTags'(inject) << orphan_tag);
      for (int b = 0; b < Buckets; b++) begin
        bucket_q[b] <= '0;
      end
    end else begin
      // Fill requests
      if (ask) begin
        asked_q[next_q]    <= 1'b1;
        next_q             <= next_q + 1'b1;
        pending_q[ask_tag] <= 1'b1;
      end
      if (ask_old) begin
        old_q <= 1'b0;
      end
      orphan_q <= (orphan_q | (TakeTags'(ask_old) << ask_tag)) & ~(TakeTags'(inject) << orphan_tag);

      // Touch issue and answer
      if (touch) begin
        busy_q[wr_q]                <= 1'b1;
        done_q[wr_q]                <= 1'b0;
        asked_q[wr_q]               <= 1'b0;
        shared_q[wr_q]              <= 1'b0;
        wr_q                        <= wr_q + 1'b1;
        touch_busy_q[touch_tag]     <= 1'b1;
        bucket_live_q[touch_bucket] <= 1'b1;
        bucket_last_q[touch_bucket] <= wr_q;
      end
      if (share) begin
        busy_q[wr_q]   <= 1'b1;
        done_q[wr_q]   <= 1'b1;
        asked_q[wr_q]  <= 1'b0;
        shared_q[wr_q] <= 1'b1;
        wr_q           <= wr_q + 1'b1;
      end
      if (touch_rsp) begin
        touch_busy_q[rsp_tag] <= 1'b0;
        done_q[rsp_pin]       <= 1'b1;
      end

      // Take
      if (take) begin
        busy_q[take_pin]     <= 1'b0;
        pending_q[take_tag]  <= 1'b0;
        take_err_q[take_tag] <= take_pinned && ring_err_q[take_pin];
      end
      pins_q <= pins_q + (PinBits + 1)'(touch) - (PinBits + 1)'(take_pinned);

      // Pins per bucket
      for (int b = 0; b < Buckets; b++) begin
        bucket_q[b] <= bucket_q[b] + TilePinBits'(touch && touch_bucket == bucket_t'(b))
                       - TilePinBits'(take_pinned && take_bucket == bucket_t'(b));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (touch || share) begin
      ring_row_q[wr_q] <= slot.row;
      ring_col_q[wr_q] <= slot.col;
    end
    if (touch) begin
      touch_pin_q[touch_tag] <= wr_q;
    end
    if (touch_rsp) begin
      ring_way_q[rsp_pin] <= tile_rsp_i.way;
      ring_err_q[rsp_pin] <= tile_rsp_i.err;
    end
    if (ask) begin
      ring_tag_q[next_q] <= ask_tag;
    end
  end

  // ==========================================================================
  // Answers to the fill
  // ==========================================================================
  // An orphan is answered in a cycle without a real answer for the fill.
  // The fill drops it like every answer of an earlier frame.
  logic                            fill_rsp;
  logic          [TakeTagBits-1:0] answer_tag;
  frc_tile_rsp_t                   answer;
  logic                            answer_valid_q;
  frc_tile_rsp_t                   answer_q;

  assign fill_rsp = tile_rsp_valid_i && tile_rsp_i.op != TileTouch;
  assign inject = !fill_rsp && orphan_q != '0;
  // Take tags are the upper half, so their low bits are the fill's tag
  // without a subtraction on the answer path.
  assign answer_tag = tile_rsp_i.tag[TakeTagBits-1:0];

  always_comb begin
    answer = tile_rsp_i;
    if (fill_rsp) begin
      answer.tag = frc_tile_tag_t'(answer_tag);
      answer.err = tile_rsp_i.err || take_err_q[answer_tag];
    end else begin
      answer.tag = frc_tile_tag_t'(orphan_tag);
      answer.err = 1'b0;
    end
  end

  // The fill gets every answer one cycle late. Its tag lookup and edge
  // select do not fit behind the port and this select in one cycle. The
  // register is not cleared by a frame start, because the fill frees the
  // tag of every answer, dropped or not.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_valid_q <= 1'b0;
    end else begin
      answer_valid_q <= fill_rsp || inject;
    end
  end

  always_ff @(posedge clk_i) begin
    answer_q <= answer;
  end

  assign fill_rsp_valid_o = answer_valid_q;
  assign fill_rsp_o       = answer_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `FRC_ASSERT(ReqStable,
              tile_req_valid_o && !tile_req_ready_i && !flush_i |=> tile_req_valid_o && $stable
              (tile_req_o))
  `FRC_ASSERT(PinCredit, pins_q <= (PinBits + 1)'(Pins))
  `FRC_ASSERT(
      AskMatchesTouch,
      ask |-> fill_req_i.tile.row == ring_row_q[next_q] && fill_req_i.tile.col == ring_col_q[next_q])
  `FRC_ASSERT(FillTagRange, fill_req_valid_i |-> fill_req_i.tag < frc_tile_tag_t'(TakeTags))
  `FRC_ASSERT(FillTagFree, ask || ask_old |-> !pending_q[ask_tag] && !orphan_q[ask_tag])
  `FRC_ASSERT(TouchAnswerKnown,
              touch_rsp |-> tile_rsp_i.tag < frc_tile_tag_t'(TouchTags) && touch_busy_q[rsp_tag])
  `FRC_ASSERT(FillAnswerTag, fill_rsp |-> tile_rsp_i.tag >= frc_tile_tag_t'(TouchTags))
  `FRC_ASSERT(TouchTagFree, touch |-> !touch_busy_q[touch_tag])
  `FRC_ASSERT(TilePinLimit, touch |-> bucket_q[touch_bucket] < TilePinBits'(TilePins))
  `FRC_ASSERT(TakeReady,
              take |-> busy_q[take_pin] && done_q[take_pin] && (asked_q[take_pin] || take_now))
  `FRC_ASSERT(TakeAlone, !(take_now && take_head))
  `FRC_ASSERT(OneSend, $onehot0({take, send_held, send_touch}))
  `FRC_ASSERT(TakeQueues, (push & ~queue_ready) == '0)
  `FRC_ASSERT(PinsCounted, pins_q == (PinBits + 1)'($countones(busy_q & ~shared_q)))
  `FRC_ASSERT(ShareOrTouch, !(share && touch))
  `FRC_ASSERT(SlotTake, !flush_i |-> slot_take == (share || touch))
  `FRC_ASSERT_INIT(TagHalves, TouchTags == TakeTags && TakeTagBits + 1 == TileTagBits)

endmodule
