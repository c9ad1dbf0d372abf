// ============================================================================
// frc_refine_loop.sv : four-stage candidate loop of the four lanes
// ============================================================================

`include "frc_assert.svh"

module frc_refine_loop
  import frc_pkg::*;
  import frc_refine_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // pixel issue
    input logic                                             issue_i,
    input frc_step_t                                        issue_slot_i,
    input frc_seg_t                                         issue_seg_i,
    input logic             [PixelBits-1:0]                 issue_pixel_i,
    input logic                                             issue_bad_i,
    input frc_refine_desc_t [    Steps-1:0][RefineSegs-1:0] desc_i,

    // BME of C, H and V from the bands
    output logic                                      fetch_bank_o,
    output frc_seg_t                                  fetch_seg_o,
    output logic     [PixelBits-1:0]                  fetch_pixel_o,
    input  frc_bme_t [BandKinds-1:0][RefineLanes-1:0] fetch_bme_i,

    input frc_window_t win_a_i[RefineSegs][WinBanks],
    input frc_window_t win_b_i[RefineSegs][WinBanks],

    // one column of four lines
    output logic            out_valid_o,
    output frc_refine_out_t out_o
);

  localparam int signed QuinX[QuinSamples] = '{-1, 1, -2, 0, 2, -2, 0, 2};
  localparam int signed QuinY[QuinSamples] = '{0, 0, -1, -1, -1, 1, 1, 1};
  localparam int unsigned WeightOne = 256;
  localparam int unsigned HalfBlock = BlockSize / 2;
  localparam int unsigned Top = Offsets - 1;
  localparam int unsigned RelBits = VecXBits + 2;
  localparam int unsigned RiseBits = OffsetBits - 1;
  localparam int unsigned PatchMidCol = PatchCols / 2;
  localparam int unsigned PatchMidLine = PatchLines / 2;

  typedef logic signed [RelBits-1:0] rel_t;
  typedef logic [PixBits-1:0] diff_t;
  typedef logic [PixBits:0] pair_t;
  typedef logic [WciBits-1:0] wci_t;
  typedef logic [DistBits-1:0] dist_t;

  // Pixel state carried down the stages
  typedef struct packed {
    logic       valid;
    frc_seg_t   seg;
    logic       bank;
    logic       bad;
    logic       reliable;
    frc_coord_t x;
    frc_coord_t y;
  } pix_t;

  // Candidate that does not depend on L
  typedef struct packed {
    frc_vec_t    vec;
    frc_weight_t weight;
    dist_t       mag;
  } fixed_t;

  // Patch origins of one lane in the A and B windows
  typedef struct packed {
    frc_win_line_t [1:0] line;
    frc_win_col_t [1:0]  col;
  } origin_t;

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
  } near_t;

  // One candidate after the window read
  typedef struct packed {
    pair_t [QuinSamples/2-1:0] pair;
    frc_weight_t               weight;
    dist_t                     mag;
  } read_t;

  // One candidate ready for the compare
  typedef struct packed {
    logic     drop;
    wci_t     wci;
    dist_t    mag;
    frc_bme_t bme;
    frc_vec_t vec;
  } score_t;

  // One component of L clamped into the box, with the neighbours it keeps
  typedef struct packed {
    frc_offset_t pos;
    logic        keep_lo;
    logic        keep_hi;
  } clamp_t;

  function automatic clamp_t clamp_comp(rel_t rel, frc_offset_t top);
    clamp_t result;
    logic   in_box;
    in_box         = rel >= 0 && rel <= rel_t'(top);
    result.pos     = rel < 0 ? '0 : (rel > rel_t'(top) ? top : OffsetBits'(rel));
    result.keep_lo = in_box && rel != 0;
    result.keep_hi = in_box && rel != rel_t'(top);
    return result;
  endfunction

  // ==========================================================================
  // Stage 1: clamp L and look up the tables
  // ==========================================================================
  logic                      s1_valid_q;
  frc_step_t                 s1_slot_q;
  frc_seg_t                  s1_seg_q;
  logic      [PixelBits-1:0] s1_pixel_q;
  logic                      s1_bad_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_slot_q  <= '0;
      s1_seg_q   <= '0;
      s1_pixel_q <= '0;
      s1_bad_q   <= 1'b0;
    end else begin
      s1_valid_q <= issue_i && !flush_i;
      if (issue_i) begin
        s1_slot_q  <= issue_slot_i;
        s1_seg_q   <= issue_seg_i;
        s1_pixel_q <= issue_pixel_i;
        s1_bad_q   <= issue_bad_i;
      end
    end
  end

  assign fetch_bank_o  = s1_slot_q[0];
  assign fetch_seg_o   = s1_seg_q;
  assign fetch_pixel_o = s1_pixel_q;

  frc_vec_t         [ RefineSegs-1:0][RefineLanes-1:0] left_q;
  // The reach of the block is for the fills and the band origins for the
  // band reader.
  /* verilator lint_off UNUSEDSIGNAL */
  frc_refine_desc_t                                    desc;
  /* verilator lint_on UNUSEDSIGNAL */
  pix_t                                                s1_pix;
  near_t            [RefineLanes-1:0]                  s1_near;
  origin_t          [RefineLanes-1:0]                  s1_origin;
  fixed_t           [  BandKinds-1:0]                  s1_fixed;

  assign desc = desc_i[s1_slot_q][s1_seg_q];

  always_comb begin
    frc_coord_t x;

    x                  = desc.x + CoordBits'(s1_pixel_q);
    s1_pix.valid       = s1_valid_q;
    s1_pix.seg         = s1_seg_q;
    s1_pix.bank        = s1_slot_q[0];
    s1_pix.bad         = s1_bad_q;
    s1_pix.reliable    = desc.reliable;
    s1_pix.x           = x;
    s1_pix.y           = desc.y;

    s1_fixed[0].vec    = desc.fixed[FixC].vec;
    s1_fixed[0].weight = desc.fixed[FixC].weight;
    s1_fixed[0].mag    = desc.fixed[FixC].mag;
    if (s1_pixel_q < PixelBits'(HalfBlock)) begin
      s1_fixed[1].vec    = desc.fixed[FixLeft].vec;
      s1_fixed[1].weight = desc.fixed[FixLeft].weight;
      s1_fixed[1].mag    = desc.fixed[FixLeft].mag;
    end else begin
      s1_fixed[1].vec    = desc.fixed[FixRight].vec;
      s1_fixed[1].weight = desc.fixed[FixRight].weight;
      s1_fixed[1].mag    = desc.fixed[FixRight].mag;
    end
    s1_fixed[2].vec    = desc.fixed[FixVert].vec;
    s1_fixed[2].weight = desc.fixed[FixVert].weight;
    s1_fixed[2].mag    = desc.fixed[FixVert].mag;

    for (int lane = 0; lane < RefineLanes; lane++) begin
      frc_vec_t      left;
      clamp_t        cx;
      clamp_t        cy;
      frc_offset_t   lo_x;
      frc_offset_t   hi_x;
      frc_offset_t   lo_y;
      frc_offset_t   hi_y;
      frc_win_col_t  fx;
      frc_win_line_t fy;

      // The first pixel of a segment starts from C.
      left = (desc.first && s1_pixel_q == '0) ? desc.coarse : left_q[s1_seg_q][lane];
      cx = clamp_comp(rel_t'(left.x) - rel_t'(desc.base.x), desc.top_x);
      cy = clamp_comp(rel_t'(left.y) - rel_t'(desc.base.y), desc.top_y);
      lo_x = cx.pos == '0 ? '0 : cx.pos - 1'b1;
      hi_x = cx.pos == OffsetBits'(Top) ? cx.pos : cx.pos + 1'b1;
      lo_y = cy.pos == '0 ? '0 : cy.pos - 1'b1;
      hi_y = cy.pos == OffsetBits'(Top) ? cy.pos : cy.pos + 1'b1;
      fx = WinColBits'(desc.tab_x.shift[cx.pos]);
      fy = WinLineBits'(desc.tab_y.shift[cy.pos]);

      s1_near[lane].centre.x = desc.base.x + VecXBits'(cx.pos);
      s1_near[lane].centre.y = desc.base.y + VecYBits'(cy.pos);
      s1_near[lane].rise_x[0] = cx.pos != '0 && desc.tab_x.rise[RiseBits'(lo_x)];
      s1_near[lane].rise_x[1] = cx.pos != OffsetBits'(Top) && desc.tab_x.rise[RiseBits'(cx.pos)];
      s1_near[lane].rise_y[0] = cy.pos != '0 && desc.tab_y.rise[RiseBits'(lo_y)];
      s1_near[lane].rise_y[1] = cy.pos != OffsetBits'(Top) && desc.tab_y.rise[RiseBits'(cy.pos)];
      s1_near[lane].pen_x = {
        desc.tab_x.penalty[hi_x], desc.tab_x.penalty[cx.pos], desc.tab_x.penalty[lo_x]
      };
      s1_near[lane].pen_y = {
        desc.tab_y.penalty[hi_y], desc.tab_y.penalty[cy.pos], desc.tab_y.penalty[lo_y]
      };
      s1_near[lane].mag_x = {desc.tab_x.mag[hi_x], desc.tab_x.mag[cx.pos], desc.tab_x.mag[lo_x]};
      s1_near[lane].mag_y = {desc.tab_y.mag[hi_y], desc.tab_y.mag[cy.pos], desc.tab_y.mag[lo_y]};

      // A neighbour that the clamp moves repeats another candidate exactly.
      for (int c = 0; c < NeighCands; c++) begin
        logic keep_x;
        logic keep_y;
        case (c % 3)
          0:       keep_x = cx.keep_lo;
          2:       keep_x = cx.keep_hi;
          default: keep_x = 1'b1;
        endcase
        case (c / 3)
          0:       keep_y = cy.keep_lo;
          2:       keep_y = cy.keep_hi;
          default: keep_y = 1'b1;
        endcase
        s1_near[lane].keep[c] = keep_x && keep_y;
      end

      // Patch origins, picture position modulo the window
      s1_origin[lane].col[0] = WinColBits'(x) - fx - WinColBits'(PatchMidCol);
      s1_origin[lane].col[1]  = WinColBits'(x) + WinColBits'(s1_near[lane].centre.x) - fx
                                - WinColBits'(PatchMidCol);
      s1_origin[lane].line[0] = WinLineBits'(desc.y) + WinLineBits'(lane) - fy
                                - WinLineBits'(PatchMidLine);
      s1_origin[lane].line[1] = WinLineBits'(desc.y) + WinLineBits'(lane)
                                + WinLineBits'(s1_near[lane].centre.y) - fy
                                - WinLineBits'(PatchMidLine);
    end
  end

  // ==========================================================================
  // Stage 2: patch read, differences and weights
  // ==========================================================================
  pix_t                                        s2_pix_q;
  near_t    [RefineLanes-1:0]                  s2_near_q;
  fixed_t   [  BandKinds-1:0]                  s2_fixed_q;
  frc_bme_t [  BandKinds-1:0][RefineLanes-1:0] s2_fixed_bme_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_pix_q <= '0;
    end else begin
      s2_pix_q       <= s1_pix;
      s2_pix_q.valid <= s1_pix.valid && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_pix.valid) begin
      s2_near_q      <= s1_near;
      s2_fixed_q     <= s1_fixed;
      s2_fixed_bme_q <= fetch_bme_i;
    end
  end

  // The window selects and the patches register their own copies of the
  // segment, bank and patch origins.
  frc_window_t                                   cur_a;
  frc_window_t                                   cur_b;
  read_t       [RefineLanes-1:0][NeighCands-1:0] s2_read;

  frc_refine_win_select u_select_a (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .seg_i (s1_pix.seg),
      .bank_i(s1_pix.bank),
      .win_i (win_a_i),
      .win_o (cur_a)
  );

  frc_refine_win_select u_select_b (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .seg_i (s1_pix.seg),
      .bank_i(s1_pix.bank),
      .win_i (win_b_i),
      .win_o (cur_b)
  );

  for (genvar lane = 0; lane < RefineLanes; lane++) begin : gen_read
    // The centre and the masks are used in stage 3.
    /* verilator lint_off UNUSEDSIGNAL */
    near_t      near;
    /* verilator lint_on UNUSEDSIGNAL */
    frc_patch_t patch_a;
    frc_patch_t patch_b;

    assign near = s2_near_q[lane];

    frc_refine_patch u_patch_a (
        .clk_i  (clk_i),
        .load_i (s1_pix.valid),
        .line_i (s1_origin[lane].line[0]),
        .col_i  (s1_origin[lane].col[0]),
        .win_i  (cur_a),
        .patch_o(patch_a)
    );

    frc_refine_patch u_patch_b (
        .clk_i  (clk_i),
        .load_i (s1_pix.valid),
        .line_i (s1_origin[lane].line[1]),
        .col_i  (s1_origin[lane].col[1]),
        .win_i  (cur_b),
        .patch_o(patch_b)
    );

    // A sample of neighbour d sits one step of f off the centre when f
    // rises between clamp(L) and clamp(L) + d, and the B end moves the
    // other way.
    for (genvar c = 0; c < NeighCands; c++) begin : gen_cand
      localparam int DX = c % 3 - 1;
      localparam int DY = c / 3 - 1;

      int shift_ax;
      int shift_ay;
      int shift_bx;
      int shift_by;

      always_comb begin
        case (DX)
          -1:      shift_ax = int'(near.rise_x[0]);
          1:       shift_ax = -int'(near.rise_x[1]);
          default: shift_ax = 0;
        endcase
        case (DY)
          -1:      shift_ay = int'(near.rise_y[0]);
          1:       shift_ay = -int'(near.rise_y[1]);
          default: shift_ay = 0;
        endcase
        shift_bx = DX + shift_ax;
        shift_by = DY + shift_ay;
      end

      // The differences are added in pairs here to shorten stage 3.
      always_comb begin
        diff_t [QuinSamples-1:0] diff;
        for (int q = 0; q < QuinSamples; q++) begin
          frc_sample_t sample_a;
          frc_sample_t sample_b;
          sample_a = patch_a[PatchMidLine+QuinY[q]+shift_ay][PatchMidCol+QuinX[q]+shift_ax];
          sample_b = patch_b[PatchMidLine+QuinY[q]+shift_by][PatchMidCol+QuinX[q]+shift_bx];
          diff[q]  = sample_a > sample_b ? sample_a - sample_b : sample_b - sample_a;
        end
        for (int q = 0; q < QuinSamples / 2; q++) begin
          s2_read[lane][c].pair[q] = pair_t'(diff[2*q]) + pair_t'(diff[2*q+1]);
        end
        s2_read[lane][c].weight = WeightBits'(WeightOne) + WeightBits'(near.pen_x[DX+1])
                                  + WeightBits'(near.pen_y[DY+1]);
        s2_read[lane][c].mag = DistBits'(near.mag_x[DX+1]) + DistBits'(near.mag_y[DY+1]);
      end
    end
  end

  // ==========================================================================
  // Stage 3: BME and weighted index
  // ==========================================================================
  pix_t                                        s3_pix_q;
  near_t    [RefineLanes-1:0]                  s3_near_q;
  read_t    [RefineLanes-1:0][ NeighCands-1:0] s3_read_q;
  fixed_t   [  BandKinds-1:0]                  s3_fixed_q;
  frc_bme_t [  BandKinds-1:0][RefineLanes-1:0] s3_fixed_bme_q;
  score_t   [RefineLanes-1:0][      Cands-1:0] s3_score;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_pix_q <= '0;
    end else begin
      s3_pix_q       <= s2_pix_q;
      s3_pix_q.valid <= s2_pix_q.valid && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_pix_q.valid) begin
      s3_near_q      <= s2_near_q;
      s3_read_q      <= s2_read;
      s3_fixed_q     <= s2_fixed_q;
      s3_fixed_bme_q <= s2_fixed_bme_q;
    end
  end

  always_comb begin
    for (int lane = 0; lane < RefineLanes; lane++) begin
      for (int c = 0; c < NeighCands; c++) begin
        frc_bme_t bme;
        bme = '0;
        for (int q = 0; q < QuinSamples / 2; q++) begin
          bme += BmeBits'(s3_read_q[lane][c].pair[q]);
        end
        s3_score[lane][c].drop  = !s3_near_q[lane].keep[c];
        s3_score[lane][c].bme   = bme;
        s3_score[lane][c].wci   = WciBits'(bme) * WciBits'(s3_read_q[lane][c].weight);
        s3_score[lane][c].mag   = s3_read_q[lane][c].mag;
        s3_score[lane][c].vec.x = s3_near_q[lane].centre.x + VecXBits'(c % 3 - 1);
        s3_score[lane][c].vec.y = s3_near_q[lane].centre.y + VecYBits'(c / 3 - 1);
      end
      for (int n = 0; n < BandKinds; n++) begin
        s3_score[lane][CandC+n].drop = 1'b0;
        s3_score[lane][CandC+n].bme = s3_fixed_bme_q[n][lane];
        s3_score[lane][CandC+n].wci  = WciBits'(s3_fixed_bme_q[n][lane])
                                       * WciBits'(s3_fixed_q[n].weight);
        s3_score[lane][CandC+n].mag = s3_fixed_q[n].mag;
        s3_score[lane][CandC+n].vec = s3_fixed_q[n].vec;
      end
    end
  end

  // ==========================================================================
  // Stage 4: compare and select
  // ==========================================================================
  // Every pair is compared at once. A candidate wins when it is below every
  // later one and not above any earlier one, on the drop flag, WCI and length.
  // The window bank is of no use after the read.
  /* verilator lint_off UNUSEDSIGNAL */
  pix_t                                   s4_pix_q;
  /* verilator lint_on UNUSEDSIGNAL */
  score_t    [RefineLanes-1:0][Cands-1:0] s4_score_q;
  frc_rvec_t [RefineLanes-1:0]            s4_result;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_pix_q <= '0;
    end else begin
      s4_pix_q       <= s3_pix_q;
      s4_pix_q.valid <= s3_pix_q.valid && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_pix_q.valid) begin
      s4_score_q <= s3_score;
    end
  end

  always_comb begin
    for (int lane = 0; lane < RefineLanes; lane++) begin
      logic      [Cands-1:0][Cands-1:0] ahead;
      logic      [Cands-1:0]            win;
      frc_rvec_t                        result;

      ahead = '0;
      for (int i = 0; i < Cands; i++) begin
        for (int j = i + 1; j < Cands; j++) begin
          ahead[i][j] = {s4_score_q[lane][i].drop, s4_score_q[lane][i].wci,
                         s4_score_q[lane][i].mag}
                        <= {s4_score_q[lane][j].drop, s4_score_q[lane][j].wci,
                            s4_score_q[lane][j].mag};
          ahead[j][i] = !ahead[i][j];
        end
      end
      for (int i = 0; i < Cands; i++) begin
        win[i] = 1'b1;
        for (int j = 0; j < Cands; j++) begin
          if (j != i && !ahead[i][j]) begin
            win[i] = 1'b0;
          end
        end
      end

      result = '0;
      for (int i = 0; i < Cands; i++) begin
        if (win[i]) begin
          result.vec = result.vec | s4_score_q[lane][i].vec;
          result.bme = result.bme | s4_score_q[lane][i].bme;
        end
      end
      result.reliable = s4_pix_q.reliable;
      if (s4_pix_q.bad) begin
        result.vec = s4_score_q[lane][CandC].vec;
        result.bme = BmeUnmatched;
      end
      s4_result[lane] = result;
    end
  end

  // ==========================================================================
  // Output
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_q      <= '0;
      out_valid_o <= 1'b0;
      out_o       <= '0;
    end else begin
      out_valid_o <= s4_pix_q.valid && !flush_i;
      if (s4_pix_q.valid) begin
        for (int lane = 0; lane < RefineLanes; lane++) begin
          left_q[s4_pix_q.seg][lane] <= s4_result[lane].vec;
        end
        out_o.x   <= s4_pix_q.x;
        out_o.y   <= s4_pix_q.y;
        out_o.pix <= s4_result;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  for (genvar lane = 0; lane < RefineLanes; lane++) begin : gen_check
    logic [Cands-1:0] win_check;
    always_comb begin
      for (int i = 0; i < Cands; i++) begin
        win_check[i] = 1'b1;
        for (int j = 0; j < Cands; j++) begin
          if (j < i && {s4_score_q[lane][j].drop, s4_score_q[lane][j].wci,
                        s4_score_q[lane][j].mag}
                       <= {s4_score_q[lane][i].drop, s4_score_q[lane][i].wci,
                           s4_score_q[lane][i].mag}) begin
            win_check[i] = 1'b0;
          end
          if (j > i && {s4_score_q[lane][j].drop, s4_score_q[lane][j].wci,
                        s4_score_q[lane][j].mag}
                       < {s4_score_q[lane][i].drop, s4_score_q[lane][i].wci,
                          s4_score_q[lane][i].mag}) begin
            win_check[i] = 1'b0;
          end
        end
      end
    end
    `FRC_ASSERT(OneWinner, s4_pix_q.valid |-> $onehot(win_check))
    // The centre of the neighbourhood is never a repeat.
    `FRC_ASSERT(CentreKept, s4_pix_q.valid |-> !s4_score_q[lane][NeighCands/2].drop)
  end

endmodule
