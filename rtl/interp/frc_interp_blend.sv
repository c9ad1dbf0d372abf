// ============================================================================
// frc_interp_blend.sv : bilinear, blend and fade arithmetic
// ============================================================================

`include "frc_assert.svh"

module frc_interp_blend
  import frc_pkg::*;
  import frc_interp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic          in_valid_i,
    input frc_blend_in_t in_i,

    output logic              out_valid_o,
    output frc_interp_group_t out_o
);

  // One lane per pixel and component
  localparam int unsigned NumLanes = GroupPixels * 2;
  localparam int unsigned RowBits = PixBits + 3;
  localparam int unsigned SumBits = PixBits + 6;
  localparam int unsigned MixBits = SumBits + 4;
  localparam int unsigned FadeMulBits = MixBits + 4;
  localparam int unsigned CositedMulBits = PixBits + 4;
  localparam int unsigned OutShift = 14;

  localparam logic [FracBits:0] FracOne = (FracBits + 1)'(8);
  localparam frc_weight_t WeightOne = frc_weight_t'(PhaseOne);
  localparam frc_weight_t FadeFull = frc_weight_t'(FadeOne);
  localparam logic [FadeMulBits-1:0] Round = FadeMulBits'(1) << (OutShift - 1);

  typedef logic [RowBits-1:0] row_t;
  typedef logic [SumBits-1:0] sum_t;
  typedef logic [MixBits-1:0] mix_t;
  typedef logic [FadeMulBits-1:0] fade_mul_t;
  typedef logic [CositedMulBits-1:0] cosited_mul_t;

  // Lane l is pixel l / 2, luma for even l and chroma for odd l.
  typedef struct packed {
    frc_sample_t [NumPorts-1:0][3:0] tap;
    frc_frac_t [NumPorts-1:0]        frac_x;
    frc_frac_t [NumPorts-1:0]        frac_y;
    frc_weight_t                     weight_b;
    frc_weight_t                     fade;
    frc_sample_t                     cosited;
  } lane_t;

  lane_t lane_in[NumLanes];

  always_comb begin
    for (int pixel = 0; pixel < GroupPixels; pixel++) begin
      for (int port = 0; port < NumPorts; port++) begin
        lane_in[2*pixel].tap[port]      = in_i.pix[pixel].src[port].luma;
        lane_in[2*pixel].frac_x[port]   = in_i.pix[pixel].src[port].frac_x;
        lane_in[2*pixel].frac_y[port]   = in_i.pix[pixel].src[port].frac_y;
        lane_in[2*pixel+1].tap[port]    = in_i.pix[pixel].src[port].chroma;
        lane_in[2*pixel+1].frac_x[port] = in_i.pix[pixel].src[port].frac_cx;
        lane_in[2*pixel+1].frac_y[port] = in_i.pix[pixel].src[port].frac_y;
      end
      lane_in[2*pixel].weight_b   = in_i.pix[pixel].weight_b;
      lane_in[2*pixel+1].weight_b = in_i.pix[pixel].weight_b;
      lane_in[2*pixel].fade       = in_i.pix[pixel].fade;
      lane_in[2*pixel+1].fade     = in_i.pix[pixel].fade;
      lane_in[2*pixel].cosited    = in_i.pix[pixel].cosited.y;
      lane_in[2*pixel+1].cosited  = in_i.pix[pixel].cosited.c;
    end
  end

  // ==========================================================================
  // Valid and hole flags
  // ==========================================================================
  localparam int unsigned Stages = 5;

  logic [Stages-1:0] valid_q;
  logic              hole_q  [Stages];
  logic              skip_q  [Stages];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], in_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    hole_q[0] <= in_i.hole;
    skip_q[0] <= in_i.skip;
    for (int stage = 1; stage < Stages; stage++) begin
      hole_q[stage] <= hole_q[stage-1];
      skip_q[stage] <= skip_q[stage-1];
    end
  end

  // ==========================================================================
  // Lanes
  // ==========================================================================
  frc_group_t result;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_lane

    // Stage 1: horizontal taps, (8 - fx) P(ix) + fx P(ix + 1)
    row_t                     s1_row_q      [NumPorts] [2];
    frc_frac_t                s1_frac_y_q   [NumPorts];
    frc_weight_t              s1_weight_b_q;
    frc_weight_t              s1_fade_q;
    frc_sample_t              s1_cosited_q;

    logic        [FracBits:0] right         [NumPorts];
    logic        [FracBits:0] left          [NumPorts];

    for (genvar port = 0; port < NumPorts; port++) begin : gen_horizontal
      assign right[port] = {1'b0, lane_in[lane].frac_x[port]};
      assign left[port]  = FracOne - right[port];
    end

    always_ff @(posedge clk_i) begin
      for (int port = 0; port < NumPorts; port++) begin
        for (int row = 0; row < 2; row++) begin
          s1_row_q[port][row] <= row_t'(left[port]) * row_t'(lane_in[lane].tap[port][2*row]) +
              row_t'(right[port]) * row_t'(lane_in[lane].tap[port][2*row+1]);
        end
        s1_frac_y_q[port] <= lane_in[lane].frac_y[port];
      end
      s1_weight_b_q <= lane_in[lane].weight_b;
      s1_fade_q     <= lane_in[lane].fade;
      s1_cosited_q  <= lane_in[lane].cosited;
    end

    // Stage 2: vertical, (8 - fy) H(iy) + fy H(iy + 1)
    sum_t                     s2_sum_q      [NumPorts];
    frc_weight_t              s2_weight_b_q;
    frc_weight_t              s2_fade_q;
    frc_sample_t              s2_cosited_q;

    logic        [FracBits:0] lower         [NumPorts];
    logic        [FracBits:0] upper         [NumPorts];

    for (genvar port = 0; port < NumPorts; port++) begin : gen_vertical
      assign lower[port] = {1'b0, s1_frac_y_q[port]};
      assign upper[port] = FracOne - lower[port];
    end

    always_ff @(posedge clk_i) begin
      for (int port = 0; port < NumPorts; port++) begin
        s2_sum_q[port] <= sum_t'(upper[port]) * sum_t'(s1_row_q[port][0]) +
            sum_t'(lower[port]) * sum_t'(s1_row_q[port][1]);
      end
      s2_weight_b_q <= s1_weight_b_q;
      s2_fade_q     <= s1_fade_q;
      s2_cosited_q  <= s1_cosited_q;
    end

    // Stage 3: V = wA S_A + wB S_B
    mix_t        s3_mix_q;
    frc_weight_t s3_fade_q;
    frc_sample_t s3_cosited_q;

    always_ff @(posedge clk_i) begin
      s3_mix_q <= (mix_t'(WeightOne) - mix_t'(s2_weight_b_q)) * mix_t'(s2_sum_q[PortA]) +
          mix_t'(s2_weight_b_q) * mix_t'(s2_sum_q[PortB]);
      s3_fade_q <= s2_fade_q;
      s3_cosited_q <= s2_cosited_q;
    end

    // Stage 4: fade products
    fade_mul_t    s4_mix_q;
    cosited_mul_t s4_cosited_q;

    always_ff @(posedge clk_i) begin
      s4_mix_q     <= (fade_mul_t'(FadeFull) - fade_mul_t'(s3_fade_q)) * fade_mul_t'(s3_mix_q);
      s4_cosited_q <= cosited_mul_t'(s3_fade_q) * cosited_mul_t'(s3_cosited_q);
    end

    // Stage 5: ((16 - f) V + 1024 f C0 + 8192) >> 14
    frc_sample_t s5_out_q;
    /* verilator lint_off UNUSEDSIGNAL */
    // The low bits are the rounding remainder.
    fade_mul_t   total;
    /* verilator lint_on UNUSEDSIGNAL */

    assign total = s4_mix_q + (fade_mul_t'(s4_cosited_q) << PixBits) + Round;

    always_ff @(posedge clk_i) begin
      s5_out_q <= total[OutShift+:PixBits];
    end

    if (lane % 2 == 0) begin : gen_luma
      assign result[lane/2].y = s5_out_q;
    end else begin : gen_chroma
      assign result[lane/2].c = s5_out_q;
    end

    `FRC_ASSERT(MixRange, valid_q[2] |-> s3_mix_q <= mix_t'(PhaseOne * 64 * 1023))
  end

  assign out_valid_o = valid_q[Stages-1];
  assign out_o.hole  = hole_q[Stages-1];
  assign out_o.skip  = skip_q[Stages-1];
  assign out_o.pix   = result;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  for (genvar pixel = 0; pixel < GroupPixels; pixel++) begin : gen_check
    `FRC_ASSERT(WeightRange, in_valid_i |-> in_i.pix[pixel].weight_b <= WeightOne)
    `FRC_ASSERT(FadeRange, in_valid_i |-> in_i.pix[pixel].fade <= FadeFull)
  end

endmodule
