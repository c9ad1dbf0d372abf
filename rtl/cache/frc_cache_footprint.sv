// ============================================================================
// frc_cache_footprint.sv : prefetch footprints and tiles of paired blocks
// ============================================================================

`include "frc_assert.svh"

module frc_cache_footprint
  import frc_pkg::*;
  import frc_cache_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input frc_coord_t                  width_i,
    input frc_coord_t                  height_i,
    input logic                        frame_start_i,
    input logic       [MaxBuffers-1:0] buf_bank_i,

    // frame being shown
    input logic       enabled_i,
    input logic       use_a_i,
    input logic       use_b_i,
    input frc_phase_t k_i,
    input frc_buf_t   buf_a_i,
    input frc_buf_t   buf_b_i,

    // frame scheduled next and its walk
    input logic             next_use_a_i,
    input logic             next_use_b_i,
    input frc_phase_t       next_k_i,
    input frc_buf_t         next_buf_a_i,
    input frc_buf_t         next_buf_b_i,
    input logic             ahead_i,
    input logic             carry_i,
    input logic             flush_ahead_i,
    input logic             gen_i,
    input frc_cache_epoch_t epoch_i,

    // block paired with its coarse vector
    input  logic           in_valid_i,
    input  logic           in_stale_i,
    output logic           in_ready_o,
    input  logic           in_ahead_i,
    input  frc_tile_row_t  in_row_i,
    input  frc_block_col_t in_col_i,
    input  frc_cvec_t      in_vector_i,

    // tiles to the allocator
    output logic              pf_valid_o,
    input  logic              pf_ready_i,
    output frc_cache_lookup_t pf_o,
    output frc_tile_row_t     pf_row_o,
    output logic              pf_ahead_o,
    output logic              pf_wait_o
);

  localparam int unsigned RecentDepth = 16;
  localparam int unsigned NumRects = 3;
  localparam int unsigned PosBits = 14;
  localparam int unsigned BufSelBits = $clog2(MaxBuffers);

  // Horizontal reach of a block's windows around its displaced position,
  // covering the bilinear neighbour, chroma rounding and the 8-pixel window.
  localparam int signed ReachLeft = 2;
  localparam int signed ReachRight = 12;
  localparam int signed ReachDown = 8;

  // Reach of the refinement's windows around the block origin for the box
  // C +/- 8, with the patch margin, over both lane groups of the block row
  localparam int signed SearchLeft = 3;
  localparam int signed SearchRight = 10;
  localparam int signed SearchUp = 2;
  localparam int signed SearchDown = 9;
  localparam int signed SearchBox = RefineReach;

  // A footprint merged with the reach spans at most 30 columns and 28 lines,
  // so two tile columns and five tile rows.
  localparam int unsigned RectRows = 5;
  localparam int unsigned Corners = 2 * RectRows;
  localparam int unsigned CornerBits = $clog2(Corners);

  typedef logic signed [PosBits-1:0] pos_t;

  // Columns and lines relative to the block origin
  typedef struct packed {
    pos_t x_lo;
    pos_t x_hi;
    pos_t y_lo;
    pos_t y_hi;
  } span_t;

  typedef struct packed {
    logic          valid;
    logic          source;
    frc_tile_col_t col_lo;
    frc_tile_col_t col_hi;
    frc_tile_row_t row_lo;
    frc_tile_row_t row_hi;
  } rect_t;

  typedef struct packed {
    logic          valid;
    logic          ahead;
    frc_tile_col_t col;
    frc_tile_row_t row;
  } recent_t;

  typedef struct packed {
    frc_cache_lookup_t lookup;
    frc_tile_row_t     use_row;
    logic              ahead;
    logic              gen;
    frc_cache_epoch_t  epoch;
  } out_t;

  // Displacement of a block in whole pixels, floor((1 + w * 2 * v) / 16),
  // with w = -k for A and 16 - k for B and v the coarse component.
  function automatic pos_t displace(logic signed [5:0] weight, logic signed [7:0] component);
    logic signed [PosBits-1:0] product;
    product = PosBits'(weight) * PosBits'(component);
    return (pos_t'(1) + (product <<< 1)) >>> 4;
  endfunction

  function automatic pos_t clamp(pos_t value, frc_coord_t size);
    if (value < 0) begin
      return '0;
    end else if (value >= pos_t'({1'b0, size})) begin
      return pos_t'({1'b0, size}) - pos_t'(1);
    end
    return value;
  endfunction

  // f(u) = (k * u) >>> 4 at u = C - 8 for a component C of the doubled
  // coarse vector. f(C + 8) is f(C - 8) + k, because 16 k is a multiple of 16.
  function automatic pos_t phase_low(frc_phase_t k, pos_t component);
    logic signed [PosBits+PhaseBits:0] shifted;
    logic signed [PosBits+PhaseBits:0] product;
    shifted = (PosBits + PhaseBits + 1)'(component - pos_t'(SearchBox));
    product = (PosBits + PhaseBits + 1)'($signed({1'b0, k})) * shifted;
    return pos_t'(product >>> PhaseBits);
  endfunction

  // Reach of A around the prev end (u - f(u)) and of B around the next end
  // (u + g(u), g(u) = u - f(u)) for one component
  function automatic pos_t [3:0] search_span(frc_phase_t k, pos_t component, pos_t margin_lo,
                                             pos_t margin_hi);
    pos_t [3:0] span;
    pos_t       low;
    pos_t       high;
    low     = phase_low(k, component);
    high    = low + pos_t'({1'b0, k});
    span[0] = -high - margin_lo;
    span[1] = margin_hi - low;
    span[2] = component - pos_t'(SearchBox) - low - margin_lo;
    span[3] = component + pos_t'(SearchBox) - high + margin_hi;
    return span;
  endfunction

  function automatic pos_t min_pos(pos_t a, pos_t b);
    return a < b ? a : b;
  endfunction

  function automatic pos_t max_pos(pos_t a, pos_t b);
    return a > b ? a : b;
  endfunction

  function automatic rect_t make_rect(logic valid, logic source, pos_t left, pos_t top,
                                      logic refine, pos_t block_x, pos_t block_y, span_t search,
                                      frc_coord_t width, frc_coord_t height);
    rect_t rect;
    pos_t  x_lo;
    pos_t  x_hi;
    pos_t  y_lo;
    pos_t  y_hi;

    x_lo = left - pos_t'(ReachLeft);
    x_hi = left + pos_t'(ReachRight);
    y_lo = top;
    y_hi = top + pos_t'(ReachDown);
    if (refine) begin
      x_lo = min_pos(x_lo, block_x + search.x_lo);
      x_hi = max_pos(x_hi, block_x + search.x_hi);
      y_lo = min_pos(y_lo, block_y + search.y_lo);
      y_hi = max_pos(y_hi, block_y + search.y_hi);
    end
    x_lo        = clamp(x_lo, width);
    x_hi        = clamp(x_hi, width);
    y_lo        = clamp(y_lo, height);
    y_hi        = clamp(y_hi, height);
    rect.valid  = valid;
    rect.source = source;
    rect.col_lo = frc_tile_col_t'(x_lo >>> OffsetBits);
    rect.col_hi = frc_tile_col_t'(x_hi >>> OffsetBits);
    rect.row_lo = frc_tile_row_t'(y_lo >>> TileSubRowBits);
    rect.row_hi = frc_tile_row_t'(y_hi >>> TileSubRowBits);
    return rect;
  endfunction

  // ==========================================================================
  // Displacement
  // ==========================================================================
  logic           f1_ready;
  logic           f1_valid_q;
  logic           f1_ahead_q;
  frc_tile_row_t  f1_row_q;
  frc_block_col_t f1_col_q;
  frc_cvec_t      f1_vector_q;
  logic           f2_valid_q;
  logic           f2_ready;
  logic           f2_ahead_q;
  frc_tile_row_t  f2_row_q;
  frc_block_col_t f2_col_q;
  logic           f2_reliable_q;
  pos_t           f2_ax_q;
  pos_t           f2_ay_q;
  pos_t           f2_bx_q;
  pos_t           f2_by_q;
  span_t          f2_search_a_q;
  span_t          f2_search_b_q;

  assign f1_ready   = !f1_valid_q || f2_ready;
  assign in_ready_o = f1_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_valid_q <= 1'b0;
    end else if (frame_start_i) begin
      f1_valid_q <= f1_valid_q && f1_ahead_q && ahead_i;
    end else if (flush_ahead_i && f1_ahead_q) begin
      f1_valid_q <= 1'b0;
    end else if (f1_ready) begin
      f1_valid_q <= in_valid_i && !in_stale_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (f1_ready && in_valid_i) begin
      f1_ahead_q  <= in_ahead_i;
      f1_row_q    <= in_row_i;
      f1_col_q    <= in_col_i;
      f1_vector_q <= in_vector_i;
    end
  end

  frc_phase_t        f1_k;
  logic signed [5:0] weight_a;
  logic signed [5:0] weight_b;
  logic signed [7:0] vector_y;

  assign f1_k = f1_ahead_q ? next_k_i : k_i;
  assign weight_a = -$signed({2'b00, f1_k});
  assign weight_b = 6'sd16 - $signed({2'b00, f1_k});
  assign vector_y = 8'(f1_vector_q.y);

  pos_t [3:0] span_x;
  pos_t [3:0] span_y;

  assign span_x = search_span(
      f1_k, pos_t'(f1_vector_q.x) <<< 1, pos_t'(SearchLeft), pos_t'(SearchRight)
  );
  assign span_y = search_span(f1_k, pos_t'(vector_y) <<< 1, pos_t'(SearchUp), pos_t'(SearchDown));

  // ==========================================================================
  // Footprints
  // ==========================================================================
  logic                         f3_ready;
  logic                         f3_valid_q;
  logic                         f3_ahead_q;
  rect_t         [NumRects-1:0] f3_rect_q;
  frc_tile_row_t                f3_row_q;

  assign f2_ready = !f2_valid_q || f3_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f2_valid_q <= 1'b0;
    end else if (frame_start_i) begin
      f2_valid_q <= f2_valid_q && f2_ahead_q && ahead_i;
    end else if (flush_ahead_i && f2_ahead_q) begin
      f2_valid_q <= 1'b0;
    end else if (f2_ready) begin
      f2_valid_q <= f1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (f2_ready && f1_valid_q) begin
      f2_ahead_q    <= f1_ahead_q;
      f2_row_q      <= f1_row_q;
      f2_col_q      <= f1_col_q;
      f2_reliable_q <= f1_vector_q.reliable;
      f2_ax_q       <= displace(weight_a, f1_vector_q.x);
      f2_ay_q       <= displace(weight_a, vector_y);
      f2_bx_q       <= displace(weight_b, f1_vector_q.x);
      f2_by_q       <= displace(weight_b, vector_y);
      f2_search_a_q <= '{x_lo: span_x[0], x_hi: span_x[1], y_lo: span_y[0], y_hi: span_y[1]};
      f2_search_b_q <= '{x_lo: span_x[2], x_hi: span_x[3], y_lo: span_y[2], y_hi: span_y[3]};
    end
  end

  rect_t      [NumRects-1:0] rects;
  pos_t                      block_x;
  pos_t                      block_y;
  logic                      near_b;
  logic                      f2_use_a;
  logic                      f2_use_b;
  frc_phase_t                f2_k;

  assign f2_use_a = f2_ahead_q ? next_use_a_i : use_a_i;
  assign f2_use_b = f2_ahead_q ? next_use_b_i : use_b_i;
  assign f2_k = f2_ahead_q ? next_k_i : k_i;
  assign block_x = pos_t'({f2_col_q, 3'b000});
  assign block_y = pos_t'({f2_row_q, 3'b000});
  assign near_b = f2_k > frc_phase_t'(8);

  // A for its own footprint, B for its own, both widened by the
  // refinement's reach in a refined frame, and the co-sited tiles of the
  // nearer frame for a block whose vector is not reliable
  assign rects[0] = make_rect(
      f2_use_a,
      1'b0,
      block_x + f2_ax_q,
      block_y + f2_ay_q,
      f2_use_b,
      block_x,
      block_y,
      f2_search_a_q,
      width_i,
      height_i
  );
  assign rects[1] = make_rect(
      f2_use_b,
      1'b1,
      block_x + f2_bx_q,
      block_y + f2_by_q,
      f2_use_b,
      block_x,
      block_y,
      f2_search_b_q,
      width_i,
      height_i
  );
  assign rects[2] = make_rect(
      f2_use_b && !f2_reliable_q,
      near_b,
      block_x,
      block_y,
      1'b0,
      block_x,
      block_y,
      '0,
      width_i,
      height_i
  );

  // ==========================================================================
  // Tile enumeration
  // ==========================================================================
  // Each footprint covers at most two tile columns and four tile rows. Tiles
  // sent recently for the same frame are skipped here, the allocator skips
  // the rest. The frame scheduled next counts as another frame.
  logic          [           1:0]                  rect_q;
  recent_t       [           1:0][RecentDepth-1:0] recent_q;
  recent_t       [           1:0][RecentDepth-1:0] recent_kept;
  rect_t                                           rect;
  frc_tile_col_t [   Corners-1:0]                  cand_col;
  frc_tile_row_t [   Corners-1:0]                  cand_row;
  logic          [   Corners-1:0]                  cand;
  logic          [   Corners-1:0]                  fresh;
  logic          [CornerBits-1:0]                  pick;
  logic                                            out_ready;
  logic                                            emit;
  logic                                            rect_done;
  logic                                            last_rect;
  logic          [           1:0]                  next_rect;

  assign rect = f3_rect_q[rect_q];

  always_comb begin
    for (int corner = 0; corner < Corners; corner++) begin
      frc_tile_row_t offset;
      offset = frc_tile_row_t'(corner >> 1);
      cand_col[corner] = corner[0] ? rect.col_hi : rect.col_lo;
      cand_row[corner] = rect.row_lo + offset;
      cand[corner]     = rect.valid && offset <= rect.row_hi - rect.row_lo
                         && (!corner[0] || rect.col_hi != rect.col_lo);
    end

    for (int corner = 0; corner < Corners; corner++) begin
      logic seen;
      seen = 1'b0;
      for (int slot = 0; slot < RecentDepth; slot++) begin
        seen |= recent_q[rect.source][slot].valid
                && recent_q[rect.source][slot].ahead == f3_ahead_q
                && recent_q[rect.source][slot].col == cand_col[corner]
                && recent_q[rect.source][slot].row == cand_row[corner];
      end
      fresh[corner] = cand[corner] && !seen;
    end

    pick = '0;
    for (int corner = Corners - 1; corner >= 0; corner--) begin
      if (fresh[corner]) begin
        pick = CornerBits'(corner);
      end
    end
  end

  always_comb begin
    next_rect = rect_q;
    last_rect = 1'b1;
    for (int index = NumRects - 1; index >= 0; index--) begin
      if (index > int'(rect_q) && f3_rect_q[index].valid) begin
        next_rect = 2'(index);
        last_rect = 1'b0;
      end
    end
  end

  assign emit      = enabled_i && f3_valid_q && fresh != '0 && out_ready;
  assign rect_done = f3_valid_q && fresh == '0;
  assign f3_ready  = !f3_valid_q || (rect_done && last_rect);

  // A dropped walk of the next frame leaves no record behind, so that a walk
  // formed again for a new schedule asks for every tile it needs.
  always_comb begin
    recent_kept = recent_q;
    for (int side = 0; side < 2; side++) begin
      for (int slot = 0; slot < RecentDepth; slot++) begin
        if (flush_ahead_i && recent_q[side][slot].ahead) begin
          recent_kept[side][slot].valid = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f3_valid_q <= 1'b0;
      rect_q     <= '0;
      recent_q   <= '0;
    end else if (frame_start_i) begin
      f3_valid_q <= f3_valid_q && f3_ahead_q && ahead_i;
      recent_q   <= '0;
    end else if (flush_ahead_i && f3_ahead_q) begin
      f3_valid_q <= 1'b0;
      rect_q     <= '0;
      recent_q   <= recent_kept;
    end else begin
      if (f3_ready) begin
        f3_valid_q <= f2_valid_q;
        rect_q     <= '0;
      end else if (rect_done) begin
        rect_q <= next_rect;
      end
      recent_q <= recent_kept;
      if (emit) begin
        recent_q[rect.source] <= {
          recent_kept[rect.source][RecentDepth-2:0],
          recent_t'{valid: 1'b1, ahead: f3_ahead_q, col: cand_col[pick], row: cand_row[pick]}
        };
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (f3_ready && f2_valid_q) begin
      f3_rect_q  <= rects;
      f3_row_q   <= f2_row_q;
      f3_ahead_q <= f2_ahead_q;
    end
  end

  // ==========================================================================
  // Output
  // ==========================================================================
  out_t     out_new;
  out_t     out_head;
  logic     out_valid;
  logic     out_stale;
  frc_buf_t out_buf;

  always_comb begin
    if (f3_ahead_q) begin
      out_buf = rect.source ? next_buf_b_i : next_buf_a_i;
    end else begin
      out_buf = rect.source ? buf_b_i : buf_a_i;
    end
  end

  assign out_new.lookup.tile = '{buf_idx: out_buf, row: cand_row[pick], col: cand_col[pick]};
  assign out_new.lookup.side = buf_bank_i[BufSelBits'(out_buf)];
  assign out_new.lookup.set = frc_cache_set(
      cand_col[pick], cand_row[pick], frc_cache_pairs(width_i)
  );
  assign out_new.use_row = f3_row_q;
  assign out_new.ahead = f3_ahead_q && ahead_i;
  assign out_new.gen = gen_i;
  assign out_new.epoch = epoch_i;

  frc_fifo #(
      .Width($bits(out_t)),
      .Depth(2)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (emit),
      .in_ready_o (out_ready),
      .in_data_i  (out_new),
      .out_valid_o(out_valid),
      .out_ready_i(pf_ready_i || out_stale),
      .out_data_o (out_head),
      /* verilator lint_off PINCONNECTEMPTY */
      // Ready alone is needed.
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // A tile queued before a frame start is dropped, so no prefetch for a
  // buffer of the frame before can land after that buffer is invalidated.
  // A tile of the walk of the next frame is kept for the frame that starts,
  // and held in the cycle in which the walk's survival is decided.
  logic out_live;
  logic out_carried;

  assign out_carried = out_head.ahead && out_head.epoch == frc_cache_epoch_t'(epoch_i - 1'b1) && carry_i;
  assign out_live = (out_head.epoch == epoch_i && !(frame_start_i && !out_head.ahead))
                    || out_carried;
  assign out_stale = out_valid && (!out_live || (out_head.ahead && out_head.gen != gen_i)
                                   || (out_head.ahead && flush_ahead_i));
  assign pf_valid_o = out_valid && !out_stale && (enabled_i || frame_start_i);
  assign pf_o = out_head.lookup;
  assign pf_row_o = out_head.use_row;
  assign pf_ahead_o = out_head.ahead && out_head.epoch == epoch_i;
  assign pf_wait_o = out_head.ahead;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `FRC_ASSERT(RectWidth, f3_valid_q |-> rect.col_hi - rect.col_lo <= 1)
  `FRC_ASSERT(RectHeight, f3_valid_q |-> rect.row_hi - rect.row_lo < frc_tile_row_t'(RectRows))
  `FRC_ASSERT(AheadInOwnFrame, pf_valid_o && pf_ahead_o |-> ahead_i)
  `FRC_COVER(UnreliableBlock, f3_valid_q && f3_rect_q[2].valid)
  `FRC_COVER(AheadTile, pf_valid_o && pf_ready_i && pf_ahead_o)
  `FRC_COVER(AheadStale, out_stale && out_head.ahead)

endmodule
