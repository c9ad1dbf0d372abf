// ============================================================================
// frc_seq_sched_fv.sv : displayed source frame and phase never go back
// ============================================================================

`include "frc_assert.svh"

module frc_seq_sched_fv
  import frc_pkg::*;
  import frc_seq_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic [511:0] choice_i
);

  localparam int unsigned MaxGap = 4;
  localparam int unsigned Window = 64;

  // The proof takes a restart only while no schedule is complete. One that
  // drops a committed schedule leaves the shown frame behind the list, and
  // the induction does not close on that in reasonable time, so the
  // simulation twin alone covers it.
`ifdef FORMAL
  localparam bit DropCommitted = 1'b0;
`else
  localparam bit DropCommitted = 1'b1;
`endif

  typedef logic [SeqPosBits-1:0] pos_t;
  typedef logic [SeqCountBits-1:0] count_t;

  // Frame a is older than frame b, modulo 2^16
  function automatic logic frame_before(frc_frame_no_t a, frc_frame_no_t b);
    frc_frame_no_t diff;
    diff = a - b;
    return diff[FrameNoBits-1];
  endfunction

  // (frame, k) of a frame is older than that of another
  function automatic logic shown_before(frc_frame_no_t frame, frc_phase_t k,
                                        frc_frame_no_t ref_frame, frc_phase_t ref_k);
    return frame_before(frame, ref_frame) || (frame == ref_frame && k < ref_k);
  endfunction

  // ==========================================================================
  // Free choices
  // ==========================================================================
  typedef struct packed {
    logic [11:0]            enable;
    logic [5:0]             start;
    logic [5:0]             restart;
    logic [5:0]             append;
    logic [1:0]             gap;
    frc_buf_t               buf_idx;
    frc_time_t              stamp;
    logic [DiffSumBits-1:0] diff;
    logic                   late;
    logic                   reuse;
    frc_time_t              frame_stamp;
    frc_time_t              frame_length;
    logic [31:0]            latency;
    frc_step_e              step;
    logic [DiffSumBits-1:0] cut;
  } choice_t;

  choice_t pick;

  assign pick = choice_t'(choice_i[$bits(choice_t)-1:0]);

  // ==========================================================================
  // Reset at the first cycle only
  // ==========================================================================
`ifdef FORMAL
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  ResetFirst :
  assume property (@(posedge clk_i) first_q == !rst_ni);
`endif

  // ==========================================================================
  // Source list and last shown frame, as the sequencer keeps them
  // ==========================================================================
  // Capture numbers every start of frame, and dropped frames leave gaps, so
  // each listed frame is one to four numbers after the one before. Stamps,
  // buffers and difference sums are free.
  frc_source_t    [SeqSlots-1:0] entries_q;
  pos_t                          head_q;
  count_t                        count_q;
  frc_frame_no_t                 last_frame_q;
  frc_seq_shown_t                shown_q;

  logic                          enable;
  logic                          start;
  logic                          restart;
  logic                          restart_seen_q;
  logic                          append;
  frc_source_t                   source;

  assign enable = pick.enable != '0;
  assign start = pick.start == '0 && enable;
  assign restart = pick.restart == '0 && enable && !start && !restart_seen_q
      && (DropCommitted || !u_sched.valid_q);
  assign append = pick.append == '0 && enable && 32'(count_q) < SeqSlots;

  always_comb begin
    source          = '0;
    source.buf_idx  = pick.buf_idx;
    source.frame_no = last_frame_q + frc_frame_no_t'(pick.gap) + 1'b1;
    source.stamp    = pick.stamp;
    source.diff     = pick.diff;
`ifndef FORMAL
    source.stamp = now_q;
`endif
  end

  // Simulation stamps frames and frame starts with the cycle count and keeps
  // the source instant near the listed frames, so pairs repeat and phases
  // advance. The proofs leave every time free.
  frc_time_t now_q;
  frc_time_t frame_stamp;
  frc_time_t frame_length;
  logic [31:0] latency;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

`ifdef FORMAL
  assign frame_stamp  = pick.frame_stamp;
  assign frame_length = pick.frame_length;
  assign latency      = pick.latency;
`else
  assign frame_stamp  = now_q;
  assign frame_length = frc_time_t'(pick.frame_length[7:0]);
  assign latency      = 32'(pick.latency[8:0]);
