// ============================================================================
// frc_lock_servo.sv : frame lock PI servo and line accumulator
// ============================================================================

`include "frc_assert.svh"

module frc_lock_servo
  import frc_pkg::*;
  import frc_reg_pkg::*;
  import frc_timing_pkg::*;
(
    input logic clk_i,
    // Assertions sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic           run_i,
    // The variable refresh fields and VRR belong to the gaming build.
    /* verilator lint_off UNUSEDSIGNAL */
    input frc_servo_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input vtotal_t        v_total_i,

    // source frames as listed
    input logic      in_valid_i,
    input frc_time_t in_stamp_i,

    // frame starts from the frame timer
    input  logic      accept_i,
    input  logic      start_i,
    input  frc_time_t stamp_i,
    input  frc_time_t length_i,
    input  period_t   period_i,
    output logic      total_valid_o,
    output vtotal_t   total_o,

    output frc_lock_status_t lock_status_o,
    output logic             lock_event_o,
    output logic             unlock_event_o,
    output logic             loss_event_o
);

  localparam int unsigned LossBits = RatioBits + 2;
  localparam int unsigned CountBits = $clog2(QueueDepth + 1);
  localparam int unsigned StageCount = 12;
  localparam int unsigned HalfProd = GainBits + ClampBits / 2;
  localparam int unsigned LeadProd = LeadBits + PeriodBits / 2;

  typedef logic [RatioBits-1:0] ratio_t;
  typedef logic [LossBits-1:0] loss_t;
  typedef logic [CountBits-1:0] count_t;
  typedef logic [ScheduleBits-1:0] schedule_t;
  typedef logic [$clog2(ScheduleBits)-1:0] level_t;
  typedef logic [BoostBits:0] shift_t;
  typedef logic signed [TimeBits-1:0] stime_t;
  typedef logic signed [ClampBits-1:0] clamp_t;
  typedef logic signed [LeadBits-1:0] lead_t;
  typedef logic signed [HalfProd:0] half_prod_t;
  typedef logic signed [LeadProd:0] lead_prod_t;

  localparam stime_t ClampMax = stime_t'((1 << (ClampBits - 1)) - 1);
  localparam stime_t ErrorMax = stime_t'(32'h7FFF_FFFF);
  localparam acc_t LeadMax = acc_t'((1 << (LeadBits - 1)) - 1) <<< LeadShift;
  // Measurement numbers stop at 255, so k = made + 1 never wraps.
  localparam logic [ScheduleBits-1:0] ScheduleMax = ScheduleBits'((1 << ScheduleBits) - 2);

  // ==========================================================================
  // Restart
  // ==========================================================================
  logic   restart;
  logic   loss;
  ratio_t ratio_n;
  ratio_t ratio_m;

  assign ratio_n = (cfg_i.ratio_n == '0) ? ratio_t'(1) : cfg_i.ratio_n;
  assign ratio_m = (cfg_i.ratio_m == '0) ? ratio_t'(1) : cfg_i.ratio_m;
  assign restart = !run_i || loss;

  // ==========================================================================
  // Input loss
  // ==========================================================================
  // Frame starts are counted from the last listed source. The count stops
  // once the loss is declared, so it is counted once.
  // The limit is 2M + 2 starts, so the count before this one is compared
  // with 2M + 1. The field goes to the compare as it is, and a zero M,
  // which stands for 1, is covered by the second test against 3. This
  // keeps the ratio field two gates from the event output.
  loss_t since_q;
  logic  lost_q;
  logic  loss_reached;

  assign loss_reached = (since_q >= loss_t'({cfg_i.ratio_m, 1'b1})) && (since_q >= loss_t'(3));
  assign loss = run_i && accept_i && !lost_q && loss_reached;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q <= '0;
      lost_q  <= 1'b0;
    end else if (!run_i || in_valid_i) begin
      since_q <= '0;
      lost_q  <= 1'b0;
    end else if (accept_i && !lost_q) begin
      since_q <= since_q + loss_t'(1);
      lost_q  <= loss;
    end
  end

  // ==========================================================================
  // References and target queue
  // ==========================================================================
  ratio_t    ref_count_q;
  logic      push_q;
  frc_time_t push_target_q;
  frc_time_t queue_q       [QueueDepth];
  count_t    queue_count_q;
  logic      pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_count_q   <= '0;
      push_q        <= 1'b0;
      push_target_q <= '0;
    end else if (restart) begin
      ref_count_q <= '0;
      push_q      <= 1'b0;
    end else begin
      push_q <= 1'b0;
      if (in_valid_i) begin
        push_q        <= (ref_count_q == '0);
        push_target_q <= in_stamp_i + TimeBits'(signed'(cfg_i.offset));
        ref_count_q   <= (ref_count_q + ratio_t'(1) >= ratio_n) ? '0 : ref_count_q + ratio_t'(1);
      end
    end
  end

  // A full queue drops the new target.
  logic [$clog2(QueueDepth)-1:0] push_slot;

  assign push_slot = $clog2(QueueDepth)'(queue_count_q - count_t'(pop));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_count_q <= '0;
      for (int i = 0; i < QueueDepth; i++) begin
        queue_q[i] <= '0;
      end
    end else if (restart) begin
      queue_count_q <= '0;
    end else begin
      if (pop) begin
        for (int i = 0; i < QueueDepth - 1; i++) begin
          queue_q[i] <= queue_q[i+1];
        end
      end
      if (push_q && (queue_count_q != count_t'(QueueDepth) || pop)) begin
        queue_q[push_slot] <= push_target_q;
        queue_count_q <= queue_count_q + count_t'(1) - count_t'(pop);
      end else if (pop) begin
        queue_count_q <= queue_count_q - count_t'(1);
      end
    end
  end

  // ==========================================================================
  // Line accumulator
  // ==========================================================================
  // The remainder is the low FracBits of F + c taken as signed, so the step
  // is the rounded line count and needs no adder of its own.
  frac_t frac_q;
  acc_t  corr_q;
  acc_t  integ_q;
  acc_t  sum_q;
  acc_t  sum_hold_q;
  step_t step_q;
  frac_t frac_next_q;
  acc_t  lead_q;
  acc_t  lead_offset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q       <= '0;
      sum_hold_q  <= '0;
      step_q      <= '0;
      frac_next_q <= '0;
    end else begin
      sum_q       <= acc_t'(frac_q) + corr_q;
      sum_hold_q  <= sum_q;
      step_q      <= step_t'((sum_q - acc_t'(frac_t'(sum_q[FracBits-1:0]))) >>> FracBits);
      frac_next_q <= frac_t'(sum_q[FracBits-1:0]);
    end
  end

  // The lead is the part of the frame's correction beyond the integrator,
  // with the remainder, less the residual phase still to be slewed, in
  // lines. Added to the error it gives the innovation of the start after
  // the committed frame.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frac_q <= '0;
      lead_q <= '0;
    end else if (restart) begin
      frac_q <= '0;
      lead_q <= '0;
    end else if (accept_i) begin
      frac_q <= frac_next_q;
      lead_q <= sum_hold_q + lead_offset_q;
    end
  end

  // The clamp matters only when TRIM is lowered with a larger correction held.
  step_t trim_step;
  step_t step_used;

  assign trim_step = step_t'({1'b0, cfg_i.trim});

  always_comb begin
    step_used = step_q;
    if (restart) begin
      step_used = '0;
    end else if (step_q > trim_step) begin
      step_used = trim_step;
    end else if (step_q < -trim_step) begin
      step_used = -trim_step;
    end
  end

  assign total_valid_o = run_i;
  assign total_o       = v_total_i + vtotal_t'(step_used);

  // ==========================================================================
  // Measurement pipeline
  // ==========================================================================
  // One measurement at most per frame start, a stage per cycle:
  //   0 error against the head target     6 filter output
  //   1 window and lead products          7 clamp compares
  //   2 lead                              8 correction, residual and lock
  //   3 clamp and schedule                9 residual partial products
  //   4 gain partial products            10 residual phase
  //   5 gain products summed             11 lead offset
  logic       [StageCount-1:0] stage_q;
  stime_t                      diff_q;
  stime_t                      half_q;
  lead_t                       lead_base_q;
  lead_prod_t                  comp_low_q;
  lead_prod_t                  comp_high_q;
  stime_t                      comp_q;
  stime_t                      error_q;
  clamp_t                      clamped_q;
  logic       [ ClampBits-1:0] magnitude_q;
  half_prod_t                  kp_low_q;
  half_prod_t                  kp_high_q;
  half_prod_t                  ki_low_q;
  half_prod_t                  ki_high_q;
  shift_t                      prop_shift_q;
  shift_t                      integ_shift_q;
  logic                        first_q;
  acc_t                        prop_q;
  acc_t                        integ_step_q;
  acc_t                        integ_try_q;
  acc_t                        prop_resid_q;
  acc_t                        filter_q;
  logic                        integ_fits_q;
  logic                        high_q;
  logic                        low_q;
  acc_t                        over_q;
  acc_t                        under_q;
  acc_t                        resid_q;
  acc_t                        resid_low_q;
  acc_t                        resid_high_q;
  acc_t                        resid_phase_q;
  logic                        slewing_q;
  schedule_t                   made_q;
  level_t                      level;
  acc_t                        limit;
  logic                        late;
  logic                        in_window;

  assign limit = acc_t'({cfg_i.trim, FracBits'(0)});
  assign late = diff_q > half_q;
  assign in_window = !late && (diff_q >= -half_q);
  assign pop = stage_q[1] && (late || in_window);

  // Both filter sums are formed before the trim test picks one, so the
  // trim bound only drives the select of the filter register.
  acc_t filter_try;
  acc_t filter_hold;

  assign filter_try  = prop_resid_q + integ_try_q;
  assign filter_hold = prop_resid_q + integ_q;

  // The integrator also waits while the error is beyond the unlock
  // threshold, so a slew leaves no frequency error behind.
  logic integ_fits;

  assign integ_fits = (integ_try_q <= limit) && (integ_try_q >= -limit) &&
      (magnitude_q <= ClampBits'(cfg_i.unlock_thresh));

  // Level of the gain schedule, floor(log2(k)) for the k-th measurement
  always_comb begin
    level = '0;
    for (int i = 1; i < ScheduleBits; i++) begin
      if (((made_q + schedule_t'(1)) >> i) != '0) begin
        level = level_t'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else if (restart) begin
      stage_q <= '0;
    end else begin
      stage_q    <= stage_q << 1;
      stage_q[0] <= start_i && (queue_count_q != '0);
      if (stage_q[1] && !in_window) begin
        stage_q[2] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diff_q        <= '0;
      half_q        <= '0;
      lead_base_q   <= '0;
      comp_low_q    <= '0;
      comp_high_q   <= '0;
      comp_q        <= '0;
      error_q       <= '0;
      clamped_q     <= '0;
      magnitude_q   <= '0;
      kp_low_q      <= '0;
      kp_high_q     <= '0;
      ki_low_q      <= '0;
      ki_high_q     <= '0;
      prop_shift_q  <= '0;
      integ_shift_q <= '0;
      first_q       <= 1'b0;
      prop_q        <= '0;
      integ_step_q  <= '0;
      integ_try_q   <= '0;
      prop_resid_q  <= '0;
      filter_q      <= '0;
      integ_fits_q  <= 1'b0;
      high_q        <= 1'b0;
      low_q         <= 1'b0;
      over_q        <= '0;
      under_q       <= '0;
    end else begin
      // error against the head target
      if (start_i) begin
        diff_q <= stime_t'(stamp_i - queue_q[0]);
        half_q <= stime_t'(length_i >> 1);
        if (lead_q > LeadMax) begin
          lead_base_q <= lead_t'(LeadMax >>> LeadShift);
        end else if (lead_q < -LeadMax) begin
          lead_base_q <= lead_t'(-LeadMax >>> LeadShift);
        end else begin
          lead_base_q <= lead_t'(lead_q >>> LeadShift);
        end
      end

      // lead in core cycles
      if (stage_q[0]) begin
        comp_low_q <= lead_prod_t'(lead_base_q) * lead_prod_t'({1'b0, period_i[PeriodBits/2-1:0]});
        comp_high_q <= lead_prod_t'(lead_base_q) *
            lead_prod_t'({1'b0, period_i[PeriodBits-1:PeriodBits/2]});
      end
      if (stage_q[1]) begin
        comp_q <= ((stime_t'(comp_high_q) <<< (PeriodBits / 2)) + stime_t'(comp_low_q)) >>>
            (FracBits - LeadShift + WindowShift);
      end

      // clamp and schedule
      if (stage_q[2]) begin
        error_q <= diff_q + comp_q;
        if (diff_q + comp_q > ClampMax) begin
          clamped_q <= clamp_t'(ClampMax);
        end else if (diff_q + comp_q < -ClampMax) begin
          clamped_q <= clamp_t'(-ClampMax);
        end else begin
          clamped_q <= clamp_t'(diff_q + comp_q);
        end
        first_q <= (made_q == '0);
        if (shift_t'(level) > shift_t'(cfg_i.boost) + shift_t'(1)) begin
          prop_shift_q <= '0;
        end else if (level == '0) begin
          prop_shift_q <= shift_t'(cfg_i.boost);
        end else begin
          prop_shift_q <= shift_t'(cfg_i.boost) + shift_t'(1) - shift_t'(level);
        end
        if (shift_t'(level) > shift_t'(cfg_i.boost)) begin
          integ_shift_q <= '0;
        end else if (level == level_t'(1)) begin
          integ_shift_q <= {cfg_i.boost, 1'b0} - shift_t'(2);
        end else begin
          integ_shift_q <= {cfg_i.boost, 1'b1} - {level, 1'b0};
        end
      end

      // gain products in halves
      if (stage_q[3]) begin
        magnitude_q <= clamped_q[ClampBits-1] ? ClampBits'(-clamped_q) : ClampBits'(clamped_q);
        kp_low_q <= half_prod_t'({1'b0, cfg_i.kp}) *
            half_prod_t'({1'b0, clamped_q[ClampBits/2-1:0]});
        kp_high_q <= half_prod_t'({1'b0, cfg_i.kp}) *
            half_prod_t'(signed'(clamped_q[ClampBits-1:ClampBits/2]));
        ki_low_q <= half_prod_t'({1'b0, cfg_i.ki}) *
            half_prod_t'({1'b0, clamped_q[ClampBits/2-1:0]});
        ki_high_q <= half_prod_t'({1'b0, cfg_i.ki}) *
            half_prod_t'(signed'(clamped_q[ClampBits-1:ClampBits/2]));
      end
      if (stage_q[4]) begin
        prop_q <= ((acc_t'(kp_high_q) <<< (ClampBits / 2)) + acc_t'(kp_low_q)) <<<
            (KpShift + int'(prop_shift_q));
        if (first_q) begin
          integ_step_q <= '0;
        end else begin
          integ_step_q <= ((acc_t'(ki_high_q) <<< (ClampBits / 2)) + acc_t'(ki_low_q)) <<<
              int'(integ_shift_q);
        end
      end

      // filter
      if (stage_q[5]) begin
        integ_try_q  <= integ_q + integ_step_q;
        prop_resid_q <= prop_q + resid_q;
      end
      if (stage_q[6]) begin
        integ_fits_q <= integ_fits;
        filter_q     <= integ_fits ? filter_try : filter_hold;
      end
      if (stage_q[7]) begin
        high_q  <= filter_q > limit;
        low_q   <= filter_q < -limit;
        over_q  <= filter_q - limit;
        under_q <= filter_q + limit;
      end
    end
  end

  // ==========================================================================
  // Correction, integrator and residual
  // ==========================================================================
  // The residual is the part of the filter output that the trim bound kept
  // from the correction. Its phase, M times the residual, is taken out of
  // the next error, so a slew does not disturb the estimate.
  logic [RatioBits-1:0] ratio_bits;

  assign ratio_bits = ratio_m;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      integ_q       <= '0;
      corr_q        <= '0;
      resid_q       <= '0;
      slewing_q     <= 1'b0;
      made_q        <= '0;
      resid_low_q   <= '0;
      resid_high_q  <= '0;
      resid_phase_q <= '0;
      lead_offset_q <= '0;
    end else if (restart) begin
      integ_q       <= '0;
      corr_q        <= '0;
      resid_q       <= '0;
      slewing_q     <= 1'b0;
      made_q        <= '0;
      resid_low_q   <= '0;
      resid_high_q  <= '0;
      resid_phase_q <= '0;
      lead_offset_q <= '0;
    end else begin
      if (stage_q[8]) begin
        if (integ_fits_q) begin
          integ_q <= integ_try_q;
        end
        if (high_q) begin
          corr_q  <= -limit;
          resid_q <= over_q;
        end else if (low_q) begin
          corr_q  <= limit;
          resid_q <= under_q;
        end else begin
          corr_q  <= -filter_q;
          resid_q <= '0;
        end
        slewing_q <= high_q || low_q;

        // An error beyond the lock threshold takes the schedule back to its
        // third level, so a change of the input rate is followed quickly.
        if (magnitude_q > ClampBits'(cfg_i.lock_thresh) &&
            made_q >= schedule_t'(RestartCount)) begin
          made_q <= schedule_t'(RestartCount);
        end else if (made_q != ScheduleMax) begin
          made_q <= made_q + schedule_t'(1);
        end
      end

      // residual phase, M times the residual
      if (stage_q[9]) begin
        resid_low_q <= (ratio_bits[0] ? resid_q : '0) + (ratio_bits[1] ? resid_q <<< 1 : '0);
        resid_high_q <= (ratio_bits[2] ? resid_q <<< 2 : '0) + (ratio_bits[3] ? resid_q <<< 3 : '0);
      end
      if (stage_q[10]) begin
        resid_phase_q <= resid_low_q + resid_high_q;
      end
      if (stage_q[11]) begin
        lead_offset_q <= integ_q - resid_phase_q;
      end
    end
  end

  // ==========================================================================
  // Lock
  // ==========================================================================
  typedef logic [$clog2(LockCount + 1)-1:0] lock_count_t;
  typedef logic [$clog2(LockInputs + 1)-1:0] input_count_t;

  lock_count_t         run_count_q;
  input_count_t        inputs_q;
  logic                locked_q;
  logic         [31:0] error_out_q;
  logic                near;
  logic                far;
  logic                lock_event_q;
  logic                unlock_event_q;

  // A measurement taken while the correction was held at the trim bound
  // never counts toward lock.
  assign near = magnitude_q <= ClampBits'(cfg_i.lock_thresh) &&
      (error_q == stime_t'(clamped_q)) && !slewing_q;
  assign far = !(magnitude_q <= ClampBits'(cfg_i.unlock_thresh)) ||
      (error_q != stime_t'(clamped_q));

  // Lock waits for LockInputs listed frames, so the filter has averaged
  // the input jitter over that many measurements before LOCKED is set.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inputs_q <= '0;
    end else if (restart) begin
      inputs_q <= '0;
    end else if (in_valid_i && inputs_q != input_count_t'(LockInputs)) begin
      inputs_q <= inputs_q + input_count_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_count_q    <= '0;
      locked_q       <= 1'b0;
      error_out_q    <= '0;
      lock_event_q   <= 1'b0;
      unlock_event_q <= 1'b0;
    end else begin
      lock_event_q   <= 1'b0;
      unlock_event_q <= 1'b0;
      if (restart) begin
        run_count_q    <= '0;
        locked_q       <= 1'b0;
        error_out_q    <= '0;
        unlock_event_q <= locked_q;
      end else if (stage_q[7]) begin
        if (error_q > ErrorMax) begin
          error_out_q <= 32'h7FFF_FFFF;
        end else if (error_q < -ErrorMax - stime_t'(1)) begin
          error_out_q <= 32'h8000_0000;
        end else begin
          error_out_q <= error_q[31:0];
        end
        if (!locked_q) begin
          if (near) begin
            if (run_count_q + lock_count_t'(1) >= lock_count_t'(LockCount) &&
                inputs_q == input_count_t'(LockInputs)) begin
              locked_q     <= 1'b1;
              lock_event_q <= 1'b1;
              run_count_q  <= '0;
            end else if (run_count_q != lock_count_t'(LockCount)) begin
              run_count_q <= run_count_q + lock_count_t'(1);
            end
          end else begin
            run_count_q <= '0;
          end
        end else if (far) begin
          locked_q       <= 1'b0;
          unlock_event_q <= 1'b1;
        end
      end
    end
  end

  assign lock_status_o.locked = locked_q;
  assign lock_status_o.error  = error_out_q;
  assign lock_event_o         = lock_event_q;
  assign unlock_event_o       = unlock_event_q;
  assign loss_event_o         = loss;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `FRC_ASSERT(StepWithinTrim, (step_used <= trim_step) && (step_used >= -trim_step))
  `FRC_ASSERT(QueueBound, queue_count_q <= count_t'(QueueDepth))
  `FRC_ASSERT(OneMeasurement, start_i |-> (stage_q == '0))
  `FRC_ASSERT(PopNeedsEntry, pop |-> queue_count_q != '0)
  `FRC_COVER(Locked, lock_event_o)
  `FRC_COVER(Unlocked, unlock_event_o)
  `FRC_COVER(Lost, loss_event_o)
  `FRC_COVER(IntegratorHeld, stage_q[8] && !integ_fits_q)
  `FRC_COVER(Slewing, stage_q[8] && (high_q || low_q))
  `FRC_COVER(LateTarget, pop && late)

endmodule
