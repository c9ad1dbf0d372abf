// ============================================================================
// frc_cache_alloc_fv.sv : allocator victim, set and progress properties
// ============================================================================

`include "frc_assert.svh"

module frc_cache_alloc_fv
  import frc_pkg::*;
  import frc_mem_pkg::*;
  import frc_cache_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic [511:0] choice_i
);

  localparam int unsigned NumPorts = 2;
  localparam int unsigned DemandTags = 4;
  localparam int unsigned WaitBits = 3;
  localparam int unsigned MaxWait = 2 * NumPorts - 1;
  localparam int unsigned MaxPinnedLines = 3;

  typedef logic [WaitBits-1:0] wait_t;

  // ==========================================================================
  // Free choices
  // ==========================================================================
  typedef struct packed {
    logic [NumPorts-1:0]              demand_valid;
    frc_cache_lookup_t [NumPorts-1:0] demand;
    logic [NumPorts-1:0]              demand_touch;
    logic [NumPorts-1:0][1:0]         demand_rank;
    logic                             prefetch_valid;
    frc_cache_lookup_t                prefetch;
    frc_tile_row_t                    prefetch_row;
    logic                             block;
    frc_tile_row_t                    cur_row;
    frc_cache_frame_t                 cur_frame;
    logic                             next_open;
    logic                             prefetch_ahead;
    logic                             prefetch_wait;
    logic                             wait_drop;
    logic [2:0]                       frame_start;
    logic [2:0]                       motion_start;
    logic [Ways-1:0]                  pinned;
    logic [Ways-1:0][1:0]             line;
    logic                             hit;
    frc_cache_way_t                   hit_way;
    frc_tile_t [Ways-1:0]             tile;
    logic [Ways-1:0][1:0]             row_near;
    logic [Ways-1:0][1:0]             row_delta;
    frc_tile_row_t [Ways-1:0]         row_free;
    frc_cache_frame_t [Ways-1:0]      frame;
    logic [TagBits:0]                 free_count;
    frc_tag_t                         free_tag;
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
  // Request recorded at acceptance
  // ==========================================================================
  logic next_open_q;
  logic prefetch_ahead;
  logic prefetch_wait;
  logic frame_start;
  logic motion_start;

  logic                             read;
  frc_cache_tbank_t                 read_bank;
  frc_cache_set_t                   read_set;
  logic              [NumPorts-1:0] demand_ready;
  logic                             prefetch_ready;
  logic                             req_valid_q;
  logic                             req_prefetch_q;
  logic                             req_touch_q;
  frc_tile_row_t                    req_rank_q;
  frc_tile_row_t                    chosen_rank;
  frc_cache_lookup_t                req_q;
  frc_cache_lookup_t                chosen;
  logic                             chosen_touch;
  logic                             chosen_prefetch;
  logic                             walk_valid_q;
  frc_cache_lookup_t                walk_q;
  logic                             reoffer;

  // A read with no request taken is the waiting walk request offered again.
  assign reoffer = read && demand_ready == '0 && !prefetch_ready;

  always_comb begin
    chosen          = reoffer ? walk_q : pick.prefetch;
    chosen_touch    = 1'b0;
    chosen_rank     = '0;
    chosen_prefetch = prefetch_ready || reoffer;
    for (int port = 0; port < NumPorts; port++) begin
      if (demand_ready[port]) begin
        chosen       = pick.demand[port];
        chosen_touch = pick.demand_touch[port];
        chosen_rank  = frc_tile_row_t'(pick.demand_rank[port]);
      end
    end
  end

  // The walk request last taken, which is the one that waits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_valid_q <= 1'b0;
      walk_q       <= '0;
    end else if (prefetch_ready && prefetch_wait) begin
      walk_valid_q <= 1'b1;
      walk_q       <= pick.prefetch;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else begin
      req_valid_q <= read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read) begin
      req_q          <= chosen;
      req_prefetch_q <= chosen_prefetch;
      req_touch_q    <= chosen_touch && !motion_start;
      req_rank_q     <= chosen_rank;
    end
  end

  // ==========================================================================
  // Set contents returned for the request
  // ==========================================================================
  // At most one way holds the requested tile, as the tag array keeps it.
  // Rows are drawn near the current row so every line class occurs.
  frc_cache_tag_t [Ways-1:0] tag;
  logic           [Ways-1:0] valid;
  logic           [Ways-1:0] pending;
  logic           [Ways-1:0] pinned_raw;
  logic           [Ways-1:0] pinned;

  // Only a valid or pending line is pinned, never more than three lines of a
  // set, and none right after a frame start of the motion path.
  logic motion_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      motion_q <= 1'b0;
    end else begin
      motion_q <= motion_start;
    end
  end

  assign pinned_raw = (motion_q || motion_start) ? '0 : pick.pinned & (valid | pending);
  assign pinned     = $countones(pinned_raw) == Ways ? (pinned_raw & ~Ways'(1)) : pinned_raw;

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      valid[w] = pick.line[w] == 2'd1 || pick.line[w] == 2'd3;
      pending[w] = pick.line[w] == 2'd2;
      tag[w].tile = pick.tile[w];
      if (pick.hit && pick.hit_way == frc_cache_way_t'(w)) begin
        tag[w].tile = req_q.tile;
      end else if (pick.tile[w] == req_q.tile) begin
        tag[w].tile.col = ~req_q.tile.col;
      end
      unique case (pick.row_near[w])
        2'd0: tag[w].use_row = pick.row_free[w];
        default: tag[w].use_row = pick.cur_row + frc_tile_row_t'(pick.row_delta[w]) - 1'b1;
      endcase
      tag[w].frame = pick.frame[w];
    end
  end

  logic [TagBits:0] free_count;

  assign free_count = (32'(pick.free_count) > CacheTags) ? (TagBits + 1)'(CacheTags)
                                                          : pick.free_count;

  // Prefetches for the frame scheduled next come only while that frame is
  // open, and it stays open for the cycle after such a prefetch is taken.
  logic ahead_taken;

  assign prefetch_ahead = pick.prefetch_ahead && next_open_q;
  assign ahead_taken    = prefetch_ready && prefetch_ahead;
  assign prefetch_wait  = pick.prefetch_wait && prefetch_ahead;
  assign frame_start    = pick.frame_start == '1;
  assign motion_start   = pick.motion_start == '1 || frame_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_open_q <= 1'b0;
    end else begin
      next_open_q <= pick.next_open || ahead_taken;
    end
  end

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                        idle;
  logic                        write;
  frc_cache_tbank_t            write_bank;
  frc_cache_set_t              write_set;
  frc_cache_tag_t   [Ways-1:0] write_tag;
  logic                        claim;
  frc_cache_way_t              claim_way;
  logic                        pin;
  frc_cache_way_t              pin_way;
  logic             [NumPorts-1:0] result_pinned;
  logic                        parked;
  frc_buf_t                    parked_buf;
  logic                        a1_valid;
  frc_buf_t                    a1_buf;
  logic                        fill_valid;
  frc_cache_fill_t             fill;
  frc_tile_row_t    [NumPorts-1:0] demand_rank;

  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      demand_rank[port] = frc_tile_row_t'(pick.demand_rank[port]);
    end
  end

  frc_cache_alloc #(
      .NumPorts(NumPorts)
  ) u_alloc (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cur_row_i       (pick.cur_row),
      .cur_frame_i     (pick.cur_frame),
      .next_open_i     (next_open_q),
      .frame_start_i   (frame_start),
      .motion_start_i  (motion_start),
      .block_i         (pick.block),
      .idle_o          (idle),
      .demand_valid_i  (pick.demand_valid),
      .demand_ready_o  (demand_ready),
      .demand_i        (pick.demand),
      .demand_touch_i  (pick.demand_touch),
      .demand_rank_i   (demand_rank),
      .result_pinned_o (result_pinned),
      .prefetch_valid_i(pick.prefetch_valid),
      .prefetch_ready_o(prefetch_ready),
      .prefetch_i      (pick.prefetch),
      .prefetch_row_i  (pick.prefetch_row),
      .prefetch_ahead_i(prefetch_ahead),
      .prefetch_wait_i (prefetch_wait),
      .wait_drop_i     (pick.wait_drop),
      .parked_o        (parked),
      .parked_buf_o    (parked_buf),
      .a1_valid_o      (a1_valid),
      .a1_buf_o        (a1_buf),
      .read_o          (read),
      .read_bank_o     (read_bank),
      .read_set_o      (read_set),
      .tag_i           (tag),
      .valid_i         (valid),
      .pending_i       (pending),
      .pinned_i        (pinned),
      .pin_inc_i       ('0),
      .pin_inc_loc_i   ('0),
      .write_o         (write),
      .write_bank_o    (write_bank),
      .write_set_o     (write_set),
      .write_tag_o     (write_tag),
      .claim_o         (claim),
      .claim_way_o     (claim_way),
      .pin_o           (pin),
      .pin_way_o       (pin_way),
      .free_count_i    (free_count),
      .free_tag_i      (pick.free_tag),
      .fill_valid_o    (fill_valid),
      .fill_o          (fill)
  );

  // ==========================================================================
  // Reference classification
  // ==========================================================================
  logic             [Ways-1:0] present;
  logic             [Ways-1:0] spare;
  logic                        any_free_way;
  frc_cache_tbank_t            req_bank;
  frc_cache_tbank_t            chosen_bank;
  logic                        demand_miss;
  logic                        touch_miss;
  logic                        touch_hit;
  logic             [Ways-1:0] raise;
  logic                        pin_room;
  logic                        others_kept;

  // A line is spare when it is empty or reserved for a row the consumer has
  // passed. Lines prefetched for the frame scheduled next are not spare
  // while that frame is being prefetched.
  always_comb begin
    others_kept = 1'b1;
    for (int w = 0; w < Ways; w++) begin
      logic ahead;
      ahead = next_open_q && tag[w].frame == pick.cur_frame + 1'b1;
      present[w] = (valid[w] || pending[w]) && tag[w].tile == req_q.tile;
      raise[w]   = tag[w].frame != pick.cur_frame || tag[w].use_row < req_rank_q;
      spare[w]   = (!valid[w] && !pending[w])
                   || (valid[w] && !ahead && (tag[w].frame != pick.cur_frame
                                              || tag[w].use_row < pick.cur_row));
      if (frc_cache_way_t'(w) != claim_way && write_tag[w] != tag[w]) begin
        others_kept = 1'b0;
      end
    end
  end

  assign any_free_way = (~pending & ~pinned) != '0;
  assign req_bank     = {req_q.side, req_q.tile.col[0], req_q.tile.row[0]};
  assign chosen_bank  = {chosen.side, chosen.tile.col[0], chosen.tile.row[0]};
  assign demand_miss  = req_valid_q && !req_prefetch_q && present == '0;
  assign touch_miss   = demand_miss && req_touch_q && !motion_start;
  assign touch_hit    = req_valid_q && !req_prefetch_q && req_touch_q && !motion_start
                        && (present & raise) != '0;
  assign pin_room     = $countones(pinned) < MaxPinnedLines;

  // Unblocked cycles a demand waits for its grant. The request being decided
  // and the other port's miss can go first, and an allocation in the same set
  // as the one before is decided a cycle later, so three cycles at most.
  wait_t [NumPorts-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int port = 0; port < NumPorts; port++) begin
        if (!pick.demand_valid[port] || demand_ready[port]) begin
          wait_q[port] <= '0;
        end else if (!pick.block && wait_q[port] != '1) begin
          wait_q[port] <= wait_q[port] + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
`ifdef FORMAL
  ClaimNotPending :
  assert property (@(posedge clk_i) !claim || !pending[claim_way]);

  ClaimAbsent :
  assert property (@(posedge clk_i) !claim || present == '0);

  ClaimSetThatAsked :
  assert property (@(posedge clk_i)
      !claim || (fill_valid && write && req_valid_q && write_bank == req_bank
                 && write_set == req_q.set && fill.loc.bank == req_bank
                 && fill.loc.set == req_q.set && fill.loc.way == claim_way
                 && fill.tile == req_q.tile && fill.tag == pick.free_tag
                 && fill.prefetch == req_prefetch_q && write_tag[claim_way].tile == req_q.tile
                 && others_kept));

  ClaimUnpinned :
  assert property (@(posedge clk_i) !claim || !pinned[claim_way]);

  PinHoldsTile :
  assert property (@(posedge clk_i)
      !pin || (req_valid_q && req_touch_q
               && ((claim && pin_way == claim_way) || (!claim && present[pin_way]))));

  ThreeLinesPinned :
  assert property (@(posedge clk_i) !pin || pinned[pin_way] || pin_room);

  TouchProgress :
  assert property (@(posedge clk_i)
      !(touch_miss && any_free_way && pin_room && free_count != '0) || (claim && pin));

  TouchHitPins :
  assert property (@(posedge clk_i)
      !(touch_hit && (pin_room || (present & pinned) != '0)) || (pin && !claim));

  FillOnlyClaimed :
  assert property (@(posedge clk_i) fill_valid == claim);

  PrefetchSparesRows :
  assert property (@(posedge clk_i) !(claim && req_prefetch_q) || spare[claim_way]);

  PrefetchLeavesTags :
  assert property (@(posedge clk_i) !(claim && req_prefetch_q) || 32'(free_count) > DemandTags);

  ClaimNeedsTag :
  assert property (@(posedge clk_i) !claim || free_count != '0);

  DemandProgress :
  assert property (@(posedge clk_i)
      !(demand_miss && !req_touch_q && any_free_way && free_count != '0) || claim);

  DemandGrant :
  assert property (@(posedge clk_i)
      !rst_ni || (32'(wait_q[0]) <= MaxWait && 32'(wait_q[1]) <= MaxWait));

  DemandFirst :
  assert property (@(posedge clk_i) !prefetch_ready || pick.demand_valid == '0);

  ReadTheAskingSet :
  assert property (@(posedge clk_i)
      !read || (read_bank == chosen_bank && read_set == chosen.set && !pick.block
                && $countones(
      {demand_ready, prefetch_ready}
  ) <= 1 && (!reoffer || (walk_valid_q && parked))));

  CoverDemandTakesLater :
  cover property (@(posedge clk_i)
      claim && !req_prefetch_q && valid[claim_way] && tag[claim_way].frame == pick.cur_frame
      && tag[claim_way].use_row > pick.cur_row);

  CoverPrefetchClaim :
  cover property (@(posedge clk_i) claim && req_prefetch_q);
`else
  `FRC_ASSERT(ClaimNotPending, claim |-> !pending[claim_way])
  `FRC_ASSERT(ClaimAbsent, claim |-> present == '0)
  `FRC_ASSERT(
      ClaimSetThatAsked,
      claim |-> fill_valid && write && req_valid_q && write_bank == req_bank && write_set == req_q.set && fill.loc.bank == req_bank && fill.loc.set == req_q.set && fill.loc.way == claim_way && fill.tile == req_q.tile && fill.tag == pick.free_tag && fill.prefetch == req_prefetch_q && write_tag[claim_way].tile == req_q.tile && others_kept)
  `FRC_ASSERT(ClaimUnpinned, claim |-> !pinned[claim_way])
  `FRC_ASSERT(PinHoldsTile,
              pin |-> req_valid_q && req_touch_q && ((claim && pin_way == claim_way) || (!claim && present[pin_way])))
  `FRC_ASSERT(ThreeLinesPinned, pin |-> pinned[pin_way] || pin_room)
  `FRC_ASSERT(TouchProgress, touch_miss && any_free_way && pin_room && free_count != '0 |-> claim && pin)
  `FRC_ASSERT(TouchHitPins, touch_hit && (pin_room || (present & pinned) != '0) |-> pin && !claim)
  `FRC_ASSERT(FillOnlyClaimed, fill_valid == claim)
  `FRC_ASSERT(PrefetchSparesRows, claim && req_prefetch_q |-> spare[claim_way])
  `FRC_ASSERT(PrefetchLeavesTags, claim && req_prefetch_q |-> 32'(free_count) > DemandTags)
  `FRC_ASSERT(ClaimNeedsTag, claim |-> free_count != '0)
  `FRC_ASSERT(DemandProgress, demand_miss && !req_touch_q && any_free_way && free_count != '0 |-> claim)
  `FRC_ASSERT(DemandGrant, 32'(wait_q[0]) <= MaxWait && 32'(wait_q[1]) <= MaxWait)
  `FRC_ASSERT(DemandFirst, prefetch_ready |-> pick.demand_valid == '0)
  `FRC_ASSERT(ReadTheAskingSet,
              read |-> read_bank == chosen_bank && read_set == chosen.set && !pick.block && $onehot0
              ({demand_ready, prefetch_ready}) && (!reoffer || (walk_valid_q && parked)))
  `FRC_COVER(
      CoverDemandTakesLater,
      claim && !req_prefetch_q && valid[claim_way] && tag[claim_way].frame == pick.cur_frame && tag[claim_way].use_row > pick.cur_row)
  `FRC_COVER(CoverPrefetchClaim, claim && req_prefetch_q)

  // ==========================================================================
  // Simulation reach
  // ==========================================================================
  // A run that never meets the antecedents has checked nothing, so the
  // cases are counted and an empty count fails the run.
  int unsigned seen_demand_later;
  int unsigned seen_prefetch_claim;
  int unsigned seen_progress;
  int unsigned seen_touch_pinned;
  int unsigned seen_reoffer;

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      if (claim && !req_prefetch_q && valid[claim_way] && tag[claim_way].frame == pick.cur_frame
          && tag[claim_way].use_row > pick.cur_row) begin
        seen_demand_later <= seen_demand_later + 1;
      end
      if (claim && req_prefetch_q) begin
        seen_prefetch_claim <= seen_prefetch_claim + 1;
      end
      if (demand_miss && !req_touch_q && any_free_way && free_count != '0) begin
        seen_progress <= seen_progress + 1;
      end
      if (claim && pin && pinned != '0) begin
        seen_touch_pinned <= seen_touch_pinned + 1;
      end
      if (reoffer) begin
        seen_reoffer <= seen_reoffer + 1;
      end
    end
  end

  final begin
    $display("%m: %0d demand claims of later rows, %0d prefetch claims, %0d demand misses",
             seen_demand_later, seen_prefetch_claim, seen_progress);
    $display("%m: %0d touch claims beside pinned lines, %0d walk requests offered again",
             seen_touch_pinned, seen_reoffer);
    if (seen_demand_later == 0 || seen_prefetch_claim == 0 || seen_progress == 0
        || seen_touch_pinned == 0 || seen_reoffer == 0) begin
      $error("%m: a checked case never occurred");
    end
  end
`endif

endmodule