`endif

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic          valid;
  frc_desc_t     desc;
  frc_time_t     advance_num;
  logic          commit;
  frc_seq_refs_t refs;
  logic          trim;
  count_t        trim_count;

  frc_seq_sched u_sched (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (enable),
      .start_i        (start),
      .restart_i      (restart),
      .stamp_i        (frame_stamp),
      .length_i       (frame_length),
      .latency_i      (latency),
      .step_i         (pick.step),
      .cut_threshold_i(pick.cut),
      .seq_i          ('0),
      .list_head_i    (head_q),
      .list_count_i   (count_q),
      .list_entries_i (entries_q),
      .shown_i        (shown_q),
      .valid_o        (valid),
      .desc_o         (desc),
      .advance_num_o  (advance_num),
      .commit_o       (commit),
      .refs_o         (refs),
      .trim_o         (trim),
      .trim_count_o   (trim_count)
  );

  // ==========================================================================
  // Frame shown at the frame start
  // ==========================================================================
  // A late vector field turns an interpolated frame into a copy, of B when a
  // phase past A has been shown, unless the last field of the pair is reused.
  frc_desc_t shown_desc;
  logic      shown_moved;

  always_comb begin
    shown_desc  = valid ? desc : '0;
    shown_moved = shown_q.valid && shown_q.frame_a == desc.frame_a && shown_q.k != '0;
    if (valid && desc.has_a && !desc.copy && pick.late && !pick.reuse) begin
      shown_desc.k    = '0;
      shown_desc.copy = 1'b1;
      if (shown_moved) begin
        shown_desc.buf_a   = desc.buf_b;
        shown_desc.frame_a = desc.frame_b;
        shown_desc.t_a     = desc.t_b;
        shown_desc.has_b   = 1'b0;
        shown_desc.buf_b   = '0;
        shown_desc.frame_b = '0;
        shown_desc.t_b     = '0;
      end
    end
  end

  // An output reset restarts the raster, whose next frame start the core
  // takes, so a restart is followed by a frame start before the next one.
  // Without a schedule the shown frame is then at most one schedule behind
  // the head of the list, and with one at most two.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_seen_q <= 1'b0;
    end else if (!enable || (start && shown_desc.has_a)) begin
      restart_seen_q <= 1'b0;
    end else if (restart) begin
      restart_seen_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Model update
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entries_q    <= '0;
      head_q       <= '0;
      count_q      <= '0;
      last_frame_q <= '0;
      shown_q      <= '0;
    end else if (!enable) begin
      count_q <= '0;
      shown_q <= '0;
    end else begin
      head_q  <= head_q + pos_t'(trim ? trim_count : '0);
      count_q <= count_q - (trim ? trim_count : '0) + count_t'(append);
      if (append) begin
        entries_q[head_q+pos_t'(count_q)] <= source;
        last_frame_q                      <= source.frame_no;
      end
      if (start && shown_desc.has_a) begin
        shown_q <= '{
            valid: 1'b1,
            has_b: shown_desc.has_b,
            k: shown_desc.k,
            buf_a: shown_desc.buf_a,
            buf_b: shown_desc.buf_b,
            frame_a: shown_desc.frame_a,
            frame_b: shown_desc.frame_b,
            t_a: shown_desc.t_a,
            t_b: shown_desc.t_b
        };
      end
    end
  end

  // ==========================================================================
  // Model and design agree
  // ==========================================================================
  // The list keeps rising frame numbers, and the last shown frame is listed
  // or older than the head of the list. It leaves the list when a schedule
  // commits a newer A, which then heads the list, and a restart can drop
  // that schedule before the next frame start. Each stage of a schedule holds what it took
  // from the list and the last shown frame, which are unchanged until the
  // commit. Together these make the properties inductive.
  frc_sched_state_e state;
  logic             env_ok;
  logic             sched_ok;
  logic             shown_listed;
  pos_t             shown_pos;

  assign state = u_sched.state_q;

  function automatic logic phase_ok(frc_desc_t d);
    return d.copy == (d.has_a && d.k == '0) && (d.k == '0 || d.has_b);
  endfunction

  function automatic logic at_least(frc_sched_state_e current, frc_sched_state_e stage);
    return 32'(current) >= 32'(stage);
  endfunction

  always_comb begin
    frc_frame_no_t head_frame;
    frc_frame_no_t distance;
    int unsigned   limit;

    env_ok       = 32'(count_q) <= SeqSlots;
    shown_listed = 1'b0;
    shown_pos    = '0;
    head_frame   = entries_q[head_q].frame_no;
    for (int p = 0; p < SeqSlots; p++) begin
      frc_frame_no_t step;
      step = entries_q[head_q+pos_t'(p+1)].frame_no - entries_q[head_q+pos_t'(p)].frame_no;
      if (p + 1 < 32'(count_q) && (step == '0 || 32'(step) > MaxGap)) begin
        env_ok = 1'b0;
      end
      if (p < 32'(count_q) && entries_q[head_q+pos_t'(p)].frame_no == shown_q.frame_a) begin
        shown_listed = 1'b1;
        shown_pos    = pos_t'(p);
      end
    end
    if (count_q != '0 && entries_q[head_q+pos_t'(count_q-1'b1)].frame_no != last_frame_q) begin
      env_ok = 1'b0;
    end

    // A shown frame that has left the list is older than every listed frame
    // and within reach of the newest, which spares the solver from summing
    // the gaps.
    for (int p = 0; p < SeqSlots; p++) begin
      frc_frame_no_t ahead;
      ahead = entries_q[head_q+pos_t'(p)].frame_no - shown_q.frame_a;
      if (DropCommitted && shown_q.valid && !shown_listed && p < 32'(count_q)
          && (ahead == '0 || 32'(ahead) > 2 * Window + SeqSlots * MaxGap)) begin
        env_ok = 1'b0;
      end
    end

    distance = head_frame - shown_q.frame_a;
    limit    = (DropCommitted && restart_seen_q) ? 2 * Window : Window;
    if (shown_q.valid) begin
      if (count_q == '0) begin
        env_ok = 1'b0;
      end
      if (u_sched.valid_q && desc.has_a) begin
        if (shown_before(
                desc.frame_a, desc.k, shown_q.frame_a, shown_q.k
            ) || (!shown_listed && (!frame_before(
                shown_q.frame_a, head_frame
            ) || 32'(distance) > limit))) begin
          env_ok = 1'b0;
        end
      end else if (!shown_listed && (!DropCommitted || !restart_seen_q || !frame_before(
              shown_q.frame_a, head_frame
          ) || 32'(distance) > Window)) begin
        env_ok = 1'b0;
      end
      if (shown_listed && shown_q.has_b
          && (32'(shown_pos) + 1 >= 32'(count_q)
              || entries_q[head_q+shown_pos+1'b1].frame_no != shown_q.frame_b)) begin
        env_ok = 1'b0;
      end
    end
    // a phase past A needs B, and only a frame with a source can be a copy
    if ((shown_q.valid && shown_q.k != '0 && !shown_q.has_b) || (u_sched.valid_q && !phase_ok(
            desc
        ))) begin
      env_ok = 1'b0;
    end
    if (u_sched.valid_q && desc.has_a
        && (count_q == '0 || head_frame != desc.frame_a
            || (desc.has_b
                && (count_q < count_t'(2) || entries_q[head_q+1'b1].frame_no != desc.frame_b))))
        begin
      env_ok = 1'b0;
    end
  end

  always_comb begin
    logic [SeqSlots-1:0] listed;
    logic [SeqSlots-1:0] match;
    pos_t                base;
    pos_t                slot_a;
    pos_t                slot_cand;
    pos_t                slot_desc;

    sched_ok = 32'(state) <= 32'(FRC_SCHED_COMMIT) && (state == FRC_SCHED_IDLE || !u_sched.valid_q);

    for (int slot = 0; slot < SeqSlots; slot++) begin
      pos_t rel;
      rel          = pos_t'(slot) - u_sched.head_q;
      listed[slot] = count_t'(rel) < u_sched.count_q;
      match[slot]  = listed[slot] && shown_q.valid && entries_q[slot].frame_no == shown_q.frame_a;
    end
    base      = u_sched.found_a_q ? u_sched.pos_a_q : u_sched.pos_last_q;
    slot_a    = u_sched.head_q + base;
    slot_cand = u_sched.head_q + pos_t'(u_sched.cand_pos_q);
    slot_desc = u_sched.head_q + pos_t'(u_sched.pos_q);

    if (at_least(
            state, FRC_SCHED_TIME
        ) && (u_sched.head_q != head_q || u_sched.count_q > count_q ||
              (shown_q.valid && (shown_listed ? (count_t'(shown_pos) >= u_sched.count_q ||
                                                 (shown_q.has_b && count_t'(shown_pos) + 1'b1 >=
                                                  u_sched.count_q)) : !DropCommitted)))) begin
      sched_ok = 1'b0;
    end
    if (at_least(
            state, FRC_SCHED_FIND
        ) && (u_sched.listed_q != listed || u_sched.match_q != match)) begin
      sched_ok = 1'b0;
    end
    if (at_least(state, FRC_SCHED_PICK)) begin
      if (u_sched.found_last_q != (match != '0)
          || (u_sched.found_last_q
              && (!match[u_sched.head_q+u_sched.pos_last_q]
                  || count_t'(u_sched.pos_last_q) >= u_sched.count_q))
          || (u_sched.found_a_q && count_t'(u_sched.pos_a_q) >= u_sched.count_q)) begin
        sched_ok = 1'b0;
      end
    end
    if (at_least(state, FRC_SCHED_SELECT)) begin
      if (u_sched.slot_a_q != slot_a || u_sched.slot_b_q != slot_a + 1'b1
          || u_sched.slot_c_q != slot_a + pos_t'(2)
          || u_sched.has_b_q != (count_t'(base) + count_t'(1) < u_sched.count_q)
          || u_sched.has_c_q != (count_t'(base) + count_t'(2) < u_sched.count_q)
          || u_sched.black_q != (!u_sched.found_a_q && !u_sched.found_last_q)
          || u_sched.held_q != (!u_sched.found_a_q && u_sched.found_last_q)
          || u_sched.base_q != count_t'(base)) begin
        sched_ok = 1'b0;
      end
    end
    if (at_least(state, FRC_SCHED_SPAN)) begin
      if ((!u_sched.black_q && u_sched.entry_a_q.frame_no != entries_q[slot_a].frame_no)
          || (u_sched.has_b_q
              && u_sched.entry_b_q.frame_no != entries_q[slot_a+1'b1].frame_no)
          || (u_sched.has_c_q
              && u_sched.entry_c_q.frame_no != entries_q[slot_a+pos_t'(2)].frame_no)) begin
        sched_ok = 1'b0;
      end
    end
    if (at_least(state, FRC_SCHED_CLAMP)) begin
      logic cand_place_ok;
      logic cand_b_ok;
      cand_place_ok = u_sched.cand_pos_q < u_sched.count_q
                      && u_sched.cand_pos_q >= u_sched.base_q
                      && u_sched.cand_pos_q <= u_sched.base_q + 1'b1
                      && u_sched.cand_q.frame_a == entries_q[slot_cand].frame_no;
      cand_b_ok = !u_sched.cand_q.has_b
                  || (u_sched.cand_pos_q + 1'b1 < u_sched.count_q
                      && u_sched.cand_q.frame_b == entries_q[slot_cand+1'b1].frame_no);
      if (u_sched.cand_q.has_a != !u_sched.black_q || !phase_ok(
              u_sched.cand_q
          ) || (u_sched.cand_q.has_a && !(cand_place_ok && cand_b_ok))) begin
        sched_ok = 1'b0;
      end
    end
    if (state == FRC_SCHED_COMMIT) begin
      if (desc.has_a != u_sched.cand_q.has_a || !phase_ok(
              desc
          ) || (desc.has_a && (
                u_sched.pos_q >= u_sched.count_q || desc.frame_a != entries_q[slot_desc].frame_no ||
                    (desc.has_b && (u_sched.pos_q + 1'b1 >= u_sched.count_q ||
                                    desc.frame_b != entries_q[slot_desc+1'b1].frame_no)) ||
                    (shown_q.valid && shown_before(
              desc.frame_a, desc.k, shown_q.frame_a, shown_q.k
          ))))) begin
        sched_ok = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  logic commit_ok;
  logic shown_ok;

  assign commit_ok = !(commit && desc.has_a && shown_q.valid) || !shown_before(
      desc.frame_a, desc.k, shown_q.frame_a, shown_q.k
  );
  assign shown_ok = !(start && shown_desc.has_a && shown_q.valid) || !shown_before(
      shown_desc.frame_a, shown_desc.k, shown_q.frame_a, shown_q.k
  );

`ifdef FORMAL
  CommitMonotonic :
  assert property (@(posedge clk_i) !rst_ni || commit_ok);

  ShownMonotonic :
  assert property (@(posedge clk_i) !rst_ni || shown_ok);

  ModelList :
  assert property (@(posedge clk_i) !rst_ni || env_ok);

  ModelSchedule :
  assert property (@(posedge clk_i) !rst_ni || sched_ok);

  CoverCommit :
  cover property (@(posedge clk_i) commit && desc.has_a);
