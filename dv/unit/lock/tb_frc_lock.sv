// ============================================================================
// tb_frc_lock.sv : frame lock and variable refresh of the timing units
// ============================================================================

module tb_frc_lock;
  import frc_pkg::*;
  import frc_reg_pkg::*;

  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned shown = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      shown++;
      if (shown <= 40) $display("FAIL %0t: %s", $time, what);
    end
  endfunction

  // Checks made every frame count once, with their failures
  int unsigned frame_checks = 0;
  int unsigned frame_failures = 0;

  function automatic void frame_check(bit ok, string what);
    frame_checks++;
    if (!ok) begin
      frame_failures++;
      shown++;
      if (shown <= 40) $display("FAIL %0t: %s", $time, what);
    end
  endfunction

  // ==========================================================================
  // Test settings
  // ==========================================================================
  string mode;
  int    ratio_n;
  int    ratio_m;
  int    ppm;
  int    run_frames;
  int    seed;
  real   jitter_lines;
  string pattern;
  int    new_n;
  int    new_m;
  int    servo_trim;

  initial begin
    if (!$value$plusargs("MODE=%s", mode)) mode = "run";
    if (!$value$plusargs("N=%d", ratio_n)) ratio_n = 1;
    if (!$value$plusargs("M=%d", ratio_m)) ratio_m = 2;
    if (!$value$plusargs("PPM=%d", ppm)) ppm = 100;
    if (!$value$plusargs("FRAMES=%d", run_frames)) run_frames = 300;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("JITTER=%f", jitter_lines)) jitter_lines = 1.0;
    if (!$value$plusargs("PATTERN=%s", pattern)) pattern = "uniform";
    if (!$value$plusargs("NEW_N=%d", new_n)) new_n = 2;
    if (!$value$plusargs("NEW_M=%d", new_m)) new_m = 4;
    if (!$value$plusargs("TRIM=%d", servo_trim)) servo_trim = 14;
  end

  // ==========================================================================
  // Raster
  // ==========================================================================
  // 3840x2160 in 4400x2250 and 2560x1440 in 2720x1481, reduced with their
  // blanking proportions
`ifdef FRC_GAMING
  localparam int Width = 64;
  localparam int Height = 144;
  localparam int VTotal = 148;
  localparam int VSyncStart = 1;
  localparam int VSyncEnd = 2;
  localparam int VMin = 148;
  localparam int VMax = 444;
`else
  localparam int Width = 64;
  localparam int Height = 432;
  localparam int VTotal = 450;
  localparam int VSyncStart = 2;
  localparam int VSyncEnd = 4;
  localparam int VMin = VTotal;
  localparam int VMax = VTotal;
`endif
  // The line may be set longer, as for a 100 Hz raster.
  int HTotal;
  int HSyncStart;
  int HSyncEnd;
  int Groups;

  initial begin
`ifdef FRC_GAMING
    if (!$value$plusargs("HTOTAL=%d", HTotal)) HTotal = 68;
