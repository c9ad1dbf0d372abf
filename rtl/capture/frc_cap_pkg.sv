// ============================================================================
// frc_cap_pkg.sv : capture internal types and sizes
// ============================================================================

package frc_cap_pkg;

  import frc_pkg::*;
  import frc_mem_pkg::*;

  // Sizes serve both builds, so a given build leaves some of them unused.
  /* verilator lint_off UNUSEDPARAM */

  // ==========================================================================
  // Frames in flight and write tags
  // ==========================================================================
  // A slot follows one taken frame from its start of frame to its hand-off.
  localparam int unsigned SlotCount = 4;
  localparam int unsigned SlotBits = 2;
  localparam int unsigned CapTags = 16;
  localparam int unsigned CapTagBits = 4;

  typedef logic [SlotBits-1:0] frc_cap_slot_t;
  typedef logic [CapTagBits-1:0] frc_cap_tag_t;

  // Jobs plus bursts outstanding for one slot
  localparam int unsigned WorkBits = 6;

  typedef logic [WorkBits-1:0] frc_cap_work_t;

  // Cycles from the end of a frame's stream to the last job its beats push
  localparam int unsigned CloseDelay = 12;

  // ==========================================================================
  // Stream position
  // ==========================================================================
  localparam int unsigned BeatIdxBits = 10;

  typedef logic [BeatIdxBits-1:0] frc_cap_beat_idx_t;

  // ==========================================================================
  // Band buffer
  // ==========================================================================
  // A band word holds four beats (16 pixels). A line takes at most 252 words,
  // so each of the eight lines of a band gets 256 word addresses.
  localparam int unsigned WordBeats = 4;
  localparam int unsigned WordBits = WordBeats * GroupBits;
  localparam int unsigned WordIdxBits = 8;
  localparam int unsigned BandAddrBits = TileSubRowBits + WordIdxBits;
  localparam int unsigned BandDepth = 1 << BandAddrBits;
  localparam int unsigned TileWords = TileHeight * TileWidth / (WordBeats * GroupPixels);
  localparam int unsigned TileBeats = TileBytes / AxiBeatBytes;
  localparam int unsigned TileWordBits = $clog2(TileWords);
  localparam int unsigned TileBeatBits = $clog2(TileBeats);

  typedef logic [BandAddrBits-1:0] frc_band_addr_t;
  typedef logic [WordBits-1:0] frc_band_word_t;

  // ==========================================================================
  // Quarter-resolution copy
  // ==========================================================================
  localparam int unsigned QtrBits = 8;
  localparam int unsigned PairSumBits = PixBits + 1;
  localparam int unsigned PairRamDepth = 1 << BeatIdxBits;
  localparam int unsigned QtrBeatBits = 6;
  localparam int unsigned QtrRamDepth = 2 << QtrBeatBits;
  localparam int unsigned QtrRowBits = CoordBits - 1;
  localparam int unsigned QtrPerBeat = GroupPixels / 2;
  localparam int unsigned QtrBeatGroups = AxiDataBits / (QtrPerBeat * QtrBits);

  typedef logic [QtrBits-1:0] frc_qtr_t;
  typedef logic [PairSumBits-1:0] frc_pair_sum_t;

  // ==========================================================================
  // Signatures
  // ==========================================================================
  // 64 samples of at most 255 fit in 14 bits. A bank word holds four tile
  // pairs (112 bits), which fill three 2048x39 macros in width, two deep in
  // the television build and one in the gaming build.
  localparam int unsigned SigBits = 14;
  localparam int unsigned SigRowBits = 12;
  localparam int unsigned SigPairs = MaxTileCols / 2 * MaxTileRows;
  localparam int unsigned SigWordPairs = 4;
  localparam int unsigned SigPairBits = 2;
  localparam int unsigned SigDepth = (SigPairs + SigWordPairs - 1) / SigWordPairs;
  localparam int unsigned SigAddrBits = $clog2(SigDepth);
  localparam int unsigned ColRamDepth = 1 << TileColBits;

  typedef logic [SigBits-1:0] frc_sig_t;

  // ==========================================================================
  // Capture FIFO, clk_in to core
  // ==========================================================================
  typedef enum logic [1:0] {
    FRC_CAP_BEAT  = 2'd0,
    FRC_CAP_SOF   = 2'd1,
    FRC_CAP_ABORT = 2'd2,
    FRC_CAP_EXTRA = 2'd3
  } frc_cap_kind_e;

  // Why a frame is discarded. On a start of frame or an abort entry it is
  // the fate of the frame that was open before.
  typedef enum logic [1:0] {
    FRC_CAP_NONE     = 2'd0,
    FRC_CAP_FORMAT   = 2'd1,
    FRC_CAP_OVERFLOW = 2'd2,
    FRC_CAP_WRESP    = 2'd3
  } frc_cap_cause_e;

  typedef struct packed {
    frc_cap_kind_e  kind;
    frc_cap_cause_e cause;
    logic           eol;
    logic           eof;
    frc_group_t     data;
  } frc_cap_entry_t;

  // Picture setup carried to clk_in. live is set in every transfer, so it
  // reads low while the crossing is flushed.
  typedef struct packed {
    logic       live;
    logic       enable;
    frc_coord_t width;
    frc_coord_t height;
  } frc_cap_setup_t;

  // ==========================================================================
  // Core-side beats and jobs
  // ==========================================================================
  typedef struct packed {
    logic              sof;
    logic              eol;
    logic              eof;
    frc_coord_t        line;
    frc_cap_beat_idx_t beat;
    frc_cap_slot_t     slot;
    logic              bank;
    frc_group_t        data;
  } frc_cap_beat_t;

  // Two quarter samples of an odd line with the position of its beat
  typedef struct packed {
    frc_qtr_t [QtrPerBeat-1:0] sample;
    frc_cap_beat_idx_t                 beat;
    frc_coord_t                        line;
    logic                              eof;
    frc_cap_slot_t                     slot;
    logic                              bank;
  } frc_cap_qbeat_t;

  // Eight complete lines in one half of the band buffer
  typedef struct packed {
    logic          half;
    frc_tile_row_t row;
    frc_cap_slot_t slot;
  } frc_cap_band_job_t;

  // One quarter line in one half of the quarter line buffer
  typedef struct packed {
    logic                  half;
    logic [QtrRowBits-1:0] line;
    frc_cap_slot_t         slot;
  } frc_cap_qtr_job_t;

  // Per-slot bookkeeping strobe
  typedef struct packed {
    logic          valid;
    frc_cap_slot_t slot;
  } frc_cap_slot_ev_t;

  // ==========================================================================
  // Write bursts
  // ==========================================================================
  typedef struct packed {
    frc_addr_t             addr;
    logic [AxiLenBits-1:0] len;
    frc_cap_slot_t         slot;
  } frc_cap_burst_t;

  typedef struct packed {
    frc_data_t data;
    logic      last;
  } frc_cap_wbeat_t;

  typedef struct packed {
    logic          valid;
    frc_cap_slot_t slot;
    logic          error;
  } frc_cap_rsp_ev_t;

  // Frame memory layout of a slot. tile_cols and row_pages follow the
  // length of the frame's first line.
  typedef struct packed {
    frc_page_t     fb_page;
    frc_page_t     qtr_page;
    frc_tile_col_t tile_cols;
    logic [4:0]    row_pages;
  } frc_cap_layout_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
