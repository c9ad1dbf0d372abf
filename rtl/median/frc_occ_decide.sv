// ============================================================================
// frc_occ_decide.sv : divergence, fetch mode and fade of four pixels
// ============================================================================

`include "frc_assert.svh"

module frc_occ_decide
  import frc_pkg::*;
  import frc_reg_pkg::*;
  import frc_median_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic         clear_i,
    input frc_occ_cfg_t occ_i,

    input logic      nb_valid_i,
    // The coordinates are not needed here.
    /* verilator lint_off UNUSEDSIGNAL */
    input frc_nbhd_t nb_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic              out_valid_o,
    output frc_group_motion_t out_o
);

  // D reaches +-2298 for full-range fields and DIV 2047, so every sum
  // below fits 14 signed bits.
  localparam int unsigned SumBits = 14;

  typedef logic signed [SumBits-1:0] sum_t;
  typedef logic [BmeBits-1:0] bme_t;
  typedef logic [FadeBits-1:0] fade_t;

  localparam fade_t FadeFull = fade_t'(FadeOne);

  // ==========================================================================
  // Stage 1: column sums and residual tests
  // ==========================================================================
  // D = sx(x + 1) - sx(x - 1) + dy(x - 1) + dy(x) + dy(x + 1), with sx the
  // column sum of Fx over three lines and dy = Fy(below) - Fy(above).
  logic     s1_valid_q;
  sum_t     s1_sum_x_q     [     NbCols];
  sum_t     s1_diff_y_q    [     NbCols];
  frc_vec_t s1_vec_q       [GroupPixels];
  logic     s1_covered_q   [GroupPixels];
  logic     s1_over_q      [GroupPixels];
  bme_t     s1_excess_q    [GroupPixels];
  logic     s1_unreliable_q[GroupPixels];

  always_ff @(posedge clk_i) begin
    if (nb_valid_i) begin
      for (int col = 0; col < NbCols; col++) begin
        s1_sum_x_q[col] <= sum_t'(nb_i.above[col].x) + sum_t'(nb_i.centre[col].x) +
            sum_t'(nb_i.below[col].x);
        s1_diff_y_q[col] <= sum_t'(nb_i.below[col].y) - sum_t'(nb_i.above[col].y);
      end
      for (int pixel = 0; pixel < GroupPixels; pixel++) begin
        s1_vec_q[pixel]        <= nb_i.centre[pixel+1];
        s1_covered_q[pixel]    <= nb_i.info[pixel].bme > occ_i.occ_bme;
        s1_over_q[pixel]       <= nb_i.info[pixel].bme > occ_i.fade_bme;
        s1_excess_q[pixel]     <= nb_i.info[pixel].bme - occ_i.fade_bme;
        s1_unreliable_q[pixel] <= !nb_i.info[pixel].reliable;
      end
    end
  end

  // ==========================================================================
  // Stage 2: divergence terms and fade from the residual
  // ==========================================================================
  logic     s2_valid_q;
  sum_t     s2_across_q    [GroupPixels];
  sum_t     s2_down_q      [GroupPixels];
  frc_vec_t s2_vec_q       [GroupPixels];
  logic     s2_covered_q   [GroupPixels];
  fade_t    s2_fade_q      [GroupPixels];
  logic     s2_unreliable_q[GroupPixels];

  for (genvar pixel = 0; pixel < GroupPixels; pixel++) begin : gen_stage2
    bme_t shifted;

    assign shifted = s1_excess_q[pixel] >> occ_i.fade_shift;

    always_ff @(posedge clk_i) begin
      if (s1_valid_q) begin
        s2_across_q[pixel] <= s1_sum_x_q[pixel+2] - s1_sum_x_q[pixel];
        s2_down_q[pixel] <= s1_diff_y_q[pixel] + s1_diff_y_q[pixel+1] + s1_diff_y_q[pixel+2];
        s2_vec_q[pixel] <= s1_vec_q[pixel];
        s2_covered_q[pixel] <= s1_covered_q[pixel];
        s2_unreliable_q[pixel] <= s1_unreliable_q[pixel];
        if (!s1_over_q[pixel]) begin
          s2_fade_q[pixel] <= '0;
        end else if (shifted > bme_t'(FadeOne)) begin
          s2_fade_q[pixel] <= FadeFull;
        end else begin
          s2_fade_q[pixel] <= fade_t'(shifted);
        end
      end
    end
  end

  // ==========================================================================
  // Stage 3: fetch mode and fade floor
  // ==========================================================================
  // D < -DIV and D > DIV are taken from the signs of D + DIV and DIV - D, so
  // each test is one three-input sum.
  sum_t  div;
  fade_t floor_fade;

  assign div        = sum_t'(occ_i.occ_div);
  assign floor_fade = (occ_i.fade_unreliable > FadeFull) ? FadeFull : occ_i.fade_unreliable;

  for (genvar pixel = 0; pixel < GroupPixels; pixel++) begin : gen_stage3
    sum_t low_side;
    sum_t high_side;

    assign low_side  = s2_across_q[pixel] + s2_down_q[pixel] + div;
    assign high_side = div - s2_across_q[pixel] - s2_down_q[pixel];

    always_ff @(posedge clk_i) begin
      if (s2_valid_q) begin
        out_o[pixel].vec <= s2_vec_q[pixel];
        if (s2_covered_q[pixel] && low_side < 0) begin
          out_o[pixel].fetch <= FRC_FETCH_PREV;
        end else if (s2_covered_q[pixel] && high_side < 0) begin
          out_o[pixel].fetch <= FRC_FETCH_NEXT;
        end else begin
          out_o[pixel].fetch <= FRC_FETCH_BIDIR;
        end
        if (s2_unreliable_q[pixel] && (floor_fade > s2_fade_q[pixel])) begin
          out_o[pixel].fade <= floor_fade;
        end else begin
          out_o[pixel].fade <= s2_fade_q[pixel];
        end
      end
    end

    `FRC_ASSERT(OneSide, s2_valid_q |-> !(low_side < 0 && high_side < 0))
  end

  // ==========================================================================
  // Valid pipeline
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q  <= 1'b0;
      s2_valid_q  <= 1'b0;
      out_valid_o <= 1'b0;
    end else if (clear_i) begin
      s1_valid_q  <= 1'b0;
      s2_valid_q  <= 1'b0;
      out_valid_o <= 1'b0;
    end else begin
      s1_valid_q  <= nb_valid_i;
      s2_valid_q  <= s1_valid_q;
      out_valid_o <= s2_valid_q;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  for (genvar pixel = 0; pixel < GroupPixels; pixel++) begin : gen_check
    `FRC_ASSERT(FadeBound, out_valid_o |-> out_o[pixel].fade <= FadeFull)
    `FRC_ASSERT(FetchKnown, out_valid_o |-> out_o[pixel].fetch != 2'd3)
  end

endmodule
