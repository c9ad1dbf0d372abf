// ============================================================================
// frc_seq_sched.sv : pair, phase and special cases of the next frame
// ============================================================================

`include "frc_assert.svh"

module frc_seq_sched
  import frc_pkg::*;
  import frc_seq_pkg::*;
(
    input  logic                              clk_i,
    // Assertions sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                              enable_i,
    input  logic                              start_i,
    input  logic                              restart_i,
    input  frc_time_t                         stamp_i,
    input  frc_time_t                         length_i,
    input  logic           [            31:0] latency_i,
    input  frc_step_e                         step_i,
    input  logic           [ DiffSumBits-1:0] cut_threshold_i,
    input  logic           [  OutSeqBits-1:0] seq_i,
    input  logic           [  SeqPosBits-1:0] list_head_i,
    input  logic           [SeqCountBits-1:0] list_count_i,
    input  frc_source_t    [    SeqSlots-1:0] list_entries_i,
    input  frc_seq_shown_t                    shown_i,
    output logic                              valid_o,
    output frc_desc_t                         desc_o,
    output frc_time_t                         advance_num_o,
    output logic                              commit_o,
    output frc_seq_refs_t                     refs_o,
    output logic                              trim_o,
    output logic           [SeqCountBits-1:0] trim_count_o
);

  typedef logic [SeqPosBits-1:0] pos_t;
  typedef logic [SeqCountBits-1:0] count_t;
  typedef logic [SeqSlots-1:0] slot_mask_t;

  localparam int unsigned HalfPhase = PhaseOne / 2;
  localparam int unsigned HalfBits = TimeBits / 2;

  function automatic logic time_after(frc_time_t reference, frc_time_t t);
    frc_time_t diff;
    diff = reference - t;
    return diff[TimeBits-1];
  endfunction

  function automatic logic frame_before(frc_frame_no_t frame, frc_frame_no_t reference);
    frc_frame_no_t diff;
    diff = frame - reference;
    return diff[FrameNoBits-1];
  endfunction

  frc_sched_state_e                   state_q;
  frc_sched_state_e                   state_d;
  logic                               valid_q;
  logic                               valid_d;

  // ==========================================================================
  // Frame inputs
  // ==========================================================================
  // A restart forms the same frame again from a later frame start, so it
  // keeps the frame number.
  logic                               begin_schedule;
  frc_time_t                          start_q;
  frc_time_t                          length_q;
  logic             [           31:0] latency_q;
  frc_step_e                          step_q;
  logic             [DiffSumBits-1:0] cut_q;
  logic             [ OutSeqBits-1:0] seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q   <= '0;
      length_q  <= '0;
      latency_q <= '0;
      step_q    <= FRC_STEP_SIXTEENTH;
      cut_q     <= '0;
      seq_q     <= '0;
    end else if (begin_schedule) begin
      start_q   <= stamp_i;
      length_q  <= length_i;
      latency_q <= latency_i;
      step_q    <= step_i;
      cut_q     <= cut_threshold_i;
      if (start_i) begin
        seq_q <= seq_i + OutSeqBits'(1);
      end
    end
  end

  // ==========================================================================
  // Source instant
  // ==========================================================================
  // T = S + E - L is formed as S + E + ~L + 1. A carry-save stage reduces
  // it to two vectors, with the +1 in the empty low bit of the carries, and
  // the vectors are added in halves over SUM and TIME to keep every carry
  // chain within 24 bits. The list is sampled in SUM, so a frame listed in
  // the cycle of the frame start is seen.
  frc_time_t                latency_ext;
  frc_time_t                csa_sum;
  logic      [TimeBits-2:0] csa_major;
  frc_time_t                csa_carry;
  logic      [  HalfBits:0] time_low;
  logic      [HalfBits-1:0] time_high;
  logic      [HalfBits-1:0] time_low_q;
  logic                     time_carry_q;
  frc_time_t                time_q;
  pos_t                     head_q;
  count_t                   count_q;

  assign latency_ext = ~TimeBits'(latency_q);
  assign csa_sum = start_q ^ length_q ^ latency_ext;
  assign csa_major = (TimeBits - 1)'((start_q & length_q) | (latency_ext & (start_q | length_q)));
  assign csa_carry = {csa_major, 1'b1};
  assign time_low = {1'b0, csa_sum[HalfBits-1:0]} + {1'b0, csa_carry[HalfBits-1:0]};
  assign time_high   = csa_sum[TimeBits-1:HalfBits] + csa_carry[TimeBits-1:HalfBits]
                     + HalfBits'(time_carry_q);

  always_ff @(posedge clk_i) begin
    if (state_q == FRC_SCHED_SUM) begin
      time_low_q   <= time_low[HalfBits-1:0];
      time_carry_q <= time_low[HalfBits];
      head_q       <= list_head_i;
      count_q      <= list_count_i;
    end
    if (state_q == FRC_SCHED_TIME) begin
      time_q[HalfBits-1:0]        <= time_low_q;
      time_q[TimeBits-1:HalfBits] <= time_high;
    end
  end

  // ==========================================================================
  // Compare every slot
  // ==========================================================================
  // A slot is after T when T - stamp is negative. The low half gives the
  // borrow, and the high half is formed for both borrow values, so every
  // subtract is 24 bits wide. FIND picks the right high half.
  slot_mask_t listed_q;
  slot_mask_t listed_d;
  slot_mask_t borrow_q;
  slot_mask_t borrow_d;
  slot_mask_t after_q;
  slot_mask_t after_d;
  slot_mask_t after_borrow_q;
  slot_mask_t after_borrow_d;
  slot_mask_t match_q;
  slot_mask_t match_d;

  always_comb begin
    for (int slot = 0; slot < SeqSlots; slot++) begin
      pos_t                     rel;
      frc_time_t                stamp;
      logic      [  HalfBits:0] low;
      logic      [HalfBits-1:0] high;
      logic      [HalfBits-1:0] high_borrow;
      rel                  = pos_t'(slot) - head_q;
      stamp                = list_entries_i[slot].stamp;
      low                  = {1'b0, time_q[HalfBits-1:0]} - {1'b0, stamp[HalfBits-1:0]};
      high                 = time_q[TimeBits-1:HalfBits] - stamp[TimeBits-1:HalfBits];
      high_borrow          = time_q[TimeBits-1:HalfBits] + ~stamp[TimeBits-1:HalfBits];
      listed_d[slot]       = count_t'(rel) < count_q;
      borrow_d[slot]       = low[HalfBits];
      after_d[slot]        = high[HalfBits-1];
      after_borrow_d[slot] = high_borrow[HalfBits-1];
      match_d[slot]        = list_entries_i[slot].frame_no == shown_i.frame_a;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == FRC_SCHED_COMPARE) begin
      listed_q       <= listed_d;
      borrow_q       <= borrow_d;
      after_q        <= after_d;
      after_borrow_q <= after_borrow_d;
      match_q        <= match_d & listed_d & {SeqSlots{shown_i.valid}};
    end
  end

  // ==========================================================================
  // Find A and the last shown A
  // ==========================================================================
  // Listed frames are in time order, so the newest at or before T is the
  // last set flag counted from the head.
  pos_t pos_a_q;
  pos_t pos_a_d;
  logic found_a_q;
  logic found_a_d;
  pos_t pos_last_q;
  pos_t pos_last_d;
  logic found_last_q;
  logic found_last_d;

  slot_mask_t at_or_before;

  assign at_or_before = listed_q & ~((borrow_q & after_borrow_q) | (~borrow_q & after_q));

  always_comb begin
    pos_a_d      = '0;
    pos_last_d   = '0;
    found_a_d    = 1'b0;
    found_last_d = 1'b0;
    for (int rel = 0; rel < SeqSlots; rel++) begin
      pos_t slot;
      slot = head_q + pos_t'(rel);
      if (at_or_before[slot]) begin
        pos_a_d   = pos_t'(rel);
        found_a_d = 1'b1;
      end
      if (match_q[slot]) begin
        pos_last_d   = pos_t'(rel);
        found_last_d = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == FRC_SCHED_FIND) begin
      pos_a_q      <= pos_a_d;
      found_a_q    <= found_a_d;
      pos_last_q   <= pos_last_d;
      found_last_q <= found_last_d;
    end
  end

  // ==========================================================================
  // Fetch A, B and the frame after B
  // ==========================================================================
  // Case 1 keeps the last shown A when nothing listed is at or before T.
  frc_seq_frame_t                   entry_a_q;
  frc_seq_frame_t                   entry_b_q;
  frc_seq_frame_t                   entry_c_q;
  logic           [DiffSumBits-1:0] diff_b_q;
  logic                             cut_hit_q;
  logic                             has_b_q;
  logic                             has_c_q;
  logic                             black_q;
  logic                             held_q;
  count_t                           base_q;
  pos_t                             slot_a_q;
  pos_t                             slot_b_q;
  pos_t                             slot_c_q;
  pos_t                             base;

  assign base = found_a_q ? pos_a_q : pos_last_q;

  always_ff @(posedge clk_i) begin
    if (state_q == FRC_SCHED_PICK) begin
      slot_a_q <= head_q + base;
      slot_b_q <= head_q + base + pos_t'(1);
      slot_c_q <= head_q + base + pos_t'(2);
      has_b_q  <= count_t'(base) + count_t'(1) < count_q;
      has_c_q  <= count_t'(base) + count_t'(2) < count_q;
      black_q  <= !found_a_q && !found_last_q;
      held_q   <= !found_a_q && found_last_q;
      base_q   <= count_t'(base);
    end
    if (state_q == FRC_SCHED_SELECT) begin
      entry_a_q.buf_idx  <= list_entries_i[slot_a_q].buf_idx;
      entry_a_q.frame_no <= list_entries_i[slot_a_q].frame_no;
      entry_a_q.stamp    <= list_entries_i[slot_a_q].stamp;
      entry_b_q.buf_idx  <= list_entries_i[slot_b_q].buf_idx;
      entry_b_q.frame_no <= list_entries_i[slot_b_q].frame_no;
      entry_b_q.stamp    <= list_entries_i[slot_b_q].stamp;
      entry_c_q.buf_idx  <= list_entries_i[slot_c_q].buf_idx;
      entry_c_q.frame_no <= list_entries_i[slot_c_q].frame_no;
      entry_c_q.stamp    <= list_entries_i[slot_c_q].stamp;
      diff_b_q           <= list_entries_i[slot_b_q].diff;
    end
    if (state_q == FRC_SCHED_SPAN) begin
      cut_hit_q <= diff_b_q > cut_q;
    end
  end

  // ==========================================================================
  // Spans
  // ==========================================================================
  // Every span the later stages may need, including those of a repeat by
  // case 5, so CLAMP is left with multiplexers only. Each is subtracted in
  // halves, the low half in SPAN and the high half in SPAN_HIGH with the
  // borrow as carry-in.
  localparam int unsigned SpanNum = 0;
  localparam int unsigned SpanDen = 1;
  localparam int unsigned SpanNumB = 2;
  localparam int unsigned SpanDenB = 3;
  localparam int unsigned SpanRepeatNum = 4;
  localparam int unsigned SpanRepeatDen = 5;
  localparam int unsigned SpanRepeatAdvance = 6;
  localparam int unsigned NumSpans = 7;

  typedef logic [HalfBits-1:0] half_t;

  frc_time_t [NumSpans-1:0] minuend;
  frc_time_t [NumSpans-1:0] subtrahend;
  half_t     [NumSpans-1:0] span_low_d;
  half_t     [NumSpans-1:0] span_low_q;
  half_t     [NumSpans-1:0] span_high_d;
  half_t     [NumSpans-1:0] span_high_q;
  logic      [NumSpans-1:0] span_borrow_d;
  logic      [NumSpans-1:0] span_borrow_q;
  frc_time_t                num;
  frc_time_t                den;
  frc_time_t                num_b;
  frc_time_t                den_b;
  frc_time_t                repeat_num;
  frc_time_t                repeat_den;
  frc_time_t                repeat_advance;

  always_comb begin
    minuend[SpanNum]              = time_q;
    subtrahend[SpanNum]           = entry_a_q.stamp;
    minuend[SpanDen]              = entry_b_q.stamp;
    subtrahend[SpanDen]           = entry_a_q.stamp;
    minuend[SpanNumB]             = time_q;
    subtrahend[SpanNumB]          = entry_b_q.stamp;
    minuend[SpanDenB]             = entry_c_q.stamp;
    subtrahend[SpanDenB]          = entry_b_q.stamp;
    minuend[SpanRepeatNum]        = time_q;
    subtrahend[SpanRepeatNum]     = shown_i.t_a;
    minuend[SpanRepeatDen]        = shown_i.t_b;
    subtrahend[SpanRepeatDen]     = shown_i.t_a;
    minuend[SpanRepeatAdvance]    = time_q;
    subtrahend[SpanRepeatAdvance] = shown_i.t_b;
  end

  always_comb begin
    for (int span = 0; span < NumSpans; span++) begin
      half_t              minuend_high;
      half_t              subtrahend_high;
      logic  [HalfBits:0] low;
      minuend_high = minuend[span][TimeBits-1:HalfBits];
      subtrahend_high = subtrahend[span][TimeBits-1:HalfBits];
      low = {1'b0, minuend[span][HalfBits-1:0]} - {1'b0, subtrahend[span][HalfBits-1:0]};
      span_low_d[span] = low[HalfBits-1:0];
      span_borrow_d[span] = low[HalfBits];
      span_high_d[span] = minuend_high + ~subtrahend_high + half_t'(!span_borrow_q[span]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == FRC_SCHED_SPAN) begin
      span_low_q    <= span_low_d;
      span_borrow_q <= span_borrow_d;
    end
    if (state_q == FRC_SCHED_SPAN_HIGH) begin
      span_high_q <= span_high_d;
    end
  end

  assign num            = {span_high_q[SpanNum], span_low_q[SpanNum]};
  assign den            = {span_high_q[SpanDen], span_low_q[SpanDen]};
  assign num_b          = {span_high_q[SpanNumB], span_low_q[SpanNumB]};
  assign den_b          = {span_high_q[SpanDenB], span_low_q[SpanDenB]};
  assign repeat_num     = {span_high_q[SpanRepeatNum], span_low_q[SpanRepeatNum]};
  assign repeat_den     = {span_high_q[SpanRepeatDen], span_low_q[SpanRepeatDen]};
  assign repeat_advance = {span_high_q[SpanRepeatAdvance], span_low_q[SpanRepeatAdvance]};

  // ==========================================================================
  // Divider
  // ==========================================================================
  logic       div_clear;
  logic       div_start;
  logic       div_busy;
  logic       div_done;
  frc_phase_t div_k;
  logic       div_full;
  logic       divide;

  assign begin_schedule = start_i || restart_i;
  assign divide    = !black_q && !held_q && has_b_q;
  assign div_clear = begin_schedule || !enable_i;
  assign div_start = state_q == FRC_SCHED_LAUNCH && !div_clear;

  frc_seq_divider #(
      .Width(TimeBits)
  ) u_divider (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(div_clear),
      .start_i(div_start),
      .num_i  (num),
      .den_i  (den),
      .step_i (step_q),
      .busy_o (div_busy),
      .done_o (div_done),
      .k_o    (div_k),
      .full_o (div_full)
  );

  // ==========================================================================
  // Cases 1 to 4
  // ==========================================================================
  frc_desc_t cand_q;
  frc_desc_t cand;
  count_t    cand_pos_q;
  count_t    cand_pos;
  logic      shift;

  always_comb begin
    cand        = '0;
    cand.seq    = seq_q;
    cand.start  = start_q;
    cand.length = length_q;
    cand.t      = time_q;
    cand_pos    = base_q;
    shift       = 1'b0;

    if (!black_q) begin
      cand.has_a   = 1'b1;
      cand.buf_a   = entry_a_q.buf_idx;
      cand.frame_a = entry_a_q.frame_no;
      cand.t_a     = entry_a_q.stamp;
      cand.num     = num;
      cand.copy    = 1'b1;
      if (has_b_q) begin
        cand.has_b   = 1'b1;
        cand.buf_b   = entry_b_q.buf_idx;
        cand.frame_b = entry_b_q.frame_no;
        cand.t_b     = entry_b_q.stamp;
        cand.den     = den;
      end

      if (!held_q) begin
        if (!has_b_q) begin
          cand.source_late = 1'b1;
        end else if (div_full) begin
          shift = 1'b1;
        end else if (div_k != '0 && cut_hit_q) begin
          cand.scene_cut = 1'b1;
          shift          = div_k >= frc_phase_t'(HalfPhase);
        end else begin
          cand.k    = div_k;
          cand.copy = div_k == '0;
        end
      end

      // Copy of B: the pair moves on by one frame.
      if (shift) begin
        cand.buf_a   = entry_b_q.buf_idx;
        cand.frame_a = entry_b_q.frame_no;
        cand.t_a     = entry_b_q.stamp;
        cand.num     = num_b;
        cand.has_b   = has_c_q;
        cand.buf_b   = has_c_q ? entry_c_q.buf_idx : '0;
        cand.frame_b = has_c_q ? entry_c_q.frame_no : '0;
        cand.t_b     = has_c_q ? entry_c_q.stamp : '0;
        cand.den     = has_c_q ? den_b : '0;
        cand_pos     = base_q + count_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == FRC_SCHED_RULES) begin
      cand_q     <= cand;
      cand_pos_q <= cand_pos;
    end
  end

  // ==========================================================================
  // Case 5, the displayed instant never goes back
  // ==========================================================================
  frc_desc_t desc_q;
  frc_time_t advance_num_q;
  count_t    pos_q;
  logic      older_frame;
  logic      older_phase;
  logic      older;

  assign older_frame = frame_before(cand_q.frame_a, shown_i.frame_a);
  assign older_phase = cand_q.frame_a == shown_i.frame_a && cand_q.k < shown_i.k;
  assign older = cand_q.has_a && shown_i.valid && found_last_q && (older_frame || older_phase);

  frc_desc_t clamp_desc;

  always_comb begin
    clamp_desc = cand_q;
    if (older) begin
      clamp_desc.has_b       = shown_i.has_b;
      clamp_desc.copy        = shown_i.k == '0;
      clamp_desc.source_late = 1'b0;
      clamp_desc.scene_cut   = 1'b0;
      clamp_desc.k           = shown_i.k;
      clamp_desc.buf_a       = shown_i.buf_a;
      clamp_desc.buf_b       = shown_i.buf_b;
      clamp_desc.frame_a     = shown_i.frame_a;
      clamp_desc.frame_b     = shown_i.frame_b;
      clamp_desc.t_a         = shown_i.t_a;
      clamp_desc.t_b         = shown_i.t_b;
      clamp_desc.num         = repeat_num;
      clamp_desc.den         = shown_i.has_b ? repeat_den : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_q        <= '0;
      advance_num_q <= '0;
      pos_q         <= '0;
    end else if (state_q == FRC_SCHED_CLAMP) begin
      desc_q        <= clamp_desc;
      advance_num_q <= older ? repeat_advance : num_b;
      pos_q         <= older ? count_t'(pos_last_q) : cand_pos_q;
    end
  end

  // ==========================================================================
  // Controller
  // ==========================================================================
  always_comb begin
    state_d = state_q;
    valid_d = valid_q;

    unique case (state_q)
      FRC_SCHED_IDLE:      state_d = FRC_SCHED_IDLE;
      FRC_SCHED_SUM:       state_d = FRC_SCHED_TIME;
      FRC_SCHED_TIME:      state_d = FRC_SCHED_COMPARE;
      FRC_SCHED_COMPARE:   state_d = FRC_SCHED_FIND;
      FRC_SCHED_FIND:      state_d = FRC_SCHED_PICK;
      FRC_SCHED_PICK:      state_d = FRC_SCHED_SELECT;
      FRC_SCHED_SELECT:    state_d = FRC_SCHED_SPAN;
      FRC_SCHED_SPAN:      state_d = FRC_SCHED_SPAN_HIGH;
      FRC_SCHED_SPAN_HIGH: state_d = divide ? FRC_SCHED_LAUNCH : FRC_SCHED_RULES;
      FRC_SCHED_LAUNCH:    state_d = FRC_SCHED_DIVIDE;
      FRC_SCHED_DIVIDE:    state_d = div_done ? FRC_SCHED_RULES : FRC_SCHED_DIVIDE;
      FRC_SCHED_RULES:     state_d = FRC_SCHED_CLAMP;
      FRC_SCHED_CLAMP:     state_d = FRC_SCHED_COMMIT;
      FRC_SCHED_COMMIT: begin
        state_d = FRC_SCHED_IDLE;
        valid_d = 1'b1;
      end
      default:             state_d = FRC_SCHED_IDLE;
    endcase

    // A frame start or restart abandons any schedule still in progress.
    if (begin_schedule) begin
      state_d = FRC_SCHED_SUM;
      valid_d = 1'b0;
    end
    if (!enable_i) begin
      state_d = FRC_SCHED_IDLE;
      valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FRC_SCHED_IDLE;
      valid_q <= 1'b0;
    end else begin
      state_q <= state_d;
      valid_q <= valid_d;
    end
  end

  assign commit_o = state_q == FRC_SCHED_COMMIT && !begin_schedule && enable_i;
  assign valid_o = valid_q;
  assign desc_o = desc_q;
  assign advance_num_o = advance_num_q;
  assign refs_o = '{
          has_a: desc_q.has_a,
          buf_a: desc_q.buf_a,
          has_b: desc_q.has_b,
          buf_b: desc_q.buf_b
      };
  assign trim_o = commit_o && desc_q.has_a;
  assign trim_count_o = pos_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifdef FRC_ASSERT_ON
  logic a_after_t;
  logic b_after_t;
  logic commit_older;
  logic commit_back;

  assign a_after_t    = time_after(time_q, entry_a_q.stamp);
  assign b_after_t    = time_after(time_q, entry_b_q.stamp);
  assign commit_older = frame_before(desc_q.frame_a, shown_i.frame_a);
  assign commit_back  = desc_q.frame_a == shown_i.frame_a && desc_q.k < shown_i.k;
`endif

  `FRC_ASSERT(DivideAlone, div_start |-> !div_busy)
  `FRC_ASSERT(SpanOperandsHeld, state_q == FRC_SCHED_SPAN_HIGH |-> $stable(minuend) && $stable
                                (subtrahend))
  `FRC_ASSERT(TimeOrder, state_q == FRC_SCHED_LAUNCH |-> !a_after_t && b_after_t)
  `FRC_ASSERT(PairInList, commit_o && desc_q.has_a |-> pos_q < count_q)
  `FRC_ASSERT(CommitMonotonic,
              commit_o && desc_q.has_a && shown_i.valid |-> !commit_older && !commit_back)
  `FRC_ASSERT(CopyMeansZero, commit_o |-> desc_q.copy == (desc_q.has_a && desc_q.k == '0))
  `FRC_ASSERT(PhaseNeedsB, commit_o && desc_q.k != '0 |-> desc_q.has_b)
  `FRC_ASSERT(ValidHolds, valid_o && !begin_schedule && enable_i |=> valid_o && $stable(desc_o))
  `FRC_ASSERT(RestartApart, !(start_i && restart_i))
  `FRC_COVER(ShiftToB, commit_o && cand_q.has_a && cand_pos_q != base_q)
  `FRC_COVER(Held, commit_o && held_q && desc_q.has_a)
  `FRC_COVER(Clamped, state_q == FRC_SCHED_CLAMP && older)
  `FRC_COVER(Abandoned, start_i && state_q != FRC_SCHED_IDLE)
  `FRC_COVER(Restarted, restart_i && valid_o)

endmodule
