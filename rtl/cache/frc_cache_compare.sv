// ============================================================================
// frc_cache_compare.sv : tag compare and miss hand-over of a tile port
// ============================================================================

`include "frc_assert.svh"

module frc_cache_compare
  import frc_pkg::*;
  import frc_cache_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input frc_cache_frame_t cur_frame_i,
    input logic             motion_start_i,

    // entries of the port
    input frc_tile_op_e                    op_i    [TileTags],
    input frc_tile_row_t                   rank_i  [TileTags],
    input frc_tile_t                       tile_i  [TileTags],
    input frc_cache_tbank_t                bank_i  [TileTags],
    input frc_cache_set_t                  set_i   [TileTags],
    input logic             [TileTags-1:0] pinned_i,
    input logic             [TileTags-1:0] alloc_i,

    // entry granted a tag lookup
    input logic          lookup_take_i,
    input frc_tile_tag_t lookup_tag_i,
    input logic          lookup_blocked_i,

    // set read for it
    input frc_cache_tag_t [Ways-1:0] line_tag_i,
    input logic           [Ways-1:0] line_valid_i,
    input logic           [Ways-1:0] line_pending_i,
    input logic           [Ways-1:0] line_bad_i,
    input logic           [Ways-1:0] line_pinned_i,

    // pins counted in this cycle by either port or the allocator
    input logic           [TilePorts-1:0] pin_seen_i,
    input frc_cache_loc_t [TilePorts-1:0] pin_seen_loc_i,
    input logic                           alloc_pin_i,
    input frc_cache_loc_t                 alloc_pin_loc_i,

    // fill landed, and set the allocator decides on in this cycle
    input logic             done_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // A landed fill wakes a compare of its set, whatever the way.
    input frc_cache_loc_t   done_loc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic             decide_i,
    input frc_cache_tbank_t decide_bank_i,
    input frc_cache_set_t   decide_set_i,

    // result
    output logic             valid_o,
    output frc_tile_tag_t    tag_o,
    output frc_tile_t        tile_o,
    output frc_cache_tbank_t bank_o,
    output frc_cache_set_t   set_o,
    output logic             touch_o,
    output frc_cache_way_t   way_o,
    output logic             present_o,
    output logic             hit_o,
    output logic             bad_o,
    output logic             pin_o,
    output logic             read_o,
    output logic             answer_o,
    output logic             retry_o,
    output logic             wait_o,
    output logic             landed_o,

    // pin taken, registered
    output logic           pin_inc_o,
    output frc_cache_loc_t pin_inc_loc_o,

    // misses and raises to the allocator
    output logic              alloc_valid_o,
    input  logic              alloc_ready_i,
    output frc_cache_lookup_t alloc_o,
    output logic              alloc_touch_o,
    output frc_tile_row_t     alloc_rank_o,

    // entries moved on by the hand-over
    output logic          alloc_load_o,
    output frc_tile_tag_t alloc_pick_o,
    output logic          alloc_taken_o,
    output frc_tile_tag_t alloc_tag_o,
    output logic          placed_o,
    output frc_tile_tag_t placed_tag_o
);

  // ==========================================================================
  // Lookup result
  // ==========================================================================
  logic             cmp_valid_q;
  frc_tile_tag_t    cmp_tag_q;
  frc_tile_t        cmp_tile_q;
  frc_cache_tbank_t cmp_bank_q;
  frc_cache_set_t   cmp_set_q;
  logic             cmp_touch_q;
  logic             cmp_pinned_q;
  frc_tile_row_t    cmp_rank_q;
  logic             cmp_blocked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_valid_q <= 1'b0;
    end else begin
      cmp_valid_q <= lookup_take_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_take_i) begin
      cmp_tag_q     <= lookup_tag_i;
      cmp_tile_q    <= tile_i[lookup_tag_i];
      cmp_bank_q    <= bank_i[lookup_tag_i];
      cmp_set_q     <= set_i[lookup_tag_i];
      cmp_touch_q   <= op_i[lookup_tag_i] == TileTouch;
      cmp_pinned_q  <= pinned_i[lookup_tag_i];
      cmp_rank_q    <= rank_i[lookup_tag_i];
      cmp_blocked_q <= lookup_blocked_i;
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
  logic [Ways-1:0] cmp_pinned_lines;
  logic            cmp_room;
  logic            cmp_blocked;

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

  // The allocator may claim a line of the set it decides on, so a compare in
  // that set pins nothing and the touch looks its tile up again.
  assign cmp_blocked = cmp_touch_q && (cmp_blocked_q || (decide_i && decide_bank_i == cmp_bank_q
                                                         && decide_set_i == cmp_set_q));

  assign pin_now = cmp_live && cmp_touch_q && !cmp_pinned_q && cmp_present && !cmp_raise
                   && cmp_room && !cmp_blocked;
  assign cmp_holds = cmp_pinned_q || pin_now;

  assign valid_o = cmp_valid_q;
  assign tag_o = cmp_tag_q;
  assign tile_o = cmp_tile_q;
  assign bank_o = cmp_bank_q;
  assign set_o = cmp_set_q;
  assign touch_o = cmp_touch_q;
  assign way_o = cmp_way;
  assign present_o = cmp_present;
  assign hit_o = cmp_hit;
  assign bad_o = cmp_bad;
  assign pin_o = pin_now;
  assign retry_o = cmp_touch_q && !cmp_pinned_q && cmp_blocked;
  assign read_o = cmp_live && !cmp_touch_q && cmp_hit;
  assign answer_o = cmp_live && cmp_touch_q && cmp_holds && cmp_hit;
  assign wait_o = cmp_present && (!cmp_touch_q || cmp_holds);
  assign landed_o = cmp_landed;

  // ==========================================================================
  // Pin taken, registered
  // ==========================================================================
  logic           pin_inc_q;
  frc_cache_loc_t pin_inc_loc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pin_inc_q <= 1'b0;
    end else begin
      pin_inc_q <= pin_now;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pin_now) begin
      pin_inc_loc_q <= '{bank: cmp_bank_q, set: cmp_set_q, way: cmp_way};
    end
  end

  assign pin_inc_o     = pin_inc_q;
  assign pin_inc_loc_o = pin_inc_loc_q;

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
  assign alloc_pick  = frc_cache_pick_tag(alloc_i, alloc_turn_q);
  assign alloc_load  = alloc_i != '0 && (!alloc_valid_q || alloc_ready_i || alloc_drop);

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
      alloc_touch_q <= op_i[alloc_pick] == TileTouch;
      alloc_rank_o  <= rank_i[alloc_pick];
      alloc_o.tile  <= tile_i[alloc_pick];
      alloc_o.side  <= bank_i[alloc_pick][TagBankBits-1];
      alloc_o.set   <= set_i[alloc_pick];
    end
    if (alloc_taken) begin
      placed_tag_q <= alloc_tag_q;
    end
  end

  assign alloc_valid_o = alloc_valid_q;
  assign alloc_touch_o = alloc_touch_q;
  assign alloc_load_o  = alloc_load;
  assign alloc_pick_o  = alloc_pick;
  assign alloc_taken_o = alloc_taken;
  assign alloc_tag_o   = alloc_tag_q;
  assign placed_o      = placed_q;
  assign placed_tag_o  = placed_tag_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `FRC_ASSERT(PinnedTouchFinds, cmp_live && cmp_touch_q && cmp_pinned_q |-> cmp_present)
  `FRC_COVER(TouchPinnedAtOnce, pin_now && cmp_hit)
  `FRC_COVER(TouchRaised, cmp_live && cmp_touch_q && cmp_present && cmp_raise)

endmodule
