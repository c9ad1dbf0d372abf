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

    // pins
    output logic             touch_cmp_o,
    output frc_cache_tbank_t touch_cmp_bank_o,
    output frc_cache_set_t   touch_cmp_set_o,
    output logic             pin_inc_o,
    output frc_cache_loc_t   pin_inc_loc_o,
    output logic             pin_dec_o,
    output frc_cache_loc_t   pin_dec_loc_o,
    output frc_cache_loc_t   take_loc_o,
    input  logic             take_bad_i,

    // data banks
    input  logic             [NumDataBanks-1:0] bank_free_i,
    output logic             [NumDataBanks-1:0] bank_req_o,
    output frc_cache_entry_t [NumDataBanks-1:0] bank_entry_o,
    input  logic             [NumDataBanks-1:0] bank_gnt_i,
    input  logic             [    NumQuads-1:0] window_near_i,
    input  frc_cache_row_t   [NumDataBanks-1:0] bank_data_i,

    // events
    output logic hit_o,
    output logic miss_o
);

  localparam int unsigned BufSelBits = $clog2(MaxBuffers);
  localparam int unsigned SlotBits = $clog2(AsmSlots);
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
  typedef logic [TileHeight-1:0] row_mask_t;
  typedef logic [SlotBits-1:0] slot_t;
  typedef logic [SeqBits-1:0] seq_t;
  typedef frc_sample_t [TileHeight-1:0][TileWidth-1:0] luma_t;

  // Lowest set bit at or after start, wrapping around
  function automatic frc_tile_tag_t pick_from(entry_mask_t mask, frc_tile_tag_t start);
    entry_mask_t   turned;
    frc_tile_tag_t offset;

    turned = TileTags'({mask, mask} >> start);
    offset = '0;
    for (int index = TileTags - 1; index >= 0; index--) begin
      if (turned[index]) begin
        offset = frc_tile_tag_t'(index);
      end
    end
    return start + offset;
  endfunction

  function automatic luma_t unpack_rows(luma_t old, row_mask_t rows, logic side, logic parity,
                                        frc_cache_row_t [NumDataBanks-1:0] data);
    luma_t luma;
    luma = old;
    for (int row = 0; row < TileHeight; row++) begin
      if (rows[row]) begin
        for (int col = 0; col < TileWidth; col++) begin
          luma[row][col] = data[{side, parity, TileSubRowBits'(row)}][2*PixBits*col+:PixBits];
        end
      end
    end
    return luma;
  endfunction

  // ==========================================================================
  // Entries, one per tag
  // ==========================================================================
  // The requester never reuses a tag before its answer, so a request takes
  // the entry of its own tag and the port is never full.
  entry_state_e                    state_q [TileTags];
  frc_tile_op_e                    op_q    [TileTags];
  frc_tile_row_t                   rank_q  [TileTags];
  logic             [TileTags-1:0] first_q;
  logic             [TileTags-1:0] pinned_q;
  frc_tile_t                       tile_q  [TileTags];
  frc_cache_tbank_t                bank_q  [TileTags];
  frc_cache_set_t                  set_q   [TileTags];
  frc_cache_way_t                  way_q   [TileTags];
  logic             [TileTags-1:0] bad_q;
  seq_t                            seq_q   [TileTags];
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
  frc_tile_tag_t    lookup_turn_q;
  frc_tile_tag_t    lookup_pick;
  logic             lookup_take;

  logic             cmp_valid_q;
  frc_tile_tag_t    cmp_tag_q;
  frc_tile_t        cmp_tile_q;
  frc_cache_tbank_t cmp_bank_q;
  frc_cache_set_t   cmp_set_q;
  logic             cmp_touch_q;
  logic             cmp_pinned_q;
  frc_tile_row_t    cmp_rank_q;
  logic             cmp_blocked_q;

  assign lookup_pick    = pick_from(in_lookup, lookup_turn_q);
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
      cmp_valid_q   <= 1'b0;
    end else begin
      cmp_valid_q <= lookup_take;
      if (lookup_take) begin
        lookup_turn_q <= lookup_pick + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_take) begin
      cmp_tag_q    <= lookup_pick;
      cmp_tile_q   <= tile_q[lookup_pick];
      cmp_bank_q   <= bank_q[lookup_pick];
      cmp_set_q    <= set_q[lookup_pick];
      cmp_touch_q  <= op_q[lookup_pick] == TileTouch;
      cmp_pinned_q <= pinned_q[lookup_pick];
      cmp_rank_q   <= rank_q[lookup_pick];
      cmp_blocked_q <= lookup_blocked;
    end
  end

  // ==========================================================================
  // Compare
  // ==========================================================================
  logic           [Ways-1:0] match;
  logic                      cmp_present;
  logic                      cmp_hit;
  logic                      cmp_bad;
  frc_cache_way_t            cmp_way;
  logic                      cmp_landed;
  logic                      cmp_live;
  logic                      cmp_raise;
  logic                      pin_now;
  logic                      cmp_holds;

  always_comb begin
    cmp_way = '0;
    for (int w = 0; w < Ways; w++) begin
      match[w] = (line_valid_i[w] || line_pending_i[w]) && line_tag_i[w].tile == cmp_tile_q;
      if (match[w]) begin
        cmp_way = frc_cache_way_t'(w);
      end
    end
  end

  // A fill that lands in the compare cycle is not in the line state yet, so
  // it sends the request back to the lookup. A victim claimed in that cycle
  // reaches a read through the claim register, and the allocator claims no
  // line of a set in which a touch compares.
  assign cmp_live = cmp_valid_q && !(motion_start_i && cmp_touch_q);
  assign cmp_present = match != '0;
  assign cmp_hit = |(match & line_valid_i);
  assign cmp_bad = |(match & line_bad_i);
  assign cmp_landed = done_i && done_loc_i.bank == cmp_bank_q && done_loc_i.set == cmp_set_q;
  assign cmp_raise = line_tag_i[cmp_way].frame != cur_frame_i
                     || line_tag_i[cmp_way].use_row < cmp_rank_q;
  // A touch pins a further line of a set only while fewer than three are
  // pinned.
  logic      [Ways-1:0] cmp_pinned_lines;
  logic                 cmp_room;
  logic                 cmp_blocked;

  always_comb begin
    cmp_pinned_lines = line_pinned_i;
    for (int port = 0; port < TilePorts; port++) begin
      if (pin_seen_i[port] && pin_seen_loc_i[port].bank == cmp_bank_q
          && pin_seen_loc_i[port].set == cmp_set_q) begin
        cmp_pinned_lines[pin_seen_loc_i[port].way] = 1'b1;
      end
    end
    if (alloc_pin_i && alloc_pin_loc_i.bank == cmp_bank_q && alloc_pin_loc_i.set == cmp_set_q) begin
      cmp_pinned_lines[alloc_pin_loc_i.way] = 1'b1;
    end
    cmp_room = cmp_pinned_lines[cmp_way] || $countones(cmp_pinned_lines) < MaxPinnedLines;

  end

  assign cmp_blocked = cmp_touch_q && cmp_blocked_q;

  assign pin_now = cmp_live && cmp_touch_q && !cmp_pinned_q && cmp_present && !cmp_raise
                   && cmp_room && !cmp_blocked;
  assign cmp_holds = cmp_pinned_q || pin_now;

  assign touch_cmp_o = cmp_valid_q && cmp_touch_q && !cmp_pinned_q && !cmp_blocked_q;
  assign touch_cmp_bank_o = cmp_bank_q;
  assign touch_cmp_set_o = cmp_set_q;

  logic cmp_read;
  logic cmp_answer;
  logic cmp_wait;

  logic cmp_retry;

  assign cmp_retry  = cmp_touch_q && !cmp_pinned_q && cmp_blocked;
  assign cmp_read   = cmp_live && !cmp_touch_q && cmp_hit;
  assign cmp_answer = cmp_live && cmp_touch_q && cmp_holds && cmp_hit;
  assign cmp_wait   = cmp_present && (!cmp_touch_q || cmp_holds);

  // ==========================================================================
  // Pin events, registered
  // ==========================================================================
  logic           pin_inc_q;
  frc_cache_loc_t pin_inc_loc_q;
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
      pin_inc_q  <= 1'b0;
      pin_dec_q  <= 1'b0;
      take_new_q <= 1'b0;
    end else begin
      pin_inc_q  <= pin_now;
      pin_dec_q  <= new_take && !motion_start_i;
      take_new_q <= new_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pin_now) begin
      pin_inc_loc_q <= '{bank: cmp_bank_q, set: cmp_set_q, way: cmp_way};
    end
    if (new_take) begin
      pin_dec_loc_q <= '{
          bank: {new_side, req_i.tile.col[0], req_i.tile.row[0]},
          set: new_set,
          way: frc_cache_way_t'(req_i.way)
      };
      take_tag_q <= req_i.tag;
    end
  end

  assign pin_inc_o     = pin_inc_q;
  assign pin_inc_loc_o = pin_inc_loc_q;
  assign pin_dec_o     = pin_dec_q;
  assign pin_dec_loc_o = pin_dec_loc_q;
  assign take_loc_o    = pin_dec_loc_q;

  // ==========================================================================
  // Misses and raises
  // ==========================================================================
  // One request at a time waits in the output register for the allocator.
  // The allocator answers in the next cycle whether it pinned the line, and
  // the entry then looks its tile up again.
  logic          alloc_valid_q;
  logic          alloc_touch_q;
  frc_tile_tag_t alloc_tag_q;
  frc_tile_tag_t alloc_turn_q;
  frc_tile_tag_t alloc_pick;
  logic          alloc_load;
  logic          alloc_taken;
  logic          alloc_drop;
  logic          placed_q;
  frc_tile_tag_t placed_tag_q;

  assign alloc_taken = alloc_valid_q && alloc_ready_i;
  assign alloc_drop  = alloc_valid_q && alloc_touch_q && motion_start_i;
  assign alloc_pick  = pick_from(in_alloc, alloc_turn_q);
  assign alloc_load  = in_alloc != '0 && (!alloc_valid_q || alloc_ready_i || alloc_drop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_valid_q <= 1'b0;
      alloc_turn_q  <= '0;
      placed_q      <= 1'b0;
    end else begin
      if (alloc_load) begin
        alloc_valid_q <= 1'b1;
        alloc_turn_q  <= alloc_pick + 1'b1;
      end else if (alloc_ready_i || alloc_drop) begin
        alloc_valid_q <= 1'b0;
      end
      placed_q <= alloc_taken && !alloc_drop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_load) begin
      alloc_tag_q   <= alloc_pick;
      alloc_touch_q <= op_q[alloc_pick] == TileTouch;
      alloc_rank_o  <= rank_q[alloc_pick];
      alloc_o.tile  <= tile_q[alloc_pick];
      alloc_o.side  <= bank_q[alloc_pick][TagBankBits-1];
      alloc_o.set   <= set_q[alloc_pick];
    end
    if (alloc_taken) begin
      placed_tag_q <= alloc_tag_q;
    end
  end

  assign alloc_valid_o = alloc_valid_q;
  assign alloc_touch_o = alloc_touch_q;

  // ==========================================================================
  // Assembly slots
  // ==========================================================================
  // Several tiles collect their rows at once. Each row goes to the oldest
  // slot that wants its bank, so a tile held up by a window leaves the
  // other banks to the tiles behind it.
  logic             [AsmSlots-1:0]                 slot_valid_q;
  frc_tile_tag_t    [AsmSlots-1:0]                 slot_tag_q;
  logic             [AsmSlots-1:0]                 slot_side_q;
  logic             [AsmSlots-1:0]                 slot_parity_q;
  frc_cache_entry_t [AsmSlots-1:0]                 slot_entry_q;
  frc_cache_tbank_t [AsmSlots-1:0]                 slot_bank_q;
  logic             [AsmSlots-1:0]                 slot_err_q;
  row_mask_t        [AsmSlots-1:0]                 slot_done_q;
  row_mask_t        [AsmSlots-1:0]                 slot_got_q;
  row_mask_t        [AsmSlots-1:0]                 slot_arrive_q;
  luma_t            [AsmSlots-1:0]                 slot_luma_q;
  logic             [AsmSlots-1:0][AsmSlots-1:0]   older_q;

  row_mask_t        [AsmSlots-1:0]                 win;
  row_mask_t        [AsmSlots-1:0]                 gnt;
  logic             [AsmSlots-1:0]                 slot_full;
  logic             [AsmSlots-1:0]                 slot_drop;

  always_comb begin
    bank_req_o   = '0;
    bank_entry_o = '0;
    for (int slot = 0; slot < AsmSlots; slot++) begin
      for (int row = 0; row < TileHeight; row++) begin
        frc_cache_dbank_t bank;
        logic             ahead;
        bank  = {slot_side_q[slot], slot_parity_q[slot], TileSubRowBits'(row)};
        ahead = 1'b0;
        for (int other = 0; other < AsmSlots; other++) begin
          ahead |= slot_valid_q[other] && older_q[other][slot] && !slot_done_q[other][row]
                   && slot_side_q[other] == slot_side_q[slot]
                   && slot_parity_q[other] == slot_parity_q[slot];
        end
        win[slot][row] = slot_valid_q[slot] && !slot_done_q[slot][row] && bank_free_i[bank] && !ahead;
        if (win[slot][row]) begin
          bank_req_o[bank]   = 1'b1;
          bank_entry_o[bank] = bank_entry_o[bank] | slot_entry_q[slot];
        end
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < AsmSlots; slot++) begin
      for (int row = 0; row < TileHeight; row++) begin
        gnt[slot][row] = win[slot][row]
                         && bank_gnt_i[{slot_side_q[slot], slot_parity_q[slot], TileSubRowBits'(row)}];
      end
      slot_full[slot] = slot_valid_q[slot] && (slot_got_q[slot] | slot_arrive_q[slot]) == '1;
      slot_drop[slot] = slot_valid_q[slot] && !slot_full[slot] && claim_q
                        && claim_loc_q == frc_cache_loc_t'{
                               slot_bank_q[slot],
                               slot_entry_q[slot][EntryBits-2:WayBits],
                               slot_entry_q[slot][WayBits-1:0]
                           };
    end
  end

  // Oldest complete tile, then a touch answer
  logic                    answer_slot;
  slot_t                   answer_index;
  logic                    answer_touch;
  frc_tile_tag_t           answer_turn_q;
  frc_tile_tag_t           answer_pick;

  always_comb begin
    answer_slot  = 1'b0;
    answer_index = '0;
    for (int slot = 0; slot < AsmSlots; slot++) begin
      logic behind;
      behind = 1'b0;
      for (int other = 0; other < AsmSlots; other++) begin
        behind |= slot_full[other] && older_q[other][slot];
      end
      if (slot_full[slot] && !behind) begin
        answer_slot  = 1'b1;
        answer_index = slot_t'(slot);
      end
    end
  end

  assign answer_pick  = pick_from(in_answer, answer_turn_q);
  assign answer_touch = !answer_slot && in_answer != '0;

  logic [AsmSlots-1:0] slot_leave;

  always_comb begin
    for (int slot = 0; slot < AsmSlots; slot++) begin
      slot_leave[slot] = slot_drop[slot] || (answer_slot && answer_index == slot_t'(slot));
    end
  end

  // Slot load, one a cycle, into the lowest free slot
  logic          slot_free_any;
  slot_t         slot_free;
  frc_tile_tag_t read_turn_q;
  frc_tile_tag_t read_pick;
  logic          slot_from_read;
  logic          slot_from_cmp;

  always_comb begin
    slot_free_any = 1'b0;
    slot_free     = '0;
    for (int slot = AsmSlots - 1; slot >= 0; slot--) begin
      if (!slot_valid_q[slot]) begin
        slot_free_any = 1'b1;
        slot_free     = slot_t'(slot);
      end
    end
  end

  // A tile whose banks the window ports are about to read would hold a slot,
  // so a tile of a quiet side and column parity goes first.
  assign read_pick = pick_from((in_read & clear) != '0 ? in_read & clear : in_read, read_turn_q);
  assign slot_from_read = slot_free_any && in_read != '0;
  assign slot_from_cmp = slot_free_any && in_read == '0 && cmp_read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q  <= '0;
      slot_done_q   <= '0;
      slot_got_q    <= '0;
      slot_arrive_q <= '0;
      older_q       <= '0;
      read_turn_q   <= '0;
      answer_turn_q <= '0;
    end else begin
      for (int slot = 0; slot < AsmSlots; slot++) begin
        if ((slot_from_read || slot_from_cmp) && slot_free == slot_t'(slot)) begin
          slot_valid_q[slot]  <= 1'b1;
          slot_done_q[slot]   <= '0;
          slot_got_q[slot]    <= '0;
          slot_arrive_q[slot] <= '0;
          for (int other = 0; other < AsmSlots; other++) begin
            older_q[slot][other] <= 1'b0;
            older_q[other][slot] <= other != slot && slot_valid_q[other];
          end
        end else if (slot_leave[slot]) begin
          slot_valid_q[slot]  <= 1'b0;
          slot_arrive_q[slot] <= '0;
        end else begin
          slot_done_q[slot]   <= slot_done_q[slot] | gnt[slot];
          slot_got_q[slot]    <= slot_got_q[slot] | slot_arrive_q[slot];
          slot_arrive_q[slot] <= gnt[slot];
        end
      end
      if (slot_from_read) begin
        read_turn_q <= read_pick + 1'b1;
      end
      if (answer_touch) begin
        answer_turn_q <= answer_pick + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < AsmSlots; slot++) begin
      if ((slot_from_read || slot_from_cmp) && slot_free == slot_t'(slot)) begin
        if (slot_from_read) begin
          slot_tag_q[slot]    <= read_pick;
          slot_side_q[slot]   <= bank_q[read_pick][TagBankBits-1];
          slot_parity_q[slot] <= tile_q[read_pick].col[0];
          slot_bank_q[slot]   <= bank_q[read_pick];
          slot_entry_q[slot]  <= {tile_q[read_pick].row[0], set_q[read_pick], way_q[read_pick]};
          slot_err_q[slot]    <= bad_q[read_pick];
        end else begin
          slot_tag_q[slot]    <= cmp_tag_q;
          slot_side_q[slot]   <= cmp_bank_q[TagBankBits-1];
          slot_parity_q[slot] <= cmp_tile_q.col[0];
          slot_bank_q[slot]   <= cmp_bank_q;
          slot_entry_q[slot]  <= {cmp_tile_q.row[0], cmp_set_q, cmp_way};
          slot_err_q[slot]    <= cmp_bad;
        end
      end
      if (slot_valid_q[slot] && slot_arrive_q[slot] != '0) begin
        slot_luma_q[slot] <= unpack_rows(
            slot_luma_q[slot],
            slot_arrive_q[slot],
            slot_side_q[slot],
            slot_parity_q[slot],
            bank_data_i
        );
      end
    end
  end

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

      if (cmp_valid_q) begin
        first_q[cmp_tag_q] <= 1'b0;
        if (pin_now) begin
          pinned_q[cmp_tag_q] <= 1'b1;
        end
        if (slot_from_cmp) begin
          state_q[cmp_tag_q] <= EntAssemble;
        end else if (cmp_read) begin
          state_q[cmp_tag_q] <= EntRead;
        end else if (cmp_answer) begin
          state_q[cmp_tag_q] <= EntAnswer;
        end else if (cmp_retry) begin
          state_q[cmp_tag_q] <= EntLookup;
        end else if (cmp_wait && cmp_landed) begin
          state_q[cmp_tag_q] <= EntLookup;
        end else if (cmp_wait) begin
          state_q[cmp_tag_q] <= EntWait;
        end else begin
          state_q[cmp_tag_q] <= EntAlloc;
        end
      end

      if (alloc_load) begin
        state_q[alloc_pick] <= EntSent;
      end
      if (alloc_taken) begin
        state_q[alloc_tag_q] <= EntPlaced;
      end
      if (placed_q) begin
        state_q[placed_tag_q] <= EntLookup;
        if (result_pinned_i) begin
          pinned_q[placed_tag_q] <= 1'b1;
        end
      end

      if (take_new_q) begin
        state_q[take_tag_q] <= EntRead;
      end

      if (slot_from_read) begin
        state_q[read_pick] <= EntAssemble;
      end
      for (int slot = 0; slot < AsmSlots; slot++) begin
        if (slot_drop[slot]) begin
          state_q[slot_tag_q[slot]] <= EntLookup;
        end
      end
      if (answer_slot) begin
        state_q[slot_tag_q[answer_index]] <= EntFree;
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
        first_q[req_i.tag]  <= req_i.op != TileTake;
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
    if (cmp_valid_q && cmp_present) begin
      way_q[cmp_tag_q] <= cmp_way;
      bad_q[cmp_tag_q] <= cmp_bad;
    end
    if (take_new_q) begin
      bad_q[take_tag_q] <= take_bad_i;
    end
  end

  // ==========================================================================
  // Answer
  // ==========================================================================
  // Rows that arrive in the cycle of the answer go straight into it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_o <= 1'b0;
    end else begin
      rsp_valid_o <= answer_slot || answer_touch;
    end
  end

  always_ff @(posedge clk_i) begin
    if (answer_slot) begin
      rsp_o.tag  <= slot_tag_q[answer_index];
      rsp_o.op   <= op_q[slot_tag_q[answer_index]];
      rsp_o.err  <= slot_err_q[answer_index];
      rsp_o.way  <= slot_entry_q[answer_index][WayBits-1:0];
      rsp_o.luma <= unpack_rows(
          slot_luma_q[answer_index],
          slot_arrive_q[answer_index],
          slot_side_q[answer_index],
          slot_parity_q[answer_index],
          bank_data_i
      );
    end else if (answer_touch) begin
      rsp_o.tag <= answer_pick;
      rsp_o.op  <= TileTouch;
      rsp_o.err <= bad_q[answer_pick];
      rsp_o.way <= way_q[answer_pick];
    end
  end

  // ==========================================================================
  // Events
  // ==========================================================================
  assign hit_o  = cmp_valid_q && first_q[cmp_tag_q] && cmp_hit;
  assign miss_o = cmp_valid_q && first_q[cmp_tag_q] && !cmp_hit;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `FRC_ASSERT_STABLE(ReqStable, req_valid_i, req_ready_o, req_i)
  `FRC_ASSERT(TagFree, accept |-> state_q[req_i.tag] == EntFree)
  `FRC_ASSERT(KnownOp, req_valid_i |-> req_i.op inside {TileRead, TileTouch, TileTake})
  `FRC_ASSERT(TileInsideX, req_valid_i |-> 32'(req_i.tile.col) * TileWidth < 32'(width_i))
  `FRC_ASSERT(TileInsideY, req_valid_i |-> 32'(req_i.tile.row) * TileHeight < 32'(height_i))
  `FRC_ASSERT(AnswerBusy, rsp_valid_o |-> state_q[rsp_o.tag] == EntFree)
  `FRC_ASSERT(LookupOwn, cmp_valid_q && !cmp_touch_q |-> state_q[cmp_tag_q] == EntCompare)
  `FRC_ASSERT(AllocOwn, alloc_valid_q && !alloc_touch_q |-> state_q[alloc_tag_q] == EntSent)
  `FRC_ASSERT(PinnedTouchFinds, cmp_live && cmp_touch_q && cmp_pinned_q |-> cmp_present)
  `FRC_ASSERT(OneAnswer, !(answer_slot && answer_touch))
  `FRC_ASSERT(SlotGrantOnce, (gnt[0] & gnt[1]) == '0 || slot_side_q[0] != slot_side_q[1]
                             || slot_parity_q[0] != slot_parity_q[1])
  `FRC_ASSERT_KNOWN(RspValidKnown, rsp_valid_o)
  `FRC_COVER(HitBehindMiss, answer_slot && waiting != '0)
  `FRC_COVER(RowsOverCycles, slot_valid_q[0] && slot_done_q[0] != '0 && !slot_full[0])
  `FRC_COVER(TwoSlotsRead, gnt[0] != '0 && gnt[1] != '0)
  `FRC_COVER(ReadClaimed, slot_drop != '0 || (in_read & claimed) != '0)
  `FRC_COVER(TouchPinnedAtOnce, pin_now && cmp_hit)
  `FRC_COVER(TouchRaised, cmp_live && cmp_touch_q && cmp_present && cmp_raise)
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
