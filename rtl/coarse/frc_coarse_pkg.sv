// ============================================================================
// frc_coarse_pkg.sv : coarse estimator types and sizes
// ============================================================================

package frc_coarse_pkg;

  import frc_pkg::*;

  // Constants serve several coarse units, so each leaves some unused.
  /* verilator lint_off UNUSEDPARAM */

  // ==========================================================================
  // Quarter picture
  // ==========================================================================
  localparam int unsigned QtrBits = 11;
  localparam int unsigned PosBits = 13;
  localparam int unsigned BlockRowBits = TileRowBits;
  localparam int unsigned SeqBits = BlockRowBits + 1;

  typedef logic [QtrBits-1:0] frc_qline_t;
  typedef logic signed [PosBits-1:0] frc_qpos_t;
  typedef logic [BlockRowBits-1:0] frc_brow_t;
  typedef logic [SeqBits-1:0] frc_seq_t;

  // ==========================================================================
  // Search line store
  // ==========================================================================
  // 68 lines of each frame, 64 in use by a block row and 4 filling ahead.
  // Line L sits in line bank L mod 4 at group (L / 4) mod 17.
  localparam int unsigned StoreLines = 68;
  localparam int unsigned StoreGroups = 17;
  localparam int unsigned LineBanks = 4;
  localparam int unsigned WordBanks = 4;
  localparam int unsigned WordBytes = 8;
  localparam int unsigned LineBeats = MaxWidth / 64;
  localparam int unsigned StoreDepth = StoreGroups * LineBeats;
  localparam int unsigned StoreAddrBits = $clog2(StoreDepth);
  localparam int unsigned StoreGroupBits = 5;
  localparam int unsigned SlotBits = 7;
  localparam int unsigned BeatBits = 6;
  localparam int unsigned WordBits = 8;

  // Reach of a block row above and below its own four lines
  localparam int unsigned ReachUp = 30;
  localparam int unsigned ReachDown = 33;

  typedef logic [StoreGroupBits-1:0] frc_sgroup_t;
  typedef logic [SlotBits-1:0] frc_slot_t;
  typedef logic [BeatBits-1:0] frc_beat_t;
  typedef logic [StoreLines-1:0] frc_line_mask_t;
  typedef logic [7:0] frc_qsample_t;
  typedef frc_qsample_t [3:0][3:0] frc_qblock_t;

  // ==========================================================================
  // Read tags
  // ==========================================================================
  localparam int unsigned LineTags = 12;
  localparam int unsigned RowTags = 2;
  localparam int unsigned RowTagFirst = 12;
  localparam int unsigned PfTag = 14;
  localparam int unsigned RfTag = 15;

  // ==========================================================================
  // Vector field rows
  // ==========================================================================
  localparam int unsigned RowEntries = 16;
  localparam int unsigned RowWordBits = 5;
  localparam int unsigned RowRing = 4;
  localparam int unsigned RowRingBits = 2;
  localparam int unsigned RowAddrBits = RowRingBits + RowWordBits;
  localparam int unsigned RowDepth = RowRing << RowWordBits;
  localparam int unsigned CostBits = SadBits;
  localparam logic [CostBits-1:0] CostMax = '1;

  // Penalty of each candidate, indexed by its place in the block's order
  localparam int unsigned NumCands = 8;

  typedef logic [NumCands-1:0][7:0] frc_penalty_table_t;

  typedef logic [RowWordBits-1:0] frc_row_word_t;
  typedef logic [RowAddrBits-1:0] frc_row_addr_t;
  typedef frc_cvec_t [RowEntries-1:0] frc_row_data_t;
  typedef logic [CostBits-1:0] frc_cost_t;
  typedef logic [1:0] frc_fslot_t;

  // Candidate vector in quarter pixels, within [-64, 64] x [-32, 32]
  typedef struct packed {
    logic signed [CoarseYBits-1:0] y;
    logic signed [CoarseXBits-1:0] x;
  } frc_cand_t;

  // Search range in quarter pixels
  typedef struct packed {
    logic [6:0] x;
    logic [5:0] y;
  } frc_range_t;

  // One block result on its way to the field writer
  typedef struct packed {
    frc_seq_t       seq;
    logic           pass2;
    frc_block_col_t col;
    frc_cvec_t      vec;
  } frc_result_t;

  // ==========================================================================
  // Histograms of the final field
  // ==========================================================================
  localparam int unsigned HistXBins = 129;
  localparam int unsigned HistYBins = 65;
  localparam int unsigned HistBits = 18;
  localparam int unsigned BinBits = 8;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  // (g * 241) >> 12 equals g / 17 for every g below 512.
  function automatic frc_sgroup_t frc_mod17(logic [8:0] group);
    logic [16:0] product;
    logic [ 4:0] quotient;
    product  = 17'(group) * 17'd241;
    quotient = 5'(product >> 12);
    return frc_sgroup_t'(group - 9'(quotient) * 9'd17);
  endfunction

  function automatic logic [31:0] frc_xorshift(logic [31:0] state);
    logic [31:0] s;
    s = state;
    s = s ^ (s << 13);
    s = s ^ (s >> 17);
    s = s ^ (s << 5);
    return s;
  endfunction

  // Random update table D = (-3, -2, -1, 0, 0, 1, 2, 3)
  function automatic logic signed [2:0] frc_update(logic [2:0] code);
    case (code)
      3'd0:    return -3'sd3;
      3'd1:    return -3'sd2;
      3'd2:    return -3'sd1;
      3'd5:    return 3'sd1;
      3'd6:    return 3'sd2;
      3'd7:    return 3'sd3;
      default: return 3'sd0;
    endcase
  endfunction

  function automatic frc_cand_t frc_clamp(logic signed [9:0] x, logic signed [8:0] y,
                                          frc_range_t range);
    frc_cand_t cand;
    logic signed [9:0] rx;
    logic signed [8:0] ry;
    rx = $signed({3'b000, range.x});
    ry = $signed({3'b000, range.y});
    if (x > rx) begin
      cand.x = CoarseXBits'(rx);
    end else if (x < -rx) begin
      cand.x = CoarseXBits'(-rx);
    end else begin
      cand.x = CoarseXBits'(x);
    end
    if (y > ry) begin
      cand.y = CoarseYBits'(ry);
    end else if (y < -ry) begin
      cand.y = CoarseYBits'(-ry);
    end else begin
      cand.y = CoarseYBits'(y);
    end
    return cand;
  endfunction

  // The reliable flag plays no part in a candidate.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic frc_cand_t frc_clamp_cvec(frc_cvec_t vec, frc_range_t range);
    return frc_clamp(10'(vec.x), 9'(vec.y), range);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_on UNUSEDPARAM */

endpackage
