// ============================================================================
// frc_cache_alloc.sv : miss and prefetch allocation with victim choice
// ============================================================================

`include "frc_assert.svh"

module frc_cache_alloc
  import frc_pkg::*;
  import frc_mem_pkg::*;
  import frc_cache_pkg::*;
#(
    parameter int unsigned NumPorts = 2
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  frc_tile_row_t    cur_row_i,
    input  frc_cache_frame_t cur_frame_i,
    input  logic             next_open_i,
    input  logic             frame_start_i,
    input  logic             motion_start_i,
    input  logic             block_i,
    output logic             idle_o,

    // demand misses, one tile at a time per port
    input  logic              [NumPorts-1:0] demand_valid_i,
    output logic              [NumPorts-1:0] demand_ready_o,
    input  frc_cache_lookup_t [NumPorts-1:0] demand_i,
    input  logic              [NumPorts-1:0] demand_touch_i,
    input  frc_tile_row_t     [NumPorts-1:0] demand_rank_i,
    output logic              [NumPorts-1:0] result_pinned_o,

    // prefetches
    input  logic              prefetch_valid_i,
    output logic              prefetch_ready_o,
    input  frc_cache_lookup_t prefetch_i,
    input  frc_tile_row_t     prefetch_row_i,
    input  logic              prefetch_ahead_i,
    input  logic              prefetch_wait_i,
    input  logic              wait_drop_i,
    output logic              parked_o,
    output frc_buf_t          parked_buf_o,
    output logic              a1_valid_o,
    output frc_buf_t          a1_buf_o,

    // tag read, result one cycle later
    output logic                        read_o,
    output frc_cache_tbank_t            read_bank_o,
    output frc_cache_set_t              read_set_o,
    input  frc_cache_tag_t   [Ways-1:0] tag_i,
    input  logic             [Ways-1:0] valid_i,
    input  logic             [Ways-1:0] pending_i,
    input  logic             [Ways-1:0] pinned_i,

    // pins taken by tile port compares in the cycle before
    input logic           [TilePorts-1:0] pin_inc_i,
    input frc_cache_loc_t [TilePorts-1:0] pin_inc_loc_i,

    // tag write
    output logic                        write_o,
    output frc_cache_tbank_t            write_bank_o,
    output frc_cache_set_t              write_set_o,
    output frc_cache_tag_t   [Ways-1:0] write_tag_o,
    output logic                        claim_o,
    output frc_cache_way_t              claim_way_o,
    output logic                        pin_o,
    output frc_cache_way_t              pin_way_o,

    // fill engine
    input  logic            [TagBits:0] free_count_i,
    input  frc_tag_t                    free_tag_i,
    output logic                        fill_valid_o,
    output frc_cache_fill_t             fill_o
);

  // Prefetches leave this many fill tags to demand misses.
  localparam int unsigned DemandTags = 4;
  localparam int unsigned PortBits = NumPorts > 1 ? $clog2(NumPorts) : 1;
  localparam int unsigned LeadBits = 4;

  typedef logic [PortBits-1:0] port_t;

  // ==========================================================================
  // Request choice
  // ==========================================================================
  logic              a1_valid_q;
  frc_cache_lookup_t a1_req_q;
  logic              a1_prefetch_q;
  logic              a1_ahead_q;
  logic              a1_wait_q;
  logic              a1_touch_q;
  port_t             a1_port_q;
  frc_tile_row_t     a1_row_q;

  // A walk request of the next frame that found no way waits here and is
  // offered again ahead of new prefetches.
  logic              parked_q;
  frc_cache_lookup_t parked_req_q;
  frc_tile_row_t     parked_row_q;
  logic              parked_ahead_q;
  logic              park;
  logic              parked_take;

  port_t             rr_q;
  logic              demand_any;
  port_t             demand_port;
  logic              prefetch_ok;
  logic              accept;
  frc_cache_lookup_t chosen;

  always_comb begin
    demand_any  = 1'b0;
    demand_port = '0;
    for (int step = 0; step < NumPorts; step++) begin
      int unsigned port;
      port = int'(rr_q) + step;
      if (port >= NumPorts) begin
        port = port - NumPorts;
      end
      if (!demand_any && demand_valid_i[port]) begin
        demand_any  = 1'b1;
        demand_port = port_t'(port);
      end
    end
  end

  // The tag count seen here does not yet include an allocation in A1. A
  // waiting walk request is not taken behind another prefetch, because the
  // one place where it can wait may be needed by that one.
  logic same_set;
  logic a1_prefetch_busy;
  logic parked_ok;

  assign a1_prefetch_busy = a1_valid_q && a1_prefetch_q;
  assign parked_ok = parked_q && !park && !a1_prefetch_busy;
  assign prefetch_ok = prefetch_valid_i && !parked_q && !park
                       && (!prefetch_wait_i || !a1_prefetch_busy)
                       && (prefetch_wait_i || 32'(free_count_i) > DemandTags + 32'(a1_valid_q));
  assign chosen = demand_any ? demand_i[demand_port] : parked_ok ? parked_req_q : prefetch_i;

  // Two decisions on one set are a cycle apart, so a decision never has to
  // see the one made in the cycle before it.
  assign same_set = a1_valid_q && chosen.side == a1_req_q.side
                    && chosen.tile.col[0] == a1_req_q.tile.col[0]
                    && chosen.tile.row[0] == a1_req_q.tile.row[0] && chosen.set == a1_req_q.set;
  assign accept = !block_i && !same_set && (demand_any || parked_ok || prefetch_ok);
  assign parked_take = accept && !demand_any && parked_ok;

  always_comb begin
    demand_ready_o = '0;
    if (!block_i && !same_set && demand_any) begin
      demand_ready_o[demand_port] = 1'b1;
    end
  end

  assign prefetch_ready_o = !block_i && !same_set && !demand_any && !parked_ok && prefetch_ok;

  assign read_o           = accept;
  assign read_bank_o      = {chosen.side, chosen.tile.col[0], chosen.tile.row[0]};
  assign read_set_o       = chosen.set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a1_valid_q <= 1'b0;
      a1_ahead_q <= 1'b0;
      a1_touch_q <= 1'b0;
      rr_q       <= '0;
    end else begin
      a1_valid_q <= accept;
      if (frame_start_i) begin
        a1_ahead_q <= 1'b0;
      end else if (accept) begin
        a1_ahead_q <= !demand_any && (parked_ok ? parked_ahead_q : prefetch_ahead_i);
      end
      if (motion_start_i) begin
        a1_touch_q <= 1'b0;
      end else if (accept) begin
        a1_touch_q <= demand_any && demand_touch_i[demand_port];
      end
      if (accept && demand_any) begin
        rr_q <= (int'(demand_port) == NumPorts - 1) ? '0 : demand_port + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      a1_req_q      <= chosen;
      a1_prefetch_q <= !demand_any;
      a1_wait_q     <= !demand_any && (parked_ok || prefetch_wait_i);
      a1_port_q     <= demand_port;
      if (demand_any) begin
        a1_row_q <= demand_touch_i[demand_port] ? demand_rank_i[demand_port] : cur_row_i;
      end else begin
        a1_row_q <= parked_ok ? parked_row_q : prefetch_row_i;
      end
    end
  end

  assign a1_valid_o = a1_valid_q;
  assign a1_buf_o = a1_req_q.tile.buf_idx;

  assign idle_o = !a1_valid_q;

  // ==========================================================================
  // Line classes
  // ==========================================================================
  // A line is consumed when it was reserved for a block row the interpolator
  // has passed, or in another frame. Lines of the current row and of later
  // rows are kept from prefetches, and a demand miss takes them last. Once
  // the frame scheduled next is being prefetched, its lines count as later
  // rows, and they become its rows 0 and 1 when it starts.
  //
  // A touch splits the later rows at its rank. Lines after the rank, and
  // those of the next frame, go before the lines the interpolator reads up to
  // the rank, and of those the line reserved for the lowest row goes first.
  frc_cache_frame_t            next_frame;
  frc_cache_frame_t            a1_frame;
  logic             [Ways-1:0] match;
  logic             [Ways-1:0] empty;
  logic             [Ways-1:0] consumed;
  logic             [Ways-1:0] later;
  logic             [Ways-1:0] current;
  logic             [Ways-1:0] past_rank;
  logic             [Ways-1:0] unread;
  logic             [Ways-1:0] oldest;
  logic             [Ways-1:0] ahead;
  logic             [Ways-1:0] of_next;
  logic             [Ways-1:0] stale;
  logic             [Ways-1:0] pinned;
  logic             [Ways-1:0] held;
  logic             [Ways-1:0] free;
  logic                        pin_room;

  // A pin counted in the cycle before is not in the read yet. A tile port
  // compare pins nothing in a set that is decided on in the same cycle. A
  // touch pins a further line of a set only while fewer than three are
  // pinned, so that a window miss always finds a way that no pin holds.
  always_comb begin
    pinned = pinned_i;
    for (int port = 0; port < TilePorts; port++) begin
      if (pin_inc_i[port] && pin_inc_loc_i[port].bank == write_bank_o
          && pin_inc_loc_i[port].set == a1_req_q.set) begin
        pinned[pin_inc_loc_i[port].way] = 1'b1;
      end
    end
    held     = pinned;
    free     = ~held;
    pin_room = $countones(pinned) < MaxPinnedLines;
  end

  assign next_frame = cur_frame_i + 1'b1;
  assign a1_frame   = a1_ahead_q ? next_frame : cur_frame_i;

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      logic same_frame;
      same_frame = tag_i[w].frame == cur_frame_i;
      of_next[w] = tag_i[w].frame == next_frame;
      ahead[w] = valid_i[w] && next_open_i && of_next[w];
      match[w] = (valid_i[w] || pending_i[w]) && tag_i[w].tile == a1_req_q.tile;
      empty[w] = !valid_i[w] && !pending_i[w] && free[w];
      consumed[w] = valid_i[w] && free[w] && !ahead[w]
                    && (!same_frame || tag_i[w].use_row < cur_row_i);
      later[w]    = valid_i[w] && free[w]
                    && (ahead[w] || (same_frame && tag_i[w].use_row > cur_row_i));
      current[w] = valid_i[w] && free[w] && same_frame && tag_i[w].use_row == cur_row_i;
      past_rank[w] = later[w] && (ahead[w] || tag_i[w].use_row > a1_row_q);
      unread[w] = (current[w] || later[w]) && !past_rank[w];
      stale[w] = tag_i[w].frame != a1_frame || tag_i[w].use_row < a1_row_q;
    end
  end

  // The order is needed only when a touch has nothing but unread lines left,
  // and then every valid unpinned line is unread. Comparing all of them, not
  // just the unread ones, keeps the class masks off this path.
  //
  // The oldest line wins a knockout of ways 0 and 1 against ways 2 and 3, and
  // the lower way wins a tie. All six pairs are compared at once and the
  // first round selects the final, so the winner is a candidate whenever
  // there is one. Rows are compared by their lead on the current row, modulo
  // 16. Full rows, or a search for a way with no lower row, kept the bounded
  // allocator proof from finishing within its time limit.
  typedef logic [LeadBits-1:0] lead_t;

  function automatic logic beats(logic first, logic second, lead_t first_lead, lead_t second_lead);
    return first && (!second || first_lead <= second_lead);
  endfunction

  lead_t [Ways-1:0] lead;

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      lead[w] = lead_t'(tag_i[w].use_row) - lead_t'(cur_row_i);
    end
  end

  logic [Ways-1:0] candidate;
  logic            low_pair;
  logic            high_pair;
  logic [     1:0] versus_two;
  logic [     1:0] versus_three;
  logic            low_wins;

  assign candidate = valid_i & free;
  assign low_pair  = beats(candidate[0], candidate[1], lead[0], lead[1]);
  assign high_pair = beats(candidate[2], candidate[3], lead[2], lead[3]);

  always_comb begin
    for (int low = 0; low < 2; low++) begin
      versus_two[low]   = beats(candidate[low], candidate[2], lead[low], lead[2]);
      versus_three[low] = beats(candidate[low], candidate[3], lead[low], lead[3]);
    end
    unique case ({
      low_pair, high_pair
    })
      2'b11:   low_wins = versus_two[0];
      2'b10:   low_wins = versus_three[0];
      2'b01:   low_wins = versus_two[1];
      default: low_wins = versus_three[1];
    endcase
    oldest = candidate & {!low_wins && !high_pair, !low_wins && high_pair, low_wins && !low_pair,
                          low_wins && low_pair};
  end

  // ==========================================================================
  // Victim
  // ==========================================================================
  // Within a class the search starts at a way that turns with each
  // allocation, so a set does not always lose the same way.
  frc_cache_way_t            turn_q;
  logic           [Ways-1:0] choice;
  logic                      have_victim;
  frc_cache_way_t            victim;

  function automatic logic [Ways-1:0] first_from(logic [Ways-1:0] mask, frc_cache_way_t start);
    logic [Ways-1:0] pick;
    pick = '0;
    for (int step = Ways - 1; step >= 0; step--) begin
      frc_cache_way_t w;
      w = start + frc_cache_way_t'(step);
      if (mask[w]) begin
        pick = '0;
        pick[w] = 1'b1;
      end
    end
    return pick;
  endfunction

  // The classes are searched side by side and the first one that is not
  // empty is selected at the end, so the last class is not held behind a
  // chain of selects on the way to the tag write.
  logic [Ways-1:0] third;
  logic [Ways-1:0] from_empty;
  logic [Ways-1:0] from_consumed;
  logic [Ways-1:0] from_third;
  logic [Ways-1:0] from_fourth;
  logic            use_empty;
  logic            use_consumed;
  logic            use_third;
  logic            use_fourth;

  assign third  = a1_touch_q ? past_rank : later;

  assign from_empty    = first_from(empty, turn_q);
  assign from_consumed = first_from(consumed, turn_q);
  assign from_third    = first_from(third, turn_q);
  assign from_fourth   = a1_touch_q ? oldest : first_from(current, turn_q);

  assign use_empty    = empty != '0;
  assign use_consumed = !use_empty && consumed != '0;
  assign use_third    = !use_empty && consumed == '0 && !a1_prefetch_q && third != '0;
  assign use_fourth   = !use_empty && consumed == '0 && !a1_prefetch_q && third == '0;

  always_comb begin
    choice = ({Ways{use_empty}} & from_empty) | ({Ways{use_consumed}} & from_consumed)
             | ({Ways{use_third}} & from_third) | ({Ways{use_fourth}} & from_fourth);

    have_victim = (empty | consumed) != '0 || (!a1_prefetch_q && (later | current) != '0);
    victim = '0;
    for (int w = 0; w < Ways; w++) begin
      if (choice[w]) begin
        victim = frc_cache_way_t'(w);
      end
    end
  end

  // ==========================================================================
  // Decision
  // ==========================================================================
  // A request of the current frame leaves a line of the frame scheduled next
  // as it is, so that the line is still held when that frame starts.
  logic present;
  frc_cache_way_t match_way;

  always_comb begin
    match_way = '0;
    for (int w = 0; w < Ways; w++) begin
      if (match[w]) begin
        match_way = frc_cache_way_t'(w);
      end
    end
  end

  logic keep_ahead;
  logic refresh;
  logic tag_ok;
  logic allocate;

  assign present = match != '0;
  assign keep_ahead = !a1_ahead_q && next_open_i && (match & of_next) != '0;
  assign refresh = present && !keep_ahead && (match & stale) != '0;
  assign tag_ok = a1_prefetch_q ? 32'(free_count_i) > DemandTags : free_count_i != '0;
  assign allocate = a1_valid_q && !present && have_victim && tag_ok && (!a1_touch_q || pin_room);
  assign park = a1_valid_q && a1_wait_q && !present && !allocate && !wait_drop_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parked_q       <= 1'b0;
      parked_ahead_q <= 1'b0;
    end else begin
      if (park) begin
        parked_q       <= 1'b1;
        parked_ahead_q <= a1_ahead_q && !frame_start_i;
      end else if (parked_take || wait_drop_i) begin
        parked_q <= 1'b0;
      end else if (frame_start_i) begin
        parked_ahead_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (park) begin
      parked_req_q <= a1_req_q;
      parked_row_q <= a1_row_q;
    end
  end

  assign parked_o = parked_q;
  assign parked_buf_o = parked_req_q.tile.buf_idx;

  // A touch pins the line it allocates or finds
  assign pin_o     = a1_valid_q && a1_touch_q && !motion_start_i
                     && (allocate || (present && (pinned[match_way] || pin_room)));
  assign pin_way_o = present ? match_way : victim;

  always_comb begin
    result_pinned_o = '0;
    result_pinned_o[a1_port_q] = pin_o;
  end

  // A matching way already holds the tile, so the written way takes the
  // whole new tag either way, and each way has a select of its own.
  logic [Ways-1:0] take;

  assign take = present ? match : choice;

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      if (take[w]) begin
        write_tag_o[w] = '{tile: a1_req_q.tile, use_row: a1_row_q, frame: a1_frame};
      end else begin
        write_tag_o[w] = tag_i[w];
      end
    end
  end

  assign write_o = a1_valid_q && (allocate || refresh);
  assign write_bank_o = {a1_req_q.side, a1_req_q.tile.col[0], a1_req_q.tile.row[0]};
  assign write_set_o = a1_req_q.set;
  assign claim_o = allocate;
  assign claim_way_o = victim;

  assign fill_valid_o = allocate;
  assign fill_o = '{
          tag: free_tag_i,
          tile: a1_req_q.tile,
          loc: '{bank: write_bank_o, set: write_set_o, way: victim},
          prefetch: a1_prefetch_q
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q <= '0;
    end else if (allocate) begin
      turn_q <= turn_q + 1'b1;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `FRC_ASSERT(OneMatch, a1_valid_q |-> $onehot0(match))
  `FRC_ASSERT(VictimNotPending, allocate |-> !pending_i[victim])
  `FRC_ASSERT(VictimNotPinned, allocate |-> !held[victim])
  `FRC_ASSERT(NoSameSetInTurn, accept |-> !same_set)
  `FRC_ASSERT(ParkOnlyEmpty, park |-> !parked_q || parked_take)
  `FRC_COVER(TouchTakesCurrent, allocate && a1_touch_q && current[victim])
  `FRC_COVER(TouchTakesPastRank, allocate && a1_touch_q && past_rank[victim] && unread != '0)
  `FRC_COVER(TouchTakesAhead, allocate && a1_touch_q && ahead[victim])
  `FRC_ASSERT_INIT(FourWays, Ways == 4)
  `FRC_ASSERT(VictimWhenChosen, a1_valid_q |-> have_victim == (choice != '0))
  `FRC_ASSERT(TouchUnreadLast, allocate && a1_touch_q && unread[victim] |-> past_rank == '0)
  `FRC_ASSERT(TouchOldest,
              allocate && a1_touch_q && unread[victim] |-> (valid_i & free & ~unread) == '0)
  `FRC_COVER(TouchFindsLine, pin_o && present)
  `FRC_COVER(WalkParked, park)
  `FRC_COVER(ThreePinned, a1_valid_q && a1_touch_q && !present && !pin_room)
  `FRC_ASSERT(PrefetchKeepsRows, allocate && a1_prefetch_q |-> empty[victim] || consumed[victim])
  `FRC_ASSERT(DemandFirst, prefetch_ready_o |-> !demand_any)
  `FRC_ASSERT(TagFree, allocate |-> free_count_i != '0)
  `FRC_ASSERT(AheadIsPrefetch, a1_valid_q && a1_ahead_q |-> a1_prefetch_q)
  `FRC_ASSERT(AheadKept, allocate && a1_prefetch_q |-> !ahead[victim])
  `FRC_COVER(DemandTakesLater, allocate && !a1_prefetch_q && later[victim])
  `FRC_COVER(DemandTakesCurrent, allocate && !a1_prefetch_q && current[victim])
  `FRC_COVER(DemandTakesAhead, allocate && !a1_prefetch_q && ahead[victim])
  `FRC_COVER(AheadPresent, a1_valid_q && a1_ahead_q && present)
  `FRC_COVER(PrefetchDropped, a1_valid_q && a1_prefetch_q && !present && !have_victim)
  `FRC_COVER(DemandWaitsPending, a1_valid_q && !a1_prefetch_q && !present && pending_i == '1)

endmodule
