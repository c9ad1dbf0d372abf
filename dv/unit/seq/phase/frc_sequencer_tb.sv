// ============================================================================
// frc_sequencer_tb.sv : frame schedules and phases against a model
// ============================================================================

module frc_sequencer_tb;

  import frc_pkg::*;
  import frc_reg_pkg::*;
  import frc_seq_pkg::*;

  localparam longint TimeMask = (longint'(1) << TimeBits) - 1;
  localparam longint TimeHalf = longint'(1) << (TimeBits - 1);
  localparam int unsigned ScheduleLimit = 25;

  logic clk;
  logic rst_n;

  int unsigned passed = 0;
  int unsigned failed = 0;
  longint unsigned rng_state = 64'h5E9_0E4C_E000_0003;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  function automatic longint unsigned next_random();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state;
  endfunction

  function automatic int unsigned random_below(int unsigned limit);
    return (limit == 0) ? 0 : int'(next_random() % 64'(limit));
  endfunction

  // ==========================================================================
  // Device
  // ==========================================================================
  frc_cfg_t                     cfg;
  logic                         frame_start;
  logic                         frame_restart;
  frc_time_t                    frame_stamp;
  frc_time_t                    frame_length;
  logic                         free_valid;
  frc_buf_t                     free_buf;
  logic                         free_take;
  logic                         src_valid;
  logic                         src_ready;
  logic                         src_discard;
  frc_source_t                  src;
  logic                         field_ready;
  frc_desc_t                    desc;
  frc_desc_t                    next_desc;
  logic                         next_desc_valid;
  logic                         retire;
  logic                         inval_valid;
  frc_buf_t                     inval_buf;
  logic                         inval_ready;
  logic        [MaxBuffers-1:0] buf_bank;
  frc_events_t                  events;

  frc_sequencer u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cfg_i            (cfg),
      .frame_start_i    (frame_start),
      .frame_restart_i  (frame_restart),
      .frame_stamp_i    (frame_stamp),
      .frame_length_i   (frame_length),
      .free_valid_o     (free_valid),
      .free_buf_o       (free_buf),
      .free_take_i      (free_take),
      .src_valid_i      (src_valid),
      .src_ready_o      (src_ready),
      .src_discard_i    (src_discard),
      .src_i            (src),
      .field_ready_i    (field_ready),
      .desc_o           (desc),
      .next_desc_o      (next_desc),
      .next_desc_valid_o(next_desc_valid),
      .retire_i         (retire),
      .inval_valid_o    (inval_valid),
      .inval_buf_o      (inval_buf),
      .inval_ready_i    (inval_ready),
      .buf_bank_o       (buf_bank),
      .events_o         (events)
  );

  // ==========================================================================
  // Cache model: answers an invalidation after a few cycles
  // ==========================================================================
  int inval_wait = 0;

  always @(negedge clk) begin
    inval_ready <= 1'b0;
    if (!rst_n) begin
      inval_wait <= 0;
    end else if (inval_valid && !inval_ready) begin
      if (inval_wait == 0) begin
        inval_wait <= 1 + random_below(8);
      end else if (inval_wait == 1) begin
        inval_ready <= 1'b1;
        inval_wait  <= 0;
      end else begin
        inval_wait <= inval_wait - 1;
      end
    end
  end

  // Cycles from a frame start to its schedule
  int cycle = 0;
  int start_cycle = 0;
  int schedule_worst = 0;
  bit schedule_seen = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (frame_start) begin
      start_cycle   <= cycle;
      schedule_seen <= 1'b0;
    end else if (next_desc_valid && !schedule_seen) begin
      schedule_seen <= 1'b1;
      if (cycle - start_cycle > schedule_worst) schedule_worst <= cycle - start_cycle;
    end
  end

  // Event counters of the device
  int ev_source_late;
  int ev_estimator_late;
  int ev_scene_cut;

  always @(posedge clk) begin
    if (rst_n) begin
      ev_source_late    <= ev_source_late + int'(events[FRC_EV_SOURCE_LATE]);
      ev_estimator_late <= ev_estimator_late + int'(events[FRC_EV_ESTIMATOR_LATE]);
      ev_scene_cut      <= ev_scene_cut + int'(events[FRC_EV_SCENE_CUT]);
    end
  end

  // ==========================================================================
  // Reference model
  // ==========================================================================
  typedef struct {
    bit     has_a;
    bit     has_b;
    bit     copy;
    bit     source_late;
    bit     estimator_late;
    bit     scene_cut;
    int     k;
    int     buf_a;
    int     buf_b;
    int     frame_a;
    int     frame_b;
    longint seq;
    longint start;
    longint length;
    longint t;
    longint t_a;
    longint t_b;
    longint num;
    longint den;
  } mdesc_t;

  typedef struct {
    int     buf_idx;
    int     frame_no;
    longint stamp;
    longint diff;
  } mentry_t;

  mentry_t m_list           [$];
  bit      m_shown_valid;
  mdesc_t  m_shown;
  bit      m_field_kept;
  int      m_field_a;
  int      m_field_b;
  bit      m_next_valid;
  mdesc_t  m_next;
  longint  m_seq;
  int      m_source_late;
  int      m_estimator_late;
  int      m_scene_cut;

  // Candidate schedule, committed once the device had time to finish it
  mdesc_t  m_cand;
  int      m_cand_trim;
  string   m_cand_case;

  // Committed schedules by the rule that decided them
  int      m_cases          [string];

  function automatic bit at_or_before(longint t, longint reference);
    return ((reference - t) & TimeMask) < TimeHalf;
  endfunction

  function automatic bit frame_older(int frame, int reference);
    return ((frame - reference) & 16'hFFFF) >= 16'h8000;
  endfunction

  function automatic mdesc_t blank_desc(longint seq);
    mdesc_t d;
    d     = '{default: 0};
    d.seq = seq;
    return d;
  endfunction

  function automatic void model_reset();
    m_list.delete();
    m_shown_valid    = 0;
    m_shown          = blank_desc(0);
    m_field_kept     = 0;
    m_field_a        = 0;
    m_field_b        = 0;
    m_next_valid     = 0;
    m_next           = blank_desc(0);
    m_seq            = 0;
    m_source_late    = 0;
    m_estimator_late = 0;
    m_scene_cut      = 0;
    m_cases.delete();
  endfunction

  // Pair, phase and the special cases 1 to 5 of the interface specification
  function automatic void model_schedule(longint s, longint e, longint latency, int step,
                                         longint cut);
    mdesc_t d;
    longint t;
    int     index_a;
    int     index_last;
    int     pos;
    longint q;
    longint steps;
    longint num;
    longint den;
    int     k;
    bit     shift;

    t          = (s + e - latency) & TimeMask;
    d          = blank_desc(m_seq);
    d.start    = s;
    d.length   = e;
    d.t        = t;
    index_a    = -1;
    index_last = -1;
    foreach (m_list[i]) begin
      if (at_or_before(m_list[i].stamp, t)) index_a = i;
      if (m_shown_valid && m_list[i].frame_no == m_shown.frame_a) index_last = i;
    end

    // Case 1, and black when the last A is gone too
    if (index_a < 0 && index_last < 0) begin
      m_cand      = d;
      m_cand_trim = 0;
      m_cand_case = "black";
      return;
    end
    m_cand_case = (index_a < 0) ? "held" : "pair";
    pos         = (index_a >= 0) ? index_a : index_last;
    d.has_a     = 1;
    d.copy      = 1;
    shift       = 0;

    if (index_a >= 0) begin
      if (pos + 1 >= m_list.size()) begin
        d.source_late = 1;
      end else begin
        steps = longint'(2) << step;
        num   = (t - m_list[pos].stamp) & TimeMask;
        den   = (m_list[pos+1].stamp - m_list[pos].stamp) & TimeMask;
        q     = (2 * steps * num + den) / (2 * den);
        k     = int'(q * 16 / steps);
        if (q == steps) begin
          shift       = 1;
          m_cand_case = "round up";
        end else if (k != 0 && m_list[pos+1].diff > cut) begin
          d.scene_cut = 1;
          shift       = (k >= 8);
        end else begin
          d.k    = k;
          d.copy = (k == 0);
        end
      end
    end
    if (shift) pos++;

    d.buf_a   = m_list[pos].buf_idx;
    d.frame_a = m_list[pos].frame_no;
    d.t_a     = m_list[pos].stamp;
    if (pos + 1 < m_list.size()) begin
      d.has_b   = 1;
      d.buf_b   = m_list[pos+1].buf_idx;
      d.frame_b = m_list[pos+1].frame_no;
      d.t_b     = m_list[pos+1].stamp;
    end

    // Case 5: repeat the last shown pair and phase
    if (m_shown_valid && index_last >= 0 && (frame_older(
            d.frame_a, m_shown.frame_a
        ) || (d.frame_a == m_shown.frame_a && d.k < m_shown.k))) begin
      d.has_b       = m_shown.has_b;
      d.k           = m_shown.k;
      d.copy        = (m_shown.k == 0);
      d.source_late = 0;
      d.scene_cut   = 0;
      d.buf_a       = m_shown.buf_a;
      d.buf_b       = m_shown.buf_b;
      d.frame_a     = m_shown.frame_a;
      d.frame_b     = m_shown.frame_b;
      d.t_a         = m_shown.t_a;
      d.t_b         = m_shown.t_b;
      pos           = index_last;
      m_cand_case   = "clamp";
    end

    d.num       = (t - d.t_a) & TimeMask;
    d.den       = d.has_b ? ((d.t_b - d.t_a) & TimeMask) : 0;
    m_cand      = d;
    m_cand_trim = pos;
  endfunction

  function automatic void model_commit();
    for (int i = 0; i < m_cand_trim; i++) void'(m_list.pop_front());
    m_next       = m_cand;
    m_next_valid = 1;
    if (m_cases.exists(m_cand_case)) m_cases[m_cand_case]++;
    else m_cases[m_cand_case] = 1;
  endfunction

  // Frame start: the estimator-late rule, then the last shown frame
  function automatic mdesc_t model_frame_start(bit field_ready);
    mdesc_t d;
    bit     interpolated;
    d            = m_next_valid ? m_next : blank_desc(m_seq);
    interpolated = m_next_valid && d.has_a && !d.copy;

    if (interpolated && !field_ready) begin
      d.estimator_late = 1;
      if (!(m_field_kept && m_field_a == d.frame_a && m_field_b == d.frame_b)) begin
        d.k    = 0;
        d.copy = 1;
        if (m_shown_valid && m_shown.frame_a == d.frame_a && m_shown.k != 0) begin
          d.buf_a   = d.buf_b;
          d.frame_a = d.frame_b;
          d.t_a     = d.t_b;
          d.num     = (d.t - d.t_b) & TimeMask;
          d.has_b   = 0;
          d.buf_b   = 0;
          d.frame_b = 0;
          d.t_b     = 0;
          d.den     = 0;
        end
      end
    end
    if (interpolated) begin
      m_field_kept = field_ready;
      if (field_ready) begin
        m_field_a = m_next.frame_a;
        m_field_b = m_next.frame_b;
      end
    end

    if (d.has_a) begin
      m_shown_valid = 1;
      m_shown       = d;
    end
    m_source_late += int'(d.source_late);
    m_estimator_late += int'(d.estimator_late);
    m_scene_cut += int'(d.scene_cut);
    m_next_valid = 0;
    m_seq++;
    return d;
  endfunction

  function automatic void model_disable();
    m_list.delete();
    m_shown_valid = 0;
    m_field_kept  = 0;
    m_next_valid  = 0;
    m_seq         = 0;
  endfunction

  // ==========================================================================
  // Checks
  // ==========================================================================
  string scenario;

  function automatic void expect_equal(string what, longint got, longint expected);
    if (got == expected) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 40) begin
        $display("FAIL %s %s: got %0d, expected %0d", scenario, what, got, expected);
      end
    end
  endfunction

  function automatic void expect_true(string what, bit condition);
    expect_equal(what, longint'(condition), 1);
  endfunction

  function automatic void compare_desc(string what, frc_desc_t got, mdesc_t m);
    string p;
    p = $sformatf("%s seq %0d", what, m.seq);
    expect_equal({p, " seq"}, longint'(got.seq), m.seq);
    expect_equal({p, " has_a"}, longint'(got.has_a), longint'(m.has_a));
    expect_equal({p, " has_b"}, longint'(got.has_b), longint'(m.has_b));
    expect_equal({p, " copy"}, longint'(got.copy), longint'(m.copy));
    expect_equal({p, " source_late"}, longint'(got.source_late), longint'(m.source_late));
    expect_equal({p, " estimator_late"}, longint'(got.estimator_late), longint'(m.estimator_late));
    expect_equal({p, " scene_cut"}, longint'(got.scene_cut), longint'(m.scene_cut));
    expect_equal({p, " k"}, longint'(got.k), longint'(m.k));
    expect_equal({p, " buf_a"}, longint'(got.buf_a), longint'(m.buf_a));
    expect_equal({p, " buf_b"}, longint'(got.buf_b), longint'(m.buf_b));
    expect_equal({p, " frame_a"}, longint'(got.frame_a), longint'(m.frame_a));
    expect_equal({p, " frame_b"}, longint'(got.frame_b), longint'(m.frame_b));
    expect_equal({p, " start"}, longint'(got.start), m.start);
    expect_equal({p, " length"}, longint'(got.length), m.length);
    expect_equal({p, " t"}, longint'(got.t), m.t);
    expect_equal({p, " t_a"}, longint'(got.t_a), m.t_a);
    expect_equal({p, " t_b"}, longint'(got.t_b), m.t_b);
    expect_equal({p, " num"}, longint'(got.num), m.num);
    expect_equal({p, " den"}, longint'(got.den), m.den);
  endfunction

  // ==========================================================================
  // Scenario description
  // ==========================================================================
  // Source frame i starts at src_first + i * src_period and is listed at
  // its end. Output frame n starts at out_first plus the lengths before it.
  longint src_first;
  longint src_period;
  int     src_count;
  longint out_first;
  longint out_period;
  int     out_count;
  longint list_extra   [int];
  longint diff_of      [int];
  bit     discard_of   [int];
  longint latency_at   [int];
  longint length_at    [int];
  bit     field_late_at[int];
  bit     early_at     [int];
  int     disable_at   [int];
  int     stop_at      [int];
  longint restart_at   [int];
  int     restarts = 0;

  function automatic void scenario_clear();
    list_extra.delete();
    diff_of.delete();
    discard_of.delete();
    latency_at.delete();
    length_at.delete();
    field_late_at.delete();
    early_at.delete();
    disable_at.delete();
    stop_at.delete();
    restart_at.delete();
  endfunction

  // ==========================================================================
  // Capture and interpolator models
  // ==========================================================================
  typedef struct {
    longint when;
    bit     is_list;
    int     index;
  } src_event_t;

  src_event_t src_events      [$];
  int         src_buffer      [int];
  int         src_next_no;
  int         src_no_of       [int];
  int         drops;
  int         full_lists = 0;
  frc_desc_t  in_flight       [$];
  bit         capture_enabled;

  // Capture lists in frame order, so a late frame delays those after it.
  function automatic void build_source_events();
    longint last_done;
    src_events.delete();
    last_done = 0;
    for (int i = 0; i < src_count; i++) begin
      longint start;
      longint done;
      start = src_first + i * src_period;
      done  = start + src_period - src_period / 20 + 1500;
      if (list_extra.exists(i)) done += list_extra[i];
      if (done <= last_done) done = last_done + 100;
      last_done = done;
      src_events.push_back('{when: start, is_list: 0, index: i});
      src_events.push_back('{when: done, is_list: 1, index: i});
    end
    src_events.sort() with (item.when);
  endfunction

  // A buffer named by any frame in flight must never be taken.
  function automatic void check_take(int buffer);
    foreach (in_flight[j]) begin
      if (in_flight[j].has_a) expect_true("take of a shown A", int'(in_flight[j].buf_a) != buffer);
      if (in_flight[j].has_b) expect_true("take of a shown B", int'(in_flight[j].buf_b) != buffer);
    end
    if (next_desc_valid && next_desc.has_a) begin
      expect_true("take of a scheduled A", int'(next_desc.buf_a) != buffer);
      if (next_desc.has_b) expect_true("take of a scheduled B", int'(next_desc.buf_b) != buffer);
    end
  endfunction

  task automatic source_events_until(longint limit);
    while (src_events.size() != 0 && src_events[0].when <= limit) begin
      src_event_t ev;
      ev = src_events.pop_front();
      if (!ev.is_list) begin
        // Capture numbers every start of frame it sees while enabled.
        if (!capture_enabled) continue;
        src_no_of[ev.index] = src_next_no;
        src_next_no++;
        if (free_valid) begin
          src_buffer[ev.index] = int'(free_buf);
          check_take(int'(free_buf));
          @(negedge clk);
          free_take = 1'b1;
          @(negedge clk);
          free_take = 1'b0;
        end else begin
          drops++;
        end
      end else if (src_buffer.exists(ev.index)) begin
        @(negedge clk);
        src_valid    = 1'b1;
        src_discard  = discard_of.exists(ev.index) ? discard_of[ev.index] : 1'b0;
        src.buf_idx  = frc_buf_t'(src_buffer[ev.index]);
        src.frame_no = frc_frame_no_t'(src_no_of[ev.index]);
        src.stamp    = frc_time_t'(src_first + ev.index * src_period);
        src.diff     = diff_of.exists(ev.index) ? 32'(diff_of[ev.index]) : 32'd500;
        while (!src_ready) @(negedge clk);
        @(negedge clk);
        src_valid = 1'b0;
        if (!src_discard && cfg.enable) begin
          m_list.push_back('{buf_idx: int'(src.buf_idx), frame_no: int'(src.frame_no),
                           stamp: longint'(src.stamp), diff: longint'(src.diff)});
          if (m_list.size() == SeqSlots) begin
            expect_true("no source taken while the list is full", !src_ready);
            full_lists++;
          end
        end
        src_buffer.delete(ev.index);
      end
    end
  endtask

  task automatic retire_oldest();
    @(negedge clk);
    retire = 1'b1;
    @(negedge clk);
    retire = 1'b0;
    void'(in_flight.pop_front());
  endtask

  // ==========================================================================
  // Output frames
  // ==========================================================================
  mdesc_t shown_log[$];

  // Retire every frame in flight, check that all buffers are free once the
  // sources reach resume, and enable again.
  task automatic drain_and_enable(string when, longint resume);
    repeat (4) @(negedge clk);
    while (in_flight.size() != 0) retire_oldest();
    source_events_until(resume);
    repeat (64) @(negedge clk);
    for (int i = 0; i < MaxBuffers; i++) begin
      expect_equal($sformatf("buffer %0d free %s", i, when), longint'(u_dut.u_bufmgr.state_q[i]),
                   longint'(FRC_BUF_FREE));
    end
    source_events_until(resume);
    @(negedge clk);
    cfg.enable      = 1'b1;
    capture_enabled = 1'b1;
    @(negedge clk);
  endtask

  task automatic run_outputs();
    longint s;
    longint e;
    int     waited;
    mdesc_t expected;

    s = out_first;
    for (int n = 0; n < out_count; n++) begin
      e = length_at.exists(n) ? length_at[n] : out_period;
      if (!early_at.exists(n)) source_events_until(s);

      // Disable for a while, then start again from frame 0.
      if (disable_at.exists(n)) begin
        @(negedge clk);
        cfg.enable      = 1'b0;
        capture_enabled = 1'b0;
        model_disable();
        drain_and_enable("after disable", s + disable_at[n]);
        s += disable_at[n];
      end

      if (latency_at.exists(n)) cfg.latency = 32'(latency_at[n]);

      @(negedge clk);
      frame_start  = 1'b1;
      frame_stamp  = frc_time_t'(s);
      frame_length = frc_time_t'(e);
      field_ready  = !(field_late_at.exists(n) && field_late_at[n]);
      expected     = model_frame_start(field_ready);
      model_schedule(s, e, longint'(cfg.latency), int'(cfg.phase_step),
                     longint'(cfg.cut_threshold));

      // The copy made by this frame start clears ENABLE, as the registers
      // do, so the configuration falls in the cycle of frame_start.
      if (stop_at.exists(n)) begin
        cfg.enable      = 1'b0;
        capture_enabled = 1'b0;
      end
      @(negedge clk);
      frame_start = 1'b0;
      field_ready = 1'b1;
      compare_desc("shown", desc, expected);
      shown_log.push_back(expected);
      if (desc.has_b) begin
        expect_true("banks of the shown pair differ",
                    buf_bank[int'(desc.buf_a)] != buf_bank[int'(desc.buf_b)]);
      end

      // Frame n is shown, then the disable empties the schedule and list
      if (stop_at.exists(n)) begin
        model_disable();
        @(negedge clk);
        expect_true("no schedule after the stopping frame start", !next_desc_valid);
        compare_desc("shown after the stop", desc, expected);
        in_flight.push_back(desc);
        drain_and_enable("after the stop", s + stop_at[n]);
        s += stop_at[n];
        continue;
      end

      // The interpolator retires the frame before this one.
      in_flight.push_back(desc);
      if (in_flight.size() > 1) retire_oldest();

      // A frame start that comes too soon abandons the schedule.
      if (early_at.exists(n + 1)) begin
        repeat (3) @(negedge clk);
        expect_true("no schedule before an early start", !next_desc_valid);
      end else begin
        waited = 0;
        while (!next_desc_valid && waited < 2 * ScheduleLimit) begin
          @(negedge clk);
          waited++;
        end
        expect_true($sformatf("schedule of %0d", n + 1), next_desc_valid);
        model_commit();
        compare_desc("scheduled", next_desc, m_next);

        // A frame period is millions of cycles, so the invalidations that
        // follow the schedule are done before capture needs a buffer.
        repeat (150) @(negedge clk);
      end

      // Output reset in mid-frame. The raster starts again, its first frame
      // start is ignored, and the next frame is formed again from it.
      if (restart_at.exists(n) && !early_at.exists(n + 1)) begin
        s += restart_at[n];
        e = out_period;
        source_events_until(s);
        @(negedge clk);
        frame_restart = 1'b1;
        frame_stamp   = frc_time_t'(s);
        frame_length  = frc_time_t'(e);
        model_schedule(s, e, longint'(cfg.latency), int'(cfg.phase_step),
                       longint'(cfg.cut_threshold));
        @(negedge clk);
        frame_restart = 1'b0;
        expect_true("schedule withdrawn at the restart", !next_desc_valid);
        compare_desc("shown through the restart", desc, expected);
        waited = 0;
        while (!next_desc_valid && waited < 2 * ScheduleLimit) begin
          @(negedge clk);
          waited++;
        end
        expect_true($sformatf("schedule of %0d after the restart", n + 1), next_desc_valid);
        model_commit();
        compare_desc("scheduled after the restart", next_desc, m_next);
        restarts++;
        repeat (150) @(negedge clk);
      end
      s += e;
    end
    while (in_flight.size() != 0) retire_oldest();
  endtask

  // ==========================================================================
  // Scenario runner
  // ==========================================================================
  task automatic run_scenario(string name, int num_buffers, int step, longint latency, longint cut,
                              bit allow_drops);
    scenario = name;
    @(negedge clk);
    rst_n             = 1'b0;
    cfg               = '0;
    cfg.num_buffers   = BufCountBits'(num_buffers);
    cfg.phase_step    = frc_step_e'(step);
    cfg.latency       = 32'(latency);
    cfg.cut_threshold = 32'(cut);
    frame_start       = 1'b0;
    frame_restart     = 1'b0;
    frame_stamp       = '0;
    frame_length      = '0;
    free_take         = 1'b0;
    src_valid         = 1'b0;
    src_discard       = 1'b0;
    src               = '0;
    field_ready       = 1'b1;
    retire            = 1'b0;
    ev_source_late    = 0;
    ev_estimator_late = 0;
    ev_scene_cut      = 0;
    model_reset();
    src_buffer.delete();
    src_no_of.delete();
    src_next_no = 0;
    drops       = 0;
    in_flight.delete();
    shown_log.delete();
    build_source_events();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    cfg.enable      = 1'b1;
    capture_enabled = 1'b1;

    run_outputs();
    repeat (40) @(negedge clk);

    expect_equal("SOURCE_LATE events", ev_source_late, m_source_late);
    expect_equal("ESTIMATOR_LATE events", ev_estimator_late, m_estimator_late);
    expect_equal("SCENE_CUT events", ev_scene_cut, m_scene_cut);
    if (!allow_drops) expect_equal("frames dropped for lack of a buffer", drops, 0);
    $display("%-14s %0d frames, %0d source late, %0d estimator late, %0d scene cuts, %0d drops",
             name, out_count, m_source_late, m_estimator_late, m_scene_cut, drops);
    foreach (m_cases[c]) $display("%-14s   %0d schedules by %s", "", m_cases[c], c);
  endtask

  // Output frame of a given source instant: the first output frame whose
  // T falls phase * period after source frame 3.
  function automatic longint first_start(longint latency, longint num, longint den);
    return src_first + 3 * src_period + src_period * num / den + latency - out_period;
  endfunction

  // k pattern of frames with A, from the model log, from frame first
  function automatic string k_pattern(int first, int count);
    string text;
    text = "";
    for (int n = first; n < first + count && n < shown_log.size(); n++) begin
      text = {text, $sformatf("%0d", shown_log[n].k)};
      if (shown_log[n].copy) text = {text, "c"};
      text = {text, " "};
    end
    return text;
  endfunction

  // ==========================================================================
  // Scenarios
  // ==========================================================================
  initial begin
    longint latency;
    int     base;
    string  pattern;

    rst_n       = 1'b0;
    inval_ready = 1'b0;

    // ------------------------------------------------------------------------
    // 60 to 120, step 1/16, phases 0 and 1/2
    // ------------------------------------------------------------------------
    scenario_clear();
    src_first  = 1000;
    src_period = 6_666_666;
    src_count  = 40;
    out_period = 3_333_333;
    out_count  = 60;
    latency    = 3 * src_period;
    out_first  = first_start(latency, 0, 1);
    run_scenario("60to120", 8, 3, latency, 32'hFFFF_FFFF, 0);
    pattern = k_pattern(11, 4);
    expect_true({"60to120 pattern ", pattern}, pattern == "0c 8 0c 8 ");

    // ------------------------------------------------------------------------
    // 24 to 120, step 1/16, phases 0, 1/5, 2/5, 3/5, 4/5
    // ------------------------------------------------------------------------
    scenario_clear();
    src_period = 16_666_665;
    src_count  = 20;
    out_period = 3_333_333;
    out_count  = 70;
    latency    = 3 * src_period;
    out_first  = first_start(latency, 0, 1);
    run_scenario("24to120", 6, 3, latency, 32'hFFFF_FFFF, 0);
    pattern = k_pattern(11, 5);
    expect_true({"24to120 pattern ", pattern}, pattern == "0c 3 6 10 13 ");

    // ------------------------------------------------------------------------
    // 50 to 75, step 1/2, phases 1/6, 5/6, 1/2: copy, copy, midpoint
    // ------------------------------------------------------------------------
    scenario_clear();
    src_period = 8_000_004;
    src_count  = 40;
    out_period = 5_333_336;
    out_count  = 50;
    latency    = 3 * src_period;
    out_first  = first_start(latency, 1, 6);
    run_scenario("50to75", 8, 0, latency, 32'hFFFF_FFFF, 0);
    pattern = k_pattern(10, 3);
    expect_true({"50to75 pattern ", pattern}, pattern == "0c 0c 8 ");
    for (int n = 4; n + 2 < shown_log.size(); n++) begin
      if (shown_log[n].copy && shown_log[n+1].copy) begin
        expect_equal("50to75 second copy shows B", shown_log[n+1].frame_a, shown_log[n].frame_b);
        expect_equal("50to75 midpoint follows", shown_log[n+2].k, 8);
      end
    end

    // ------------------------------------------------------------------------
    // 50 to 62.5, step 1/2: copy, copy, midpoint, midpoint, copy
    // ------------------------------------------------------------------------
    scenario_clear();
    src_period = 8_000_000;
    src_count  = 40;
    out_period = 6_400_000;
    out_count  = 45;
    latency    = 3 * src_period;
    out_first  = first_start(latency, 0, 1);
    run_scenario("50to62.5", 8, 0, latency, 32'hFFFF_FFFF, 0);
    pattern = k_pattern(11, 5);
    expect_true({"50to62.5 pattern ", pattern}, pattern == "0c 0c 8 8 0c ");

    // ------------------------------------------------------------------------
    // 24 to 120, step 1/2, phases 0.16 to 0.96: the round-up to B is held
    // ------------------------------------------------------------------------
    scenario_clear();
    src_period = 16_666_650;
    src_count  = 16;
    out_period = 3_333_330;
    out_count  = 55;
    latency    = 3 * src_period;
    out_first  = first_start(latency, 16, 100);
    run_scenario("24to120 half", 6, 0, latency, 32'hFFFF_FFFF, 0);
    pattern = k_pattern(11, 5);
    expect_true({"24to120 half pattern ", pattern}, pattern == "0c 8 8 0c 0c ");
    expect_true("24to120 half reaches case 1 after a round-up", m_cases.exists("held"
                ) && m_cases.exists("round up"));
    for (int n = 2; n < shown_log.size(); n++) begin
      if (shown_log[n].has_a && shown_log[n-1].has_a && shown_log[n-1].copy &&
          shown_log[n-1].frame_a != shown_log[n-2].frame_a) begin
        expect_equal("held copy keeps the advanced A", shown_log[n].frame_a,
                     shown_log[n-1].frame_a);
      end
    end

    // ------------------------------------------------------------------------
    // Start-up: T before every listed frame gives black frames
    // ------------------------------------------------------------------------
    scenario_clear();
    src_period = 6_666_666;
    src_count  = 30;
    out_period = 3_333_333;
    out_count  = 40;
    latency    = 3 * src_period;
    out_first  = src_first + 100;
    run_scenario("start-up", 8, 3, latency, 32'hFFFF_FFFF, 0);
    base = 0;
    foreach (shown_log[n]) if (!shown_log[n].has_a) base++;
    expect_true("start-up shows black frames", base > 4 && m_cases.exists("black"));

    // ------------------------------------------------------------------------
    // Source late: one frame is listed three output frames late
    // ------------------------------------------------------------------------
    scenario_clear();
    src_period     = 6_666_666;
    src_count      = 30;
    out_period     = 3_333_333;
    out_count      = 44;
    latency        = 3 * src_period;
    out_first      = first_start(latency, 1, 4);
    list_extra[12] = 2 * src_period;
    list_extra[20] = src_period / 3;
    run_scenario("source late", 8, 3, latency, 32'hFFFF_FFFF, 0);
    expect_true("source late counted", m_source_late > 2);

    // ------------------------------------------------------------------------
    // Scene cut: copies of the nearer frame across the cut
    // ------------------------------------------------------------------------
    // Source 7 and source 11 are cuts. Phases 3 and 6 copy A, phase 10
    // copies B, and phase 13 then falls before the new A (case 1), so
    // each cut counts three times.
    scenario_clear();
    src_period = 16_666_665;
    src_count  = 18;
    out_period = 3_333_333;
    out_count  = 60;
    latency    = 3 * src_period;
    out_first  = first_start(latency, 0, 1);
    diff_of[7] = 5000;
    diff_of[11] = 1001;
    diff_of[12] = 1000;
    run_scenario("scene cut", 6, 3, latency, 1000, 0);
    expect_equal("scene cut count", m_scene_cut, 6);

    // ------------------------------------------------------------------------
    // Monotonic clamp: latency steps move T back, a short frame does not
    // ------------------------------------------------------------------------
    scenario_clear();
    src_period = 6_666_666;
    src_count  = 36;
    out_period = 3_333_333;
    out_count  = 50;
    latency    = 3 * src_period;
    out_first  = first_start(latency, 1, 4);
    latency_at[15] = latency + src_period;
    latency_at[25] = latency + 2 * src_period;
    length_at[33]  = out_period / 4;
    latency_at[40] = latency;
    run_scenario("clamp", 8, 3, latency, 32'hFFFF_FFFF, 0);
    expect_true("clamp reaches case 5", m_cases.exists("clamp") && m_cases["clamp"] >= 2);
    for (int n = 1; n < shown_log.size(); n++) begin
      if (shown_log[n].has_a && shown_log[n-1].has_a) begin
        expect_true("displayed instant never goes back", !frame_older(
                    shown_log[n].frame_a, shown_log[n-1].frame_a
                    ) && !(shown_log[n].frame_a == shown_log[n-1].frame_a &&
                           shown_log[n].k < shown_log[n-1].k));
      end
    end

    // ------------------------------------------------------------------------
    // Estimator late in mid-pair
    // ------------------------------------------------------------------------
    // Phases 0, 3, 6, 10, 13 per pair. Frames 11..15: late at 10, which
    // reuses the field of 6. Frames 16..20: late at 10 and 13, so 13 finds
    // no field and copies B. Frames 21..25: late at 3, a copy of A.
    // Frames 26..30: late at 3 and 6, copies of A. Frames 31..35: late at
    // 6, 10 and 13. 6 reuses, 10 copies B, and 13 is scheduled as a repeat
    // of that copy (case 5), so it is not interpolated and not late.
    scenario_clear();
    src_period = 16_666_665;
    src_count  = 18;
    out_period = 3_333_333;
    out_count  = 50;
    latency    = 3 * src_period;
    out_first  = first_start(latency, 0, 1);
    field_late_at[14] = 1;
    field_late_at[19] = 1;
    field_late_at[20] = 1;
    field_late_at[22] = 1;
    field_late_at[27] = 1;
    field_late_at[28] = 1;
    field_late_at[33] = 1;
    field_late_at[34] = 1;
    field_late_at[35] = 1;
    run_scenario("estimator", 6, 3, latency, 32'hFFFF_FFFF, 0);
    expect_equal("estimator late count", m_estimator_late, 8);
    pattern = k_pattern(11, 25);
    expect_true(
        {"estimator pattern ", pattern},
        pattern == {"0c 3 6 10 13 0c 3 6 10 0c 0c 0c 6 10 13 ", "0c 0c 0c 10 13 0c 3 6 0c 0c "});

    // ------------------------------------------------------------------------
    // Frame starts that come before the schedule is done
    // ------------------------------------------------------------------------
    scenario_clear();
    src_period = 6_666_666;
    src_count  = 30;
    out_period = 3_333_333;
    out_count  = 40;
    latency    = 3 * src_period;
    out_first  = first_start(latency, 1, 3);
    early_at[12] = 1;
    early_at[20] = 1;
    early_at[21] = 1;
    run_scenario("early start", 8, 3, latency, 32'hFFFF_FFFF, 0);
    base = 0;
    foreach (shown_log[n]) if (n > 0 && !shown_log[n].has_a) base++;
    expect_equal("black frames after early starts", base, 3);

    // ------------------------------------------------------------------------
    // Disable and enable again, with discarded frames
    // ------------------------------------------------------------------------
    scenario_clear();
    src_period = 6_666_666;
    src_count  = 40;
    out_period = 3_333_333;
    out_count  = 60;
    latency    = 3 * src_period;
    out_first  = first_start(latency, 1, 8);
    disable_at[20]  = 4 * src_period + 12345;
    discard_of[9]   = 1;
    discard_of[25]  = 1;
    run_scenario("disable", 8, 2, latency, 32'hFFFF_FFFF, 0);

    // ------------------------------------------------------------------------
    // Output resets, then a disable that must leave every buffer free
    // ------------------------------------------------------------------------
    scenario_clear();
    src_period = 6_666_666;
    src_count  = 40;
    out_period = 3_333_333;
    out_count  = 60;
    latency    = 3 * src_period;
    out_first  = first_start(latency, 1, 5);
    restart_at[9]  = out_period / 2;
    restart_at[10] = out_period / 3;
    restart_at[17] = out_period - 5000;
    restart_at[26] = 20000;
    field_late_at[19] = 1;
    disable_at[40] = 4 * src_period + 777;
    restarts = 0;
    run_scenario("restart", 8, 3, latency, 32'hFFFF_FFFF, 0);
    expect_equal("schedules formed again", restarts, 4);

    // ------------------------------------------------------------------------
    // Random rates, steps, jitter and events
    // ------------------------------------------------------------------------
    for (int run = 0; run < 6; run++) begin
      int num_buffers;
      scenario_clear();
      src_period = 4_000_000 + longint'(random_below(14_000_000));
      src_count  = 60;
      out_period = src_period * (100 + longint'(random_below(400))) / 500;
      if (out_period < src_period / 5) out_period = src_period / 5;
      out_count = int'((src_count - 8) * src_period / out_period);
      if (out_count > 160) out_count = 160;
      latency    = 3 * src_period + longint'(random_below(int'(src_period / 2)));
      out_first  = first_start(latency, longint'(random_below(100)), 100);
      num_buffers = 7 + random_below(2);
      for (int i = 0; i < src_count; i++) begin
        if (random_below(100) < 8) list_extra[i] = longint'(random_below(int'(src_period)));
        if (random_below(100) < 5) discard_of[i] = 1;
        diff_of[i] = longint'(random_below(2000));
      end
      for (int n = 0; n < out_count; n++) begin
        if (random_below(100) < 15) field_late_at[n] = 1;
        if (random_below(100) < 5)
          length_at[n] = out_period - longint'(random_below(int'(out_period / 2)));
        if (random_below(100) < 3)
          latency_at[n] = latency + longint'(random_below(int'(src_period)));
        if (random_below(100) < 3) latency_at[n] = latency;
        if (n > 2 && random_below(100) < 2) early_at[n] = 1;
      end
      for (int n = 2; n + 1 < out_count; n++) begin
        if (random_below(100) < 2) restart_at[n] = longint'(random_below(int'(out_period)));
      end
      run_scenario($sformatf("random %0d", run), num_buffers, random_below(4), latency,
                   1000 + longint'(random_below(1000)), 1);
    end

    // ------------------------------------------------------------------------
    // Latency of nine source periods: every buffer is listed
    // ------------------------------------------------------------------------
    scenario_clear();
    src_period = 6_666_666;
    src_count  = 30;
    out_period = 3_333_333;
    out_count  = 40;
    latency    = 9 * src_period;
    out_first  = first_start(latency, 1, 4);
    full_lists = 0;
    run_scenario("full list", 8, 3, latency, 32'hFFFF_FFFF, 1);
    expect_true($sformatf("list full %0d times", full_lists), full_lists > 0);
    expect_true("sources dropped while every buffer is listed", drops > 0);

    // ------------------------------------------------------------------------
    // ENABLE cleared by the copy of a frame start
    // ------------------------------------------------------------------------
    scenario_clear();
    src_period = 6_666_666;
    src_count  = 40;
    out_period = 3_333_333;
    out_count  = 60;
    latency    = 3 * src_period;
    out_first  = first_start(latency, 1, 8);
    stop_at[20]    = 4 * src_period + 5432;
    discard_of[25] = 1;
    run_scenario("stop at frame start", 8, 2, latency, 32'hFFFF_FFFF, 0);

    $display("slowest schedule %0d cycles after its frame start", schedule_worst);
    expect_true("schedule within its limit", schedule_worst <= ScheduleLimit && schedule_worst > 0);

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
