// ============================================================================
// frc_seq_divider.sv : sequential phase divider and quantizer
// ============================================================================

`include "frc_assert.svh"

module frc_seq_divider
  import frc_pkg::*;
  import frc_seq_pkg::*;
#(
    parameter  int unsigned Width   = TimeBits,
    localparam int unsigned LowBits = Width / 2
) (
    input  logic                   clk_i,
    // Assertions sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                   clear_i,
    input  logic                   start_i,
    input  logic       [Width-1:0] num_i,
    input  logic       [Width-1:0] den_i,
    input  frc_step_e              step_i,
    output logic                   busy_o,
    output logic                   done_o,
    output frc_phase_t             k_o,
    output logic                   full_o
);

  localparam int unsigned HighBits = Width + 1 - LowBits;
  localparam int unsigned StepBits = 3;

  typedef logic [SeqQuotBits-1:0] quot_t;
  typedef logic [StepBits-1:0] step_count_t;

  // The quotient m = floor(2Q * num / den) is formed one bit at a time by
  // restoring long division of num by den. Each bit takes two cycles: the
  // low half of the trial subtract in LOW and the high half in HIGH. Then
  // q = (m + 1) >> 1 equals floor((2Q * num + den) / (2 * den)).

  frc_div_state_e               state_q;
  frc_div_state_e               state_d;
  logic           [  Width-1:0] rem_q;
  logic           [  Width-1:0] rem_d;
  logic           [  Width-1:0] den_q;
  logic           [  Width-1:0] den_d;
  quot_t                        quot_q;
  quot_t                        quot_d;
  step_count_t                  bits_left_q;
  step_count_t                  bits_left_d;
  frc_step_e                    step_q;
  frc_step_e                    step_d;
  logic           [LowBits-1:0] diff_low_q;
  logic           [LowBits-1:0] diff_low_d;
  logic                         borrow_q;
  logic                         borrow_d;
  logic                         done_q;
  logic                         done_d;
  frc_phase_t                   k_q;
  frc_phase_t                   k_d;
  logic                         full_q;
  logic                         full_d;

  // ==========================================================================
  // Trial subtract
  // ==========================================================================
  logic           [    Width:0] shifted;
  logic           [  LowBits:0] low_result;
  logic           [ HighBits:0] high_minuend;
  logic           [ HighBits:0] high_divisor;
  logic           [ HighBits:0] high_result;
  logic                         fits;
  logic           [  Width-1:0] rem_next;

  assign shifted      = {rem_q, 1'b0};
  assign low_result   = {1'b0, shifted[LowBits-1:0]} - {1'b0, den_q[LowBits-1:0]};
  assign high_minuend = {1'b0, shifted[Width:LowBits]};
  assign high_divisor = {2'b00, den_q[Width-1:LowBits]};
  assign high_result  = high_minuend + ~high_divisor + (HighBits + 1)'(!borrow_q);
  assign fits         = !high_result[HighBits];

  // A remainder that fits is below den, so its top bit is clear.
  assign rem_next     = fits ? {high_result[HighBits-2:0], diff_low_q} : shifted[Width-1:0];

  // ==========================================================================
  // Rounding and quantization
  // ==========================================================================
  // Q = 2^(step+1), m has step+2 bits and k = q << (3 - step).
  quot_t       rounded;
  quot_t       full_value;
  logic  [2:0] shift_k;

  assign rounded    = quot_t'(({1'b0, quot_q} + (SeqQuotBits + 1)'(1)) >> 1);
  assign full_value = quot_t'(2) << step_q;
  assign shift_k    = 3'(3 - int'(step_q));

  // ==========================================================================
  // Controller
  // ==========================================================================
  always_comb begin
    state_d     = state_q;
    rem_d       = rem_q;
    den_d       = den_q;
    quot_d      = quot_q;
    bits_left_d = bits_left_q;
    step_d      = step_q;
    diff_low_d  = diff_low_q;
    borrow_d    = borrow_q;
    done_d      = 1'b0;
    k_d         = k_q;
    full_d      = full_q;

    unique case (state_q)
      FRC_DIV_IDLE: begin
        if (start_i) begin
          state_d     = FRC_DIV_LOW;
          rem_d       = num_i;
          den_d       = den_i;
          quot_d      = '0;
          step_d      = step_i;
          bits_left_d = step_count_t'(int'(step_i) + 2);
        end
      end

      FRC_DIV_LOW: begin
        state_d    = FRC_DIV_HIGH;
        diff_low_d = low_result[LowBits-1:0];
        borrow_d   = low_result[LowBits];
      end

      FRC_DIV_HIGH: begin
        rem_d       = rem_next;
        quot_d      = {quot_q[SeqQuotBits-2:0], fits};
        bits_left_d = bits_left_q - step_count_t'(1);
        state_d     = (bits_left_q == step_count_t'(1)) ? FRC_DIV_FINISH : FRC_DIV_LOW;
      end

      FRC_DIV_FINISH: begin
        state_d = FRC_DIV_IDLE;
        done_d  = 1'b1;
        full_d  = rounded == full_value;
        k_d     = frc_phase_t'(rounded << shift_k);
      end

      default: state_d = FRC_DIV_IDLE;
    endcase

    if (clear_i) begin
      state_d = FRC_DIV_IDLE;
      done_d  = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= FRC_DIV_IDLE;
      bits_left_q <= '0;
      step_q      <= FRC_STEP_HALF;
      done_q      <= 1'b0;
      k_q         <= '0;
      full_q      <= 1'b0;
    end else begin
      state_q     <= state_d;
      bits_left_q <= bits_left_d;
      step_q      <= step_d;
      done_q      <= done_d;
      k_q         <= k_d;
      full_q      <= full_d;
    end
  end

  // Datapath registers carry no reset; the controller qualifies them.
  always_ff @(posedge clk_i) begin
    rem_q      <= rem_d;
    den_q      <= den_d;
    quot_q     <= quot_d;
    diff_low_q <= diff_low_d;
    borrow_q   <= borrow_d;
  end

  assign busy_o = state_q != FRC_DIV_IDLE;
  assign done_o = done_q;
  assign k_o    = k_q;
  assign full_o = full_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `FRC_ASSERT(StartIdle, start_i |-> !busy_o && !clear_i)
  `FRC_ASSERT(StartOperands, start_i |-> num_i < den_i)
  `FRC_ASSERT(RemainderBelowDivisor, busy_o |-> rem_q < den_q)
  `FRC_ASSERT(QuotientRange, state_q == FRC_DIV_FINISH |-> rounded <= full_value)
  `FRC_ASSERT(FullIsZeroPhase, done_o && full_o |-> k_o == '0)
  `FRC_COVER(FullQuotient, done_o && full_o)

endmodule
