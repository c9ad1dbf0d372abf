// ============================================================================
// frc_seq_bufmgr_tb.sv : buffer manager traffic against a model
// ============================================================================

module frc_seq_bufmgr_tb;

  import frc_pkg::*;
  import frc_seq_pkg::*;

  localparam int unsigned Cycles = 200000;
  localparam int unsigned HeldFrames = 40;
  localparam int unsigned DrainLimit = 20000;

  logic clk;
  logic rst_n;

  int unsigned passed = 0;
  int unsigned failed = 0;
  longint unsigned rng_state;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  function automatic int unsigned random_below(int unsigned limit);
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return (limit == 0) ? 0 : int'(rng_state % 64'(limit));
  endfunction

  function automatic bit chance(int unsigned percent);
    return random_below(100) < percent;
  endfunction

  // ==========================================================================
  // Device
  // ==========================================================================
  logic                             enable;
  logic          [BufCountBits-1:0] num_buffers;
  logic                             free_valid;
  frc_buf_t                         free_buf;
  logic                             free_take;
  logic                             src_accept;
  frc_buf_t                         src_buf;
  logic                             src_discard;
  logic                             unlist_valid;
  logic          [  MaxBuffers-1:0] unlist_mask;
  logic                             commit;
  frc_seq_refs_t                    commit_refs;
  logic                             start;
  logic                             retire;
  logic                             inval_valid;
  frc_buf_t                         inval_buf;
  logic                             inval_ready;
  logic          [  MaxBuffers-1:0] buf_bank;

  frc_seq_bufmgr u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .enable_i      (enable),
      .num_buffers_i (num_buffers),
      .free_valid_o  (free_valid),
      .free_buf_o    (free_buf),
      .free_take_i   (free_take),
      .src_accept_i  (src_accept),
      .src_buf_i     (src_buf),
      .src_discard_i (src_discard),
      .unlist_valid_i(unlist_valid),
      .unlist_mask_i (unlist_mask),
      .commit_i      (commit),
      .commit_refs_i (commit_refs),
      .start_i       (start),
      .cancel_i      (!enable),
      .retire_i      (retire),
      .inval_valid_o (inval_valid),
      .inval_buf_o   (inval_buf),
      .inval_ready_i (inval_ready),
      .buf_bank_o    (buf_bank)
  );

  // ==========================================================================
  // Model
  // ==========================================================================
  typedef enum int {
    M_FREE,
    M_WRITING,
    M_LISTED,
    M_UNLISTED
  } model_state_e;

  typedef struct {
    bit has_a;
    int buf_a;
    bit has_b;
    int buf_b;
  } model_refs_t;

  // Every started frame keeps its own references until its retire.
  model_state_e m_state        [MaxBuffers];
  int           m_refs         [MaxBuffers];
  bit           m_bank         [MaxBuffers];
  bit           m_bank_set     [MaxBuffers];
  bit           m_pending;
  model_refs_t  m_pending_refs;
  model_refs_t  m_started      [         $];
  bit           m_inval_valid;
  int           m_inval_buf;

  // Listing order as the source list holds it, and unlisting one cycle late
  int           m_list         [         $];
  int           m_unlist_next  [         $];

  function automatic void model_reset();
    for (int i = 0; i < MaxBuffers; i++) begin
      m_state[i]    = M_FREE;
      m_refs[i]     = 0;
      m_bank[i]     = 1'b0;
      m_bank_set[i] = 1'b0;
    end
    m_pending = 1'b0;
    m_started.delete();
    m_inval_valid = 1'b0;
    m_inval_buf   = 0;
    m_list.delete();
    m_unlist_next.delete();
  endfunction

  function automatic int model_offer();
    for (int i = 0; i < MaxBuffers && i < int'(num_buffers); i++) begin
      if (m_state[i] == M_FREE) return i;
    end
    return -1;
  endfunction

  function automatic int count_in_state(model_state_e state);
    int n = 0;
    for (int i = 0; i < MaxBuffers; i++) if (m_state[i] == state) n++;
    return n;
  endfunction

  function automatic bit names(model_refs_t refs, int index);
    return (refs.has_a && refs.buf_a == index) || (refs.has_b && refs.buf_b == index);
  endfunction

  // References of the scheduled frame and of every started frame not yet
  // retired
  function automatic void count_refs();
    for (int i = 0; i < MaxBuffers; i++) begin
      m_refs[i] = int'(m_pending && names(m_pending_refs, i));
      foreach (m_started[j]) m_refs[i] += int'(names(m_started[j], i));
    end
  endfunction

  // Bank rule: set at first scheduling, opposite to the partner, bank 0
  // for a buffer first scheduled alone.
  function automatic void apply_banks(model_refs_t refs);
    if (!refs.has_a) return;
    if (!refs.has_b) begin
      if (!m_bank_set[refs.buf_a]) begin
        m_bank[refs.buf_a]     = 1'b0;
        m_bank_set[refs.buf_a] = 1'b1;
      end
      return;
    end
    if (m_bank_set[refs.buf_a] && !m_bank_set[refs.buf_b]) begin
      m_bank[refs.buf_b] = !m_bank[refs.buf_a];
    end else if (!m_bank_set[refs.buf_a] && m_bank_set[refs.buf_b]) begin
      m_bank[refs.buf_a] = !m_bank[refs.buf_b];
    end else if (!m_bank_set[refs.buf_a] && !m_bank_set[refs.buf_b]) begin
      m_bank[refs.buf_a] = 1'b0;
      m_bank[refs.buf_b] = 1'b1;
    end
    m_bank_set[refs.buf_a] = 1'b1;
    m_bank_set[refs.buf_b] = 1'b1;
  endfunction

  // ==========================================================================
  // Checks
  // ==========================================================================
  function automatic void expect_equal(string what, int got, int expected);
    if (got == expected) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 30) $display("FAIL %0t %s: got %0d, expected %0d", $time, what, got, expected);
    end
  endfunction

  task automatic compare();
    int offer;
    offer = model_offer();
    count_refs();
    expect_equal("free_valid", int'(free_valid), int'(offer >= 0));
    if (offer >= 0) expect_equal("free_buf", int'(free_buf), offer);
    expect_equal("inval_valid", int'(inval_valid), int'(m_inval_valid));
    if (m_inval_valid) expect_equal("inval_buf", int'(inval_buf), m_inval_buf);

    // Neither an offer nor an invalidation may touch a referenced buffer.
    if (free_valid) expect_equal("offered references", m_refs[int'(free_buf)], 0);
    if (inval_valid) expect_equal("invalidated references", m_refs[int'(inval_buf)], 0);

    for (int i = 0; i < MaxBuffers; i++) begin
      expect_equal($sformatf("state[%0d]", i), int'(u_dut.state_q[i]), int'(m_state[i]));
      if (m_bank_set[i])
        expect_equal($sformatf("bank[%0d]", i), int'(buf_bank[i]), int'(m_bank[i]));

      // A buffer being written is never referenced or listed.
      if (m_state[i] == M_WRITING || u_dut.state_q[i] == FRC_BUF_WRITING) begin
        expect_equal($sformatf("writing references[%0d]", i), m_refs[i], 0);
        foreach (m_list[j])
        expect_equal($sformatf("writing listed[%0d]", i), int'(m_list[j] == i), 0);
      end
    end
  endtask

  // ==========================================================================
  // Stimulus and model step
  // ==========================================================================
  int          inval_wait;
  int          n_take;
  int          n_list;
  int          n_discard;
  int          n_commit;
  int          n_retire;
  int          n_inval;
  int          n_disable;
  int          n_hold;
  int          max_refs;
  int          max_started;
  int          start_gap;
  int          enable_gap;
  int          hold_gap;
  model_refs_t refs;

  // Traffic knobs. The random run toggles the enable and holds the retires
  // now and then; the held-retire test sets them itself.
  bit          toggles_on;
  bit          holds_on;
  bit          takes_on;
  bit          starts_on;
  bit          retires_held;
  int          start_period;
  int          retire_percent;

  task automatic idle_inputs();
    free_take    = 1'b0;
    src_accept   = 1'b0;
    src_buf      = '0;
    src_discard  = 1'b0;
    unlist_valid = 1'b0;
    unlist_mask  = '0;
    commit       = 1'b0;
    commit_refs  = '0;
    start        = 1'b0;
    retire       = 1'b0;
    inval_ready  = 1'b0;
  endtask

  task automatic drive_and_step();
    int          offer;
    int          writing    [$];
    int          eligible;
    bit          inval_fire;

    idle_inputs();

    // Enable toggles now and then, with the buffer count changed while off.
    if (toggles_on) begin
      enable_gap--;
      if (enable_gap <= 0) begin
        enable = !enable;
        if (!enable) n_disable++;
        enable_gap = enable ? 2000 + random_below(8000) : 50 + random_below(400);
        if (!enable)
          num_buffers = BufCountBits'(MinBuffers + random_below(MaxBuffers - MinBuffers + 1));
      end
    end

    // Retires stop for a while, as under a held read, and frames pile up.
    if (holds_on) begin
      hold_gap--;
      if (hold_gap <= 0) begin
        retires_held = !retires_held;
        if (retires_held) n_hold++;
        hold_gap = retires_held ? 300 + random_below(3000) : 5000 + random_below(20000);
      end
    end

    // Capture takes the offered buffer and lists or discards its frames.
    offer = model_offer();
    if (takes_on && offer >= 0 && count_in_state(M_WRITING) < 2 && chance(3)) begin
      free_take = 1'b1;
    end
    for (int i = 0; i < MaxBuffers; i++) if (m_state[i] == M_WRITING) writing.push_back(i);
    if (writing.size() != 0 && chance(4)) begin
      src_accept  = 1'b1;
      src_buf     = frc_buf_t'(writing[random_below(writing.size())]);
      src_discard = chance(20);
    end

    // Listing: the trim of the last commit, or everything while disabled
    if (!enable) begin
      foreach (m_list[j]) m_unlist_next.push_back(m_list[j]);
      m_list.delete();
    end
    if (m_unlist_next.size() != 0) begin
      unlist_valid = 1'b1;
      foreach (m_unlist_next[j]) unlist_mask[m_unlist_next[j]] = 1'b1;
      m_unlist_next.delete();
    end

    // Frame starts, one schedule each, and retires in order
    start_gap--;
    if (enable && starts_on && start_gap <= 0) begin
      start     = 1'b1;
      start_gap = start_period + random_below(start_period * 6);
    end else if (enable && !m_pending && m_list.size() != 0 && chance(10)) begin
      int pos;
      pos = random_below(m_list.size() < 3 ? m_list.size() : 3);
      refs.has_a = 1'b1;
      refs.buf_a = m_list[pos];
      refs.has_b = (pos + 1 < m_list.size()) && chance(85);
      refs.buf_b = refs.has_b ? m_list[pos+1] : 0;
      commit = 1'b1;
      commit_refs = '{
          has_a: refs.has_a,
          buf_a: frc_buf_t'(refs.buf_a),
          has_b: refs.has_b,
          buf_b: frc_buf_t'(refs.buf_b)
      };
      for (int j = 0; j < pos; j++) m_unlist_next.push_back(m_list.pop_front());
    end
    if (m_started.size() != 0 && !retires_held && chance(retire_percent)) begin
      retire = 1'b1;
    end

    // The cache answers after a while.
    inval_fire = 1'b0;
    if (m_inval_valid) begin
      inval_wait--;
      if (inval_wait <= 0) begin
        inval_ready = 1'b1;
        inval_fire  = 1'b1;
      end
    end

    // ------------------------------------------------------------------------
    // Model step
    // ------------------------------------------------------------------------
    count_refs();
    eligible = -1;
    for (int i = MaxBuffers - 1; i >= 0; i--) begin
      if (m_state[i] == M_UNLISTED && m_refs[i] == 0) eligible = i;
    end

    if (free_take) n_take++;
    if (src_accept && src_discard) n_discard++;
    if (src_accept && !src_discard) n_list++;
    if (commit) n_commit++;
    if (retire) n_retire++;
    if (inval_fire) n_inval++;
    for (int i = 0; i < MaxBuffers; i++) if (m_refs[i] > max_refs) max_refs = m_refs[i];
    if (m_started.size() > max_started) max_started = m_started.size();

    if (free_take) m_state[offer] = M_WRITING;
    if (src_accept) begin
      if (src_discard) m_state[int'(src_buf)] = M_FREE;
      else if (enable) begin
        m_state[int'(src_buf)] = M_LISTED;
        m_list.push_back(int'(src_buf));
      end else m_state[int'(src_buf)] = M_UNLISTED;
    end
    for (int i = 0; i < MaxBuffers; i++) begin
      if (unlist_valid && unlist_mask[i]) m_state[i] = M_UNLISTED;
    end

    if (m_inval_valid) begin
      if (inval_fire) begin
        m_state[m_inval_buf]    = M_FREE;
        m_bank[m_inval_buf]     = 1'b0;
        m_bank_set[m_inval_buf] = 1'b0;
        m_inval_valid           = 1'b0;
      end
    end else if (eligible >= 0) begin
      m_inval_valid = 1'b1;
      m_inval_buf   = eligible;
      inval_wait    = 1 + random_below(12);
    end

    if (retire) void'(m_started.pop_front());
    if (!enable) m_pending = 1'b0;
    if (start) begin
      if (m_pending) m_started.push_back(m_pending_refs);
      else m_started.push_back('{has_a: 1'b0, buf_a: 0, has_b: 1'b0, buf_b: 0});
      m_pending = 1'b0;
    end
    if (commit) begin
      apply_banks(refs);
      m_pending      = 1'b1;
      m_pending_refs = refs;
    end
  endtask

  task automatic cycle();
    @(negedge clk);
    compare();
    drive_and_step();
  endtask

  task automatic clear_counts();
    n_take      = 0;
    n_list      = 0;
    n_discard   = 0;
    n_commit    = 0;
    n_retire    = 0;
    n_inval     = 0;
    n_disable   = 0;
    n_hold      = 0;
    max_refs    = 0;
    max_started = 0;
  endtask

  task automatic reset_all();
    enable      = 1'b0;
    num_buffers = BufCountBits'(MaxBuffers);
    idle_inputs();
    inval_wait   = 0;
    start_gap    = 20;
    enable_gap   = 5;
    hold_gap     = 5000;
    retires_held = 1'b0;
    model_reset();

    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // ==========================================================================
  // Held retires
  // ==========================================================================
  // Retires stop while HeldFrames frames start, then every frame retires
  // while starts go on for a while. At the end the block is disabled, and
  // every buffer must come back and be offered once.
  task automatic held_retires_test();
    int failed_before;
    int started;
    int waited;
    int taken;

    failed_before = failed;
    toggles_on     = 1'b0;
    holds_on       = 1'b0;
    takes_on       = 1'b1;
    starts_on      = 1'b1;
    start_period   = 4;
    retire_percent = 10;
    reset_all();
    clear_counts();
    enable = 1'b1;

    // Starts with every retire held
    retires_held = 1'b1;
    started = 0;
    while (started < HeldFrames) begin
      cycle();
      if (start) started++;
    end
    expect_equal("frames held", m_started.size(), HeldFrames);
    expect_equal("held references above five", int'(max_refs > 5), 1);

    // Retires faster than starts, then the remaining frames retire.
    retires_held = 1'b0;
    for (int i = 0; i < 4000; i++) cycle();
    starts_on = 1'b0;
    waited = 0;
    while (m_started.size() != 0 && waited < DrainLimit) begin
      cycle();
      waited++;
    end
    expect_equal("all retired", m_started.size(), 0);

    // Disable, wait for every buffer to return, and take each offer.
    enable   = 1'b0;
    takes_on = 1'b0;
    waited = 0;
    while (count_in_state(M_FREE) != MaxBuffers && waited < DrainLimit) begin
      cycle();
      waited++;
    end
    expect_equal("returned to FREE", count_in_state(M_FREE), MaxBuffers);

    taken = 0;
    for (int i = 0; i < MaxBuffers + 2; i++) begin
      @(negedge clk);
      compare();
      idle_inputs();
      free_take = free_valid;
      if (free_valid) begin
        expect_equal("offer order", int'(free_buf), taken);
        m_state[int'(free_buf)] = M_WRITING;
        taken++;
      end
    end
    @(negedge clk);
    compare();
    free_take = 1'b0;
    expect_equal("buffers offered at the end", taken, MaxBuffers);

    $display("held retires: %0d frames held, most references %0d, invalidations %0d",
             HeldFrames, max_refs, n_inval);
    $display("held retires: %0d checks failed", failed - failed_before);
  endtask

  // ==========================================================================
  // Random traffic
  // ==========================================================================
  task automatic random_test();
    toggles_on     = 1'b1;
    holds_on       = 1'b1;
    takes_on       = 1'b1;
    starts_on      = 1'b1;
    start_period   = 10;
    retire_percent = 4;
    reset_all();
    clear_counts();

    for (int i = 0; i < Cycles; i++) cycle();
    @(negedge clk);
    compare();

    $display("takes %0d, listed %0d, discarded %0d, commits %0d, retires %0d, invalidations %0d",
             n_take, n_list, n_discard, n_commit, n_retire, n_inval);
    $display("disables %0d, retire holds %0d, most references %0d, most frames started %0d",
             n_disable, n_hold, max_refs, max_started);

    // Traffic too thin to reach the rules is a failure of the test itself.
    expect_equal("enough invalidations", int'(n_inval > 1000), 1);
    expect_equal("enough disables", int'(n_disable > 10), 1);
    expect_equal("enough retire holds", int'(n_hold > 3), 1);
    expect_equal("references above two", int'(max_refs > 2), 1);
    expect_equal("frames beyond the buffers", int'(max_started > MaxBuffers), 1);
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================
  initial begin
    int unsigned seed;
    seed = 2;
    void'($value$plusargs("SEED=%d", seed));
    rng_state = {32'hB0FF_E125, seed};
    $display("seed %0d", seed);

    held_retires_test();
    random_test();

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
