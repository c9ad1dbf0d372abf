// ============================================================================
// frc_interp_geom.sv : source positions and clamped taps of one pixel
// ============================================================================

`include "frc_assert.svh"

module frc_interp_geom
  import frc_pkg::*;
  import frc_interp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // frame
    input frc_phase_t k_i,
    input frc_coord_t width_i,
    input frc_coord_t height_i,

    // pipeline, every stage moves on advance_i
    input  logic                       advance_i,
    input  logic                       valid_i,
    input  frc_coord_t                 x_i,
    input  frc_coord_t                 y_i,
    input  frc_motion_t                motion_i,
    output logic                       valid_o,
    output logic                       busy_o,
    output logic        [NumPorts-1:0] need_o,
    output frc_coord_t  [NumPorts-1:0] luma_col0_o,
    output frc_coord_t  [NumPorts-1:0] luma_col1_o,
    output frc_coord_t  [NumPorts-1:0] chroma_col0_o,
    output frc_coord_t  [NumPorts-1:0] chroma_col1_o,
    output frc_coord_t  [NumPorts-1:0] win_y_o,
    output logic        [NumPorts-1:0] row0_o,
    output logic        [NumPorts-1:0] row1_o,
    output frc_frac_t   [NumPorts-1:0] frac_x_o,
    output frc_frac_t   [NumPorts-1:0] frac_y_o,
    output frc_frac_t   [NumPorts-1:0] frac_cx_o,
    output frc_weight_t                weight_b_o,
    output frc_weight_t                fade_o
);

  // Positions in 1/16 pixel and the integer parts derived from them
  localparam int unsigned PosBits = 20;
  localparam int unsigned IntBits = 16;

  typedef logic signed [PosBits-1:0] pos_t;
  typedef logic signed [IntBits-1:0] int_t;

  localparam frc_weight_t WeightOne = frc_weight_t'(PhaseOne);
  localparam frc_weight_t FadeFull = frc_weight_t'(FadeOne);

  function automatic frc_coord_t clamp_coord(int_t value, frc_coord_t upper);
    if (value < 0) begin
      return '0;
    end
    if (value > int_t'({1'b0, upper})) begin
      return upper;
    end
    return frc_coord_t'(value);
  endfunction

  // ==========================================================================
  // Stage 1: products and weights
  // ==========================================================================
  logic        s1_valid_q;
  frc_coord_t  s1_x_q;
  frc_coord_t  s1_y_q;
  pos_t        s1_kwx_q;
  pos_t        s1_kwy_q;
  pos_t        s1_wx16_q;
  pos_t        s1_wy16_q;
  frc_weight_t s1_weight_b_q;
  frc_weight_t s1_fade_q;

  frc_weight_t weight_b_d;
  frc_weight_t fade_d;
  pos_t        phase;

  assign phase = pos_t'({1'b0, k_i});

  always_comb begin
    unique case (motion_i.fetch)
      FRC_FETCH_PREV: weight_b_d = '0;
      FRC_FETCH_NEXT: weight_b_d = WeightOne;
      default:        weight_b_d = frc_weight_t'(k_i);
    endcase
    fade_d = (motion_i.fade > FadeFull) ? FadeFull : motion_i.fade;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (advance_i) begin
      s1_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      s1_x_q        <= x_i;
      s1_y_q        <= y_i;
      s1_kwx_q      <= phase * pos_t'(motion_i.vec.x);
      s1_kwy_q      <= phase * pos_t'(motion_i.vec.y);
      s1_wx16_q     <= pos_t'(motion_i.vec.x) <<< 4;
      s1_wy16_q     <= pos_t'(motion_i.vec.y) <<< 4;
      s1_weight_b_q <= weight_b_d;
      s1_fade_q     <= fade_d;
    end
  end

  // ==========================================================================
  // Stage 2: positions rounded to 1/8
  // ==========================================================================
  // p8 = (p16 + 1) >>> 1 for luma and (p32 + 2) >>> 2 for chroma. The low bits
  // of 16 x are zero, so the rounding constant is ORed in and each position
  // is one three-input sum. The integer part drops three more bits, so both
  // parts are taken straight from the sum.
  pos_t x16;
  pos_t pair16;
  pos_t y16;
  pos_t luma_x_round  [NumPorts];
  pos_t luma_y_round  [NumPorts];
  pos_t chroma_x_round[NumPorts];

  assign x16    = pos_t'({s1_x_q, 4'b0001});
  assign pair16 = pos_t'({s1_x_q[CoordBits-1:1], 5'b00010});
  assign y16    = pos_t'({s1_y_q, 4'b0001});

  assign luma_x_round[PortA]   = x16 - s1_kwx_q;
  assign luma_x_round[PortB]   = x16 + s1_wx16_q - s1_kwx_q;
  assign luma_y_round[PortA]   = y16 - s1_kwy_q;
  assign luma_y_round[PortB]   = y16 + s1_wy16_q - s1_kwy_q;
  assign chroma_x_round[PortA] = pair16 - s1_kwx_q;
  assign chroma_x_round[PortB] = pair16 + s1_wx16_q - s1_kwx_q;

  logic        s2_valid_q;
  logic        s2_odd_q;
  int_t        s2_ix_q       [NumPorts];
  int_t        s2_iy_q       [NumPorts];
  int_t        s2_icx_q      [NumPorts];
  frc_frac_t   s2_fx_q       [NumPorts];
  frc_frac_t   s2_fy_q       [NumPorts];
  frc_frac_t   s2_fcx_q      [NumPorts];
  frc_weight_t s2_weight_b_q;
  frc_weight_t s2_fade_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else if (advance_i) begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      s2_odd_q      <= s1_x_q[0];
      s2_weight_b_q <= s1_weight_b_q;
      s2_fade_q     <= s1_fade_q;
      for (int port = 0; port < NumPorts; port++) begin
        s2_ix_q[port]  <= int_t'(luma_x_round[port] >>> 4);
        s2_iy_q[port]  <= int_t'(luma_y_round[port] >>> 4);
        s2_icx_q[port] <= int_t'(chroma_x_round[port] >>> 5);
        s2_fx_q[port]  <= luma_x_round[port][3:1];
        s2_fy_q[port]  <= luma_y_round[port][3:1];
        s2_fcx_q[port] <= chroma_x_round[port][4:2];
      end
    end
  end

  // ==========================================================================
  // Stage 3: edge clamp
  // ==========================================================================
  frc_coord_t last_col;
  frc_coord_t last_pair;
  frc_coord_t last_row;
  frc_coord_t last_win_row;

  assign last_col     = width_i - frc_coord_t'(1);
  assign last_pair    = (width_i >> 1) - frc_coord_t'(1);
  assign last_row     = height_i - frc_coord_t'(1);
  assign last_win_row = height_i - frc_coord_t'(WinHeight);

  logic        s3_valid_q;
  frc_weight_t s3_weight_b_q;
  frc_weight_t s3_fade_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else if (advance_i) begin
      s3_valid_q <= s2_valid_q;
    end
  end

  for (genvar port = 0; port < NumPorts; port++) begin : gen_clamp
    frc_coord_t pair0;
    frc_coord_t pair1;
    frc_coord_t row0;
    frc_coord_t row1;
    frc_coord_t win_y;

    assign pair0 = clamp_coord(s2_icx_q[port], last_pair);
    assign pair1 = clamp_coord(s2_icx_q[port] + int_t'(1), last_pair);
    assign row0  = clamp_coord(s2_iy_q[port], last_row);
    assign row1  = clamp_coord(s2_iy_q[port] + int_t'(1), last_row);
    assign win_y = clamp_coord(s2_iy_q[port], last_win_row);

    always_ff @(posedge clk_i) begin
      if (advance_i) begin
        luma_col0_o[port]   <= clamp_coord(s2_ix_q[port], last_col);
        luma_col1_o[port]   <= clamp_coord(s2_ix_q[port] + int_t'(1), last_col);
        chroma_col0_o[port] <= frc_coord_t'({pair0, s2_odd_q});
        chroma_col1_o[port] <= frc_coord_t'({pair1, s2_odd_q});
        win_y_o[port]       <= win_y;
        row0_o[port]        <= row0 != win_y;
        row1_o[port]        <= row1 != win_y;
        frac_x_o[port]      <= s2_fx_q[port];
        frac_y_o[port]      <= s2_fy_q[port];
        frac_cx_o[port]     <= s2_fcx_q[port];
      end
    end
  end

  // A port is read only for pixels that give it weight.
  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      s3_weight_b_q <= s2_weight_b_q;
      s3_fade_q     <= s2_fade_q;
      need_o[PortA] <= (s2_weight_b_q != WeightOne) && (s2_fade_q != FadeFull);
      need_o[PortB] <= (s2_weight_b_q != '0) && (s2_fade_q != FadeFull);
    end
  end

  assign valid_o    = s3_valid_q;
  assign busy_o     = s1_valid_q || s2_valid_q || s3_valid_q;
  assign weight_b_o = s3_weight_b_q;
  assign fade_o     = s3_fade_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `FRC_ASSERT(RowsInWindow,
              s3_valid_q |-> (row0_o[PortA] <= row1_o[PortA]) && (row0_o[PortB] <= row1_o[PortB]))
  `FRC_ASSERT(WindowRowInside,
              s3_valid_q |-> (win_y_o[PortA] <= last_win_row) && (win_y_o[PortB] <= last_win_row))

endmodule
