// ============================================================================
// frc_pkg.sv : build parameters and shared types
// ============================================================================

package frc_pkg;

  // Package constants serve every unit, both builds and the testbench, so a
  // given build leaves some of them unused.
  /* verilator lint_off UNUSEDPARAM */

  // ==========================================================================
  // Build selection
  // ==========================================================================
  typedef enum logic {
    FRC_BUILD_TV     = 1'b0,
    FRC_BUILD_GAMING = 1'b1
  } frc_build_e;

  // The gaming file list defines FRC_GAMING. Every size below follows Build.
`ifdef FRC_GAMING
  localparam frc_build_e Build = FRC_BUILD_GAMING;
`else
  localparam frc_build_e Build = FRC_BUILD_TV;
`endif

  localparam bit IsGaming = (Build == FRC_BUILD_GAMING);

  // ==========================================================================
  // Picture
  // ==========================================================================
  localparam int unsigned MaxWidth      = IsGaming ? 2560 : 3840;
  localparam int unsigned MaxHeight     = IsGaming ? 1440 : 2160;
  localparam int unsigned CoordBits     = 12;
  localparam int unsigned PixBits       = 10;
  localparam int unsigned GroupPixels   = 4;
  localparam int unsigned GroupBits     = GroupPixels * 2 * PixBits;
  localparam int unsigned MaxGroups     = MaxWidth / GroupPixels;
  localparam int unsigned GroupIdxBits  = $clog2(MaxGroups);

  // Minimum programmed picture, so every unit sees at least two tiles a row
  // and two block rows.
  localparam int unsigned MinWidth      = 64;
  localparam int unsigned MinHeight     = 16;

  typedef logic [CoordBits-1:0] frc_coord_t;
  typedef logic [PixBits-1:0] frc_sample_t;

  // Luma in the low half, chroma (Cb on even columns, Cr on odd) in the high
  typedef struct packed {
    frc_sample_t c;
    frc_sample_t y;
  } frc_pix_t;

  // Pixel p of a group at bits [20p+19:20p], as on the stream
  typedef frc_pix_t [GroupPixels-1:0] frc_group_t;

  // ==========================================================================
  // Tiles and frame layout
  // ==========================================================================
  localparam int unsigned TileWidth     = 32;
  localparam int unsigned TileHeight    = 8;
  localparam int unsigned TileRowBytes  = TileWidth * 20 / 8;
  localparam int unsigned TileBytes     = TileRowBytes * TileHeight;
  localparam int unsigned TilesPerPage  = 6;
  localparam int unsigned PageBytes     = 4096;
  localparam int unsigned PageBits      = 12;
  localparam int unsigned MaxTileCols   = MaxWidth / TileWidth;
  localparam int unsigned MaxTileRows   = MaxHeight / TileHeight;
  localparam int unsigned TileColBits   = 7;
  localparam int unsigned TileRowBits   = 9;
  localparam int unsigned TileSubRowBits = 3;
  localparam int unsigned QtrLineBytes  = 2048;
  localparam int unsigned QtrLineBits   = 11;

  typedef logic [TileColBits-1:0] frc_tile_col_t;
  typedef logic [TileRowBits-1:0] frc_tile_row_t;

  // Blocks of 8x8 pixels, one coarse vector each, so a block row is a tile row
  localparam int unsigned BlockSize     = 8;
  localparam int unsigned MaxBlockCols  = MaxWidth / BlockSize;
  localparam int unsigned BlockColBits  = 9;

  typedef logic [BlockColBits-1:0] frc_block_col_t;

  // ==========================================================================
  // Frame buffers, source frames and time
  // ==========================================================================
  localparam int unsigned MaxBuffers    = IsGaming ? 16 : 8;
  localparam int unsigned MinBuffers    = 3;
  localparam int unsigned BufBits       = 4;
  localparam int unsigned BufCountBits  = 5;
  localparam int unsigned FrameNoBits   = 16;
  localparam int unsigned TimeBits      = 48;
  localparam int unsigned OutSeqBits    = 32;
  localparam int unsigned DiffSumBits   = 32;

  typedef logic [BufBits-1:0] frc_buf_t;
  typedef logic [FrameNoBits-1:0] frc_frame_no_t;
  typedef logic [TimeBits-1:0] frc_time_t;

  typedef struct packed {
    frc_buf_t      buf_idx;
    frc_tile_row_t row;
    frc_tile_col_t col;
  } frc_tile_t;

  // ==========================================================================
  // Phase
  // ==========================================================================
  // The quantized phase is k/16 with k in 0..15.
  localparam int unsigned PhaseBits     = 4;
  localparam int unsigned PhaseOne      = 16;

  typedef logic [PhaseBits-1:0] frc_phase_t;

  // Programmed step 1/Q
  typedef enum logic [1:0] {
    FRC_STEP_HALF      = 2'd0,
    FRC_STEP_QUARTER   = 2'd1,
    FRC_STEP_EIGHTH    = 2'd2,
    FRC_STEP_SIXTEENTH = 2'd3
  } frc_step_e;

  // ==========================================================================
  // Vectors
  // ==========================================================================
  localparam int signed VecRangeX       = 128;
  localparam int signed VecRangeY       = 64;
  localparam int unsigned VecXBits      = 9;
  localparam int unsigned VecYBits      = 8;
  localparam int unsigned CoarseXBits   = 8;
  localparam int unsigned CoarseYBits   = 7;
  localparam int unsigned FadeBits      = 5;
  localparam int unsigned FadeOne       = 16;

  // Full resolution, integer pixels, positive right and down
  typedef struct packed {
    logic signed [VecXBits-1:0] x;
    logic signed [VecYBits-1:0] y;
  } frc_vec_t;

  // Quarter resolution, one per 8x8 block, 16 bits as stored in a field
  typedef struct packed {
    logic                          reliable;
    logic signed [CoarseYBits-1:0] y;
    logic signed [CoarseXBits-1:0] x;
  } frc_cvec_t;

  // Which source frames an output pixel is fetched from
  typedef enum logic [1:0] {
    FRC_FETCH_BIDIR = 2'd0,
    FRC_FETCH_PREV  = 2'd1,
    FRC_FETCH_NEXT  = 2'd2
  } frc_fetch_e;

  // Per-pixel motion handed to the interpolator
  typedef struct packed {
    frc_vec_t                vec;
    frc_fetch_e              fetch;
    logic [FadeBits-1:0]     fade;
  } frc_motion_t;

  typedef frc_motion_t [GroupPixels-1:0] frc_group_motion_t;

  // ==========================================================================
  // Motion estimation
  // ==========================================================================
  // Coarse SAD of a 4x4 quarter-resolution block and refined BME of an
  // 8-sample quincunx, each saturating at all ones when unmatched
  localparam int unsigned SadBits       = 12;
  localparam int unsigned BmeBits       = 13;
  localparam int unsigned RefineLanes   = 4;
  localparam int unsigned RefineSegs    = 4;
  localparam int unsigned RefineReach   = 8;
  localparam int unsigned MaxBlockRows  = MaxHeight / BlockSize;
  localparam int unsigned FieldRowBytes = 1024;
  localparam int unsigned FieldSlots    = 3;
  localparam int unsigned FieldSlotPages = 68;

  // Programmed search range in full-resolution pixels
  typedef struct packed {
    logic [7:0] x;
    logic [6:0] y;
  } frc_search_t;

  // Refined or filtered vector of one pixel, with its residual and the
  // reliability of its coarse block
  typedef struct packed {
    frc_vec_t           vec;
    logic [BmeBits-1:0] bme;
    logic               reliable;
  } frc_rvec_t;

  // Refinement output: lane l carries pixel (x, y + l)
  typedef struct packed {
    frc_coord_t                   y;
    frc_coord_t                   x;
    frc_rvec_t [RefineLanes-1:0]  pix;
  } frc_refine_out_t;

  // Median output: pixels x to x + 3 of line y, in raster order
  typedef struct packed {
    frc_coord_t                   y;
    frc_coord_t                   x;
    frc_rvec_t [GroupPixels-1:0]  pix;
  } frc_vec_group_t;

  // ==========================================================================
  // Output frame descriptor
  // ==========================================================================
  // One per output frame, made by the sequencer. Times are core cycles
  // modulo 2^48. num and den are T - t_A and t_B - t_A.
  typedef struct packed {
    logic                  has_a;
    logic                  has_b;
    logic                  copy;
    logic                  source_late;
    logic                  estimator_late;
    logic                  scene_cut;
    frc_phase_t            k;
    frc_buf_t              buf_a;
    frc_buf_t              buf_b;
    frc_frame_no_t         frame_a;
    frc_frame_no_t         frame_b;
    logic [OutSeqBits-1:0] seq;
    frc_time_t             start;
    frc_time_t             length;
    frc_time_t             t;
    frc_time_t             t_a;
    frc_time_t             t_b;
    frc_time_t             num;
    frc_time_t             den;
  } frc_desc_t;

  // Source frame as listed by capture or the cadence detector
  typedef struct packed {
    frc_buf_t                buf_idx;
    frc_frame_no_t           frame_no;
    frc_time_t               stamp;
    logic [DiffSumBits-1:0]  diff;
  } frc_source_t;

  // ==========================================================================
  // Reference cache window port
  // ==========================================================================
  // A window is two rows of eight pixels with its top-left at (x, y), x even,
  // lying wholly inside the programmed picture.
  localparam int unsigned WinWidth      = 8;
  localparam int unsigned WinHeight     = 2;

  typedef struct packed {
    frc_buf_t   buf_idx;
    frc_coord_t y;
    frc_coord_t x;
  } frc_win_req_t;

  typedef struct packed {
    logic                                 err;
    frc_pix_t [WinHeight-1:0][WinWidth-1:0] pix;
  } frc_win_rsp_t;

  // ==========================================================================
  // Reference cache tile port
  // ==========================================================================
  // A read looks a tile up and answers with its luma. A touch looks a tile
  // up, fills it on a miss, pins its line and answers with the way once the
  // line is valid. A take names the tile and way of a pinned line, reads it
  // without a tag lookup, answers with its luma and releases the pin. A tag
  // is not carried by any other unanswered request of the same port, and a
  // requester holds at most TilePinCredit pins per port (touches issued and
  // not yet taken). A frame start drops every unanswered touch and every pin.
  localparam int unsigned TileTagBits   = 6;
  localparam int unsigned TileTags      = 1 << TileTagBits;
  localparam int unsigned TileWayBits   = 2;
  localparam int unsigned TilePinCredit = 128;

  typedef logic [TileTagBits-1:0] frc_tile_tag_t;
  typedef logic [TileWayBits-1:0] frc_tile_way_t;

  typedef enum logic [1:0] {
    TileRead  = 2'd0,
    TileTouch = 2'd1,
    TileTake  = 2'd2
  } frc_tile_op_e;

  // rank is the block row that a touch serves, way the line that a take reads
  typedef struct packed {
    frc_tile_tag_t tag;
    frc_tile_op_e  op;
    frc_tile_row_t rank;
    frc_tile_way_t way;
    frc_tile_t     tile;
  } frc_tile_req_t;

  // A touch answer carries no luma
  typedef struct packed {
    frc_tile_tag_t                                tag;
    frc_tile_op_e                                 op;
    logic                                         err;
    frc_tile_way_t                                way;
    frc_sample_t [TileHeight-1:0][TileWidth-1:0] luma;
  } frc_tile_rsp_t;

  // ==========================================================================
  // Output word to the raster
  // ==========================================================================
  // first marks group 0 of line 0 of an output frame
  typedef struct packed {
    logic       first;
    frc_group_t pix;
  } frc_out_word_t;

  // Raster timing handed to clk_out once per frame, in pixels
  localparam int unsigned HTimeBits     = 13;
  localparam int unsigned VTimeBits     = 12;

  typedef struct packed {
    logic                 enable;
    logic                 hsync_high;
    logic                 vsync_high;
    logic [HTimeBits-1:0] h_total;
    logic [HTimeBits-1:0] h_active;
    logic [HTimeBits-1:0] h_sync_start;
    logic [HTimeBits-1:0] h_sync_end;
    logic [VTimeBits-1:0] v_total;
    logic [VTimeBits-1:0] v_active;
    logic [VTimeBits-1:0] v_sync_start;
    logic [VTimeBits-1:0] v_sync_end;
  } frc_raster_t;

  // ==========================================================================
  // Address helpers
  // ==========================================================================
  // Page of a tile column within its tile row. col * 43 >> 8 equals col / 6
  // for every col below 128.
  function automatic logic [4:0] frc_col_page(frc_tile_col_t col);
    return 5'((13'(col) * 13'd43) >> 8);
  endfunction

  // Slot 0..5 of a tile column within its page
  function automatic logic [2:0] frc_col_slot(frc_tile_col_t col);
    logic [TileColBits-1:0] base;
    base = TileColBits'(frc_col_page(col)) * TileColBits'(TilesPerPage);
    return 3'(col - base);
  endfunction

  // Pages per tile row for a programmed width, ceil(width / 32 / 6)
  function automatic logic [4:0] frc_row_pages(frc_coord_t width);
    frc_tile_col_t cols_plus;
    cols_plus = TileColBits'(width >> 5) + TileColBits'(TilesPerPage - 1);
    return frc_col_page(cols_plus);
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
