// ============================================================================
// frc_cache_tport.sv : tile port with reads, touches and takes
// ============================================================================

`include "frc_assert.svh"

module frc_cache_tport
  import frc_pkg::*;
  import frc_cache_pkg::*;
(
    input logic                              clk_i,
    input logic                              rst_ni,
    input frc_coord_t                        width_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the assertions use the height.
    input frc_coord_t                        height_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic             [MaxBuffers-1:0] buf_bank_i,
    input frc_cache_frame_t                  cur_frame_i,
    input logic                              motion_start_i,

    // tiles
    input  logic          req_valid_i,
    output logic          req_ready_o,
    input  frc_tile_req_t req_i,
    output logic          rsp_valid_o,
    output frc_tile_rsp_t rsp_o,

    // tag lookup, answered in the cycle after the grant
    output logic                        lookup_valid_o,
    output frc_cache_tbank_t            lookup_bank_o,
    output frc_cache_set_t              lookup_set_o,
    input  logic                        lookup_gnt_i,
    input  frc_cache_tag_t   [Ways-1:0] line_tag_i,
    input  logic             [Ways-1:0] line_valid_i,
    input  logic             [Ways-1:0] line_pending_i,
    input  logic             [Ways-1:0] line_bad_i,
    input  logic             [Ways-1:0] line_pinned_i,

    // pins counted in this cycle by either port or the allocator
    input logic           [TilePorts-1:0] pin_seen_i,
    input frc_cache_loc_t [TilePorts-1:0] pin_seen_loc_i,
    input logic                           alloc_pin_i,
    input frc_cache_loc_t                 alloc_pin_loc_i,

    // line events
    input logic           claim_i,
    input frc_cache_loc_t claim_loc_i,
    input logic           done_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // A landed fill wakes every request waiting on its set, whatever the way.
    input frc_cache_loc_t done_loc_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // misses and raises to the allocator, and the pin it took
    output logic              alloc_valid_o,
    input  logic              alloc_ready_i,
    output frc_cache_lookup_t alloc_o,
    output logic              alloc_touch_o,
    output frc_tile_row_t     alloc_rank_o,
    input  logic              result_pinned_i,

    // set the allocator decides on in this cycle
    input logic             decide_i,
    input frc_cache_tbank_t decide_bank_i,
    input frc_cache_set_t   decide_set_i,

    // pins
    output logic           pin_inc_o,
    output frc_cache_loc_t pin_inc_loc_o,
    output logic           pin_dec_o,
    output frc_cache_loc_t pin_dec_loc_o,
    output frc_cache_loc_t take_loc_o,
    input  logic           take_bad_i,

    // data banks
    input  logic             [NumDataBanks-1:0] bank_free_i,
    output logic             [NumDataBanks-1:0] bank_req_o,
    output frc_cache_entry_t [NumDataBanks-1:0] bank_entry_o,
    input  logic             [NumDataBanks-1:0] bank_gnt_i,
    input  logic             [    NumQuads-1:0] window_near_i,
    input  frc_cache_row_t   [NumDataBanks-1:0] bank_data_i,

    // buffers named by a request not yet answered or dropped
    output logic [MaxBuffers-1:0] buf_open_o,

    // events
    output logic hit_o,
    output logic miss_o
);

  localparam int unsigned BufSelBits = $clog2(MaxBuffers);
  localparam int unsigned SeqBits = TileTagBits + 1;

  typedef enum logic [3:0] {
    EntFree,
    EntLookup,
    EntCompare,
    EntWait,
    EntAlloc,
    EntSent,
    EntPlaced,
    EntTake,
    EntRead,
    EntAssemble,
    EntAnswer
  } entry_state_e;

  typedef logic [TileTags-1:0] entry_mask_t;
  typedef logic [SeqBits-1:0] seq_t;

  // ==========================================================================
  // Entries, one per tag
  // ==========================================================================
  // The requester never reuses a tag before its answer, so a request takes
  // the entry of its own tag and the port is never full.
  entry_state_e                    state_q    [TileTags];
  frc_tile_op_e                    op_q       [TileTags];
  frc_tile_row_t                   rank_q     [TileTags];
  logic             [TileTags-1:0] first_q;
  logic             [TileTags-1:0] pinned_q;
  frc_tile_t                       tile_q     [TileTags];
  frc_cache_tbank_t                bank_q     [TileTags];
  frc_cache_set_t                  set_q      [TileTags];
  frc_cache_way_t                  way_q      [TileTags];
  logic             [TileTags-1:0] bad_q;
  seq_t                            seq_q      [TileTags];
  seq_t                            next_seq_q;
  logic                            alive_q;
  logic                            accept;

  // Ready is held low in the first cycle after reset, as the window ports do.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign req_ready_o = alive_q;
  assign accept      = req_valid_i && req_ready_o;

  // A claim comes late in the allocator's cycle, so it is registered here.
  // The entry still sees it long before the new fill can write the line.
  logic           claim_q;
  frc_cache_loc_t claim_loc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_q <= 1'b0;
    end else begin
      claim_q <= claim_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (claim_i) begin
      claim_loc_q <= claim_loc_i;
    end
  end

  entry_mask_t in_lookup;
  entry_mask_t in_alloc;
  entry_mask_t in_read;
  entry_mask_t in_answer;
  entry_mask_t landed;
  entry_mask_t claimed;
  entry_mask_t read_claimed;
  entry_mask_t waiting;
  entry_mask_t clear;
  entry_mask_t dropped;
  entry_mask_t unpinned_touch;

  always_comb begin
    for (int entry = 0; entry < TileTags; entry++) begin
      logic same_set;
      same_set = set_q[entry] == done_loc_i.set && bank_q[entry] == done_loc_i.bank;
      landed[entry] = done_i && same_set;
      claimed[entry]   = claim_q && claim_loc_q.bank == bank_q[entry]
                         && claim_loc_q.set == set_q[entry] && claim_loc_q.way == way_q[entry];
      dropped[entry] = motion_start_i && op_q[entry] == TileTouch;
      in_lookup[entry] = state_q[entry] == EntLookup && !dropped[entry];
      in_alloc[entry] = state_q[entry] == EntAlloc && !dropped[entry];
      in_read[entry] = state_q[entry] == EntRead && !claimed[entry];
      read_claimed[entry] = state_q[entry] == EntRead && claimed[entry];
      in_answer[entry] = state_q[entry] == EntAnswer && !dropped[entry];
      clear[entry] = !window_near_i[{bank_q[entry][TagBankBits-1], tile_q[entry].col[0]}];
      waiting[entry] = state_q[entry] inside {EntWait, EntAlloc, EntSent, EntPlaced};
      unpinned_touch[entry] = op_q[entry] == TileTouch && !pinned_q[entry]
                              && state_q[entry] inside {EntLookup, EntCompare, EntAlloc, EntSent, EntPlaced};
    end
  end

  // ==========================================================================
  // Tag lookup
  // ==========================================================================
  frc_tile_tag_t lookup_turn_q;
  frc_tile_tag_t lookup_pick;
  logic          lookup_take;

  assign lookup_pick    = frc_cache_pick_tag(in_lookup, lookup_turn_q);
  assign lookup_valid_o = in_lookup != '0;
  assign lookup_bank_o  = bank_q[lookup_pick];
  assign lookup_set_o   = set_q[lookup_pick];
  assign lookup_take    = lookup_valid_o && lookup_gnt_i;

  // Touches of the port keep their order per set. A touch that has not yet
  // pinned its line holds back every later touch of its set. The check is
  // made on the way into the compare, and an older touch that pins in the
  // meantime only costs the later one another lookup.
  logic lookup_blocked;

  always_comb begin
    lookup_blocked = 1'b0;
    for (int entry = 0; entry < TileTags; entry++) begin
      seq_t age;
      age = seq_q[lookup_pick] - seq_q[entry];
      lookup_blocked |= unpinned_touch[entry] && bank_q[entry] == bank_q[lookup_pick]
                        && set_q[entry] == set_q[lookup_pick] && age != '0 && !age[SeqBits-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_turn_q <= '0;
    end else if (lookup_take) begin
      lookup_turn_q <= lookup_pick + 1'b1;
    end
  end

  // ==========================================================================
  // Compare and hand-over
  // ==========================================================================
  logic             cmp_valid;
  frc_tile_tag_t    cmp_tag;
  frc_tile_t        cmp_tile;
  frc_cache_tbank_t cmp_bank;
  frc_cache_set_t   cmp_set;
  logic             cmp_touch;
  frc_cache_way_t   cmp_way;
  logic             cmp_present;
  logic             cmp_hit;
  logic             cmp_bad;
  logic             pin_now;
  logic             cmp_read;
  logic             cmp_answer;
  logic             cmp_retry;
  logic             cmp_wait;
  logic             cmp_landed;
  logic             alloc_load;
  frc_tile_tag_t    alloc_pick;
  logic             alloc_taken;
  frc_tile_tag_t    alloc_tag;
  logic             placed;
  frc_tile_tag_t    placed_tag;

  frc_cache_compare u_compare (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cur_frame_i     (cur_frame_i),
      .motion_start_i  (motion_start_i),
      .op_i            (op_q),
      .rank_i          (rank_q),
      .tile_i          (tile_q),
      .bank_i          (bank_q),
      .set_i           (set_q),
      .pinned_i        (pinned_q),
      .alloc_i         (in_alloc),
      .lookup_take_i   (lookup_take),
      .lookup_tag_i    (lookup_pick),
      .lookup_blocked_i(lookup_blocked),
      .line_tag_i      (line_tag_i),
      .line_valid_i    (line_valid_i),
      .line_pending_i  (line_pending_i),
      .line_bad_i      (line_bad_i),
      .line_pinned_i   (line_pinned_i),
      .pin_seen_i      (pin_seen_i),
      .pin_seen_loc_i  (pin_seen_loc_i),
      .alloc_pin_i     (alloc_pin_i),
      .alloc_pin_loc_i (alloc_pin_loc_i),
      .done_i          (done_i),
      .done_loc_i      (done_loc_i),
      .decide_i        (decide_i),
      .decide_bank_i   (decide_bank_i),
      .decide_set_i    (decide_set_i),
      .valid_o         (cmp_valid),
      .tag_o           (cmp_tag),
      .tile_o          (cmp_tile),
      .bank_o          (cmp_bank),
      .set_o           (cmp_set),
      .touch_o         (cmp_touch),
      .way_o           (cmp_way),
      .present_o       (cmp_present),
      .hit_o           (cmp_hit),
      .bad_o           (cmp_bad),
      .pin_o           (pin_now),
      .read_o          (cmp_read),
      .answer_o        (cmp_answer),
      .retry_o         (cmp_retry),
      .wait_o          (cmp_wait),
      .landed_o        (cmp_landed),
      .pin_inc_o       (pin_inc_o),
      .pin_inc_loc_o   (pin_inc_loc_o),
      .alloc_valid_o   (alloc_valid_o),
      .alloc_ready_i   (alloc_ready_i),
      .alloc_o         (alloc_o),
      .alloc_touch_o   (alloc_touch_o),
      .alloc_rank_o    (alloc_rank_o),
      .alloc_load_o    (alloc_load),
      .alloc_pick_o    (alloc_pick),
      .alloc_taken_o   (alloc_taken),
      .alloc_tag_o     (alloc_tag),
      .placed_o        (placed),
      .placed_tag_o    (placed_tag)
  );

  // ==========================================================================
  // Pin events, registered
  // ==========================================================================
  logic           pin_dec_q;
  frc_cache_loc_t pin_dec_loc_q;
  logic           take_new_q;
  frc_tile_tag_t  take_tag_q;

  frc_cache_set_t new_set;
  logic           new_side;
  logic           new_take;

  assign new_set  = frc_cache_set(req_i.tile.col, req_i.tile.row, frc_cache_pairs(width_i));
  assign new_side = buf_bank_i[BufSelBits'(req_i.tile.buf_idx)];
  assign new_take = accept && req_i.op == TileTake;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pin_dec_q  <= 1'b0;
      take_new_q <= 1'b0;
    end else begin
      pin_dec_q  <= new_take && !motion_start_i;
      take_new_q <= new_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (new_take) begin
      pin_dec_loc_q <= '{
          bank: {new_side, req_i.tile.col[0], req_i.tile.row[0]},
          set: new_set,
          way: frc_cache_way_t'(req_i.way)
      };
      take_tag_q <= req_i.tag;
    end
  end

  assign pin_dec_o     = pin_dec_q;
  assign pin_dec_loc_o = pin_dec_loc_q;
  assign take_loc_o    = pin_dec_loc_q;

  // ==========================================================================
  // Assembly and answers
  // ==========================================================================
  logic                         read_take;
  frc_tile_tag_t                read_pick;
  logic                         cmp_take;
  logic                         answer_slot;
  frc_tile_tag_t                answer_tag;
  logic                         answer_touch;
  frc_tile_tag_t                answer_pick;
  logic          [AsmSlots-1:0] slot_drop;
  frc_tile_tag_t [AsmSlots-1:0] slot_tag;

  frc_cache_assembly u_assembly (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .op_i          (op_q),
      .tile_i        (tile_q),
      .bank_i        (bank_q),
      .set_i         (set_q),
      .way_i         (way_q),
      .bad_i         (bad_q),
      .read_i        (in_read),
      .clear_i       (clear),
      .answer_i      (in_answer),
      .read_take_o   (read_take),
      .read_pick_o   (read_pick),
      .cmp_read_i    (cmp_read),
      .cmp_tag_i     (cmp_tag),
      .cmp_tile_i    (cmp_tile),
      .cmp_bank_i    (cmp_bank),
      .cmp_set_i     (cmp_set),
      .cmp_way_i     (cmp_way),
      .cmp_bad_i     (cmp_bad),
      .cmp_take_o    (cmp_take),
      .claim_i       (claim_q),
      .claim_loc_i   (claim_loc_q),
      .bank_free_i   (bank_free_i),
      .bank_req_o    (bank_req_o),
      .bank_entry_o  (bank_entry_o),
      .bank_gnt_i    (bank_gnt_i),
      .bank_data_i   (bank_data_i),
      .drop_o        (slot_drop),
      .drop_tag_o    (slot_tag),
      .answer_slot_o (answer_slot),
      .answer_tag_o  (answer_tag),
      .answer_touch_o(answer_touch),
      .answer_pick_o (answer_pick),
      .rsp_valid_o   (rsp_valid_o),
      .rsp_o         (rsp_o)
  );

  // ==========================================================================
  // Entry state
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int entry = 0; entry < TileTags; entry++) begin
        state_q[entry] <= EntFree;
      end
      first_q    <= '0;
      pinned_q   <= '0;
      next_seq_q <= '0;
    end else begin
      if (accept && req_i.op == TileTouch) begin
        next_seq_q <= next_seq_q + 1'b1;
      end
      for (int entry = 0; entry < TileTags; entry++) begin
        unique case (state_q[entry])
          EntWait: begin
            if (landed[entry]) begin
              state_q[entry] <= EntLookup;
            end
          end
          EntRead: begin
            if (claimed[entry]) begin
              state_q[entry] <= EntLookup;
            end
          end
          default: ;
        endcase
      end

      if (lookup_take) begin
        state_q[lookup_pick] <= EntCompare;
      end

      if (cmp_valid) begin
        first_q[cmp_tag] <= 1'b0;
        if (pin_now) begin
          pinned_q[cmp_tag] <= 1'b1;
        end
        if (cmp_take) begin
          state_q[cmp_tag] <= EntAssemble;
        end else if (cmp_read) begin
          state_q[cmp_tag] <= EntRead;
        end else if (cmp_answer) begin
          state_q[cmp_tag] <= EntAnswer;
        end else if (cmp_retry) begin
          state_q[cmp_tag] <= EntLookup;
        end else if (cmp_wait && cmp_landed) begin
          state_q[cmp_tag] <= EntLookup;
        end else if (cmp_wait) begin
          state_q[cmp_tag] <= EntWait;
        end else begin
          state_q[cmp_tag] <= EntAlloc;
        end
      end

      if (alloc_load) begin
        state_q[alloc_pick] <= EntSent;
      end
      if (alloc_taken) begin
        state_q[alloc_tag] <= EntPlaced;
      end
      if (placed) begin
        state_q[placed_tag] <= EntLookup;
        if (result_pinned_i) begin
          pinned_q[placed_tag] <= 1'b1;
        end
      end

      if (take_new_q) begin
        state_q[take_tag_q] <= EntRead;
      end

      if (read_take) begin
        state_q[read_pick] <= EntAssemble;
      end
      for (int slot = 0; slot < AsmSlots; slot++) begin
        if (slot_drop[slot]) begin
          state_q[slot_tag[slot]] <= EntLookup;
        end
      end
      if (answer_slot) begin
        state_q[answer_tag] <= EntFree;
      end else if (answer_touch) begin
        state_q[answer_pick] <= EntFree;
      end

      // A frame start of the motion path drops every touch that has not
      // been answered, whatever it is waiting for.
      for (int entry = 0; entry < TileTags; entry++) begin
        if (dropped[entry] && state_q[entry] != EntFree) begin
          state_q[entry]  <= EntFree;
          pinned_q[entry] <= 1'b0;
        end
      end

      if (accept) begin
        state_q[req_i.tag]  <= req_i.op == TileTake ? EntTake
                               : (req_i.op == TileTouch && motion_start_i) ? EntFree : EntLookup;
        first_q[req_i.tag] <= req_i.op != TileTake;
        pinned_q[req_i.tag] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      seq_q[req_i.tag]  <= next_seq_q;
      op_q[req_i.tag]   <= req_i.op;
      rank_q[req_i.tag] <= req_i.rank;
      tile_q[req_i.tag] <= req_i.tile;
      bank_q[req_i.tag] <= {new_side, req_i.tile.col[0], req_i.tile.row[0]};
      set_q[req_i.tag]  <= new_set;
      way_q[req_i.tag]  <= frc_cache_way_t'(req_i.way);
    end
    if (cmp_valid && cmp_present) begin
      way_q[cmp_tag] <= cmp_way;
      bad_q[cmp_tag] <= cmp_bad;
    end
    if (take_new_q) begin
      bad_q[take_tag_q] <= take_bad_i;
    end
  end

  // ==========================================================================
  // Open buffers
  // ==========================================================================
  // A read accepted before a frame start is still answered after it, and it
  // can wait for a fill tag or a way for as long as the memory holds other
  // reads. Its buffer is kept from invalidation until then, because a fill
  // it starts after the sweep would leave a line of a freed buffer.
  always_comb begin
    buf_open_o = '0;
    for (int entry = 0; entry < TileTags; entry++) begin
      if (state_q[entry] != EntFree) begin
        buf_open_o[BufSelBits'(tile_q[entry].buf_idx)] = 1'b1;
      end
    end
    if (accept) begin
      buf_open_o[BufSelBits'(req_i.tile.buf_idx)] = 1'b1;
    end
  end

  // ==========================================================================
  // Events
  // ==========================================================================
  assign hit_o  = cmp_valid && first_q[cmp_tag] && cmp_hit;
  assign miss_o = cmp_valid && first_q[cmp_tag] && !cmp_hit;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `FRC_ASSERT_STABLE(ReqStable, req_valid_i, req_ready_o, req_i)
  `FRC_ASSERT(TagFree, accept |-> state_q[req_i.tag] == EntFree)
  `FRC_ASSERT(KnownOp, req_valid_i |-> req_i.op inside {TileRead, TileTouch, TileTake})
  `FRC_ASSERT(TileInsideX, req_valid_i |-> 32'(req_i.tile.col) * TileWidth < 32'(width_i))
  `FRC_ASSERT(TileInsideY, req_valid_i |-> 32'(req_i.tile.row) * TileHeight < 32'(height_i))
  `FRC_ASSERT(AnswerBusy, rsp_valid_o |-> state_q[rsp_o.tag] == EntFree)
  `FRC_ASSERT(LookupOwn, cmp_valid && !cmp_touch |-> state_q[cmp_tag] == EntCompare)
  `FRC_ASSERT(AllocOwn, alloc_valid_o && !alloc_touch_o |-> state_q[alloc_tag] == EntSent)
  `FRC_ASSERT_KNOWN(RspValidKnown, rsp_valid_o)
  `FRC_COVER(HitBehindMiss, answer_slot && waiting != '0)
  `FRC_COVER(SlotDropped, slot_drop != '0)
  `FRC_COVER(ReadClaimed, read_claimed != '0)
  `FRC_COVER(TouchDropped, motion_start_i && (in_answer != '0 || in_alloc != '0))

`ifdef FRC_ASSERT_ON
  // A tag is open from its acceptance to its answer or its drop, and only
  // an open tag is answered.
  entry_mask_t open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      for (int entry = 0; entry < TileTags; entry++) begin
        if (accept && req_i.tag == frc_tile_tag_t'(entry)) begin
          open_q[entry] <= 1'b1;
        end else if (rsp_valid_o && rsp_o.tag == frc_tile_tag_t'(entry)) begin
          open_q[entry] <= 1'b0;
        end else if (state_q[entry] == EntFree) begin
          open_q[entry] <= 1'b0;
        end
      end
    end
  end

  `FRC_ASSERT(AnswerOpen, rsp_valid_o |-> open_q[rsp_o.tag])
`endif

endmodule
