// ============================================================================
// frc_refine_plan.sv : tiles that each window of a step reads
// ============================================================================

`include "frc_assert.svh"

module frc_refine_plan
  import frc_pkg::*;
  import frc_refine_pkg::*;
(
    input logic       clk_i,
    // Assertions sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic       flush_i,
    input frc_coord_t width_i,
    input frc_coord_t height_i,

    // steps in bank order
    input  logic                           step_valid_i,
    output logic                           step_ready_o,
    input  frc_reach_t    [RefineSegs-1:0] step_reach_i,
    input  frc_tile_row_t                  step_rank_i,
    output logic                           next_bank_o,

    // tiles in read order
    output logic             slot_valid_o,
    output frc_refine_slot_t slot_o,
    output frc_tile_row_t    slot_rank_o,
    input  logic             slot_take_i,

    // window planned, with the number of its reads
    output logic            done_o,
    output logic            done_bank_o,
    output frc_seg_t        done_seg_o,
    output frc_slot_count_t done_count_o,

    // error marks of written tiles
    input logic                       mark_valid_i,
    input logic                       mark_bank_i,
    input frc_seg_t                   mark_seg_i,
    input logic     [WinQuarters-1:0] mark_quarters_i,
    input logic     [   WinParts-1:0] mark_parts_i,
    input logic                       mark_err_i,

    output logic [WinBanks-1:0][RefineSegs-1:0] bad_o
);

  localparam int unsigned Quarters = WinQuarters;
  localparam int unsigned Parts = WinParts;
  localparam int unsigned Slots = WinSlots;
  localparam int unsigned ExtColBits = LineBits - 5;
  localparam int unsigned ExtRowBits = LineBits - 3;

  typedef frc_slot_count_t count_t;

  // Tile coordinates of the extended picture, negative or past the last
  // tile where the reach leaves the picture
  typedef logic signed [ExtColBits-1:0] ext_col_t;
  typedef logic signed [ExtRowBits-1:0] ext_row_t;

  // Held area of a window. Every quarter of lines row_lo..row_hi (tile
  // rows, one per quarter) holds columns col_lo..col_hi. Part 0 is the
  // tile column of col_lo and part 1 the one after it.
  typedef struct packed {
    logic                                 valid;
    frc_line_t                            col_lo;
    frc_line_t                            col_hi;
    ext_row_t                             row_lo;
    ext_row_t                             row_hi;
    logic [WinQuarters-1:0][WinParts-1:0] bad;
    logic [WinQuarters-1:0][WinParts-1:0] used;
  } hold_t;

  // Plan of one window between its two stages
  typedef struct packed {
    logic                                 valid;
    logic                                 bank;
    frc_seg_t                             seg;
    frc_tile_row_t                        rank;
    ext_col_t                             col_tile;
    logic                                 two;
    ext_row_t                             row_lo;
    ext_row_t                             row_hi;
    logic [Quarters-1:0]                  row_on;
    logic [Quarters-1:0]                  kept;
    logic [Parts-1:0]                     need_kept;
    frc_line_t                            avail_lo;
    frc_line_t                            avail_hi;
    frc_line_t                            col_cap;
    logic [WinQuarters-1:0][WinParts-1:0] bad;
  } plan_t;

  // ==========================================================================
  // Picture limits
  // ==========================================================================
  // The limits follow the picture size one cycle late. The size is held for
  // the frame from the second cycle after a frame start, and the first step
  // of a frame reaches the second stage several cycles after that.
  ext_col_t last_col_q;
  ext_row_t last_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_col_q <= '0;
      last_row_q <= '0;
    end else begin
      last_col_q <= ext_col_t'(width_i >> 5) - 1'b1;
      last_row_q <= ext_row_t'(height_i >> 3) - 1'b1;
    end
  end

  function automatic frc_tile_col_t clamp_col(ext_col_t col, ext_col_t last);
    if (col < 0) return '0;
    if (col > last) return frc_tile_col_t'(last);
    return frc_tile_col_t'(col);
  endfunction

  function automatic frc_tile_row_t clamp_row(ext_row_t row, ext_row_t last);
    if (row < 0) return '0;
    if (row > last) return frc_tile_row_t'(last);
    return frc_tile_row_t'(row);
  endfunction

  function automatic frc_refine_edge_e col_edge(ext_col_t col, ext_col_t last);
    if (col < 0) return EdgeFirst;
    if (col > last) return EdgeLast;
    return EdgeOwn;
  endfunction

  function automatic frc_refine_edge_e row_edge(ext_row_t row, ext_row_t last);
    if (row < 0) return EdgeFirst;
    if (row > last) return EdgeLast;
    return EdgeOwn;
  endfunction

  function automatic frc_line_t tile_start(ext_col_t col);
    return {col, 5'b00000};
  endfunction

  function automatic frc_line_t tile_end(ext_col_t col);
    return {col, 5'b11111};
  endfunction

  // ==========================================================================
  // Steps
  // ==========================================================================
  logic                           next_bank_q;
  logic                           step_valid_q;
  logic                           step_bank_q;
  frc_reach_t    [RefineSegs-1:0] step_reach_q;
  frc_tile_row_t                  step_rank_q;
  frc_seg_t                       seg_q;
  logic                           step_take;
  logic                           p1_go;
  logic                           p1_last;
  logic                           p2_go;
  hold_t                          hold_q       [WinBanks][RefineSegs];
  plan_t                          plan_q;
  plan_t                          plan;

  assign p1_last      = p1_go && seg_q == frc_seg_t'(RefineSegs - 1);
  assign step_ready_o = !flush_i && (!step_valid_q || p1_last);
  assign step_take    = step_valid_i && step_ready_o;
  assign next_bank_o  = next_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_bank_q  <= 1'b0;
      step_valid_q <= 1'b0;
      step_bank_q  <= 1'b0;
      step_reach_q <= '0;
      step_rank_q  <= '0;
      seg_q        <= '0;
    end else if (flush_i) begin
      next_bank_q  <= 1'b0;
      step_valid_q <= 1'b0;
      seg_q        <= '0;
    end else begin
      if (p1_go) begin
        seg_q <= seg_q + 1'b1;
        if (p1_last) begin
          step_valid_q <= 1'b0;
        end
      end
      if (step_take) begin
        next_bank_q  <= !next_bank_q;
        step_valid_q <= 1'b1;
        step_bank_q  <= next_bank_q;
        step_reach_q <= step_reach_i;
        step_rank_q  <= step_rank_i;
        seg_q        <= '0;
      end
    end
  end

  // ==========================================================================
  // Plan, first stage: reuse of the held area
  // ==========================================================================
  // The held columns are used again when they contain the reach or overlap
  // it at one end. Only rows held already take part, and new rows read
  // every tile column of the reach.

  always_comb begin
    frc_reach_t             reach;
    // The reach marks of the held area are not needed to plan.
    /* verilator lint_off UNUSEDSIGNAL */
    hold_t                  hold;
    /* verilator lint_on UNUSEDSIGNAL */
    ext_col_t               col_lo_tile;
    ext_col_t               col_hi_tile;
    ext_col_t               hold_tile;
    ext_col_t               after_tile;
    ext_col_t               before_tile;
    logic                   contained;
    logic                   right;
    logic                   left;
    logic                   any_kept;
    logic                   any_new;
    ext_row_t               row;
    logic       [Parts-1:0] shifted;

    reach = step_reach_q[seg_q];
    hold = hold_q[step_bank_q][seg_q];
    col_lo_tile = ext_col_t'(reach.col_lo >>> 5);
    col_hi_tile = ext_col_t'(reach.col_hi >>> 5);
    hold_tile = ext_col_t'(hold.col_lo >>> 5);
    after_tile = ext_col_t'((hold.col_hi + frc_line_t'(1)) >>> 5);
    before_tile = ext_col_t'((hold.col_lo - frc_line_t'(1)) >>> 5);

    contained = hold.valid && hold.col_lo <= reach.col_lo && reach.col_hi <= hold.col_hi;
    right  = hold.valid && hold.col_lo <= reach.col_lo && reach.col_lo <= hold.col_hi
             && hold.col_hi < reach.col_hi;
    left   = hold.valid && reach.col_lo < hold.col_lo && hold.col_lo <= reach.col_hi
             && reach.col_hi <= hold.col_hi;

    plan = '0;
    plan.valid = 1'b1;
    plan.bank = step_bank_q;
    plan.seg = seg_q;
    plan.rank = step_rank_q;
    plan.col_tile = col_lo_tile;
    plan.two = col_hi_tile != col_lo_tile;
    plan.row_lo = ext_row_t'(reach.line_lo >>> 3);
    plan.row_hi = ext_row_t'(reach.line_hi >>> 3);
    plan.col_cap = reach.col_lo + LineBits'(WinCols - 1);

    // Rows held already
    any_kept = 1'b0;
    any_new = 1'b0;
    for (int i = 0; i < Quarters; i++) begin
      row = plan.row_lo + ExtRowBits'(i);
      plan.row_on[i] = row <= plan.row_hi;
      plan.kept[i]   = plan.row_on[i] && (contained || right || left)
                       && hold.row_lo <= row && row <= hold.row_hi;
      any_kept = any_kept | plan.kept[i];
      any_new = any_new | (plan.row_on[i] && !plan.kept[i]);
    end

    // Tile columns that held rows still miss
    if (right) begin
      plan.need_kept = after_tile != col_hi_tile ? 2'b11 : (plan.two ? 2'b10 : 2'b01);
    end else if (left) begin
      plan.need_kept = before_tile == col_lo_tile ? 2'b01 : 2'b11;
    end else begin
      plan.need_kept = 2'b00;
    end

    // Columns that every row holds once the reads are in. Part 0 starts at
    // the tile column of the reach, so columns held further left are given
    // up.
    plan.avail_lo = tile_start(col_lo_tile);
    plan.avail_hi = tile_end(col_hi_tile);
    if (any_kept) begin
      if (!left && hold.col_lo > plan.avail_lo) begin
        plan.avail_lo = hold.col_lo;
      end
      if (!right && (!any_new || hold.col_hi < plan.avail_hi)) begin
        plan.avail_hi = hold.col_hi;
      end
    end

    // Error marks of the tiles kept, moved to the new parts
    shifted = '0;
    for (int i = 0; i < Quarters; i++) begin
      row = plan.row_lo + ExtRowBits'(i);
      if (plan.kept[i]) begin
        for (int part = 0; part < Parts; part++) begin
          shifted[part] = col_lo_tile + ext_col_t'(part) == hold_tile ? hold.bad[row[1:0]][0]
                        : col_lo_tile + ext_col_t'(part) == hold_tile + ext_col_t'(1) ? hold.bad[row[1:0]][1]
                        : 1'b0;
        end
        plan.bad[row[1:0]] = shifted;
      end
    end
  end

  // ==========================================================================
  // Plan, second stage: held area and requests
  // ==========================================================================
  frc_line_t                    new_hi;
  frc_line_t                    new_lo;
  frc_refine_slot_t [Slots-1:0] slots;
  hold_t                        hold_new;
  count_t                       slot_count;

  always_comb begin
    ext_row_t                           row            [Quarters];
    logic     [Quarters-1:0]            above;
    logic     [Quarters-1:0]            below;
    logic     [Quarters-1:0][Parts-1:0] need;
    logic     [   Parts-1:0]            need_above;
    logic     [   Parts-1:0]            need_below;
    logic     [Quarters-1:0]            quarters_above;
    logic     [Quarters-1:0]            quarters_below;
    logic                               merge;
    logic                               leader;
    logic     [   Parts-1:0]            group_need;
    logic     [Quarters-1:0]            group_quarters;
    ext_col_t                           col;

    new_hi = plan_q.avail_hi < plan_q.col_cap ? plan_q.avail_hi : plan_q.col_cap;
    new_lo = new_hi - LineBits'(WinCols - 1);
    if (plan_q.avail_lo > new_lo) begin
      new_lo = plan_q.avail_lo;
    end

    // Rows above or below the picture copy its edge line, so each side is
    // read once for all of its quarters.
    need_above     = '0;
    need_below     = '0;
    quarters_above = '0;
    quarters_below = '0;
    for (int i = 0; i < Quarters; i++) begin
      row[i]   = plan_q.row_lo + ExtRowBits'(i);
      above[i] = plan_q.row_on[i] && row[i] < 0;
      below[i] = plan_q.row_on[i] && row[i] > last_row_q;
      if (!plan_q.row_on[i]) begin
        need[i] = '0;
      end else if (plan_q.kept[i]) begin
        need[i] = plan_q.need_kept;
      end else begin
        need[i] = {plan_q.two, 1'b1};
      end
      if (above[i]) begin
        need_above                  = need_above | need[i];
        quarters_above[row[i][1:0]] = 1'b1;
      end
      if (below[i]) begin
        need_below                  = need_below | need[i];
        quarters_below[row[i][1:0]] = 1'b1;
      end
    end

    // Two tile columns on the same side outside the picture are one read.
    merge = plan_q.col_tile + ext_col_t'(1) < 0 || plan_q.col_tile > last_col_q;

    slots = '0;
    for (int i = 0; i < Quarters; i++) begin
      if (above[i]) begin
        leader         = i == 0;
        group_need     = need_above;
        group_quarters = quarters_above;
      end else if (below[i]) begin
        leader         = i == 0 || !below[i-1];
        group_need     = need_below;
        group_quarters = quarters_below;
      end else begin
        leader         = plan_q.row_on[i];
        group_need     = need[i];
        group_quarters = Quarters'(1) << row[i][1:0];
      end

      for (int part = 0; part < Parts; part++) begin
        frc_refine_slot_t slot;
        col                  = plan_q.col_tile + ext_col_t'(part);
        slot                 = '0;
        slot.row             = clamp_row(row[i], last_row_q);
        slot.col             = clamp_col(col, last_col_q);
        slot.target.bank     = plan_q.bank;
        slot.target.seg      = plan_q.seg;
        slot.target.quarters = group_quarters;
        slot.target.row_edge = row_edge(row[i], last_row_q);
        slot.target.col_edge = col_edge(col, last_col_q);
        if (merge) begin
          slot.valid        = leader && part == 0 && group_need != '0;
          slot.target.parts = group_need;
        end else begin
          slot.valid        = leader && group_need[part];
          slot.target.parts = Parts'(1) << part;
        end

        // Window columns of the parts, wrapping when both are written
        case (slot.target.parts)
          2'b01: begin
            slot.target.col_first = frc_win_col_t'(new_lo);
            slot.target.col_last  = ext_col_t'(new_hi >>> 5) != plan_q.col_tile
                                    ? frc_win_col_t'(WinCols - 1) : frc_win_col_t'(new_hi);
          end
          2'b10: begin
            slot.target.col_first = '0;
            slot.target.col_last  = frc_win_col_t'(new_hi);
          end
          default: begin
            slot.target.col_first = frc_win_col_t'(new_lo);
            slot.target.col_last  = frc_win_col_t'(new_hi);
          end
        endcase
        slots[i*Parts+part] = slot;
      end
    end

    slot_count = '0;
    for (int index = 0; index < Slots; index++) begin
      slot_count = slot_count + count_t'(slots[index].valid);
    end

    hold_new        = '0;
    hold_new.valid  = 1'b1;
    hold_new.col_lo = new_lo;
    hold_new.col_hi = new_hi;
    hold_new.row_lo = plan_q.row_lo;
    hold_new.row_hi = plan_q.row_hi;
    hold_new.bad    = plan_q.bad;
    for (int i = 0; i < Quarters; i++) begin
      if (plan_q.row_on[i]) begin
        hold_new.used[row[i][1:0]] = {plan_q.two, 1'b1};
      end
    end
  end

  // ==========================================================================
  // Read order
  // ==========================================================================
  // The lowest slot goes first.
  frc_refine_slot_t [Slots-1:0] slot_q;
  frc_tile_row_t                slot_rank_q;
  logic             [Slots-1:0] slot_valid;
  logic             [Slots-1:0] slot_pick;
  logic             [Slots-1:0] slot_left;

  always_comb begin
    for (int index = 0; index < Slots; index++) begin
      slot_valid[index] = slot_q[index].valid;
    end
    slot_pick = slot_valid & (~slot_valid + 1'b1);
    slot_left = slot_valid & ~slot_pick;
    slot_o    = '0;
    for (int index = 0; index < Slots; index++) begin
      if (slot_pick[index]) begin
        slot_o = slot_q[index];
      end
    end
  end

  // Slot valid leaves out flush_i to keep the frame start off the take
  // paths of both users. A take in a frame start cycle is ignored.
  assign slot_valid_o = slot_valid != '0;
  assign slot_rank_o  = slot_rank_q;
  assign p2_go        = plan_q.valid && (slot_valid == '0 || slot_take_i && slot_left == '0);
  assign p1_go        = step_valid_q && (!plan_q.valid || p2_go);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_q      <= '0;
      slot_q      <= '0;
      slot_rank_q <= '0;
    end else if (flush_i) begin
      plan_q <= '0;
      slot_q <= '0;
    end else begin
      if (slot_take_i) begin
        for (int index = 0; index < Slots; index++) begin
          if (slot_pick[index]) begin
            slot_q[index].valid <= 1'b0;
          end
        end
      end
      if (p2_go) begin
        slot_q       <= slots;
        slot_rank_q  <= plan_q.rank;
        plan_q.valid <= 1'b0;
      end
      if (p1_go) begin
        plan_q <= plan;
      end
    end
  end

  assign done_o       = p2_go && !flush_i;
  assign done_bank_o  = plan_q.bank;
  assign done_seg_o   = plan_q.seg;
  assign done_count_o = slot_count;

  // ==========================================================================
  // Held areas and error marks
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int bank = 0; bank < WinBanks; bank++) begin
        for (int seg = 0; seg < RefineSegs; seg++) begin
          hold_q[bank][seg] <= '0;
        end
      end
    end else if (flush_i) begin
      for (int bank = 0; bank < WinBanks; bank++) begin
        for (int seg = 0; seg < RefineSegs; seg++) begin
          hold_q[bank][seg].valid <= 1'b0;
        end
      end
    end else begin
      if (p2_go) begin
        hold_q[plan_q.bank][plan_q.seg] <= hold_new;
      end
      if (mark_valid_i) begin
        for (int quarter = 0; quarter < Quarters; quarter++) begin
          for (int part = 0; part < Parts; part++) begin
            if (mark_quarters_i[quarter] && mark_parts_i[part]) begin
              hold_q[mark_bank_i][mark_seg_i].bad[quarter][part] <= mark_err_i;
            end
          end
        end
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < WinBanks; bank++) begin
      for (int seg = 0; seg < RefineSegs; seg++) begin
        bad_o[bank][seg] = (hold_q[bank][seg].bad & hold_q[bank][seg].used) != '0;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `FRC_ASSERT(TakeValid, slot_take_i |-> slot_valid_o)
  `FRC_ASSERT(LimitsCurrent,
              plan_q.valid |-> last_col_q == ext_col_t'(width_i >> 5) - 1'b1
                               && last_row_q == ext_row_t'(height_i >> 3) - 1'b1)
  `FRC_ASSERT(
      ReachCols,
      p1_go |-> plan.col_cap >= step_reach_q[seg_q].col_hi && step_reach_q[seg_q].col_lo <= step_reach_q[seg_q].col_hi)
  `FRC_ASSERT(
      ReachRows,
      p1_go |-> plan.row_hi - plan.row_lo < ExtRowBits'(Quarters) && plan.row_lo <= plan.row_hi)
  `FRC_ASSERT(
      HeldReach,
      p1_go |-> plan.avail_lo <= step_reach_q[seg_q].col_lo && plan.avail_hi >= step_reach_q[seg_q].col_hi)

endmodule
