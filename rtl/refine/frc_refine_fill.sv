// ============================================================================
// frc_refine_fill.sv : segment windows of one frame and their tile fills
// ============================================================================

`include "frc_assert.svh"

module frc_refine_fill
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

    // steps in bank order
    input  logic                        step_valid_i,
    output logic                        step_ready_o,
    input  frc_reach_t [RefineSegs-1:0] step_reach_i,

    // window state per bank and segment
    output logic [WinBanks-1:0][RefineSegs-1:0] filled_o,
    output logic [WinBanks-1:0][RefineSegs-1:0] bad_o,
    input  logic [WinBanks-1:0]                 release_i,

    // cache tile port
    output logic          tile_req_valid_o,
    input  logic          tile_req_ready_i,
    output frc_tile_req_t tile_req_o,
    input  logic          tile_rsp_valid_i,
    input  frc_tile_rsp_t tile_rsp_i,

    // windows
    output frc_window_t win_o[RefineSegs][WinBanks]
);

  localparam int unsigned Quarters = WinQuarters;
  localparam int unsigned Parts = 2;
  localparam int unsigned Slots = Quarters * Parts;
  localparam int unsigned ExtColBits = LineBits - 5;
  localparam int unsigned ExtRowBits = LineBits - 3;
  localparam int unsigned CountBits = 4;

  // Tile coordinates of the extended picture, negative or past the last
  // tile where the reach leaves the picture
  typedef logic signed [ExtColBits-1:0] ext_col_t;
  typedef logic signed [ExtRowBits-1:0] ext_row_t;
  typedef logic [CountBits-1:0] count_t;

  // Samples of an answer written in place or as a copy of its edge
  typedef enum logic [1:0] {
    EdgeOwn   = 2'd0,
    EdgeFirst = 2'd1,
    EdgeLast  = 2'd2
  } edge_e;

  // Where one answer goes: window, quarters, parts and window columns
  typedef struct packed {
    logic                stale;
    logic                bank;
    frc_seg_t            seg;
    logic [Quarters-1:0] quarters;
    logic [Parts-1:0]    parts;
    frc_win_col_t        col_first;
    frc_win_col_t        col_last;
    edge_e               row_edge;
    edge_e               col_edge;
  } target_t;

  typedef struct packed {
    logic          valid;
    frc_tile_row_t row;
    frc_tile_col_t col;
    target_t       target;
  } slot_t;

  // Held area of a window. Every quarter of lines row_lo..row_hi (tile
  // rows, one per quarter) holds columns col_lo..col_hi. Part 0 is the
  // tile column of col_lo and part 1 the one after it.
  typedef struct packed {
    logic                           valid;
    frc_line_t                      col_lo;
    frc_line_t                      col_hi;
    ext_row_t                       row_lo;
    ext_row_t                       row_hi;
    logic [Quarters-1:0][Parts-1:0] bad;
    logic [Quarters-1:0][Parts-1:0] used;
  } hold_t;

  // Plan of one window between its two stages
  typedef struct packed {
    logic                           valid;
    logic                           bank;
    frc_seg_t                       seg;
    ext_col_t                       col_tile;
    logic                           two;
    ext_row_t                       row_lo;
    ext_row_t                       row_hi;
    logic [Quarters-1:0]            row_on;
    logic [Quarters-1:0]            kept;
    logic [Parts-1:0]               need_kept;
    frc_line_t                      avail_lo;
    frc_line_t                      avail_hi;
    frc_line_t                      col_cap;
    logic [Quarters-1:0][Parts-1:0] bad;
  } plan_t;

  // ==========================================================================
  // Picture limits
  // ==========================================================================
  ext_col_t last_col;
  ext_row_t last_row;

  assign last_col = ext_col_t'(width_i >> 5) - 1'b1;
  assign last_row = ext_row_t'(height_i >> 3) - 1'b1;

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

  function automatic edge_e col_edge(ext_col_t col, ext_col_t last);
    if (col < 0) return EdgeFirst;
    if (col > last) return EdgeLast;
    return EdgeOwn;
  endfunction

  function automatic edge_e row_edge(ext_row_t row, ext_row_t last);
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
  // Banks and steps
  // ==========================================================================
  logic                        next_bank_q;
  logic       [  WinBanks-1:0] busy_q;
  logic                        step_valid_q;
  logic                        step_bank_q;
  frc_reach_t [RefineSegs-1:0] step_reach_q;
  frc_seg_t                    seg_q;
  logic                        step_take;
  logic                        p1_go;
  logic                        p1_last;

  assign p1_last = p1_go && seg_q == frc_seg_t'(RefineSegs - 1);
  assign step_ready_o = !flush_i && !busy_q[next_bank_q] && (!step_valid_q || p1_last);
  assign step_take = step_valid_i && step_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_bank_q  <= 1'b0;
      busy_q       <= '0;
      step_valid_q <= 1'b0;
      step_bank_q  <= 1'b0;
      step_reach_q <= '0;
      seg_q        <= '0;
    end else if (flush_i) begin
      next_bank_q  <= 1'b0;
      busy_q       <= '0;
      step_valid_q <= 1'b0;
      seg_q        <= '0;
    end else begin
      busy_q <= busy_q & ~release_i;
      if (p1_go) begin
        seg_q <= seg_q + 1'b1;
        if (p1_last) begin
          step_valid_q <= 1'b0;
        end
      end
      if (step_take) begin
        next_bank_q         <= !next_bank_q;
        busy_q[next_bank_q] <= 1'b1;
        step_valid_q        <= 1'b1;
        step_bank_q         <= next_bank_q;
        step_reach_q        <= step_reach_i;
        seg_q               <= '0;
      end
    end
  end

  // ==========================================================================
  // Plan, first stage: reuse of the held area
  // ==========================================================================
  // The held columns are used again when they contain the reach or overlap
  // it at one end. Only rows held already take part, and new rows read
  // every tile column of the reach.
  hold_t hold_q [WinBanks][RefineSegs];
  plan_t plan_q;
  plan_t plan;
  logic  p2_go;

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
  frc_line_t             new_hi;
  frc_line_t             new_lo;
  slot_t     [Slots-1:0] slots;
  hold_t                 hold_new;
  count_t                slot_count;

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
      below[i] = plan_q.row_on[i] && row[i] > last_row;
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
    merge = plan_q.col_tile + ext_col_t'(1) < 0 || plan_q.col_tile > last_col;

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
        slot_t slot;
        col                  = plan_q.col_tile + ext_col_t'(part);
        slot                 = '0;
        slot.row             = clamp_row(row[i], last_row);
        slot.col             = clamp_col(col, last_col);
        slot.target.bank     = plan_q.bank;
        slot.target.seg      = plan_q.seg;
        slot.target.quarters = group_quarters;
        slot.target.row_edge = row_edge(row[i], last_row);
        slot.target.col_edge = col_edge(col, last_col);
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
  // Request slots
  // ==========================================================================
  slot_t         [   Slots-1:0] slot_q;
  logic          [   Slots-1:0] slot_valid;
  logic          [   Slots-1:0] slot_pick;
  logic          [   Slots-1:0] slot_left;
  // The valid bit of the picked slot is implied by the pick.
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t                        pick;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [TileTags-1:0] tag_busy_q;
  frc_tile_tag_t                tag_free;
  logic                         tag_any;
  logic                         out_free;
  logic                         issue;

  always_comb begin
    for (int index = 0; index < Slots; index++) begin
      slot_valid[index] = slot_q[index].valid;
    end
    slot_pick = slot_valid & (~slot_valid + 1'b1);
    slot_left = slot_valid & ~slot_pick;
    pick      = '0;
    for (int index = 0; index < Slots; index++) begin
      if (slot_pick[index]) begin
        pick = slot_q[index];
      end
    end

    tag_free = '0;
    tag_any  = 1'b0;
    for (int tag = TileTags - 1; tag >= 0; tag--) begin
      if (!tag_busy_q[tag]) begin
        tag_free = frc_tile_tag_t'(tag);
        tag_any  = 1'b1;
      end
    end
  end

  assign out_free = !tile_req_valid_o || tile_req_ready_i;
  assign issue    = !flush_i && slot_valid != '0 && out_free && tag_any;
  assign p2_go    = plan_q.valid && (slot_valid == '0 || issue && slot_left == '0);
  assign p1_go    = step_valid_q && (!plan_q.valid || p2_go);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_q <= '0;
      slot_q <= '0;
    end else if (flush_i) begin
      plan_q <= '0;
      slot_q <= '0;
    end else begin
      if (issue) begin
        for (int index = 0; index < Slots; index++) begin
          if (slot_pick[index]) begin
            slot_q[index].valid <= 1'b0;
          end
        end
      end
      if (p2_go) begin
        slot_q       <= slots;
        plan_q.valid <= 1'b0;
      end
      if (p1_go) begin
        plan_q <= plan;
      end
    end
  end

  // ==========================================================================
  // Port and tags
  // ==========================================================================
  // A request on the port stays there across a flush until it is taken, and
  // its answer is dropped like every other answer still due.
  logic          req_valid_q;
  frc_tile_req_t req_q;
  target_t       tag_info_q  [TileTags];
  target_t       rsp_info;
  logic          rsp_live;

  assign tile_req_valid_o = req_valid_q;
  assign tile_req_o       = req_q;
  assign rsp_info         = tag_info_q[tile_rsp_i.tag];
  assign rsp_live         = tile_rsp_valid_i && !rsp_info.stale && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q       <= '0;
      tag_busy_q  <= '0;
      for (int tag = 0; tag < TileTags; tag++) begin
        tag_info_q[tag] <= '0;
      end
    end else begin
      if (tile_req_valid_o && tile_req_ready_i) begin
        req_valid_q <= 1'b0;
      end
      if (tile_rsp_valid_i) begin
        tag_busy_q[tile_rsp_i.tag] <= 1'b0;
      end
      if (issue) begin
        req_valid_q          <= 1'b1;
        req_q.tag            <= tag_free;
        req_q.tile.buf_idx   <= buf_i;
        req_q.tile.row       <= pick.row;
        req_q.tile.col       <= pick.col;
        tag_busy_q[tag_free] <= 1'b1;
        tag_info_q[tag_free] <= pick.target;
      end
      if (flush_i) begin
        for (int tag = 0; tag < TileTags; tag++) begin
          tag_info_q[tag].stale <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Answers
  // ==========================================================================
  // The edge copy is chosen once per answer, so each window sample only
  // takes the sample of its own line and column in the tile.
  frc_win_block_t               rows_edged;
  frc_win_block_t               block;
  logic           [WinCols-1:0] col_mask;

  always_comb begin
    for (int r = 0; r < TileHeight; r++) begin
      case (rsp_info.row_edge)
        EdgeFirst: rows_edged[r] = tile_rsp_i.luma[0];
        EdgeLast:  rows_edged[r] = tile_rsp_i.luma[TileHeight-1];
        default:   rows_edged[r] = tile_rsp_i.luma[r];
      endcase
      for (int c = 0; c < TileWidth; c++) begin
        case (rsp_info.col_edge)
          EdgeFirst: block[r][c] = rows_edged[r][0];
          EdgeLast:  block[r][c] = rows_edged[r][TileWidth-1];
          default:   block[r][c] = rows_edged[r][c];
        endcase
      end
    end

    for (int w = 0; w < WinCols; w++) begin
      if (rsp_info.col_first <= rsp_info.col_last) begin
        col_mask[w] = frc_win_col_t'(w) >= rsp_info.col_first
                      && frc_win_col_t'(w) <= rsp_info.col_last;
      end else begin
        col_mask[w] = frc_win_col_t'(w) >= rsp_info.col_first
                      || frc_win_col_t'(w) <= rsp_info.col_last;
      end
    end
  end

  // Write stage
  logic                          wr_valid_q;
  logic                          wr_bank_q;
  frc_seg_t                      wr_seg_q;
  logic           [Quarters-1:0] wr_quarters_q;
  logic           [   Parts-1:0] wr_parts_q;
  logic           [ WinCols-1:0] wr_cols_q;
  logic                          wr_err_q;
  frc_win_block_t                wr_block_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q    <= 1'b0;
      wr_bank_q     <= 1'b0;
      wr_seg_q      <= '0;
      wr_quarters_q <= '0;
      wr_parts_q    <= '0;
      wr_cols_q     <= '0;
      wr_err_q      <= 1'b0;
    end else begin
      wr_valid_q <= rsp_live;
      if (rsp_live) begin
        wr_bank_q     <= rsp_info.bank;
        wr_seg_q      <= rsp_info.seg;
        wr_quarters_q <= rsp_info.quarters;
        wr_parts_q    <= rsp_info.parts;
        wr_cols_q     <= col_mask;
        wr_err_q      <= tile_rsp_i.err;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_live) begin
      wr_block_q <= block;
    end
  end

  // ==========================================================================
  // Window storage
  // ==========================================================================
  for (genvar seg = 0; seg < RefineSegs; seg++) begin : gen_seg
    for (genvar bank = 0; bank < WinBanks; bank++) begin : gen_bank
      logic hit;

      assign hit = wr_valid_q && wr_seg_q == frc_seg_t'(seg) && wr_bank_q == 1'(bank);

      frc_refine_win u_win (
          .clk_i     (clk_i),
          .write_i   (hit),
          .quarters_i(wr_quarters_q),
          .cols_i    (wr_cols_q),
          .block_i   (wr_block_q),
          .win_o     (win_o[seg][bank])
      );
    end
  end

  // ==========================================================================
  // Held areas, answers due and error marks
  // ==========================================================================
  count_t [WinBanks-1:0][RefineSegs-1:0] due_q;
  logic   [WinBanks-1:0][RefineSegs-1:0] planned_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_q     <= '0;
      planned_q <= '0;
      for (int bank = 0; bank < WinBanks; bank++) begin
        for (int seg = 0; seg < RefineSegs; seg++) begin
          hold_q[bank][seg] <= '0;
        end
      end
    end else if (flush_i) begin
      due_q     <= '0;
      planned_q <= '0;
      for (int bank = 0; bank < WinBanks; bank++) begin
        for (int seg = 0; seg < RefineSegs; seg++) begin
          hold_q[bank][seg].valid <= 1'b0;
        end
      end
    end else begin
      if (step_take) begin
        planned_q[next_bank_q] <= '0;
      end
      if (p2_go) begin
        hold_q[plan_q.bank][plan_q.seg]    <= hold_new;
        due_q[plan_q.bank][plan_q.seg]     <= slot_count;
        planned_q[plan_q.bank][plan_q.seg] <= 1'b1;
      end
      if (wr_valid_q) begin
        due_q[wr_bank_q][wr_seg_q] <= due_q[wr_bank_q][wr_seg_q] - 1'b1;
        for (int quarter = 0; quarter < Quarters; quarter++) begin
          for (int part = 0; part < Parts; part++) begin
            if (wr_quarters_q[quarter] && wr_parts_q[part]) begin
              hold_q[wr_bank_q][wr_seg_q].bad[quarter][part] <= wr_err_q;
            end
          end
        end
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < WinBanks; bank++) begin
      for (int seg = 0; seg < RefineSegs; seg++) begin
        filled_o[bank][seg] = busy_q[bank] && planned_q[bank][seg] && due_q[bank][seg] == '0;
        bad_o[bank][seg]    = (hold_q[bank][seg].bad & hold_q[bank][seg].used) != '0;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  logic [WinBanks-1:0][RefineSegs-1:0] live_target;

  always_comb begin
    live_target = '0;
    for (int tag = 0; tag < TileTags; tag++) begin
      if (tag_busy_q[tag] && !tag_info_q[tag].stale) begin
        live_target[tag_info_q[tag].bank][tag_info_q[tag].seg] = 1'b1;
      end
    end
  end

  `FRC_ASSERT(ReqStable, tile_req_valid_o && !tile_req_ready_i |=> tile_req_valid_o && $stable
                         (tile_req_o))
  `FRC_ASSERT(TagUnique, issue |-> !tag_busy_q[tag_free])
  `FRC_ASSERT(TagKnown, tile_rsp_valid_i |-> tag_busy_q[tile_rsp_i.tag])
  `FRC_ASSERT(ReqTagBusy, tile_req_valid_o |-> tag_busy_q[tile_req_o.tag])
  `FRC_ASSERT(NoWriteWhileRead, wr_valid_q |-> !filled_o[wr_bank_q][wr_seg_q])
  `FRC_ASSERT(FilledAnswered, (filled_o & live_target) == '0)
  `FRC_ASSERT(DueKnown, wr_valid_q |-> due_q[wr_bank_q][wr_seg_q] != '0)

  logic [WinBanks-1:0] bank_filled;

  always_comb begin
    for (int bank = 0; bank < WinBanks; bank++) begin
      bank_filled[bank] = &filled_o[bank];
    end
  end

  `FRC_ASSERT(ReleaseFilled, (release_i & ~bank_filled) == '0)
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
