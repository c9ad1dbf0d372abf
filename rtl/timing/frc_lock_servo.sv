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
  localparam int unsigned HalfFraction = FracBits / 2;
  localparam int unsigned PlaceProd = LeadBits + HalfFraction;

  typedef logic [RatioBits-1:0] ratio_t;
  typedef logic [RatioBits:0] phase_t;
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
  typedef logic signed [PlaceProd:0] place_prod_t;

  localparam stime_t ClampMax = stime_t'((1 << (ClampBits - 1)) - 1);
  localparam stime_t ErrorMax = stime_t'(32'h7FFF_FFFF);
  localparam acc_t LeadMax = acc_t'((1 << (LeadBits - 1)) - 1);
  // Measurement numbers stop at 255, so k = made + 1 never wraps.
  localparam logic [ScheduleBits-1:0] ScheduleMax = ScheduleBits'((1 << ScheduleBits) - 2);

  // ==========================================================================
  // Restart
  // ==========================================================================
  logic   restart;
  logic   restart_q;
  logic   loss;
  ratio_t ratio_n;
  ratio_t ratio_m;
  ratio_t ratio_n_q;
  ratio_t ratio_m_q;
  logic   ratio_change_q;

  assign ratio_n = (cfg_i.ratio_n == '0) ? ratio_t'(1) : cfg_i.ratio_n;
  assign ratio_m = (cfg_i.ratio_m == '0) ? ratio_t'(1) : cfg_i.ratio_m;
  assign restart = !run_i || loss || ratio_change_q;

  // A new N or M arrives in the cycle of the frame start that makes it
  // active. The compare is registered, so the restart comes one cycle later
  // and drops the measurement of that start at its first stage. A ratio
  // that arrives in the cycle after a restart needs no restart of its own.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ratio_n_q      <= ratio_t'(1);
      ratio_m_q      <= ratio_t'(1);
      ratio_change_q <= 1'b0;
    end else begin
      ratio_n_q      <= ratio_n;
      ratio_m_q      <= ratio_m;
      ratio_change_q <= !restart_q && ((ratio_n != ratio_n_q) || (ratio_m != ratio_m_q));
    end
  end

  // ==========================================================================
  // Input loss
  // ==========================================================================
  // Frame starts are counted from the last listed source. The limit is
  // 2M + 2 starts, so the count before this one is compared with 2M + 1. The
  // field goes to the compare as it is, and a zero M, which stands for 1, is
  // covered by the second test against 3. This keeps the ratio field two
  // gates from the event output.
  loss_t since;
  logic  loss_reached;

  assign loss_reached = (since >= loss_t'({cfg_i.ratio_m, 1'b1})) && (since >= loss_t'(3));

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
      /* verilator lint_off PINCONNECTEMPTY */
      .lost_o    (),
      /* verilator lint_on PINCONNECTEMPTY */
      .loss_o    (loss)
  );

  // ==========================================================================
  // Position of each source in the output frame
  // ==========================================================================
  // Source i lies (i * M mod N) / N of an output frame after a frame start.
  // The sum is reduced by one subtraction of N a cycle, which takes at most
  // 29 cycles and is over long before the next source is listed.
  phase_t      phase_q;
  reciprocal_t reciprocal_q;
  fraction_t   fraction_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q      <= '0;
      reciprocal_q <= '0;
      fraction_q   <= '0;
    end else begin
      reciprocal_q <= Reciprocal[ratio_n];
      fraction_q   <= FracBits'(phase_q[RatioBits-1:0] * reciprocal_q);
      if (restart) begin
        phase_q <= '0;
      end else if (in_valid_i) begin
        phase_q <= phase_q + phase_t'(ratio_m);
      end else if (phase_q >= phase_t'(ratio_n)) begin
        phase_q <= phase_q - phase_t'(ratio_n);
      end
    end
  end

  // ==========================================================================
  // Target queue
  // ==========================================================================
  logic      push_q;
  frc_time_t push_target_q;
  fraction_t push_fraction_q;
  frc_time_t target_q        [QueueDepth];
  fraction_t place_q         [QueueDepth];
  count_t    queue_count_q;
  logic      pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_q       <= 1'b0;
      push_q          <= 1'b0;
      push_target_q   <= '0;
      push_fraction_q <= '0;
    end else begin
      restart_q <= restart;
      push_q    <= !restart && in_valid_i;
      if (in_valid_i) begin
        push_target_q   <= in_stamp_i + TimeBits'(signed'(cfg_i.offset));
        push_fraction_q <= restart_q ? '0 : fraction_q;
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
        target_q[i] <= '0;
        place_q[i]  <= '0;
      end
    end else if (restart) begin
      queue_count_q <= '0;
    end else begin
      if (pop) begin
        for (int i = 0; i < QueueDepth - 1; i++) begin
          target_q[i] <= target_q[i+1];
          place_q[i]  <= place_q[i+1];
        end
      end
      if (push_q && (queue_count_q != count_t'(QueueDepth) || pop)) begin
        target_q[push_slot] <= push_target_q;
        place_q[push_slot] <= push_fraction_q;
        queue_count_q <= queue_count_q + count_t'(1) - count_t'(pop);
      end else if (pop) begin
        queue_count_q <= queue_count_q - count_t'(1);
      end
    end
  end

  // ==========================================================================
  // Line accumulator
  // ==========================================================================
  // Each frame pays as much of the owed phase as the trim allows on top of
  // the integrator's rate. The remainder is the low FracBits of F + c taken
  // as signed, so the step is the rounded line count with no adder of its
  // own.
  acc_t  owed_q;
  acc_t  integ_q;
  acc_t  want_q;
  acc_t  corr_q;
  logic  corr_held_q;
  acc_t  pay_q;
  frac_t frac_q;
  acc_t  sum_q;
  step_t step_q;
  frac_t frac_next_q;
  acc_t  lead_q;
  logic  slewing_q;
  acc_t  limit;

  assign limit = acc_t'({cfg_i.trim, FracBits'(0)});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      want_q      <= '0;
      corr_q      <= '0;
      corr_held_q <= 1'b0;
      pay_q       <= '0;
      sum_q       <= '0;
      step_q      <= '0;
      frac_next_q <= '0;
    end else begin
      want_q <= owed_q - integ_q;
      if (want_q > limit) begin
        corr_q      <= limit;
        corr_held_q <= 1'b1;
      end else if (want_q < -limit) begin
        corr_q      <= -limit;
        corr_held_q <= 1'b1;
      end else begin
        corr_q      <= want_q;
        corr_held_q <= 1'b0;
      end
      pay_q       <= corr_q + integ_q;
      sum_q       <= acc_t'(frac_q) + corr_q;
      step_q      <= step_t'((sum_q - acc_t'(frac_t'(sum_q[FracBits-1:0]))) >>> FracBits);
      frac_next_q <= frac_t'(sum_q[FracBits-1:0]);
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
  //   0 position products            6 error
  //   1 position in the frame        7 window, clamp and schedule
  //   2 lead                         8 gain partial products
  //   3 lead clamp                   9 gain products summed
  //   4 lead products               10 integrator sum
  //   5 lead in core cycles         11 owed phase, integrator and lock
  logic        [StageCount-1:0] stage_q;
  stime_t                       diff_q;
  stime_t                       half_q;
  fraction_t                    place_hold_q;
  acc_t                         lead_hold_q;
  lead_t                        ideal_q;
  place_prod_t                  place_low_q;
  place_prod_t                  place_high_q;
  acc_t                         position_q;
  acc_t                         lead_sum_q;
  lead_t                        lead_base_q;
  lead_prod_t                   comp_low_q;
  lead_prod_t                   comp_high_q;
  stime_t                       comp_q;
  stime_t                       error_q;
  clamp_t                       clamped_q;
  logic        [ ClampBits-1:0] magnitude_q;
  half_prod_t                   kp_low_q;
  half_prod_t                   kp_high_q;
  half_prod_t                   ki_low_q;
  half_prod_t                   ki_high_q;
  shift_t                       prop_shift_q;
  shift_t                       integ_shift_q;
  logic                         first_q;
  acc_t                         prop_q;
  acc_t                         integ_step_q;
  acc_t                         integ_try_q;
  schedule_t                    made_q;
  level_t                       level;
  logic                         late;
  logic                         in_window;

  assign late = error_q > half_q;
  assign in_window = !late && (error_q >= -half_q);
  assign pop = stage_q[7] && (late || in_window);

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
      if (stage_q[7] && !in_window) begin
        stage_q[8] <= 1'b0;
      end
    end
  end

  // Ideal frame length V_TOTAL - I, in 2^-12 lines
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ideal_q <= '0;
    end else begin
      ideal_q <= lead_t'((acc_t'({v_total_i, FracBits'(0)}) - integ_q) >>> LeadShift);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diff_q        <= '0;
      half_q        <= '0;
      place_hold_q  <= '0;
      lead_hold_q   <= '0;
      place_low_q   <= '0;
      place_high_q  <= '0;
      position_q    <= '0;
      lead_sum_q    <= '0;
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
    end else begin
      // head target against the frame start
      if (start_i) begin
        diff_q       <= stime_t'(stamp_i - target_q[0]);
        half_q       <= stime_t'(length_i >> 1);
        place_hold_q <= place_q[0];
        lead_hold_q  <= lead_q >>> LeadShift;
      end

      // position of the target in the frame, at the ideal length
      if (stage_q[0]) begin
        place_low_q <= place_prod_t'({1'b0, place_hold_q[HalfFraction-1:0]}) *
            place_prod_t'(ideal_q);
        place_high_q <= place_prod_t'({1'b0, place_hold_q[FracBits-1:HalfFraction]}) *
            place_prod_t'(ideal_q);
      end
      if (stage_q[1]) begin
        position_q <= ((acc_t'(place_high_q) <<< HalfFraction) + acc_t'(place_low_q)) >>> FracBits;
      end

      // lead in lines, then in core cycles
      if (stage_q[2]) begin
        lead_sum_q <= lead_hold_q + position_q;
      end
      if (stage_q[3]) begin
        if (lead_sum_q > LeadMax) begin
          lead_base_q <= lead_t'(LeadMax);
        end else if (lead_sum_q < -LeadMax) begin
          lead_base_q <= lead_t'(-LeadMax);
        end else begin
          lead_base_q <= lead_t'(lead_sum_q);
        end
      end
      if (stage_q[4]) begin
        comp_low_q <= lead_prod_t'(lead_base_q) * lead_prod_t'({1'b0, period_i[PeriodBits/2-1:0]});
        comp_high_q <= lead_prod_t'(lead_base_q) *
            lead_prod_t'({1'b0, period_i[PeriodBits-1:PeriodBits/2]});
      end
      if (stage_q[5]) begin
        comp_q <= ((stime_t'(comp_high_q) <<< (PeriodBits / 2)) + stime_t'(comp_low_q)) >>>
            (FracBits - LeadShift + WindowShift);
      end
      if (stage_q[6]) begin
        error_q <= diff_q + comp_q;
      end

      // clamp and schedule
      if (stage_q[7]) begin
        if (error_q > ClampMax) begin
          clamped_q <= clamp_t'(ClampMax);
        end else if (error_q < -ClampMax) begin
          clamped_q <= clamp_t'(-ClampMax);
        end else begin
          clamped_q <= clamp_t'(error_q);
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
      if (stage_q[8]) begin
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
      if (stage_q[9]) begin
        prop_q <= ((acc_t'(kp_high_q) <<< (ClampBits / 2)) + acc_t'(kp_low_q)) <<<
            int'(prop_shift_q);
        if (first_q) begin
          integ_step_q <= '0;
        end else begin
          integ_step_q <= (((acc_t'(ki_high_q) <<< (ClampBits / 2)) + acc_t'(ki_low_q)) <<<
                           int'(integ_shift_q)) >>> KiShift;
        end
      end
      if (stage_q[10]) begin
        integ_try_q <= integ_q + integ_step_q;
      end
    end
  end

  // ==========================================================================
  // Owed phase and integrator
  // ==========================================================================
  // The lead is the remainder plus the phase still owed when V(n) is formed.
  // With the target's position it gives the error of the start after frame
  // n, once every commanded correction has been paid.
  // The integrator waits while the error is beyond the unlock threshold, so
  // a phase step does not disturb the rate.
  logic integ_fits;

  assign integ_fits = (integ_try_q <= limit) && (integ_try_q >= -limit) &&
      (magnitude_q <= ClampBits'(cfg_i.unlock_thresh));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q    <= '0;
      integ_q   <= '0;
      frac_q    <= '0;
      lead_q    <= '0;
      slewing_q <= 1'b0;
      made_q    <= '0;
    end else if (restart) begin
      owed_q    <= '0;
      integ_q   <= '0;
      frac_q    <= '0;
      lead_q    <= '0;
      slewing_q <= 1'b0;
      made_q    <= '0;
    end else begin
      if (accept_i) begin
        frac_q    <= frac_next_q;
        lead_q    <= acc_t'(frac_q) + owed_q;
        owed_q    <= owed_q - pay_q;
        slewing_q <= corr_held_q;
      end

      if (stage_q[11]) begin
        owed_q <= owed_q - prop_q;
        if (integ_fits) begin
          integ_q <= integ_try_q;
        end

        // An error beyond the lock threshold takes the schedule back to its
        // third level, so a change of the input rate is followed quickly.
        if (magnitude_q > ClampBits'(cfg_i.lock_thresh) &&
            made_q >= schedule_t'(RestartCount)) begin
          made_q <= schedule_t'(RestartCount);
        end else if (made_q != ScheduleMax) begin
          made_q <= made_q + schedule_t'(1);
        end
      end
    end
  end

  // The accumulator registers settle four cycles after the owed phase or
  // the integrator changes, and no frame start may come before that.
  logic [3:0] settle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else begin
      settle_q <= {settle_q[2:0], stage_q[11] || accept_i};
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

  // A measurement made while a frame pays the owed phase at the trim bound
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
      end else if (stage_q[11]) begin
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
  `FRC_ASSERT(AcceptSettled, accept_i |-> (stage_q == '0) && (settle_q == '0))
  `FRC_ASSERT(PopNeedsEntry, pop |-> queue_count_q != '0)
  `FRC_ASSERT(PhaseReducedAtPush, push_q && !$past(restart_q) |-> $past
                                  (phase_q < phase_t'(ratio_n), 2))
  `FRC_ASSERT(RatioRestartClears,
              ratio_change_q |=> !locked_q && (queue_count_q == '0) && (made_q == '0))
  `FRC_COVER(Locked, lock_event_o)
  `FRC_COVER(Unlocked, unlock_event_o)
  `FRC_COVER(Lost, loss_event_o)
  `FRC_COVER(IntegratorHeld, stage_q[11] && !integ_fits)
  `FRC_COVER(Slewing, accept_i && corr_held_q)
  `FRC_COVER(LateTarget, pop && late)
  `FRC_COVER(RatioRestart, ratio_change_q && locked_q)

endmodule
