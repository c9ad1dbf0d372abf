// ============================================================================
// frc_refine_pkg.sv : refinement internal types and sizes
// ============================================================================

package frc_refine_pkg;

  import frc_pkg::*;

  // Constants serve several refinement units, so each leaves some unused.
  /* verilator lint_off UNUSEDPARAM */

  // ==========================================================================
  // Candidates and the search box
  // ==========================================================================
  localparam int unsigned Offsets = 2 * RefineReach + 1;
  localparam int unsigned OffsetBits = 5;
  localparam int unsigned Cands = 12;
  localparam int unsigned NeighCands = 9;
  localparam int unsigned CandC = 9;
  localparam int unsigned QuinSamples = 8;

  // Squares of a vector component, their sums, the weight and the index
  localparam int unsigned SquareBits = 17;
  localparam int unsigned DistBits = 18;
  localparam int unsigned KBits = 7;
  localparam int unsigned PenaltyBits = 23;
  localparam int unsigned WeightBits = 26;
  localparam int unsigned WciBits = BmeBits + WeightBits;
  localparam int unsigned ShiftBits = 9;

  localparam logic [BmeBits-1:0] BmeUnmatched = '1;

  typedef logic [OffsetBits-1:0] frc_offset_t;
  typedef logic [SquareBits-1:0] frc_square_t;
  typedef logic [PenaltyBits-1:0] frc_penalty_t;
  typedef logic [WeightBits-1:0] frc_weight_t;
  typedef logic signed [ShiftBits-1:0] frc_shift_t;

  // ==========================================================================
  // Picture positions
  // ==========================================================================
  // Signed column or line of the picture, before clamping into it
  localparam int unsigned LineBits = 13;

  typedef logic signed [LineBits-1:0] frc_line_t;

  // ==========================================================================
  // Block steps
  // ==========================================================================
  // A step is one block of every segment for the four lines of a group.
  // Four steps are held at once: the one being issued and those being
  // filled ahead of it.
  localparam int unsigned Steps = 4;
  localparam int unsigned StepBits = 2;
  localparam int unsigned SegBits = 2;
  localparam int unsigned RowGroupBits = 10;
  localparam int unsigned PixelBits = 3;
  localparam int unsigned IssueBits = 5;

  typedef logic [StepBits-1:0] frc_step_t;
  typedef logic [SegBits-1:0] frc_seg_t;
  typedef logic [RowGroupBits-1:0] frc_row_group_t;

  // ==========================================================================
  // Search windows
  // ==========================================================================
  // Every segment has two windows per frame, chosen by the parity of the
  // step. Sample (p, y) of the picture sits at [y mod 32][p mod 32], and
  // positions outside the picture hold the nearest edge sample.
  localparam int unsigned WinBanks = 2;
  localparam int unsigned WinCols = 32;
  localparam int unsigned WinColBits = 5;
  localparam int unsigned WinLines = 32;
  localparam int unsigned WinLineBits = 5;

  localparam int unsigned WinQuarters = WinLines / TileHeight;

  typedef logic [WinColBits-1:0] frc_win_col_t;
  typedef logic [WinLineBits-1:0] frc_win_line_t;
  typedef frc_sample_t [WinCols-1:0] frc_win_row_t;
  typedef frc_win_row_t [WinLines-1:0] frc_window_t;

  // Tile answer as written into every quarter that it fills
  typedef frc_win_row_t [TileHeight-1:0] frc_win_block_t;

  // ==========================================================================
  // Window plans
  // ==========================================================================
  // A window reads at most two tile columns, part 0 at the first tile column
  // of its reach and part 1 after it.
  localparam int unsigned WinParts = 2;
  localparam int unsigned WinSlots = WinQuarters * WinParts;
  localparam int unsigned SlotCountBits = 4;

  typedef logic [SlotCountBits-1:0] frc_slot_count_t;

  // Tags of a tile port kept for the takes of the window fill, enough for
  // every tile of a step. The touches use the others.
  localparam int unsigned RefineTakeTags = 32;

  // Samples of an answer written in place or as a copy of its edge
  typedef enum logic [1:0] {
    EdgeOwn   = 2'd0,
    EdgeFirst = 2'd1,
    EdgeLast  = 2'd2
  } frc_refine_edge_e;

  // Where one answer goes: window, quarters, parts and window columns
  typedef struct packed {
    logic                   stale;
    logic                   bank;
    frc_seg_t               seg;
    logic [WinQuarters-1:0] quarters;
    logic [WinParts-1:0]    parts;
    frc_win_col_t           col_first;
    frc_win_col_t           col_last;
    frc_refine_edge_e       row_edge;
    frc_refine_edge_e       col_edge;
  } frc_refine_target_t;

  typedef struct packed {
    logic               valid;
    frc_tile_row_t      row;
    frc_tile_col_t      col;
    frc_refine_target_t target;
  } frc_refine_slot_t;

  // Coarse vectors of a block: C, the left and right neighbours and the
  // vertical one, each already replaced by C when outside the grid
  typedef struct packed {
    frc_cvec_t c;
    frc_cvec_t left;
    frc_cvec_t right;
    frc_cvec_t vert;
  } frc_refine_nb_t;

  typedef struct packed {
    frc_row_group_t group;
    frc_block_col_t bx;
    logic           first;
    frc_refine_nb_t nb;
  } frc_refine_blk_t;

  // Picture area that one frame's window must hold for a block and group,
  // in picture columns and lines before clamping into the picture
  typedef struct packed {
    frc_line_t col_lo;
    frc_line_t col_hi;
    frc_line_t line_lo;
    frc_line_t line_hi;
  } frc_reach_t;

  // ==========================================================================
  // Search box and reach
  // ==========================================================================
  // The box stage and the reach stage of the search and of the touches use
  // the functions below, so both agree on every window.
  localparam int unsigned RefineWideBits = 14;

  typedef logic signed [RefineWideBits-1:0] frc_refine_wide_t;

  localparam frc_refine_wide_t BoxReach = frc_refine_wide_t'(RefineReach);
  localparam frc_refine_wide_t BlockEnd = frc_refine_wide_t'(BlockSize + 1);
  localparam frc_refine_wide_t LineEnd = frc_refine_wide_t'(RefineLanes);
  localparam frc_refine_wide_t QuinReachX = frc_refine_wide_t'(2);
  localparam frc_refine_wide_t QuinReachY = frc_refine_wide_t'(1);

  // Box ends in half pixels. The lower end lies above the upper one when
  // the box is empty.
  typedef struct packed {
    frc_refine_wide_t lo_x;
    frc_refine_wide_t hi_x;
    frc_refine_wide_t lo_y;
    frc_refine_wide_t hi_y;
  } frc_refine_box_t;

  // f(u) and g(u) = u - f(u) at both ends of the box, for one component
  typedef struct packed {
    frc_refine_wide_t f_lo;
    frc_refine_wide_t f_hi;
    frc_refine_wide_t g_lo;
    frc_refine_wide_t g_hi;
  } frc_refine_ends_t;

  typedef frc_reach_t [1:0] frc_refine_reach_t;

  function automatic frc_refine_wide_t refine_max(frc_refine_wide_t a, frc_refine_wide_t b);
    return a > b ? a : b;
  endfunction

  function automatic frc_refine_wide_t refine_min(frc_refine_wide_t a, frc_refine_wide_t b);
    return a < b ? a : b;
  endfunction

  // f(u) = (k * u) >>> 4
  function automatic frc_refine_wide_t refine_shift(frc_phase_t k, frc_refine_wide_t u);
    frc_refine_wide_t product;
    product = u * frc_refine_wide_t'({1'b0, k});
    return product >>> PhaseBits;
  endfunction

  function automatic frc_refine_ends_t refine_ends(frc_phase_t k, frc_refine_wide_t lo,
                                                   frc_refine_wide_t hi);
    frc_refine_ends_t ends;

    ends.f_lo = refine_shift(k, lo);
    ends.f_hi = refine_shift(k, hi);
    ends.g_lo = lo - ends.f_lo;
    ends.g_hi = hi - ends.f_hi;
    return ends;
  endfunction

  function automatic frc_refine_box_t refine_box(logic signed [CoarseXBits-1:0] coarse_x,
                                                 logic signed [CoarseYBits-1:0] coarse_y,
                                                 logic [7:0] search_x, logic [6:0] search_y);
    frc_refine_wide_t limit_x;
    frc_refine_wide_t limit_y;
    frc_refine_wide_t cx;
    frc_refine_wide_t cy;
    frc_refine_box_t  box;

    limit_x  = refine_min(frc_refine_wide_t'(search_x), frc_refine_wide_t'(VecRangeX));
    limit_y  = refine_min(frc_refine_wide_t'(search_y), frc_refine_wide_t'(VecRangeY));
    cx       = frc_refine_wide_t'(coarse_x) <<< 1;
    cy       = frc_refine_wide_t'(coarse_y) <<< 1;
    box.lo_x = refine_max(cx - BoxReach, -limit_x);
    box.hi_x = refine_min(cx + BoxReach, limit_x);
    box.lo_y = refine_max(cy - BoxReach, -limit_y);
    box.hi_y = refine_min(cy + BoxReach, limit_y);
    return box;
  endfunction

  // Picture area of the windows of A and B for a block at (x0, y0). The
  // quincunx reaches two columns and one line beyond the block.
  function automatic frc_refine_reach_t refine_reach(frc_refine_wide_t x0, frc_refine_wide_t y0,
                                                     frc_refine_ends_t ends_x,
                                                     frc_refine_ends_t ends_y);
    frc_refine_reach_t reach;

    reach[0].col_lo  = LineBits'(x0 - ends_x.f_hi - QuinReachX);
    reach[0].col_hi  = LineBits'(x0 + BlockEnd - ends_x.f_lo);
    reach[1].col_lo  = LineBits'(x0 + ends_x.g_lo - QuinReachX);
    reach[1].col_hi  = LineBits'(x0 + BlockEnd + ends_x.g_hi);
    reach[0].line_lo = LineBits'(y0 - ends_y.f_hi - QuinReachY);
    reach[0].line_hi = LineBits'(y0 + LineEnd - ends_y.f_lo);
    reach[1].line_lo = LineBits'(y0 + ends_y.g_lo - QuinReachY);
    reach[1].line_hi = LineBits'(y0 + LineEnd + ends_y.g_hi);
    return reach;
  endfunction

  // Per-offset tables of one component, for u = base + o: f(u), the rise
  // f(u + 1) - f(u), K (u - p)^2 and u^2
  typedef struct packed {
    frc_shift_t [Offsets-1:0]   shift;
    logic [Offsets-2:0]         rise;
    frc_penalty_t [Offsets-1:0] penalty;
    frc_square_t [Offsets-1:0]  mag;
  } frc_refine_tab_t;

  // Candidates that do not depend on L, with the band origin of each frame
  // as window line and column
  localparam int unsigned Fixed = 4;
  localparam int unsigned FixC = 0;
  localparam int unsigned FixLeft = 1;
  localparam int unsigned FixRight = 2;
  localparam int unsigned FixVert = 3;

  typedef struct packed {
    frc_vec_t            vec;
    frc_weight_t         weight;
    logic [DistBits-1:0] mag;
    frc_win_line_t [1:0] band_line;
    frc_win_col_t [1:0]  band_col;
  } frc_refine_fixed_t;

  // Everything the loop, the bands and the fills need of one block
  typedef struct packed {
    frc_vec_t                      coarse;
    frc_vec_t                      base;
    frc_offset_t                   top_x;
    frc_offset_t                   top_y;
    frc_refine_fixed_t [Fixed-1:0] fixed;
    logic                          reliable;
    logic                          first;
    frc_coord_t                    x;
    frc_coord_t                    y;
    frc_refine_tab_t               tab_x;
    frc_refine_tab_t               tab_y;
    frc_reach_t [1:0]              reach;
  } frc_refine_desc_t;

  // Index of C, left, right and vertical neighbour in the box stage
  localparam int unsigned NbC = 3;
  localparam int unsigned NbLeft = 2;
  localparam int unsigned NbRight = 1;
  localparam int unsigned NbVert = 0;

  // Bands of the fixed candidates: six lines by twelve columns per frame
  localparam int unsigned BandLines = RefineLanes + 2;
  localparam int unsigned BandCols = BlockSize + 4;
  localparam int unsigned BandKinds = 3;

  typedef frc_sample_t [BandLines-1:0][BandCols-1:0] frc_band_t;
  typedef logic [BmeBits-1:0] frc_bme_t;

  // Patch of the loop: seven columns by five lines around the end of clamp(L)
  localparam int unsigned PatchLines = 5;
  localparam int unsigned PatchCols = 7;

  typedef frc_sample_t [PatchLines-1:0][PatchCols-1:0] frc_patch_t;

  // ==========================================================================
  // Candidate loop
  // ==========================================================================
  typedef logic [DistBits-1:0] frc_dist_t;

  // Candidate that does not depend on L
  typedef struct packed {
    frc_vec_t    vec;
    frc_weight_t weight;
    frc_dist_t   mag;
  } frc_refine_cand_t;

  // Neighbourhood of clamp(L) in one lane
  typedef struct packed {
    logic [1:0]            rise_x;
    logic [1:0]            rise_y;
    logic [NeighCands-1:0] keep;
    frc_vec_t              centre;
    frc_penalty_t [2:0]    pen_x;
    frc_penalty_t [2:0]    pen_y;
    frc_square_t [2:0]     mag_x;
    frc_square_t [2:0]     mag_y;
  } frc_refine_near_t;

  // Patch origins of one lane in the A and B windows
  typedef struct packed {
    frc_win_line_t [1:0] line;
    frc_win_col_t [1:0]  col;
  } frc_refine_origin_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
