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
    input  logic             block_i,
    output logic             idle_o,

    // demand misses, one tile at a time per port
    input  logic              [NumPorts-1:0] demand_valid_i,
    output logic              [NumPorts-1:0] demand_ready_o,
    input  frc_cache_lookup_t [NumPorts-1:0] demand_i,

    // prefetches
    input  logic              prefetch_valid_i,
    output logic              prefetch_ready_o,
    input  frc_cache_lookup_t prefetch_i,
    input  frc_tile_row_t     prefetch_row_i,
    input  logic              prefetch_ahead_i,

    // tag read, result one cycle later
    output logic                        read_o,
    output frc_cache_tbank_t            read_bank_o,
    output frc_cache_set_t              read_set_o,
    input  frc_cache_tag_t   [Ways-1:0] tag_i,
    input  logic             [Ways-1:0] valid_i,
    input  logic             [Ways-1:0] pending_i,

    // tag write
    output logic                        write_o,
    output frc_cache_tbank_t            write_bank_o,
    output frc_cache_set_t              write_set_o,
    output frc_cache_tag_t   [Ways-1:0] write_tag_o,
    output logic                        claim_o,
    output frc_cache_way_t              claim_way_o,

    // fill engine
    input  logic            [TagBits:0] free_count_i,
    input  frc_tag_t                    free_tag_i,
    output logic                        fill_valid_o,
    output frc_cache_fill_t             fill_o
);

  // Prefetches leave this many fill tags to demand misses.
  localparam int unsigned DemandTags = 4;
  localparam int unsigned PortBits = NumPorts > 1 ? $clog2(NumPorts) : 1;

  typedef logic [PortBits-1:0] port_t;

  // ==========================================================================
  // Request choice
  // ==========================================================================
  logic              a1_valid_q;
  frc_cache_lookup_t a1_req_q;
  logic              a1_prefetch_q;
  logic              a1_ahead_q;
  frc_tile_row_t     a1_row_q;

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

  // The tag count seen here does not yet include an allocation in A1.
  assign prefetch_ok = prefetch_valid_i && 32'(free_count_i) > DemandTags + 32'(a1_valid_q);
  assign accept      = !block_i && (demand_any || prefetch_ok);
  assign chosen      = demand_any ? demand_i[demand_port] : prefetch_i;

  always_comb begin
    demand_ready_o = '0;
    if (!block_i && demand_any) begin
      demand_ready_o[demand_port] = 1'b1;
    end
  end

  assign prefetch_ready_o = !block_i && !demand_any && prefetch_ok;

  assign read_o           = accept;
  assign read_bank_o      = {chosen.side, chosen.tile.col[0], chosen.tile.row[0]};
  assign read_set_o       = chosen.set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a1_valid_q <= 1'b0;
      rr_q       <= '0;
    end else begin
      a1_valid_q <= accept;
      if (accept && demand_any) begin
        rr_q <= (int'(demand_port) == NumPorts - 1) ? '0 : demand_port + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      a1_req_q      <= chosen;
      a1_prefetch_q <= !demand_any;
      a1_ahead_q    <= !demand_any && prefetch_ahead_i;
      a1_row_q      <= demand_any ? cur_row_i : prefetch_row_i;
    end
  end

  assign idle_o = !a1_valid_q;

  // ==========================================================================
  // Line classes
  // ==========================================================================
  // A line is consumed when it was reserved for a block row the interpolator
  // has passed, or in another frame. Lines of the current row and of later
  // rows are kept from prefetches, and a demand miss takes them last. Once
  // the frame scheduled next is being prefetched, its lines count as later
  // rows, and they become its rows 0 and 1 when it starts.
  frc_cache_frame_t            next_frame;
  frc_cache_frame_t            a1_frame;
  logic             [Ways-1:0] match;
  logic             [Ways-1:0] empty;
  logic             [Ways-1:0] consumed;
  logic             [Ways-1:0] later;
  logic             [Ways-1:0] current;
  logic             [Ways-1:0] ahead;
  logic             [Ways-1:0] of_next;
  logic             [Ways-1:0] stale;

  assign next_frame = cur_frame_i + 1'b1;
  assign a1_frame   = a1_ahead_q ? next_frame : cur_frame_i;

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      logic same_frame;
      same_frame  = tag_i[w].frame == cur_frame_i;
      of_next[w]  = tag_i[w].frame == next_frame;
      ahead[w]    = valid_i[w] && next_open_i && of_next[w];
      match[w]    = (valid_i[w] || pending_i[w]) && tag_i[w].tile == a1_req_q.tile;
      empty[w]    = !valid_i[w] && !pending_i[w];
      consumed[w] = valid_i[w] && !ahead[w] && (!same_frame || tag_i[w].use_row < cur_row_i);
      later[w]    = valid_i[w] && (ahead[w] || (same_frame && tag_i[w].use_row > cur_row_i));
      current[w]  = valid_i[w] && same_frame && tag_i[w].use_row == cur_row_i;
      stale[w]    = tag_i[w].frame != a1_frame || tag_i[w].use_row < a1_row_q;
    end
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

  always_comb begin
    if (empty != '0) begin
      choice = first_from(empty, turn_q);
    end else if (consumed != '0) begin
      choice = first_from(consumed, turn_q);
    end else if (a1_prefetch_q) begin
      choice = '0;
    end else if (later != '0) begin
      choice = first_from(later, turn_q);
    end else begin
      choice = first_from(current, turn_q);
    end

    have_victim = choice != '0;
    victim      = '0;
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
  logic keep_ahead;
  logic refresh;
  logic tag_ok;
  logic allocate;

  assign present = match != '0;
  assign keep_ahead = !a1_ahead_q && next_open_i && (match & of_next) != '0;
  assign refresh = present && !keep_ahead && (match & stale) != '0;
  assign tag_ok = a1_prefetch_q ? 32'(free_count_i) > DemandTags : free_count_i != '0;
  assign allocate = a1_valid_q && !present && have_victim && tag_ok;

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
  `FRC_ASSERT(PrefetchKeepsRows, allocate && a1_prefetch_q |-> empty[victim] || consumed[victim])
  `FRC_ASSERT(DemandFirst, prefetch_ready_o |-> !demand_any)
  `FRC_ASSERT(TagFree, allocate |-> free_count_i != '0)
  `FRC_ASSERT(AheadWhileOpen, a1_valid_q && a1_ahead_q |-> a1_prefetch_q && next_open_i)
  `FRC_ASSERT(AheadKept, allocate && a1_prefetch_q |-> !ahead[victim])
  `FRC_COVER(DemandTakesLater, allocate && !a1_prefetch_q && later[victim])
  `FRC_COVER(DemandTakesCurrent, allocate && !a1_prefetch_q && current[victim])
  `FRC_COVER(DemandTakesAhead, allocate && !a1_prefetch_q && ahead[victim])
  `FRC_COVER(AheadPresent, a1_valid_q && a1_ahead_q && present)
  `FRC_COVER(PrefetchDropped, a1_valid_q && a1_prefetch_q && !present && !have_victim)
  `FRC_COVER(DemandWaitsPending, a1_valid_q && !a1_prefetch_q && !present && pending_i == '1)

endmodule
