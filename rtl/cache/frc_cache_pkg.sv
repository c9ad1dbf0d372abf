// ============================================================================
// frc_cache_pkg.sv : reference cache geometry and internal types
// ============================================================================

package frc_cache_pkg;

  import frc_pkg::*;
  import frc_mem_pkg::*;

  // ==========================================================================
  // Geometry
  // ==========================================================================
  // A line is one tile. Tags sit in eight banks selected by the side of the
  // buffer (its bank bit), the tile-column parity and the tile-row parity.
  // Data sits in 32 banks of tile rows selected by the side, the tile-column
  // parity and the row within the tile.
  localparam int unsigned Ways = 4;
  localparam int unsigned WayBits = 2;
  localparam int unsigned SetBits = 6;
  localparam int unsigned NumSets = 1 << SetBits;
  localparam int unsigned NumQuads = 4;
  localparam int unsigned QuadBits = 2;
  localparam int unsigned NumTagBanks = 8;
  localparam int unsigned TagBankBits = 3;
  localparam int unsigned NumDataBanks = 32;
  localparam int unsigned DataBankBits = 5;
  localparam int unsigned NumEntries = 512;
  localparam int unsigned EntryBits = 9;
  localparam int unsigned RowDataBits = TileWidth * 2 * PixBits;
  localparam int unsigned TileBeats = TileBytes / AxiBeatBytes;
  localparam int unsigned BeatBits = 5;
  localparam int unsigned NumSlots = 4;
  localparam int unsigned FrameIdBits = 2;
  localparam int unsigned OffsetBits = 5;
  localparam int unsigned TilePorts = 2;
  localparam int unsigned PinBits = 3;
  localparam int unsigned MaxPinnedLines = 3;
  localparam int unsigned AsmSlots = 6;
  localparam int unsigned EpochBits = 2;

  typedef logic [SetBits-1:0] frc_cache_set_t;
  typedef logic [WayBits-1:0] frc_cache_way_t;
  typedef logic [QuadBits-1:0] frc_cache_quad_t;
  typedef logic [TagBankBits-1:0] frc_cache_tbank_t;
  typedef logic [DataBankBits-1:0] frc_cache_dbank_t;
  typedef logic [EntryBits-1:0] frc_cache_entry_t;
  typedef logic [RowDataBits-1:0] frc_cache_row_t;
  typedef logic [FrameIdBits-1:0] frc_cache_frame_t;
  typedef logic [BeatBits-1:0] frc_cache_beat_t;
  typedef logic [EpochBits-1:0] frc_cache_epoch_t;

  // ==========================================================================
  // Requests and tags
  // ==========================================================================
  // A tile with the side of its buffer and its set, as looked up
  typedef struct packed {
    frc_tile_t      tile;
    logic           side;
    frc_cache_set_t set;
  } frc_cache_lookup_t;

  // Tag kept for the allocator, with the block row and frame that reserved it
  typedef struct packed {
    frc_tile_t        tile;
    frc_tile_row_t    use_row;
    frc_cache_frame_t frame;
  } frc_cache_tag_t;

  typedef struct packed {
    frc_cache_tbank_t bank;
    frc_cache_set_t   set;
    frc_cache_way_t   way;
  } frc_cache_loc_t;

  // Fill handed from the allocator to the fill engine
  typedef struct packed {
    frc_tag_t       tag;
    frc_tile_t      tile;
    frc_cache_loc_t loc;
    logic           prefetch;
  } frc_cache_fill_t;

  // Window decoded into its tiles, indexed by quad {column parity, row parity}
  typedef struct packed {
    logic                          side;
    frc_buf_t                      buf_idx;
    frc_tile_col_t [1:0]           col;
    frc_tile_row_t [1:0]           row;
    logic [NumQuads-1:0]           need;
    frc_cache_set_t [NumQuads-1:0] set;
    logic [TileSubRowBits-1:0]     sub_row;
    logic [OffsetBits-1:0]         offset;
    logic                          left_parity;
    logic                          top_parity;
    logic                          bottom_parity;
  } frc_cache_win_t;

  // ==========================================================================
  // Index helpers
  // ==========================================================================
  // Tile pairs of one parity class are numbered along the picture and taken
  // modulo the 64 sets, so consecutive tile rows share every set evenly.
  function automatic frc_cache_set_t frc_cache_set(frc_tile_col_t col, frc_tile_row_t row,
                                                   frc_cache_set_t pairs);
    return frc_cache_set_t'(32'(col >> 1) + 32'(row >> 1) * 32'(pairs));
  endfunction

  // Tile pairs per tile row of the programmed picture
  function automatic frc_cache_set_t frc_cache_pairs(frc_coord_t width);
    return frc_cache_set_t'(width >> 6);
  endfunction

  // Lowest set bit of a tile port's tag mask at or after start, wrapping
  // around
  function automatic frc_tile_tag_t frc_cache_pick_tag(logic [TileTags-1:0] mask,
                                                       frc_tile_tag_t start);
    logic          [TileTags-1:0] turned;
    frc_tile_tag_t                offset;

    turned = TileTags'({mask, mask} >> start);
    offset = '0;
    for (int index = TileTags - 1; index >= 0; index--) begin
      if (turned[index]) begin
        offset = frc_tile_tag_t'(index);
      end
    end
    return start + offset;
  endfunction

endpackage