`else
  `FRC_ASSERT(CommitMonotonic, commit && desc.has_a && shown_q.valid |-> !shown_before(
                               desc.frame_a, desc.k, shown_q.frame_a, shown_q.k))
  `FRC_ASSERT(ShownMonotonic, start && shown_desc.has_a && shown_q.valid |-> !shown_before(
                              shown_desc.frame_a, shown_desc.k, shown_q.frame_a, shown_q.k))
  `FRC_ASSERT(ModelList, env_ok)
  `FRC_ASSERT(ModelSchedule, sched_ok)

  // ==========================================================================
  // Simulation reach
  // ==========================================================================
  int unsigned seen_checked;
  int unsigned seen_clamped;
  int unsigned seen_moved;

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      if (commit && desc.has_a && shown_q.valid) begin
        seen_checked <= seen_checked + 1;
        if (u_sched.older) begin
          seen_clamped <= seen_clamped + 1;
        end
      end
      if (start && shown_desc.has_a && shown_desc.frame_a != desc.frame_a) begin
        seen_moved <= seen_moved + 1;
      end
    end
  end

  final begin
    $display("%m: %0d schedules checked, %0d clamped, %0d late copies of B", seen_checked,
             seen_clamped, seen_moved);
    if (seen_clamped == 0 || seen_moved == 0) begin
      $error("%m: a checked case never occurred");
    end
  end
`endif

endmodule
