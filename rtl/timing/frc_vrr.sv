// ============================================================================
// frc_vrr.sv : variable refresh frame length command
// ============================================================================

`include "frc_assert.svh"

module frc_vrr
  import frc_pkg::*;
  import frc_timing_pkg::*;
(
    input logic clk_i,
    // Assertions sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic           run_i,
    input vtotal_t        v_min_i,
    input vtotal_t        v_max_i,
    input logic    [31:0] latency_i,

    // source frames as listed
    input logic      in_valid_i,
    input frc_time_t in_stamp_i,

    // frame starts from the frame timer
    input  logic      accept_i,
    input  logic      ignore_i,
    input  logic      start_i,
    input  frc_time_t stamp_i,
    input  frc_time_t length_i,
    input  period_t   period_i,
    output logic      total_valid_o,
    output vtotal_t   total_o,

    output logic insert_event_o,
    output logic loss_event_o
);

  localparam int unsigned CountBits = $clog2(VrrQueueDepth + 1);
  localparam int unsigned SlotBits = $clog2(VrrQueueDepth);
  localparam int unsigned LossBits = $clog2(VrrLossFrames + 1);
  localparam int unsigned HalfPeriod = PeriodBits / 2;
  localparam int unsigned PartBits = VTimeBits + HalfPeriod;
  localparam int unsigned ProductBits = VTimeBits + PeriodBits;
  localparam int unsigned DivBits = PeriodBits + QuotientBits + 1;
  localparam int unsigned StepBits = $clog2(QuotientBits + 1);

  typedef logic [CountBits-1:0] count_t;
  typedef logic [SlotBits-1:0] slot_t;
  typedef logic [LossBits-1:0] loss_t;
  typedef logic [PartBits-1:0] part_t;
  typedef logic [ProductBits-1:0] product_t;
  typedef logic signed [TimeBits-1:0] stime_t;
  typedef logic [DivBits-1:0] div_t;
  typedef logic [QuotientBits-1:0] quotient_t;
  typedef logic [StepBits-1:0] div_step_t;

  // ==========================================================================
  // Frame length limits in core cycles
  // ==========================================================================
  part_t     min_low_q;
  part_t     min_high_q;
  part_t     max_low_q;
  part_t     max_high_q;
  frc_time_t e_min_q;
  frc_time_t e_max_q;
  product_t  min_sum;
  product_t  max_sum;

  assign min_sum = {min_high_q, HalfPeriod'(0)} + product_t'(min_low_q);
  assign max_sum = {max_high_q, HalfPeriod'(0)} + product_t'(max_low_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      min_low_q  <= '0;
      min_high_q <= '0;
      max_low_q  <= '0;
      max_high_q <= '0;
      e_min_q    <= '0;
      e_max_q    <= '0;
    end else begin
      min_low_q  <= part_t'(v_min_i) * part_t'(period_i[HalfPeriod-1:0]);
      min_high_q <= part_t'(v_min_i) * part_t'(period_i[PeriodBits-1:HalfPeriod]);
      max_low_q  <= part_t'(v_max_i) * part_t'(period_i[HalfPeriod-1:0]);
      max_high_q <= part_t'(v_max_i) * part_t'(period_i[PeriodBits-1:HalfPeriod]);
      e_min_q    <= TimeBits'(min_sum >> WindowShift);
      e_max_q    <= TimeBits'(max_sum >> WindowShift);
    end
  end

  // ==========================================================================
  // Input loss
  // ==========================================================================
  loss_t since;
  logic  loss_reached;
  logic  lost;
  logic  loss;

  assign loss_reached = since + loss_t'(1) >= loss_t'(VrrLossFrames);

  frc_input_loss #(
      .CountBits(LossBits)
  ) u_input_loss (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .run_i     (run_i),
      .accept_i  (accept_i),
      .in_valid_i(in_valid_i),
      .reached_i (loss_reached),
      .starts_o  (since),
      .lost_o    (lost),
      .loss_o    (loss)
  );

  // ==========================================================================
  // Target queue
  // ==========================================================================
  // Stamps arrive in order, so the targets at or before any instant are the
  // oldest ones. After a V_MIN frame they are trimmed one a cycle from the
  // head, and no decision starts until the trim is done.
  logic      push_q;
  frc_time_t push_target_q;
  frc_time_t queue_q       [VrrQueueDepth];
  slot_t     head_slot_q;
  slot_t     tail_slot_q;
  count_t    queue_count_q;
  frc_time_t head;
  logic      push_take;
  logic      pop;
  logic      trim_q;
  frc_time_t trim_bound_q;
  logic      trim_pop;

  assign head      = queue_q[head_slot_q];
  assign trim_pop  = trim_q && (queue_count_q != '0) && (stime_t'(head - trim_bound_q) <= 0);
  assign push_take = push_q && (queue_count_q != count_t'(VrrQueueDepth) || pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_q        <= 1'b0;
      push_target_q <= '0;
    end else begin
      push_q        <= run_i && in_valid_i;
      push_target_q <= in_stamp_i + TimeBits'(latency_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_slot_q   <= '0;
      tail_slot_q   <= '0;
      queue_count_q <= '0;
      for (int i = 0; i < VrrQueueDepth; i++) begin
        queue_q[i] <= '0;
      end
    end else if (!run_i) begin
      head_slot_q   <= '0;
      tail_slot_q   <= '0;
      queue_count_q <= '0;
    end else begin
      if (pop) begin
        head_slot_q <= head_slot_q + slot_t'(1);
      end
      if (push_take) begin
        queue_q[tail_slot_q] <= push_target_q;
        tail_slot_q <= tail_slot_q + slot_t'(1);
      end
      queue_count_q <= queue_count_q + count_t'(push_take) - count_t'(pop);
    end
  end

  // ==========================================================================
  // Predicted start
  // ==========================================================================
  frc_time_t predict_q;
  logic      predict_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      predict_q       <= '0;
      predict_valid_q <= 1'b0;
    end else if (!run_i || accept_i || ignore_i) begin
      predict_valid_q <= 1'b0;
    end else if (start_i) begin
      predict_q       <= stamp_i + length_i;
      predict_valid_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Decision
  // ==========================================================================
  // A decision runs after each new prediction and after each new target.
  // One that is overtaken restarts, and the last complete one stays in force.
  typedef enum logic [2:0] {
    DECIDE_IDLE,
    DECIDE_BOUNDS,
    DECIDE_COMPARE,
    DECIDE_BRANCH,
    DECIDE_DIVIDE
  } decide_e;

  decide_e   state_q;
  decide_e   state_d;
  logic      dirty_q;
  frc_time_t bound_min_q;
  frc_time_t bound_max_q;
  // Only D below 2^31 reaches the divider, because Emax is below 2^30.
  /* verilator lint_off UNUSEDSIGNAL */
  stime_t    head_q;
  quotient_t quot_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      early_q;
  logic      head_fits_q;
  div_t      rem_q;
  div_t      divisor_q;
  div_step_t div_step_q;
  logic      result_valid_q;
  vtotal_t   result_total_q;
  logic      result_pop_q;
  logic      result_trim_q;
  logic      result_insert_q;
  logic      kick;
  div_t      trial;
  quotient_t quot_next;
  vtotal_t   divided;

  assign kick      = run_i && predict_valid_q && dirty_q && !trim_q;

  assign trial     = rem_q - divisor_q;
  assign quot_next = {quot_q[QuotientBits-2:0], !trial[DivBits-1]};

  always_comb begin
    divided = vtotal_t'(quot_next);
    if (quot_next[QuotientBits-1] || (vtotal_t'(quot_next) > v_max_i)) begin
      divided = v_max_i;
    end else if (vtotal_t'(quot_next) < v_min_i) begin
      divided = v_min_i;
    end
  end

  always_comb begin
    state_d = state_q;
    case (state_q)
      DECIDE_IDLE: state_d = DECIDE_BOUNDS;
      DECIDE_BOUNDS: state_d = DECIDE_COMPARE;
      DECIDE_COMPARE: state_d = DECIDE_BRANCH;
      DECIDE_BRANCH:
      state_d = (!early_q && head_fits_q && period_i != '0) ? DECIDE_DIVIDE : DECIDE_IDLE;
      DECIDE_DIVIDE: state_d = (div_step_q == '0) ? DECIDE_IDLE : DECIDE_DIVIDE;
      default: state_d = DECIDE_IDLE;
    endcase
    if (state_q == DECIDE_IDLE && !kick) begin
      state_d = DECIDE_IDLE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= DECIDE_IDLE;
      dirty_q     <= 1'b0;
      bound_min_q <= '0;
      bound_max_q <= '0;
      head_q      <= '0;
      early_q     <= 1'b0;
      head_fits_q <= 1'b0;
      rem_q       <= '0;
      divisor_q   <= '0;
      quot_q      <= '0;
      div_step_q  <= '0;
    end else if (!run_i) begin
      state_q <= DECIDE_IDLE;
      dirty_q <= 1'b0;
    end else begin
      state_q <= state_d;

      // a new prediction or target while busy restarts the decision
      if (start_i || push_take || trim_pop) begin
        dirty_q <= 1'b1;
      end else if (kick && state_q == DECIDE_IDLE) begin
        dirty_q <= 1'b0;
      end
      if (state_q != DECIDE_IDLE && (start_i || push_take || accept_i || trim_pop)) begin
        state_q <= DECIDE_IDLE;
      end

      if (state_q == DECIDE_BOUNDS) begin
        bound_min_q <= predict_q + e_min_q;
        bound_max_q <= predict_q + e_max_q;
        head_q      <= stime_t'(head - predict_q);
      end

      if (state_q == DECIDE_COMPARE) begin
        early_q     <= (queue_count_q != '0) && (stime_t'(head - bound_min_q) <= 0);
        head_fits_q <= (queue_count_q != '0) && (stime_t'(head - bound_max_q) <= 0);
      end

      // V = floor((128 * D + P64) / (2 * P64)), one quotient bit a cycle
      if (state_q == DECIDE_BRANCH) begin
        rem_q      <= div_t'({head_q[DivBits-8:0], 7'd0}) + div_t'(period_i);
        divisor_q  <= div_t'({period_i, 1'b0}) << (QuotientBits - 1);
        quot_q     <= '0;
        div_step_q <= div_step_t'(QuotientBits - 1);
      end
      if (state_q == DECIDE_DIVIDE) begin
        if (!trial[DivBits-1]) begin
          rem_q <= trial;
        end
        divisor_q  <= divisor_q >> 1;
        quot_q     <= quot_next;
        div_step_q <= div_step_q - div_step_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q  <= 1'b0;
      result_total_q  <= '0;
      result_pop_q    <= 1'b0;
      result_trim_q   <= 1'b0;
      result_insert_q <= 1'b0;
    end else if (!run_i || accept_i || ignore_i || start_i) begin
      result_valid_q <= 1'b0;
    end else if (state_q == DECIDE_BRANCH && state_d == DECIDE_IDLE && !push_take) begin
      result_valid_q  <= 1'b1;
      result_pop_q    <= 1'b0;
      result_trim_q   <= 1'b0;
      result_insert_q <= 1'b0;
      if (period_i == '0) begin
        result_total_q <= v_max_i;
      end else if (early_q) begin
        result_total_q <= v_min_i;
        result_pop_q   <= 1'b1;
        result_trim_q  <= 1'b1;
      end else begin
        result_total_q  <= v_max_i;
        result_insert_q <= 1'b1;
      end
    end else if (state_q == DECIDE_DIVIDE && div_step_q == '0 && !push_take) begin
      result_valid_q  <= 1'b1;
      result_total_q  <= divided;
      result_pop_q    <= 1'b1;
      result_trim_q   <= 1'b0;
      result_insert_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Command
  // ==========================================================================
  logic use_result;

  assign use_result = run_i && accept_i && result_valid_q;
  assign pop        = (use_result && result_pop_q) || trim_pop;

  // The trim bound is the start that the V_MIN frame ends at.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trim_q       <= 1'b0;
      trim_bound_q <= '0;
    end else if (!run_i) begin
      trim_q <= 1'b0;
    end else if (use_result && result_trim_q) begin
      trim_q       <= 1'b1;
      trim_bound_q <= bound_min_q;
    end else if (!trim_pop) begin
      trim_q <= 1'b0;
    end
  end
  assign total_valid_o  = run_i;
  assign total_o        = result_valid_q ? result_total_q : v_max_i;
  assign insert_event_o = use_result && result_insert_q && !lost && !loss;
  assign loss_event_o   = loss;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `FRC_ASSERT(
      TotalWithinLimits,
      run_i && accept_i && (v_min_i <= v_max_i) |-> (total_o >= v_min_i) && (total_o <= v_max_i))
  `FRC_ASSERT(PopWithinQueue, pop |-> queue_count_q != '0)
  `FRC_ASSERT(QueueBound, queue_count_q <= count_t'(VrrQueueDepth))
  `FRC_ASSERT(OnePop, !(use_result && result_pop_q && trim_pop))
  `FRC_ASSERT(DivideBounded, state_q == DECIDE_DIVIDE |-> div_step_q < div_step_t'(QuotientBits))
  `FRC_COVER(DivideDone, state_q == DECIDE_DIVIDE && div_step_q == '0)
  `FRC_COVER(Inserted, insert_event_o)
  `FRC_COVER(Trimmed, trim_pop)
  `FRC_COVER(Restarted, state_q != DECIDE_IDLE && push_take)

endmodule
