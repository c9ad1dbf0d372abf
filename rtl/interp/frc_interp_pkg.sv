// ============================================================================
// frc_interp_pkg.sv : interpolator internal types and sizes
// ============================================================================

package frc_interp_pkg;

  import frc_pkg::*;

  // Constants serve several interpolator units, so each leaves some unused.
  /* verilator lint_off UNUSEDPARAM */

  // ==========================================================================
  // Window ports
  // ==========================================================================
  localparam int unsigned NumPorts = 2;
  localparam int unsigned PortA = 0;
  localparam int unsigned PortB = 1;

  // Four motion windows and one co-sited window per port and group at most
  localparam int unsigned MaxMotionWin = GroupPixels;
  localparam int unsigned MaxWin = MaxMotionWin + 1;
  localparam int unsigned WinIdxBits = 3;
  localparam int unsigned WinColBits = 3;

  // Bilinear fraction in 1/8 sample
  localparam int unsigned FracBits = 3;
  localparam int unsigned WeightBits = FadeBits;

  typedef logic [WinIdxBits-1:0] frc_win_idx_t;
  typedef logic [WinColBits-1:0] frc_win_col_t;
  typedef logic [FracBits-1:0] frc_frac_t;
  typedef logic [WeightBits-1:0] frc_weight_t;

  // ==========================================================================
  // Output line buffer
  // ==========================================================================
  localparam int unsigned NumSlots = 6;
  localparam int unsigned SlotBits = 3;
  localparam int unsigned SegGroups = TileWidth / GroupPixels;
  localparam int unsigned BankBits = 3;
  localparam int unsigned NumBanks = SegGroups;
  localparam int unsigned SegBits = 7;
  localparam int unsigned MaxSegs = MaxWidth / TileWidth;
  localparam int unsigned BufAddrBits = SlotBits + SegBits;
  localparam int unsigned BufDepth = NumSlots << SegBits;
  localparam int unsigned LineBits = CoordBits;

  typedef logic [SlotBits-1:0] frc_slot_t;
  typedef logic [SegBits-1:0] frc_seg_t;
  typedef logic [BankBits-1:0] frc_bank_t;
  typedef logic [GroupIdxBits-1:0] frc_group_idx_t;
  typedef logic [LineBits-1:0] frc_line_t;
  typedef logic [BufAddrBits-1:0] frc_buf_addr_t;
  typedef logic [SegGroups-1:0] frc_seg_mask_t;

  // Black is luma 64 and chroma 512.
  localparam frc_sample_t BlackLuma = 10'd64;
  localparam frc_sample_t BlackChroma = 10'd512;

  // Kind of data a buffer entry or a drained group holds
  typedef enum logic [1:0] {
    FRC_GK_EMPTY   = 2'd0,
    FRC_GK_INTERP  = 2'd1,
    FRC_GK_COSITED = 2'd2,
    FRC_GK_HOLE    = 2'd3
  } frc_group_kind_e;

  typedef struct packed {
    frc_group_kind_e kind;
    frc_group_t      pix;
  } frc_buf_entry_t;

  // Raster position of a group
  typedef struct packed {
    frc_line_t      line;
    frc_group_idx_t group;
  } frc_raster_pos_t;

  // One write port of a buffer bank, as the drain snoops it
  typedef struct packed {
    logic           en;
    frc_buf_addr_t  addr;
    frc_buf_entry_t entry;
  } frc_bank_wr_t;

  typedef struct packed {
    logic      en;
    frc_slot_t slot;
    frc_seg_t  seg;
  } frc_flag_set_t;

  // ==========================================================================
  // Frame
  // ==========================================================================
  typedef enum logic [1:0] {
    FRC_FRAME_BLACK  = 2'd0,
    FRC_FRAME_COPY   = 2'd1,
    FRC_FRAME_INTERP = 2'd2
  } frc_frame_mode_e;

  // ==========================================================================
  // Fetch to gather
  // ==========================================================================
  // Where one pixel finds its 2x2 luma and chroma taps inside a window
  typedef struct packed {
    logic         need;
    frc_win_idx_t win;
    frc_win_col_t luma_col0;
    frc_win_col_t luma_col1;
    frc_win_col_t chroma_col0;
    frc_win_col_t chroma_col1;
    logic         row0;
    logic         row1;
    frc_frac_t    frac_x;
    frc_frac_t    frac_y;
    frc_frac_t    frac_cx;
  } frc_pix_tap_t;

  typedef struct packed {
    frc_pix_tap_t [NumPorts-1:0][GroupPixels-1:0] tap;
    frc_weight_t [GroupPixels-1:0]                weight_b;
    frc_weight_t [GroupPixels-1:0]                fade;
    frc_win_idx_t [NumPorts-1:0]                  num_win;
    logic                                         skip;
    logic                                         cosited_need;
    logic                                         cosited_port;
    frc_win_idx_t                                 cosited_win;
    frc_win_col_t                                 cosited_col;
    logic                                         cosited_row;
  } frc_interp_desc_t;

  typedef struct packed {
    frc_coord_t y;
    frc_coord_t x;
  } frc_win_pos_t;

  // Window requests of one group, issued in index order per port
  typedef struct packed {
    frc_win_pos_t [NumPorts-1:0][MaxWin-1:0] win;
    frc_win_idx_t [NumPorts-1:0]             num_win;
  } frc_interp_reqs_t;

  // ==========================================================================
  // Gather to blend
  // ==========================================================================
  // Taps in the order (ix, iy), (ix+1, iy), (ix, iy+1), (ix+1, iy+1)
  typedef struct packed {
    frc_sample_t [3:0] luma;
    frc_sample_t [3:0] chroma;
    frc_frac_t         frac_x;
    frc_frac_t         frac_y;
    frc_frac_t         frac_cx;
  } frc_tap_samples_t;

  typedef struct packed {
    frc_tap_samples_t [NumPorts-1:0] src;
    frc_weight_t                     weight_b;
    frc_weight_t                     fade;
    frc_pix_t                        cosited;
  } frc_blend_pix_t;

  // A skipped group was sent by the drain before the interpolator reached
  // it. A hole touched a window with a read error.
  typedef struct packed {
    logic                             skip;
    logic                             hole;
    frc_blend_pix_t [GroupPixels-1:0] pix;
  } frc_blend_in_t;

  typedef struct packed {
    logic       skip;
    logic       hole;
    frc_group_t pix;
  } frc_interp_group_t;

  // ==========================================================================
  // Rescue reader
  // ==========================================================================
  localparam int unsigned RescueTags = 16;
  localparam int unsigned RescueTagBits = 4;
  localparam int unsigned BeatGroups = 4;

  // A group decoded from a rescue beat
  typedef struct packed {
    logic       valid;
    frc_line_t  line;
    frc_slot_t  slot;
    frc_seg_t   seg;
    frc_bank_t  bank;
    logic       hole_mode;
    logic       hole_pick;
    frc_group_t pix;
  } frc_rescue_wr_t;

  // A tile row of a rescue read that arrived whole and without error
  typedef struct packed {
    logic      valid;
    frc_line_t line;
    frc_slot_t slot;
    frc_seg_t  seg;
    logic      hole_mode;
  } frc_rescue_row_t;

  // Segment the interpolator left with holes
  typedef struct packed {
    frc_line_t     line;
    frc_slot_t     slot;
    frc_seg_t      seg;
    frc_seg_mask_t mask;
  } frc_hole_req_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic logic frc_pos_before(frc_raster_pos_t a, frc_raster_pos_t b);
    return (a.line < b.line) || ((a.line == b.line) && (a.group < b.group));
  endfunction

  function automatic frc_buf_addr_t frc_buf_addr(frc_slot_t slot, frc_seg_t seg);
    return {slot, seg};
  endfunction

  // Slot of a line that lies offset lines after a line held in slot base
  function automatic frc_slot_t frc_slot_add(frc_slot_t base, logic [SlotBits-1:0] offset);
    logic [SlotBits:0] sum;
    sum = {1'b0, base} + {1'b0, offset};
    if (sum >= (SlotBits + 1)'(NumSlots)) begin
      sum = sum - (SlotBits + 1)'(NumSlots);
    end
    return sum[SlotBits-1:0];
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
