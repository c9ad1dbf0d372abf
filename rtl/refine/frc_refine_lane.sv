// ============================================================================
// frc_refine_lane.sv : patch read, scores and compare of one lane
// ============================================================================

`include "frc_assert.svh"

module frc_refine_lane
  import frc_pkg::*;
  import frc_refine_pkg::*;
(
    input logic clk_i,
    // Assertions sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // stage 1 results, taken when load_i is set
    input logic               load_i,
    input frc_refine_near_t   near_i,
    input frc_refine_origin_t origin_i,

    // stage 2
    input logic        s2_valid_i,
    input frc_window_t win_a_i,
    input frc_window_t win_b_i,

    // stage 3, C, H and V with their BME in this lane
    input logic                             s3_valid_i,
    input frc_refine_cand_t [BandKinds-1:0] fixed_i,
    input frc_bme_t         [BandKinds-1:0] fixed_bme_i,

    // stage 4
    input  logic     s4_valid_i,
    input  logic     s4_bad_i,
    output frc_vec_t vec_o,
    output frc_bme_t bme_o
);

  localparam int signed QuinX[QuinSamples] = '{-1, 1, -2, 0, 2, -2, 0, 2};
  localparam int signed QuinY[QuinSamples] = '{0, 0, -1, -1, -1, 1, 1, 1};
  localparam int unsigned WeightOne = 256;
  localparam int unsigned PatchMidCol = PatchCols / 2;
  localparam int unsigned PatchMidLine = PatchLines / 2;

  typedef logic [PixBits-1:0] diff_t;
  typedef logic [PixBits:0] pair_t;
  typedef logic [WciBits-1:0] wci_t;

  // One candidate after the window read
  typedef struct packed {
    pair_t [QuinSamples/2-1:0] pair;
    frc_weight_t               weight;
    frc_dist_t                 mag;
  } read_t;

  // One candidate ready for the compare
  typedef struct packed {
    logic      drop;
    wci_t      wci;
    frc_dist_t mag;
    frc_bme_t  bme;
    frc_vec_t  vec;
  } score_t;

  // ==========================================================================
  // Stage 2: patch read, differences and weights
  // ==========================================================================
  // The centre and the masks are used in stage 3.
  /* verilator lint_off UNUSEDSIGNAL */
  frc_refine_near_t                  s2_near_q;
  /* verilator lint_on UNUSEDSIGNAL */
  frc_patch_t                        patch_a;
  frc_patch_t                        patch_b;
  read_t            [NeighCands-1:0] s2_read;

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      s2_near_q <= near_i;
    end
  end

  frc_refine_patch u_patch_a (
      .clk_i  (clk_i),
      .load_i (load_i),
      .line_i (origin_i.line[0]),
      .col_i  (origin_i.col[0]),
      .win_i  (win_a_i),
      .patch_o(patch_a)
  );

  frc_refine_patch u_patch_b (
      .clk_i  (clk_i),
      .load_i (load_i),
      .line_i (origin_i.line[1]),
      .col_i  (origin_i.col[1]),
      .win_i  (win_b_i),
      .patch_o(patch_b)
  );

  // A sample of neighbour d sits one step of f off the centre when f rises
  // between clamp(L) and clamp(L) + d, and the B end moves the other way.
  for (genvar c = 0; c < NeighCands; c++) begin : gen_cand
    localparam int DX = c % 3 - 1;
    localparam int DY = c / 3 - 1;

    int shift_ax;
    int shift_ay;
    int shift_bx;
    int shift_by;

    always_comb begin
      case (DX)
        -1:      shift_ax = int'(s2_near_q.rise_x[0]);
        1:       shift_ax = -int'(s2_near_q.rise_x[1]);
        default: shift_ax = 0;
      endcase
      case (DY)
        -1:      shift_ay = int'(s2_near_q.rise_y[0]);
        1:       shift_ay = -int'(s2_near_q.rise_y[1]);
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
        s2_read[c].pair[q] = pair_t'(diff[2*q]) + pair_t'(diff[2*q+1]);
      end
      s2_read[c].weight = WeightBits'(WeightOne) + WeightBits'(s2_near_q.pen_x[DX+1])
                          + WeightBits'(s2_near_q.pen_y[DY+1]);
      s2_read[c].mag = DistBits'(s2_near_q.mag_x[DX+1]) + DistBits'(s2_near_q.mag_y[DY+1]);
    end
  end

  // ==========================================================================
  // Stage 3: BME and weighted index
  // ==========================================================================
  // The pair sums and weights are read here, the rest of the neighbourhood
  // only for its centre and masks.
  /* verilator lint_off UNUSEDSIGNAL */
  frc_refine_near_t                  s3_near_q;
  /* verilator lint_on UNUSEDSIGNAL */
  read_t            [NeighCands-1:0] s3_read_q;
  score_t           [     Cands-1:0] s3_score;

  always_ff @(posedge clk_i) begin
    if (s2_valid_i) begin
      s3_near_q <= s2_near_q;
      s3_read_q <= s2_read;
    end
  end

  always_comb begin
    for (int c = 0; c < NeighCands; c++) begin
      frc_bme_t bme;
      bme = '0;
      for (int q = 0; q < QuinSamples / 2; q++) begin
        bme += BmeBits'(s3_read_q[c].pair[q]);
      end
      s3_score[c].drop  = !s3_near_q.keep[c];
      s3_score[c].bme   = bme;
      s3_score[c].wci   = WciBits'(bme) * WciBits'(s3_read_q[c].weight);
      s3_score[c].mag   = s3_read_q[c].mag;
      s3_score[c].vec.x = s3_near_q.centre.x + VecXBits'(c % 3 - 1);
      s3_score[c].vec.y = s3_near_q.centre.y + VecYBits'(c / 3 - 1);
    end
    for (int n = 0; n < BandKinds; n++) begin
      s3_score[CandC+n].drop = 1'b0;
      s3_score[CandC+n].bme  = fixed_bme_i[n];
      s3_score[CandC+n].wci  = WciBits'(fixed_bme_i[n]) * WciBits'(fixed_i[n].weight);
      s3_score[CandC+n].mag  = fixed_i[n].mag;
      s3_score[CandC+n].vec  = fixed_i[n].vec;
    end
  end

  // ==========================================================================
  // Stage 4: compare and select
  // ==========================================================================
  // Every pair is compared at once. A candidate wins when it is below every
  // later one and not above any earlier one, on the drop flag, WCI and length.
  score_t [Cands-1:0] s4_score_q;

  always_ff @(posedge clk_i) begin
    if (s3_valid_i) begin
      s4_score_q <= s3_score;
    end
  end

  always_comb begin
    logic [Cands-1:0][Cands-1:0] ahead;
    logic [Cands-1:0]            win;

    ahead = '0;
    for (int i = 0; i < Cands; i++) begin
      for (int j = i + 1; j < Cands; j++) begin
        ahead[i][j] = {s4_score_q[i].drop, s4_score_q[i].wci, s4_score_q[i].mag}
                      <= {s4_score_q[j].drop, s4_score_q[j].wci, s4_score_q[j].mag};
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

    vec_o = '0;
    bme_o = '0;
    for (int i = 0; i < Cands; i++) begin
      if (win[i]) begin
        vec_o = vec_o | s4_score_q[i].vec;
        bme_o = bme_o | s4_score_q[i].bme;
      end
    end
    if (s4_bad_i) begin
      vec_o = s4_score_q[CandC].vec;
      bme_o = BmeUnmatched;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  logic [Cands-1:0] win_check;

  always_comb begin
    for (int i = 0; i < Cands; i++) begin
      win_check[i] = 1'b1;
      for (int j = 0; j < Cands; j++) begin
        if (j < i && {s4_score_q[j].drop, s4_score_q[j].wci, s4_score_q[j].mag}
                     <= {s4_score_q[i].drop, s4_score_q[i].wci, s4_score_q[i].mag}) begin
          win_check[i] = 1'b0;
        end
        if (j > i && {s4_score_q[j].drop, s4_score_q[j].wci, s4_score_q[j].mag}
                     < {s4_score_q[i].drop, s4_score_q[i].wci, s4_score_q[i].mag}) begin
          win_check[i] = 1'b0;
        end
      end
    end
  end

  `FRC_ASSERT(OneWinner, s4_valid_i |-> $onehot(win_check))
  // The centre of the neighbourhood is never a repeat.
  `FRC_ASSERT(CentreKept, s4_valid_i |-> !s4_score_q[NeighCands/2].drop)

endmodule
