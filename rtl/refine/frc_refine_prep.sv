// ============================================================================
// frc_refine_prep.sv : search box, offset tables and window reach
// ============================================================================

`include "frc_assert.svh"

module frc_refine_prep
  import frc_pkg::*;
  import frc_refine_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   flush_i,
    input frc_phase_t             k_i,
    input logic       [      7:0] search_x_i,
    input logic       [      6:0] search_y_i,
    input logic                   center_coarse_i,
    input logic       [KBits-1:0] k_weight_i,

    input  logic            blk_valid_i,
    output logic            blk_ready_o,
    input  frc_refine_blk_t blk_i,

    output logic             desc_valid_o,
    input  logic             desc_ready_i,
    output frc_refine_desc_t desc_o
);

  localparam int unsigned WeightOne = 256;

  typedef frc_refine_wide_t wide_t;

  // ==========================================================================
  // Arithmetic helpers
  // ==========================================================================
  function automatic frc_square_t square(wide_t v);
    logic [RefineWideBits-1:0] magnitude;
    magnitude = v < 0 ? RefineWideBits'(-v) : RefineWideBits'(v);
    return SquareBits'(magnitude * magnitude);
  endfunction

  // ==========================================================================
  // Stage 1: box and candidate offsets
  // ==========================================================================
  typedef struct packed {
    frc_row_group_t    group;
    frc_block_col_t    bx;
    logic              first;
    frc_vec_t          coarse;
    frc_vec_t          base;
    frc_offset_t       top_x;
    frc_offset_t       top_y;
    frc_offset_t [3:0] cand_x;
    frc_offset_t [3:0] cand_y;
    logic              reliable;
  } box_t;

  logic box_valid_q;
  box_t box_q;
  box_t box;
  logic box_ready;

  always_comb begin
    frc_refine_box_t ends;
    wide_t           base_x;
    wide_t           base_y;
    frc_cvec_t       nb     [4];

    ends         = refine_box(blk_i.nb.c.x, blk_i.nb.c.y, search_x_i, search_y_i);

    // An empty box clamps every candidate to its upper end.
    base_x       = refine_min(ends.lo_x, ends.hi_x);
    base_y       = refine_min(ends.lo_y, ends.hi_y);

    nb[NbC]      = blk_i.nb.c;
    nb[NbLeft]   = blk_i.nb.left;
    nb[NbRight]  = blk_i.nb.right;
    nb[NbVert]   = blk_i.nb.vert;

    box.group    = blk_i.group;
    box.bx       = blk_i.bx;
    box.first    = blk_i.first;
    box.coarse.x = VecXBits'(wide_t'(blk_i.nb.c.x) <<< 1);
    box.coarse.y = VecYBits'(wide_t'(blk_i.nb.c.y) <<< 1);
    box.base.x   = VecXBits'(base_x);
    box.base.y   = VecYBits'(base_y);
    box.top_x    = OffsetBits'(ends.hi_x - base_x);
    box.top_y    = OffsetBits'(ends.hi_y - base_y);
    box.reliable = blk_i.nb.c.reliable;
    for (int n = 0; n < 4; n++) begin
      wide_t vx;
      wide_t vy;
      vx = refine_min(refine_max(wide_t'(nb[n].x) <<< 1, ends.lo_x), ends.hi_x);
      vy = refine_min(refine_max(wide_t'(nb[n].y) <<< 1, ends.lo_y), ends.hi_y);
      box.cand_x[n] = OffsetBits'(vx - base_x);
      box.cand_y[n] = OffsetBits'(vy - base_y);
    end
  end

  assign blk_ready_o = !box_valid_q || box_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      box_valid_q <= 1'b0;
      box_q       <= '0;
    end else if (flush_i) begin
      box_valid_q <= 1'b0;
    end else if (blk_ready_o) begin
      box_valid_q <= blk_valid_i;
      if (blk_valid_i) begin
        box_q <= box;
      end
    end
  end

  // ==========================================================================
  // Stage 2: shift tables, squares, reach and band origins
  // ==========================================================================
  typedef struct packed {
    frc_refine_desc_t               desc;
    frc_square_t [Offsets-1:0]      dist_x;
    frc_square_t [Offsets-1:0]      dist_y;
    logic [Fixed-1:0][DistBits-1:0] fixed_dist;
  } mid_t;

  logic mid_valid_q;
  mid_t mid_q;
  mid_t mid;
  logic mid_ready;

  always_comb begin
    wide_t            x0;
    wide_t            y0;
    wide_t            base_x;
    wide_t            base_y;
    wide_t            centre_x;
    wide_t            centre_y;
    wide_t            fx       [Offsets];
    wide_t            fy       [Offsets];
    wide_t            gx       [Offsets];
    wide_t            gy       [Offsets];
    frc_refine_ends_t ends_x;
    frc_refine_ends_t ends_y;
    frc_offset_t      fix_x    [  Fixed];
    frc_offset_t      fix_y    [  Fixed];

    x0                = wide_t'({box_q.bx, 3'b000});
    y0                = wide_t'({box_q.group, 2'b00});
    base_x            = wide_t'(box_q.base.x);
    base_y            = wide_t'(box_q.base.y);
    centre_x          = center_coarse_i ? wide_t'(box_q.coarse.x) : '0;
    centre_y          = center_coarse_i ? wide_t'(box_q.coarse.y) : '0;

    mid               = '0;
    mid.desc.coarse   = box_q.coarse;
    mid.desc.base     = box_q.base;
    mid.desc.top_x    = box_q.top_x;
    mid.desc.top_y    = box_q.top_y;
    mid.desc.reliable = box_q.reliable;
    mid.desc.first    = box_q.first;
    mid.desc.x        = CoordBits'(x0);
    mid.desc.y        = CoordBits'(y0);

    for (int o = 0; o < Offsets; o++) begin
      wide_t ux;
      wide_t uy;
      ux                      = base_x + wide_t'(o);
      uy                      = base_y + wide_t'(o);
      fx[o]                   = refine_shift(k_i, ux);
      fy[o]                   = refine_shift(k_i, uy);
      gx[o]                   = ux - fx[o];
      gy[o]                   = uy - fy[o];
      mid.desc.tab_x.shift[o] = ShiftBits'(fx[o]);
      mid.desc.tab_y.shift[o] = ShiftBits'(fy[o]);
      mid.desc.tab_x.mag[o]   = square(ux);
      mid.desc.tab_y.mag[o]   = square(uy);
      mid.dist_x[o]           = square(ux - centre_x);
      mid.dist_y[o]           = square(uy - centre_y);
    end
    for (int o = 0; o < Offsets - 1; o++) begin
      mid.desc.tab_x.rise[o] = fx[o+1] != fx[o];
      mid.desc.tab_y.rise[o] = fy[o+1] != fy[o];
    end

    // Box ends from the tables
    ends_x.f_lo     = fx[0];
    ends_x.f_hi     = fx[box_q.top_x];
    ends_x.g_lo     = gx[0];
    ends_x.g_hi     = gx[box_q.top_x];
    ends_y.f_lo     = fy[0];
    ends_y.f_hi     = fy[box_q.top_y];
    ends_y.g_lo     = gy[0];
    ends_y.g_hi     = gy[box_q.top_y];
    mid.desc.reach  = refine_reach(x0, y0, ends_x, ends_y);

    // C, H left, H right and V, clamped into the box
    fix_x[FixC]     = box_q.cand_x[NbC];
    fix_y[FixC]     = box_q.cand_y[NbC];
    fix_x[FixLeft]  = box_q.cand_x[NbLeft];
    fix_y[FixLeft]  = box_q.cand_y[NbLeft];
    fix_x[FixRight] = box_q.cand_x[NbRight];
    fix_y[FixRight] = box_q.cand_y[NbRight];
    fix_x[FixVert]  = box_q.cand_x[NbVert];
    fix_y[FixVert]  = box_q.cand_y[NbVert];
    for (int n = 0; n < Fixed; n++) begin
      wide_t vx;
      wide_t vy;
      vx = base_x + wide_t'(fix_x[n]);
      vy = base_y + wide_t'(fix_y[n]);
      mid.desc.fixed[n].vec.x = VecXBits'(vx);
      mid.desc.fixed[n].vec.y = VecYBits'(vy);
      mid.desc.fixed[n].mag = DistBits'(square(vx)) + DistBits'(square(vy));
      mid.desc.fixed[n].band_col[0] = WinColBits'(x0 - fx[fix_x[n]] - QuinReachX);
      mid.desc.fixed[n].band_col[1] = WinColBits'(x0 + gx[fix_x[n]] - QuinReachX);
      mid.desc.fixed[n].band_line[0] = WinLineBits'(y0 - fy[fix_y[n]] - QuinReachY);
      mid.desc.fixed[n].band_line[1] = WinLineBits'(y0 + gy[fix_y[n]] - QuinReachY);
      mid.fixed_dist[n] = DistBits'(mid.dist_x[fix_x[n]]) + DistBits'(mid.dist_y[fix_y[n]]);
    end
  end

  assign box_ready = !mid_valid_q || mid_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mid_valid_q <= 1'b0;
      mid_q       <= '0;
    end else if (flush_i) begin
      mid_valid_q <= 1'b0;
    end else if (box_ready) begin
      mid_valid_q <= box_valid_q;
      if (box_valid_q) begin
        mid_q <= mid;
      end
    end
  end

  // ==========================================================================
  // Stage 3: penalties and weights
  // ==========================================================================
  frc_refine_desc_t desc;

  always_comb begin
    desc = mid_q.desc;
    for (int o = 0; o < Offsets; o++) begin
      desc.tab_x.penalty[o] = PenaltyBits'(k_weight_i) * PenaltyBits'(mid_q.dist_x[o]);
      desc.tab_y.penalty[o] = PenaltyBits'(k_weight_i) * PenaltyBits'(mid_q.dist_y[o]);
    end
    for (int n = 0; n < Fixed; n++) begin
      desc.fixed[n].weight = WeightBits'(WeightOne)
                             + WeightBits'(k_weight_i) * WeightBits'(mid_q.fixed_dist[n]);
    end
  end

  assign mid_ready = !desc_valid_o || desc_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_valid_o <= 1'b0;
      desc_o       <= '0;
    end else if (flush_i) begin
      desc_valid_o <= 1'b0;
    end else if (mid_ready) begin
      desc_valid_o <= mid_valid_q;
      if (mid_valid_q) begin
        desc_o <= desc;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  logic desc_held;

  assign desc_held = desc_valid_o && !desc_ready_i && !flush_i;

  `FRC_ASSERT(ReachColsA,
              desc_valid_o |-> desc_o.reach[0].col_hi - desc_o.reach[0].col_lo < LineBits'(WinCols))
  `FRC_ASSERT(ReachColsB,
              desc_valid_o |-> desc_o.reach[1].col_hi - desc_o.reach[1].col_lo < LineBits'(WinCols))
  `FRC_ASSERT(
      ReachLinesA,
      desc_valid_o |-> desc_o.reach[0].line_hi - desc_o.reach[0].line_lo < LineBits'(WinLines))
  `FRC_ASSERT(
      ReachLinesB,
      desc_valid_o |-> desc_o.reach[1].line_hi - desc_o.reach[1].line_lo < LineBits'(WinLines))
  `FRC_ASSERT(DescStable, desc_held |=> desc_valid_o && $stable(desc_o) || flush_i)

endmodule