`else
    if (!$value$plusargs("HTOTAL=%d", HTotal)) HTotal = 76;
`endif
    HSyncStart = HTotal - 8;
    HSyncEnd   = HTotal - 4;
    Groups     = HTotal / 4;
  end
  localparam int Trim = 14;

  localparam real CorePeriod = 2.5;
  localparam real OutNominal = 1000.0 / 297.0;
  localparam real InClock = 1000.0 / 148.5;
  // stamp latency D of the specification, in core cycles
  localparam real StampLatency = InClock / CorePeriod - 3.0;

  real  out_period;
  real  line_ns;
  real  core_line;

  // ==========================================================================
  // Clocks and resets
  // ==========================================================================
  logic clk = 1'b0;
  logic clk_out = 1'b0;
  logic rst_n = 1'b0;
  logic rst_out_n = 1'b0;

  always #1.25 clk = !clk;

  initial begin
    #0.3;
    out_period = OutNominal / (1.0 + real'(ppm) * 1.0e-6);
    forever #(out_period / 2.0) clk_out = !clk_out;
  end

  // ==========================================================================
  // Design under test
  // ==========================================================================
  frc_cfg_t                         cfg;
  logic                             in_frame_valid = 1'b0;
  frc_time_t                        in_frame_stamp = '0;
  frc_lock_status_t                 lock_status;
  frc_time_t                        now;
  logic                             frame_apply;
  logic                             frame_start;
  frc_time_t                        frame_stamp;
  frc_time_t                        frame_length;
  logic                             active_soon;
  logic                             word_ready;
  logic                             word_low;
  logic                             vid_de;
  logic                             vid_hsync;
  logic                             vid_vsync;
  logic             [GroupBits-1:0] vid_data;
  frc_events_t                      events;

  frc_output dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .clk_out_i       (clk_out),
      .rst_out_ni      (rst_out_n),
      .cfg_i           (cfg),
      .in_frame_valid_i(in_frame_valid),
      .in_frame_stamp_i(in_frame_stamp),
      .lock_status_o   (lock_status),
      .now_o           (now),
      .frame_apply_o   (frame_apply),
      .frame_start_o   (frame_start),
      .frame_stamp_o   (frame_stamp),
      .frame_length_o  (frame_length),
      .active_soon_o   (active_soon),
      .word_valid_i    (1'b0),
      .word_ready_o    (word_ready),
      .word_i          ('0),
      .word_low_o      (word_low),
      .word_live_o     (),
      .vid_de_o        (vid_de),
      .vid_hsync_o     (vid_hsync),
      .vid_vsync_o     (vid_vsync),
      .vid_data_o      (vid_data),
      .events_o        (events)
  );

  // ==========================================================================
  // Configuration
  // ==========================================================================
  function automatic frc_cfg_t make_cfg(bit enable);
    frc_cfg_t value = '0;
    value.enable              = enable;
    value.width               = CoordBits'(Width);
    value.height              = CoordBits'(Height);
    value.raster.enable       = enable;
    value.raster.hsync_high   = 1'b1;
    value.raster.vsync_high   = 1'b1;
    value.raster.h_total      = HTimeBits'(HTotal);
    value.raster.h_active     = HTimeBits'(Width);
    value.raster.h_sync_start = HTimeBits'(HSyncStart);
    value.raster.h_sync_end   = HTimeBits'(HSyncEnd);
    value.raster.v_total      = VTimeBits'(VTotal);
    value.raster.v_active     = VTimeBits'(Height);
    value.raster.v_sync_start = VTimeBits'(VSyncStart);
    value.raster.v_sync_end   = VTimeBits'(VSyncEnd);
    return value;
  endfunction

  // ==========================================================================
  // Core time
  // ==========================================================================
  // Cycle c of the timebase begins at core_origin + 2.5 c.
  real core_origin;
  bit  core_known = 1'b0;
  real last_core_edge;

  always @(posedge clk) last_core_edge = $realtime;

  always @(negedge clk) begin
    if (rst_n && !core_known) begin
      core_origin = last_core_edge - CorePeriod * real'(now);
      core_known  = 1'b1;
    end
  end

  function automatic real to_cycles(real at);
    return (at - core_origin) / CorePeriod;
  endfunction

  // ==========================================================================
  // Source model
  // ==========================================================================
  // Starts of frame come every input period, each displaced by JITTER input
  // lines from end to end, uniformly or alternating between the two ends.
  // An input line is the input period over VTotal. The stamp is that of the
  // core cycle capture would name for a clk_in edge at the displaced start,
  // and the frame is listed one input period and 40 ns after its true start.
  // While the source is off the frames are not listed. Variable refresh
  // keeps its own source, stamped at the start and jittered in output lines.
  real input_period;
  real next_sof;
  real list_delay;
  bit source_on = 1'b0;
  bit source_run = 1'b0;
  int listed = 0;
  int drawn = 0;
  real alternate_sign = 1.0;
  real sof_true[$];  // true start of every listed frame, core cycles
  real sof_listed[$];  // listing time, ns
  real sof_stamp[$];  // stamp as listed, core cycles
  int ref_first = -1;  // index of the first frame listed after a start
  int unsigned rng_state;

  function automatic real uniform();
    rng_state = rng_state * 1664525 + 1013904223;
    return real'(rng_state >> 8) / 16777216.0;
  endfunction

  function automatic real draw_jitter();
    real span = jitter_lines * input_period / real'(VTotal);
    drawn++;
    if (pattern == "alternating") return (drawn % 2 == 0 ? 0.5 : -0.5) * alternate_sign * span;
    return (uniform() - 0.5) * span;
  endfunction

  // VRR sources come at intervals drawn between these, in ns. With BURST,
  // every eighth source begins a burst of three, a quarter of a V_MIN frame
  // apart, and one source in eight is listed just after a frame start, while
  // the decision of the next frame runs.
  real vrr_interval_min;
  real vrr_interval_max;
  bit  burst;
  int  vrr_sources = 0;
  int  listed_in_decision = 0;

  initial burst = $test$plusargs("BURST");

  initial begin
    rng_state = 32'd12345 + 32'(seed) * 32'd7919;
    if (mode != "vrr") alternate_sign = (uniform() < 0.5) ? -1.0 : 1.0;
    wait (source_run);
    forever begin
      real sof;
      real jitter;
      sof = next_sof;
      if (mode == "vrr") begin
        next_sof = next_sof + vrr_interval_min + uniform() * (vrr_interval_max - vrr_interval_min);
        if (burst && vrr_sources % 8 < 2) next_sof = sof + 0.25 * real'(VMin * Groups) * OutNominal;
        vrr_sources++;
      end else begin
        next_sof = next_sof + input_period;
      end
      jitter = (mode == "vrr") ? (uniform() - 0.5) * jitter_lines * line_ns : draw_jitter();
      while ($realtime < sof + list_delay) @(posedge clk);
      if (burst && vrr_sources % 8 == 6 && core_known) begin
        automatic int starts_before = core_starts.size();
        while (core_starts.size() == starts_before) @(posedge clk);
        listed_in_decision++;
      end
      if (source_on && core_known) begin
        @(negedge clk);
        in_frame_valid = 1'b1;
        if (mode == "vrr") begin
          in_frame_stamp = frc_time_t'(longint'($floor(to_cycles(sof + jitter))));
        end else begin
          in_frame_stamp = frc_time_t
              '(longint'($floor(to_cycles(sof + jitter) + InClock / CorePeriod + 1.0)) + 1);
        end
        sof_true.push_back(to_cycles(sof));
        sof_stamp.push_back(real'(in_frame_stamp));
        sof_listed.push_back($realtime);
        listed++;
        @(negedge clk);
        in_frame_valid = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Raster monitor
  // ==========================================================================
  // A frame start is found from the VSYNC edge, VSYNC_START lines and one
  // output register after it.
  longint out_edges = 0;
  real    edge_at              [4096];
  bit     vsync_before = 1'b0;
  real    raster_starts        [   $];
  int     raster_lines         [   $];
  longint last_start_edge = -1;

  always @(posedge clk_out) begin
    edge_at[out_edges%4096] = $realtime;
    if (rst_out_n && vid_vsync && !vsync_before) begin
      automatic longint start_edge = out_edges - longint'(VSyncStart * Groups) - 1;
      if (last_start_edge >= 0) begin
        automatic longint span = start_edge - last_start_edge;
        raster_lines.push_back(int'(span / Groups));
        frame_check(span % Groups == 0, "frame length is whole lines");
      end
      raster_starts.push_back(edge_at[start_edge%4096]);
      last_start_edge = start_edge;
    end
    vsync_before = vid_vsync;
    out_edges++;
  end

  // ==========================================================================
  // Frame starts in the core
  // ==========================================================================
  typedef struct {
    real       at;
    frc_time_t stamp;
    frc_time_t length;
  } start_t;

  start_t core_starts       [$];
  int     lock_events = 0;
  int     unlock_events = 0;
  int     loss_events = 0;
  int     insert_events = 0;
  real    locked_at = -1.0;
  real    loss_at = -1.0;
  int     insert_frames     [$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (frame_start) begin
        core_starts.push_back('{at: $realtime, stamp: frame_stamp, length: frame_length});
      end
      lock_events += int'(events[FRC_EV_SERVO_LOCK]);
      unlock_events += int'(events[FRC_EV_SERVO_UNLOCK]);
      loss_events += int'(events[FRC_EV_INPUT_LOSS]);
      insert_events += int'(events[FRC_EV_VRR_INSERT]);
      if (events[FRC_EV_SERVO_LOCK] != 0) locked_at = $realtime;
      if (events[FRC_EV_INPUT_LOSS] != 0) loss_at = $realtime;
      if (events[FRC_EV_VRR_INSERT] != 0) insert_frames.push_back(core_starts.size());
    end
  end

  // ==========================================================================
  // Shadow copy
  // ==========================================================================
  // A configuration written to the shadow becomes active at the next frame
  // start, as the register block copies it: on the clock edge that ends the
  // cycle of frame_apply, so the servo first sees it in the cycle of the
  // frame start. The copy is made just after that edge.
  frc_cfg_t shadow_cfg;
  bit       copy_pending = 1'b0;
  int       copy_start = -1;

  always @(posedge clk) begin
    if (rst_n && frame_apply && copy_pending) begin
      copy_pending = 1'b0;
      copy_start   = core_starts.size();
      #0.1;
      cfg = shadow_cfg;
    end
  end

  // ==========================================================================
  // Trace
  // ==========================================================================
`ifndef FRC_GAMING
  bit trace = 1'b0;

  initial trace = $test$plusargs("TRACE");

  always @(posedge clk) begin
    if (trace && dut.g_servo.u_servo.stage_q[11]) begin
      $display("%0t servo e=%0d clamp=%0d owed=%0d integ=%0d k=%0d locked=%0d total=%0d", $time,
               dut.g_servo.u_servo.error_q, dut.g_servo.u_servo.clamped_q,
               dut.g_servo.u_servo.owed_q, dut.g_servo.u_servo.integ_q, dut.g_servo.u_servo.made_q,
               lock_status.locked, dut.g_servo.u_servo.total_o);
    end
    if (trace && frame_start) begin
      $display("%0t start S=%0d E=%0d queue=%0d head=%0d", $time, frame_stamp, frame_length,
               dut.g_servo.u_servo.queue_count_q, dut.g_servo.u_servo.target_q[0]);
    end
  end
`endif

  // ==========================================================================
  // Figures
  // ==========================================================================
  // The stamp of a frame start names a core cycle that begins more than
  // five and at most six core cycles after its raster edge.
  real offset_min;
  real offset_max;

  task automatic match_stamps(int first, string what);
    int matched = 0;
    offset_min = 1.0e9;
    offset_max = -1.0e9;
    foreach (core_starts[i]) begin
      real stamp_at;
      real best = 1.0e9;
      if (i < first) continue;
      stamp_at = core_origin + CorePeriod * real'(core_starts[i].stamp);
      foreach (raster_starts[j]) begin
        real gap = stamp_at - raster_starts[j];
        if (gap >= 0.0 && gap < best) best = gap;
      end
      if (best < 100.0) begin
        matched++;
        if (best < offset_min) offset_min = best;
        if (best > offset_max) offset_max = best;
      end
    end
    check(matched == core_starts.size() - first, $sformatf(
          "%s: %0d of %0d stamps follow a raster frame start",
          what,
          matched,
          core_starts.size() - first
          ));
    check(offset_min > 5.0 * CorePeriod - 0.01 && offset_max <= 6.0 * CorePeriod + 0.01, $sformatf(
          "%s: stamp offset from the raster %0.2f to %0.2f ns", what, offset_min, offset_max));
  endtask

  // Every raster frame within the trim, and E(n) against the line period of
  // the output clock. The raster frame whose start is stamped S(n) has the
  // length found between its edge and the next one.
  task automatic check_lengths(int first, int low, int high, string what);
    int checked = 0;
    foreach (raster_lines[i]) begin
      frame_check(raster_lines[i] >= low && raster_lines[i] <= high, $sformatf(
                  "%s: frame of %0d lines outside %0d..%0d", what, raster_lines[i], low, high));
    end
    foreach (core_starts[i]) begin
      real stamp_at;
      if (i < first) continue;
      stamp_at = core_origin + CorePeriod * real'(core_starts[i].stamp);
      for (int j = 0; j + 1 < raster_starts.size(); j++) begin
        real gap = stamp_at - raster_starts[j];
        if (gap >= 0.0 && gap < 100.0) begin
          real lines = real'(raster_lines[j]);
          real expect_cycles = lines * core_line;
          real slack = lines / 64.0 + 2.0;
          frame_check(
              real'(core_starts[i].length) >= expect_cycles - slack &&
                          real'(core_starts[i].length) <= expect_cycles + slack,
              $sformatf(
              "%s: E(n) = %0d for a frame of %0d lines (%0.1f cycles)",
              what,
              core_starts[i].length,
              raster_lines[j],
              expect_cycles
              ));
          checked++;
        end
      end
    end
    check(checked >= core_starts.size() - first - 2, $sformatf(
          "%s: E(n) checked for %0d of %0d frames", what, checked, core_starts.size() - first));
  endtask

  // Ideal instants: the jitter-free start of the anchor frame plus the
  // offset and the stamp latency, then every N/M input period. Raster frame
  // starts are taken at the output edge, from the first one after a time.
  real worst_error;
  int  slips;
  int  frames_seen;

  task automatic measure_lock(real after, int anchor, real offset_cycles, int frames_wanted);
    real    grid0 = core_origin + CorePeriod * (sof_true[anchor] + offset_cycles + StampLatency);
    real    step = input_period * real'(ratio_n) / real'(ratio_m);
    longint last_index = 0;
    bit     have_last = 1'b0;
    worst_error = 0.0;
    slips       = 0;
    frames_seen = 0;
    foreach (raster_starts[i]) begin
      real    at = raster_starts[i];
      longint index = longint'($floor((at - grid0) / step + 0.5));
      real    error = (at - grid0 - real'(index) * step) / line_ns;
      if (at < after || frames_seen >= frames_wanted) continue;
`ifndef FRC_GAMING
      if (trace) $display("frame %0d index %0d error %0.3f", i, index, error);
`endif
      if (error < 0.0) error = -error;
      if (error > worst_error) worst_error = error;
      if (have_last && index != last_index + 1) slips++;
      last_index = index;
      have_last  = 1'b1;
      frames_seen++;
    end
  endtask

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================
  task automatic core_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_until(real at);
    while ($realtime < at) @(negedge clk);
  endtask

  // Input frames started between two instants
  function automatic int inputs_between(real from, real to);
    return int'($floor((to - from) / input_period));
  endfunction

  task automatic wait_core_frames(int count);
    int target = core_starts.size() + count;
    while (core_starts.size() < target) @(negedge clk);
  endtask

  // ==========================================================================
  // Lock run
  // ==========================================================================
  task automatic lock_run(string name, bit figures_only);
    frc_cfg_t value;
    real      frame_ns = real'(VTotal * Groups) * OutNominal;
    real      enabled_at;
    real      offset_cycles;
    real      spread;
    real      lock_wait;
    int       lock_inputs;

    input_period = frame_ns * real'(ratio_m) / real'(ratio_n);
    list_delay = input_period + 40.0;
    offset_cycles = $floor((input_period + 1.5 * frame_ns) / CorePeriod);
    spread = 0.5 * jitter_lines * input_period / real'(VTotal) / CorePeriod;

    // recommended values, with g = 1/64, h = 1/4096 and the thresholds
    // raised by half the jitter
    value = make_cfg(1'b1);
    value.servo.enable = 1'b1;
    value.servo.ratio_n = 4'(ratio_n);
    value.servo.ratio_m = 4'(ratio_m);
    value.servo.trim = 8'(Trim);
    value.servo.boost = 3'd6;
    value.servo.kp = 16'(longint'($floor(262144.0 / core_line + 0.5)));
    value.servo.ki =
        16'(longint'($floor(65536.0 * real'(ratio_n) / (real'(ratio_m) * core_line) + 0.5)));
    value.servo.offset = 32'(longint'(offset_cycles));
    value.servo.lock_thresh = 16'(longint'(1.5 * core_line + spread));
    value.servo.unlock_thresh = 16'(longint'(5.0 * core_line + spread));

    // source at a random phase, servo and raster started together
    next_sof = $realtime + uniform() * input_period;
    source_on = 1'b1;
    source_run = 1'b1;
    @(negedge clk);
    ref_first  = listed;
    cfg        = value;
    enabled_at = $realtime;

    while (lock_events == 0 && $realtime < enabled_at + 64.0 * input_period) @(negedge clk);
    check(lock_events == 1, $sformatf("%s: the servo locks", name));
    lock_inputs = (lock_events != 0) ? inputs_between(enabled_at, locked_at) : 999;
    check(lock_inputs <= 16, $sformatf("%s: locked after %0d input frames", name, lock_inputs));

    lock_wait = $realtime;
    wait_core_frames(run_frames + 1);
    core_cycles(100);
    measure_lock(lock_wait, ref_first, offset_cycles, run_frames);
    check(frames_seen == run_frames, $sformatf("%s: %0d frames measured", name, frames_seen));
    check(worst_error <= 1.0, $sformatf("%s: worst start error %0.3f lines", name, worst_error));
    check(slips == 0, $sformatf("%s: %0d slips", name, slips));
    check(unlock_events == 0 && lock_status.locked, $sformatf(
          "%s: stays locked (%0d unlocks)", name, unlock_events));
    check_lengths(1, VTotal - Trim, VTotal + Trim, name);
    match_stamps(1, name);
    $display(
        "figure %s: lock in %0d input frames, worst start error %0.3f lines, %0d slips, %0d frames",
        name, lock_inputs, worst_error, slips, frames_seen);
    if (figures_only) return;
  endtask

  // ==========================================================================
  // Input loss, return and rate change
  // ==========================================================================
  task automatic loss_run();
    int  mark;
    real mark_at;
    int  lines_checked = 0;
    real enabled_at;
    real returned_at;
    real stopped_at;
    int  lock_inputs;

    lock_run("loss_prelock", 1'b1);

    $display("%0t: input stops", $time);
    source_on  = 1'b0;
    stopped_at = $realtime;
    while (loss_events == 0 && $realtime < stopped_at + 40.0 * input_period) @(negedge clk);
    core_cycles(4);
    check(loss_events == 1, "INPUT_LOSS counted");
    check(unlock_events == 1 && !lock_status.locked, "lock lost with the input");
    check(lock_status.error == 0, "LOCK_ERROR cleared on loss");
    wait_core_frames(3);
    mark = raster_lines.size();
    wait_core_frames(8);
    for (int i = mark; i < raster_lines.size(); i++) begin
      frame_check(raster_lines[i] == VTotal, $sformatf(
                  "free-running frame of %0d lines", raster_lines[i]));
      lines_checked++;
    end
    check(lines_checked >= 6, $sformatf("%0d free-running frames checked", lines_checked));
    core_cycles(1000);
    check(loss_events == 1, "INPUT_LOSS counted once");

    $display("%0t: input returns at another phase", $time);
    next_sof    = $realtime + uniform() * input_period;
    ref_first   = listed;
    source_on   = 1'b1;
    returned_at = $realtime;
    while (lock_events < 2 && $realtime < returned_at + 64.0 * input_period) @(negedge clk);
    lock_inputs = (lock_events >= 2) ? inputs_between(returned_at, locked_at) : 999;
    check(lock_inputs <= 17, $sformatf("relocked after %0d input frames", lock_inputs));
    $display("figure relock: lock in %0d input frames after the input returns", lock_inputs);

    $display("%0t: input rate rises by 500 ppm", $time);
    enabled_at   = $realtime;
    input_period = input_period / 1.0005;
    wait_core_frames(40 * ratio_m);
    mark_at = $realtime;
    wait_core_frames(100);
    begin
      // the newest reference, which came at the new rate, anchors the grid
      automatic int index = ref_first;
      for (int i = ref_first; i < sof_true.size(); i += ratio_n) index = i;
      measure_lock(mark_at, index, real'(signed'(cfg.servo.offset)), 100);
    end
    check(lock_status.locked, "locked after the rate change");
    check(worst_error <= 1.0, $sformatf(
          "after the rate change: worst start error %0.3f lines", worst_error));
    check(slips == 0, $sformatf("after the rate change: %0d slips", slips));
    $display("figure rate_change: worst start error %0.3f lines, %0d slips", worst_error, slips);
    check_lengths(1, VTotal - Trim, VTotal + Trim, "loss");
  endtask

  // ==========================================================================
  // Change of N and M
  // ==========================================================================
  // Recommended gains, thresholds and offset for N and M, with the
  // thresholds raised by half the jitter
  function automatic frc_cfg_t servo_cfg(int n, int m);
    frc_cfg_t value = make_cfg(1'b1);
    real      frame_ns = real'(VTotal * Groups) * OutNominal;
    real      period = frame_ns * real'(m) / real'(n);
    real      spread = 0.5 * jitter_lines * period / real'(VTotal) / CorePeriod;
    value.servo.enable = 1'b1;
    value.servo.ratio_n = 4'(n);
    value.servo.ratio_m = 4'(m);
    value.servo.trim = 8'(servo_trim);
    value.servo.boost = 3'd6;
    value.servo.kp = 16'(longint'($floor(262144.0 / core_line + 0.5)));
    value.servo.ki = 16'(longint'($floor(65536.0 * real'(n) / (real'(m) * core_line) + 0.5)));
    value.servo.offset = 32'(longint'($floor((period + 1.5 * frame_ns) / CorePeriod)));
    value.servo.lock_thresh = 16'(longint'(1.5 * core_line + spread));
    value.servo.unlock_thresh = 16'(longint'(5.0 * core_line + spread));
    return value;
  endfunction

  // The servo locks at N and M, and SERVO_CTRL with NEW_N and NEW_M is
  // written in mid-frame, with the offset and gains for them. A new ratio
  // comes with a new input rate at the same output rate. The source is then
  // kept from listing until its frames follow the new rate, so the first
  // frame listed after the restart begins the new sequence.
  task automatic ratio_run();
    real      frame_ns = real'(VTotal * Groups) * OutNominal;
    bit       new_rate = (new_n * ratio_m != new_m * ratio_n);
    int       locks;
    int       unlocks;
    int       drawn_at_write;
    int       anchor;
    int       relock_inputs;
    real      restarted_at;
    real      lines;
    string    name = $sformatf("%0d_%0d_to_%0d_%0d", ratio_n, ratio_m, new_n, new_m);

    input_period = frame_ns * real'(ratio_m) / real'(ratio_n);
    list_delay   = input_period + 40.0;
    next_sof     = $realtime + uniform() * input_period;
    source_on    = 1'b1;
    source_run   = 1'b1;
    @(negedge clk);
    cfg = servo_cfg(ratio_n, ratio_m);
    restarted_at = $realtime;
    while (lock_events == 0 && $realtime < restarted_at + 64.0 * input_period) @(negedge clk);
    check(lock_events == 1, $sformatf("%s: the servo locks", name));
    wait_core_frames(20);
    check(lock_status.locked && unlock_events == 0, $sformatf("%s: locked before the write", name));

    // SERVO_CTRL written in mid-frame
    wait_core_frames(1);
    core_cycles(int'(real'(VTotal) * core_line / 2.0));
    locks          = lock_events;
    unlocks        = unlock_events;
    drawn_at_write = drawn;
    shadow_cfg     = servo_cfg(new_n, new_m);
    copy_pending   = 1'b1;
    if (new_rate) begin
      source_on    = 1'b0;
      input_period = frame_ns * real'(new_m) / real'(new_n);
      list_delay   = input_period + 40.0;
    end
    ratio_n = new_n;
    ratio_m = new_m;
    $display("%0t: SERVO_CTRL written with N %0d and M %0d", $time, new_n, new_m);

    // LOCKED falls with the frame start that makes the values active. It is
    // read a few cycles after that start, before any measurement of it ends.
    while (copy_pending || core_starts.size() <= copy_start) @(negedge clk);
    restarted_at = $realtime;
    anchor = listed;
    check(unlock_events == unlocks, $sformatf(
          "%s: locked until the frame start that makes the new ratio active", name));
    core_cycles(8);
    check(!lock_status.locked, $sformatf("%s: LOCKED falls at the frame start", name));
    check(unlock_events == unlocks + 1, $sformatf(
          "%s: SERVO_UNLOCK counted %0d times at the frame start", name, unlock_events - unlocks));
    check(lock_status.error == 0, $sformatf(
          "%s: LOCK_ERROR reads %0d after the restart", name, signed'(lock_status.error)));

    // frame n + 1 at V_TOTAL, from the stamps of S(n + 1) and S(n + 2)
    while (core_starts.size() < copy_start + 3) @(negedge clk);
    lines = real'(core_starts[copy_start+2].stamp - core_starts[copy_start+1].stamp) / core_line;
    check(lines > real'(VTotal) - 0.5 && lines < real'(VTotal) + 0.5, $sformatf(
          "%s: frame after the restart of %0.2f lines, V_TOTAL %0d", name, lines, VTotal));

    if (new_rate) begin
      while (drawn == drawn_at_write) @(negedge clk);
      anchor    = listed;
      source_on = 1'b1;
    end

    // Lock again from scratch, 14 listed frames at the least
    while (lock_events == locks && $realtime < restarted_at + 64.0 * input_period) @(negedge clk);
    check(lock_events == locks + 1, $sformatf("%s: the servo locks again", name));
    relock_inputs = 0;
    for (int i = anchor; i < sof_listed.size(); i++) begin
      if (sof_listed[i] < locked_at) relock_inputs++;
    end
    check(lock_events == locks + 1 && relock_inputs >= 14, $sformatf(
          "%s: locked again after %0d listed frames", name, relock_inputs));

    // Positions counted from the first frame listed after the restart
    begin
      real after = $realtime;
      wait_core_frames(101);
      core_cycles(100);
      measure_lock(after, anchor, real'(signed'(cfg.servo.offset)), 100);
    end
    check(frames_seen == 100, $sformatf("%s: %0d frames measured", name, frames_seen));
    check(worst_error <= 1.0, $sformatf("%s: worst start error %0.3f lines", name, worst_error));
    check(slips == 0, $sformatf("%s: %0d slips", name, slips));
    check(lock_status.locked && unlock_events == unlocks + 1, $sformatf(
          "%s: stays locked (%0d unlocks since the write)", name, unlock_events - unlocks));
    check_lengths(1, VTotal - servo_trim, VTotal + servo_trim, name);
    $display("figure %s: locked again after %0d listed frames, worst start error %0.3f lines",
             name, relock_inputs, worst_error);
  endtask

  // ==========================================================================
  // Variable refresh
  // ==========================================================================
  // The expected length of each frame follows the command rule, formed here
  // from the listed stamps and the frame start before. Frames near a rule
  // boundary are not judged.
  task automatic vrr_run();
    frc_cfg_t value;
    real      latency_cycles;
    real      prev_end;
    int       judged = 0;
    int       aligned = 0;
    int       at_min = 0;
    int       at_max = 0;
    int       expected_inserts = 0;
    int       unclear = 0;
    real      worst_align = 0.0;
    int       target_next = 0;
    bit       after_unclear = 1'b0;
    int       inserts_seen         [$];
    int       several_removed = 0;

    input_period = real'(VTotal * Groups) * OutNominal * 1.25;
    vrr_interval_min = real'(VTotal * Groups) * OutNominal * 0.6;
    vrr_interval_max = real'(VMax * Groups) * OutNominal * 1.4;
    list_delay = real'(VTotal * Groups) * OutNominal;
    latency_cycles = $floor((vrr_interval_max + list_delay + real'(VMax * Groups) * OutNominal) /
                            CorePeriod) + 200.0;

    value = make_cfg(1'b1);
    value.servo.vrr = 1'b1;
    value.servo.vrr_min = VTimeBits'(VMin);
    value.servo.vrr_max = VTimeBits'(VMax);
    value.latency = 32'(longint'(latency_cycles));

    next_sof = $realtime + 1000.0;
    source_on = 1'b1;
    source_run = 1'b1;
    @(negedge clk);
    cfg = value;

    wait_core_frames(run_frames);
    core_cycles(200);

    foreach (insert_frames[i]) inserts_seen.push_back(insert_frames[i]);
    // the first frames are not judged, and the targets they used are passed
    after_unclear = 1'b1;
    while (target_next < sof_stamp.size() &&
           sof_stamp[target_next] + latency_cycles <= real'(core_starts[8].stamp) + core_line)
      target_next++;
    for (int n = 8; n + 1 < core_starts.size(); n++) begin
      real sp = real'(core_starts[n-1].stamp + core_starts[n-1].length);
      real arrive = core_starts[n].at - 4.0 * CorePeriod;
      real e_min = real'(VMin) * core_line;
      real e_max = real'(VMax) * core_line;
      real length = real'(core_starts[n+1].stamp - core_starts[n].stamp);
      real v = length / core_line;
      bit  clear = 1'b1;
      bit  early = 1'b0;
      bit  inserted = 1'b0;
      real head_d = 1.0e12;
      int  head = -1;

      // targets not yet used, listed in time for this frame, with the queue
      // of 16 never full
      begin
        automatic int pending = 0;
        for (int k = target_next; k < sof_stamp.size(); k++) if (sof_listed[k] <= arrive) pending++;
        if (pending > 15) clear = 1'b0;
      end
      if ($test$plusargs("VTRACE") && (n >= 74 && n < 78))
        $display(
            "n=%0d S=%0d sp=%0.0f v=%0.2f next=%0d size=%0d X=%0.0f listed=%0.0f arrive=%0.0f",
            n,
            core_starts[n].stamp,
            sp,
            v,
            target_next,
            sof_stamp.size(),
            target_next < sof_stamp.size() ? sof_stamp[target_next] + latency_cycles : 0.0,
            target_next < sof_stamp.size() ? to_cycles(
                sof_listed[target_next]
            ) : 0.0,
            to_cycles(
                arrive
            )
        );
      for (int k = target_next; k < sof_stamp.size(); k++) begin
        real d = sof_stamp[k] + latency_cycles - sp;
        if (sof_listed[k] > arrive) break;
        if (sof_listed[k] > arrive - 64.0 * CorePeriod) clear = 1'b0;
        if (d <= e_min + 2.0 * core_line && d > e_min - 2.0 * core_line) clear = 1'b0;
        if (d <= e_min) early = 1'b1;
        else if (head < 0) begin
          head   = k;
          head_d = d;
        end
      end
      if (head >= 0 && head_d > e_max - 2.0 * core_line && head_d < e_max + 2.0 * core_line)
        clear = 1'b0;
      foreach (inserts_seen[i]) if (inserts_seen[i] == n) inserted = 1'b1;
      if (core_starts[n].stamp - core_starts[n-1].stamp > frc_time_t'(longint'(e_max + 4.0 * core_line)))
        clear = 1'b0;

      // a target at the boundary of the frame before may be used by either
      begin
        automatic bit own_clear = clear;
        if (after_unclear) clear = 1'b0;
        after_unclear = !own_clear;
      end

      if (clear) begin
        judged++;
        if (early) begin
          frame_check(v > real'(VMin) - 0.5 && v < real'(VMin) + 0.5, $sformatf(
                      "frame %0d with a source due is V_MIN, not %0.2f lines", n, v));
          frame_check(!inserted, $sformatf("frame %0d at V_MIN counts no VRR_INSERT", n));
          at_min++;
        end else if (head >= 0 && head_d <= e_max) begin
          real miss = real'(core_starts[n+1].stamp) - (sof_stamp[head] + latency_cycles);
          if (miss < 0.0) miss = -miss;
          miss = miss / core_line;
          if (miss > worst_align) worst_align = miss;
          frame_check(miss <= 0.75, $sformatf("frame %0d ends %0.2f lines from its source", n, miss
                      ));
          frame_check(!inserted, $sformatf("aligned frame %0d counts no VRR_INSERT", n));
          aligned++;
        end else begin
          frame_check(v > real'(VMax) - 0.5 && v < real'(VMax) + 0.5, $sformatf(
                      "frame %0d without a source is V_MAX, not %0.2f lines", n, v));
          frame_check(inserted, $sformatf("frame %0d at V_MAX counts VRR_INSERT", n));
          expected_inserts++;
          at_max++;
        end
      end else begin
        unclear++;
      end

      // sources used by this frame, as the rule removes them
      if (clear && early) begin
        automatic int first_removed = target_next;
        while (target_next < sof_stamp.size() && sof_listed[target_next] <= arrive &&
               sof_stamp[target_next] + latency_cycles - sp <= e_min)
        target_next++;
        if (target_next - first_removed > 1) several_removed++;
      end else if (clear && head >= 0 && head_d <= e_max) begin
        target_next = head + 1;
      end else if (!clear) begin
        while (target_next < sof_stamp.size() &&
               sof_stamp[target_next] + latency_cycles <= real'(core_starts[n+1].stamp) + core_line)
        target_next++;
      end
    end

    check(judged >= run_frames * 3 / 4, $sformatf(
          "%0d frames judged, %0d near a rule boundary", judged, unclear));
    check(aligned > 10 && at_max > 10 && at_min > 3, $sformatf(
          "frames aligned %0d, at V_MAX %0d, at V_MIN %0d", aligned, at_max, at_min));
    check(insert_events >= expected_inserts, $sformatf(
          "VRR_INSERT %0d, at least %0d expected", insert_events, expected_inserts));
    if (burst) begin
      check(several_removed > 2, $sformatf(
            "%0d V_MIN frames removed more than one target", several_removed));
      check(listed_in_decision > 5, $sformatf(
            "%0d sources listed while a decision ran", listed_in_decision));
    end
    check_lengths(2, VMin, VMax, "vrr");
    match_stamps(1, "vrr");
    $display(
        "figure vrr: %0d frames, %0d aligned (worst %0.3f lines), %0d at V_MAX, %0d at V_MIN, %0d VRR_INSERT",
        judged, aligned, worst_align, at_max, at_min, insert_events);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    cfg = make_cfg(1'b0);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk_out);
    rst_out_n = 1'b1;
    core_cycles(20);
    line_ns   = real'(Groups) * OutNominal;
    core_line = real'(Groups) * out_period / CorePeriod;

    case (mode)
      "run":
      lock_run(
          $sformatf(
          "%0d_%0d_%0s_%0s%0d", ratio_n, ratio_m, pattern, ppm < 0 ? "m" : "p", ppm < 0 ? -ppm : ppm
          ), 1'b0);
      "loss": loss_run();
      "ratio": ratio_run();
      "vrr": vrr_run();
      default: check(1'b0, {"unknown mode ", mode});
    endcase

    check(frame_failures == 0, $sformatf(
          "%0d of %0d frame checks failed", frame_failures, frame_checks));
    $display("%0d frame checks", frame_checks);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #2s;
    $display("FAIL: timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
