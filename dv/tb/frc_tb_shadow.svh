// ============================================================================
// frc_tb_shadow.svh : shadowed register writes in mid-run
// ============================================================================

localparam logic [31:0] CtrlHold = 32'h4;

// ==========================================================================
// Raster positions
// ==========================================================================
// The panel counts lines from the first DE, so the frame start S(n) shows
// at line HEIGHT. Each position holds for one clk_out cycle per frame, and
// the panel's counters are sampled on the falling edge.
task automatic wait_panel_position(int unsigned line, int unsigned x = 0);
  do @(negedge clk_out); while (!(u_panel.locked && u_panel.line == line && u_panel.x == x));
endtask

task automatic wait_mid_frame();
  wait_panel_position(cfg_height / 2);
endtask

// ==========================================================================
// Timed writes
// ==========================================================================
// A write issued while core_cycles reads X - 1 completes in the cycle in
// which it reads X, since every transfer has its setup phase on the next
// edge and no wait state.
task automatic write_at(string name, logic [31:0] value, longint unsigned cycle);
  while (core_cycles + 1 < cycle) begin
    @(posedge clk_core);
    #1;
  end
  check(core_cycles + 1 == cycle, $sformatf(
        "%s write aimed at cycle %0d issued late, at %0d", name, cycle, core_cycles + 1));
  write_reg(name, value);
  check(core_cycles == cycle + 1, $sformatf(
        "%s write aimed at cycle %0d completed in cycle %0d", name, cycle, core_cycles - 1));
endtask

// A read returns the shadow copy at once.
task automatic write_shadow(string name, logic [31:0] value);
  write_reg(name, value);
  u_apb.expect_reg(name, value);
endtask

task automatic pause_poller();
  u_apb.poll_enable = 1'b0;
  while (u_apb.busy) @(posedge clk_core);
endtask

// ==========================================================================
// Copy cycle prediction
// ==========================================================================
// A trigger one line before S(n) is recorded with the frame it precedes and
// the phase of the core clock at that instant. Once a descriptor reports
// S(n), the lead from that trigger to the copy cycle is known. The lead
// steps by one cycle with the phase, so a prediction takes the lead of the
// recorded trigger whose phase was nearest.
//
// A trigger at a fixed number of groups before the end of that line gives
// a lead that does not depend on H_TOTAL, so a run that changes the line
// length keeps its leads.
localparam int unsigned TriggerGroups = 128;

longint unsigned trigger_cycles[int];
real trigger_phases[int];
longint copy_leads[int];

task automatic update_copy_leads();
  int frame;
  frame = int'(u_apb.desc_seq) - 1;
  if (frame >= 0 && trigger_cycles.exists(frame) && !copy_leads.exists(frame))
    copy_leads[frame] =
        longint'(u_apb.desc_times[0] + timebase_zero) - longint'(trigger_cycles[frame]);
endtask

function automatic real phase_distance(real first, real second);
  real distance;
  distance = first > second ? first - second : second - first;
  return distance > 0.5 ? 1.0 - distance : distance;
endfunction

// Returns the core_cycles value of the predicted copy cycle of the next
// frame start, or zero while no lead is known.
task automatic trigger_frame_start(output longint unsigned predicted, input bit from_end = 1'b0);
  int  frame;
  int  nearest;
  real phase;
  update_copy_leads();
  wait_panel_position(cfg_height - 1, from_end ? cfg_h_total / GroupPixels - TriggerGroups : 0);
  frame = int'(u_apb.desc_seq) + 1;
  phase = ($realtime - core_edge_time) / clk_core_ps;
  trigger_cycles[frame] = core_cycles;
  trigger_phases[frame] = phase;
  nearest = -1;
  foreach (copy_leads[known]) begin
    real distance;
    distance = phase_distance(trigger_phases[known], phase);
    if (nearest < 0 || distance < phase_distance(trigger_phases[nearest], phase)) nearest = known;
  end
  predicted = nearest < 0 ? 0 : longint'(core_cycles) + copy_leads[nearest];
endtask

// ==========================================================================
// Shadowed writes in the middle of a frame
// ==========================================================================
// Sync positions written in the active lines of panel frame k become
// active at the frame start that follows them, in the blanking of frame k,
// and the raster uses them from the next frame start, at line HEIGHT of
// panel frame k+1. The panel checks every cycle against the new positions
// from there on, so a change shown one frame early or late is caught.
task automatic move_sync(int unsigned v_start, int unsigned v_end, int unsigned h_start,
                         int unsigned h_end);
  int unsigned frame;
  wait_mid_frame();
  frame = u_panel.frames;
  write_shadow("V_SYNC", {4'b0, 12'(v_end), 4'b0, 12'(v_start)});
  write_shadow("H_SYNC", {3'b0, 13'(h_end), 3'b0, 13'(h_start)});
  while (u_panel.frames == frame) @(u_panel.frame_captured);
  wait_panel_position(cfg_height);
  cfg_v_sync_start = v_start;
  cfg_v_sync_end   = v_end;
  cfg_h_sync_start = h_start;
  cfg_h_sync_end   = h_end;
  configure_panel();
endtask

// Phase step and latency change in the active lines of one frame and must
// be in force from the next frame start on, checked by check_phase.
task automatic test_shadow_midframe();
  start_run();
  wait_out_frames(6);

  wait_mid_frame();
  write_shadow("SEQ_CTRL", 32'd3);
  repeat (3) wait_mid_frame();
  write_shadow("SEQ_LATENCY", cfg_latency + 2000);
  repeat (3) wait_mid_frame();
  write_shadow("SEQ_CTRL", 32'd1);
  write_shadow("SEQ_LATENCY", cfg_latency - 1500);
  repeat (3) wait_mid_frame();
  write_shadow("SEQ_CTRL", 32'(cfg_step));
  write_shadow("SEQ_LATENCY", cfg_latency);

  begin
    int unsigned v_start;
    int unsigned v_end;
    int unsigned h_start;
    int unsigned h_end;
    v_start = cfg_v_sync_start;
    v_end   = cfg_v_sync_end;
    h_start = cfg_h_sync_start;
    h_end   = cfg_h_sync_end;
    move_sync(v_start + 1, v_end + 1, h_start + 32, h_end + 48);
    wait_mid_frame();
    move_sync(v_start, v_end, h_start, h_end);
  end

  wait_out_frames(4);
  end_run();
  check_input_counts(0, 0, 1'b0);
  check_output_counts(frc_tb_arg_int("+ALLOW_UNDERFLOW", 0));
endtask

// ==========================================================================
// Update held by CTRL.HOLD
// ==========================================================================
// Values written under HOLD stay out of force across two frame starts and
// then one, and take effect at the first frame start after the release.
task automatic test_shadow_hold();
  start_run();
  wait_out_frames(6);

  wait_mid_frame();
  write_shadow("CTRL", cfg_ctrl | CtrlHold);
  write_shadow("SEQ_CTRL", 32'd3);
  write_shadow("SEQ_LATENCY", cfg_latency + 2500);
  wait_mid_frame();
  write_shadow("SEQ_LATENCY", cfg_latency + 1200);
  repeat (2) wait_mid_frame();
  write_shadow("CTRL", cfg_ctrl);

  repeat (3) wait_mid_frame();
  write_shadow("CTRL", cfg_ctrl | CtrlHold);
  write_shadow("SEQ_CTRL", 32'(cfg_step));
  write_shadow("SEQ_LATENCY", cfg_latency - 1800);
  wait_mid_frame();
  write_shadow("CTRL", cfg_ctrl);

  repeat (3) wait_mid_frame();
  write_shadow("SEQ_LATENCY", cfg_latency);
  wait_out_frames(4);
  end_run();
  check_input_counts(0, 0, 1'b0);
  check_output_counts(frc_tb_arg_int("+ALLOW_UNDERFLOW", 0));
endtask

// ==========================================================================
// Writes in the frame-start cycle
// ==========================================================================
// Bursts of distinct latencies, one write every two cycles, are aimed so
// that one write completes in the predicted copy cycle in even frames and
// in the cycle after it in odd frames. Then each frame writes a new
// latency in its active lines and sets or clears CTRL.HOLD in the copy
// cycle or the cycle after. check_phase places every write against the
// stamp of its frame start and asks for writes of both kinds in the copy
// cycle and in the cycle after it.
task automatic test_shadow_frame_start();
  longint unsigned        predicted;
  int unsigned            bursts;
  int unsigned            toggles;
  logic            [31:0] ctrl;
  bursts  = frc_tb_arg_int("+SHADOW_BURSTS", 6);
  toggles = frc_tb_arg_int("+SHADOW_TOGGLES", 12);
  start_run();
  check(!pready_at_zero && pready_after_zero,
        "PREADY low in the cycle of timebase zero and high in the next");
  wait_out_frames(4);

  // Leads over a spread of phases
  while (copy_leads.size() < 6) trigger_frame_start(predicted);
  foreach (copy_leads[frame])
    info("copy_lead", $sformatf("%0d %0.3f %0d", frame, trigger_phases[frame], copy_leads[frame]));

  // Latency bursts
  for (int unsigned frame = 0; frame < bursts; frame++) begin
    wait_mid_frame();
    trigger_frame_start(predicted);
    pause_poller();
    for (int i = 0; i < 5; i++) begin
      write_at("SEQ_LATENCY", cfg_latency + 32 * (5 * frame + i + 1),
               predicted - 4 + 2 * i + frame % 2);
    end
    u_apb.poll_enable = 1'b1;
  end

  // HOLD set and cleared in the copy cycle, then in the cycle after
  ctrl = cfg_ctrl;
  for (int unsigned frame = 0; frame < toggles; frame++) begin
    wait_mid_frame();
    write_shadow("SEQ_LATENCY", cfg_latency - 32 * (frame + 1));
    trigger_frame_start(predicted);
    pause_poller();
    ctrl ^= CtrlHold;
    write_at("CTRL", ctrl, predicted + frame / 2 % 2);
    u_apb.poll_enable = 1'b1;
  end
  if (ctrl != cfg_ctrl) begin
    wait_mid_frame();
    write_shadow("CTRL", cfg_ctrl);
  end

  wait_out_frames(3);
  end_run();
  check_input_counts(0, 0, 1'b0);
  check_output_counts(frc_tb_arg_int("+ALLOW_UNDERFLOW", 0));
endtask

// ==========================================================================
// Two buffer layouts
// ==========================================================================
// Each base and stride moves between its programmed value and a second one.
// The second base lies one buffer region above the first and the second
// stride is LayoutFarStride pages. With a programmed stride of at least two
// regions no buffer of any combination then overlaps another buffer of any
// other, so every frame in flight can stay where it was captured.
localparam int unsigned LayoutFarStride = 8192;
localparam int NumLayoutRegs = 4;
localparam string LayoutRegs[NumLayoutRegs] = '{"FB_BASE", "FB_STRIDE", "QTR_BASE", "QTR_STRIDE"};

logic [31:0] layout_home[string];
logic [31:0] layout_away[string];

function automatic logic [31:0] other_layout_value(string name);
  return shadow_values[name] == layout_home[name] ? layout_away[name] : layout_home[name];
endfunction

task automatic write_layout(string name);
  write_shadow(name, other_layout_value(name));
endtask

task automatic setup_layouts();
  int unsigned tile_pages;
  int unsigned quarter_pages;
  setup_video();
  tile_pages    = int'(tile_bytes() / longint'(PageBytes));
  quarter_pages = (cfg_height / 2 * 2048 + PageBytes - 1) / PageBytes;
  check(cfg_fb_stride >= 2 * tile_pages && cfg_qtr_stride >= 2 * quarter_pages, $sformatf(
        "strides %0d and %0d leave room for the second bases", cfg_fb_stride, cfg_qtr_stride));
  layout_home["FB_BASE"]    = cfg_fb_base;
  layout_away["FB_BASE"]    = cfg_fb_base + tile_pages;
  layout_home["FB_STRIDE"]  = cfg_fb_stride;
  layout_away["FB_STRIDE"]  = LayoutFarStride;
  layout_home["QTR_BASE"]   = cfg_qtr_base;
  layout_away["QTR_BASE"]   = cfg_qtr_base + quarter_pages;
  layout_home["QTR_STRIDE"] = cfg_qtr_stride;
  layout_away["QTR_STRIDE"] = LayoutFarStride;
  seen_fb_bases.push_back(layout_away["FB_BASE"]);
  seen_fb_strides.push_back(layout_away["FB_STRIDE"]);
  seen_qtr_bases.push_back(layout_away["QTR_BASE"]);
  seen_qtr_strides.push_back(layout_away["QTR_STRIDE"]);
endtask

// ==========================================================================
// ENABLE cleared in mid-frame and set again
// ==========================================================================
// Clearing ENABLE in the active lines of frame n-1 makes it inactive at
// S(n). Frame n is shown to its end and the raster stops where S(n+1)
// would be. Setting ENABLE starts the raster at h = 0, v = 0, its first
// frame start is ignored and frame 0, black, begins at the second.
//
// With +FILL_HOLD_LEAD=<cycles> every cache read from FILL_HOLD_FROM core
// cycles after S(n-1) on is answered only that lead before the instant at
// which S(n+1) would have come, so frame n gets no window in time.
function automatic int unsigned frame_core_cycles();
  return int'(real'(cfg_h_total / GroupPixels * cfg_v_total) * clk_out_ps / clk_core_ps);
endfunction

bit quiet_watch = 1'b0;
int unsigned quiet_errors = 0;
int unsigned quiet_cycles = 0;

task automatic watch_quiet();
  quiet_watch = 1'b1;
  fork
    while (quiet_watch) begin
      @(posedge clk_out);
      #1;
      quiet_cycles++;
      if (vid_de || vid_data != '0 || vid_hsync != !cfg_sync_pol[0]
          || vid_vsync != !cfg_sync_pol[1]) begin
        quiet_errors++;
        if (quiet_errors <= 10)
          $display(
              "ERROR: raster not stopped at %0t: DE %0d HSYNC %0d VSYNC %0d data %h",
              $realtime,
              vid_de,
              vid_hsync,
              vid_vsync,
              vid_data
          );
      end
    end
  join_none
endtask

function automatic bit frame_is_black(frc_tb_frame frame);
  foreach (frame.pix[j])
  for (int p = 0; p < GroupPixels; p++) if (frame.pix[j][p] != BlackPixel) return 1'b0;
  return 1'b1;
endfunction

task automatic test_enable_restart();
  bit                 move_layout;
  logic        [31:0] seq;
  logic        [31:0] raw;
  int unsigned        frames_before;
  int unsigned        complete_before;
  int unsigned        out_frame;
  int unsigned        out_frame_stopped;
  realtime            enable_time;
  realtime            hsync_time;
  realtime            vsync_time;
  realtime            de_time;
  bit                 started;
  int unsigned        hold_lead;
  longint unsigned    hold_from;
  longint unsigned    hold_until;
  int unsigned        rescue_before;
  int unsigned        rescue_after;
  cfg_irq_enable = 32'(1) << FRC_IRQ_OUT_FRAME;
  move_layout = frc_tb_arg_int("+RESTART_LAYOUT", 0) != 0;
  hold_lead = frc_tb_arg_int("+FILL_HOLD_LEAD", 0);
  if (move_layout) setup_layouts();
  start_run();
  wait_out_frames(8);

  // Fills held from S(n-1)
  if (hold_lead != 0) begin
    wait_panel_position(cfg_height);
    hold_from  = core_cycles + frc_tb_arg_int("+FILL_HOLD_FROM", 40);
    hold_until = core_cycles + 2 * frame_core_cycles() - hold_lead;
    u_dram.hold_fills(hold_from, hold_until);
    info("fill_hold", $sformatf("%0d %0d", hold_from, hold_until));
  end

  // Cleared in the active lines of frame n-1
  wait_mid_frame();
  u_apb.read_reg("DESC_SEQ", seq);
  write_shadow("CTRL", 32'h0);
  info("enable_cleared", $sformatf("%0d %0d", core_cycles, seq));

  // Frame n-1 has drained by S(n), and the rescue reads of frame n start
  // no earlier than 512 core cycles before active_soon.
  if (hold_lead != 0) begin
    wait_panel_position(cfg_height);
    read_stat(FRC_EV_RESCUE_READ, rescue_before);
  end

  // Frame n runs to its end. The source model runs in a child of this
  // process, so the wait is bounded by polling rather than by disable fork.
  frames_before   = u_panel.frames;
  complete_before = u_panel.complete_frames;
  fork
    begin
      while (u_panel.frames == frames_before) @(u_panel.frame_captured);
      wait_panel_position(cfg_height);
      started = 1'b1;
    end
  join_none
  for (int unsigned cycle = 0; cycle < 3 * frame_core_cycles() && !started; cycle++)
    @(posedge clk_core);
  check(started, "frame n reached its last active line after ENABLE was cleared");
  u_panel.enabled = 1'b0;
  u_panel.resync();
  check(u_panel.complete_frames == complete_before + 2, $sformatf(
        "%0d complete frames after ENABLE was cleared, frames n-1 and n expected",
        u_panel.complete_frames - complete_before
        ));
  watch_quiet();

  // The interpolator has delivered nothing of frame n, so the rescue reader
  // must have read co-sited rows for it.
  if (hold_lead != 0) begin
    read_stat(FRC_EV_RESCUE_READ, rescue_after);
    info("rescue_reads_last_frame", $sformatf("%0d", rescue_after - rescue_before));
    check(rescue_after > rescue_before, $sformatf(
          "RESCUE_READ rose by %0d in frame n, whose fills were held",
          rescue_after - rescue_before
          ));
  end

  // Nothing counted or raised while stopped
  u_apb.poll_enable = 1'b0;
  wait_core(200);
  seq = u_apb.desc_seq;
  read_stat(FRC_EV_OUT_FRAME, out_frame_stopped);
  check(out_frame_stopped == seq + 1, $sformatf(
        "OUT_FRAME %0d after the stop with frame %0d last shown", out_frame_stopped, seq));
  clear_irq(FRC_IRQ_OUT_FRAME);
  wait_core(5 * frame_core_cycles() / 2);
  read_stat(FRC_EV_OUT_FRAME, out_frame);
  check(out_frame == out_frame_stopped, $sformatf(
        "OUT_FRAME %0d while stopped, %0d at the stop", out_frame, out_frame_stopped));
  check_irq(FRC_IRQ_OUT_FRAME, 1'b0, "OUT_FRAME while stopped");

  // A new layout, active at once while stopped
  if (move_layout) foreach (LayoutRegs[i]) write_layout(LayoutRegs[i]);

  // Set again, with the panel waiting for the first DE
  last_seq   = '1;
  last_has_a = 1'b0;
  u_dram.unmark_all();
  u_panel.keep_frames = 1'b1;
  u_panel.frame_q.delete();
  u_panel.resync();
  u_panel.enabled = 1'b1;
  write_reg("CTRL", cfg_ctrl);
  enable_time = $realtime;
  quiet_watch = 1'b0;
  info("enable_set", $sformatf("%0d", core_cycles));
  check(quiet_errors == 0, $sformatf("%0d raster cycles active while stopped", quiet_errors));
  check(quiet_cycles > cfg_h_total / GroupPixels * cfg_v_total, $sformatf(
        "%0d stopped raster cycles watched", quiet_cycles));

  // Start at h = 0, v = 0, seen through the first HSYNC, VSYNC and DE
  fork
    begin
      while (vid_hsync != cfg_sync_pol[0]) @(posedge clk_out);
      hsync_time = $realtime;
    end
    begin
      while (vid_vsync != cfg_sync_pol[1]) @(posedge clk_out);
      vsync_time = $realtime;
    end
    begin
      while (!vid_de) @(posedge clk_out);
      de_time = $realtime;
    end
  join
  // Positions in clk_out cycles from the raster start
  begin
    int unsigned line_cycles;
    int unsigned hsync_cycle;
    real         start_cycles;
    line_cycles  = cfg_h_total / GroupPixels;
    hsync_cycle  = (cfg_h_sync_start + GroupPixels - 1) / GroupPixels;
    start_cycles = (hsync_time - enable_time) / clk_out_ps - real'(hsync_cycle);
    info("raster_start_cycles", $sformatf("%0.1f", start_cycles));
    check(start_cycles <= 17.0, $sformatf(
          "raster started %0.1f clk_out cycles after ENABLE, 16 allowed plus the output register",
          start_cycles
          ));
    check($rtoi((vsync_time - hsync_time) / clk_out_ps + 0.5
          ) == cfg_v_sync_start * line_cycles - hsync_cycle, $sformatf(
          "first VSYNC %0.1f clk_out cycles after the first HSYNC",
          (vsync_time - hsync_time) / clk_out_ps
          ));
    check($rtoi((de_time - hsync_time) / clk_out_ps + 0.5
          ) == (cfg_v_total - cfg_height) * line_cycles - hsync_cycle, $sformatf(
          "first DE %0.1f clk_out cycles after the first HSYNC", (de_time - hsync_time) / clk_out_ps
          ));
  end

  // The first frame start is ignored, frame 0 begins at the second
  read_stat(FRC_EV_OUT_FRAME, out_frame);
  check(out_frame == out_frame_stopped, $sformatf(
        "OUT_FRAME %0d after the first frame start of the restarted raster, %0d before",
        out_frame,
        out_frame_stopped
        ));
  check_irq(FRC_IRQ_OUT_FRAME, 1'b0, "OUT_FRAME after the ignored frame start");
  wait_panel_position(cfg_height + 2);
  read_stat(FRC_EV_OUT_FRAME, out_frame);
  check(out_frame == out_frame_stopped + 1, $sformatf(
        "OUT_FRAME %0d after the second frame start of the restarted raster, %0d before",
        out_frame,
        out_frame_stopped
        ));
  check_irq(FRC_IRQ_OUT_FRAME, 1'b1, "OUT_FRAME after frame 0 starts");
  u_apb.read_reg("DESC_SEQ", seq);
  check(seq == 0, $sformatf("DESC_SEQ %0d after frame 0 starts", seq));
  u_apb.poll_enable = 1'b1;

  // Both frames before frame 1 are black
  while (u_panel.frame_q.size() < 2) @(u_panel.frame_captured);
  u_panel.keep_frames = 1'b0;
  check(u_panel.frame_q.size() >= 2, $sformatf(
        "%0d frames captured after the restart", u_panel.frame_q.size()));
  foreach (u_panel.frame_q[i])
    if (i < 2) begin
      check(u_panel.frame_q[i].complete, $sformatf("frame %0d after the restart is complete", i));
      check(frame_is_black(u_panel.frame_q[i]), $sformatf("frame %0d after the restart is black", i
            ));
    end
  u_panel.frame_q.delete();

  // The conversion carries on with the new numbering
  wait_out_frames(cfg_out_frames);
  end_run();
  begin
    logic [31:0] seq_after;
    do begin
      u_apb.read_reg("DESC_SEQ", seq);
      read_stat(FRC_EV_OUT_FRAME, out_frame);
      u_apb.read_reg("DESC_SEQ", seq_after);
    end while (seq != seq_after);
    check(out_frame == out_frame_stopped + seq + 1, $sformatf(
          "OUT_FRAME %0d, %0d before the stop and frame %0d shown since",
          out_frame,
          out_frame_stopped,
          seq
          ));
    check(seq + 1 >= cfg_out_frames - 2, $sformatf("frame %0d shown at the end", seq));
  end
  check(desc_gaps == 0, $sformatf("%0d descriptors missed by the poller", desc_gaps));
  log_count(FRC_EV_CACHE_FILL);
  log_count(FRC_EV_CACHE_RRESP_ERR);
  log_count(FRC_EV_RESCUE_READ);
  log_count(FRC_EV_RESCUE_RRESP_ERR);
  log_count(FRC_EV_REFINE_RRESP_ERR);
endtask

// ==========================================================================
// Random values at random instants
// ==========================================================================
// Every frame gets writes at random active lines, a write aimed at the
// predicted copy cycle or a cycle next to it, and writes at random lines
// of the blanking after the frame start. The aimed writes take turns
// between a register and CTRL.HOLD, and between the copy cycle, the cycle
// after and the cycle before. Sync positions change only in the active lines of a frame that
// holds no other write and whose copy is not held, because the panel must
// be told at which frame start the raster takes them.
//
// With +SHADOW_ALL the set also holds NUM_BUF, V_TOTAL, SERVO_CTRL and
// FIELD_BASE at random instants, and H_TOTAL with the sync positions. The case then
// gives the panel every total that V_TOTAL and the servo's trim allow, and
// the checkers judge each frame's total from the frame starts.
localparam int NumRandomRegs = 17;
localparam int NumRandomRegsAll = 21;

function automatic string random_reg_name(int unsigned index);
  case (index)
    0:       return "SEQ_LATENCY";
    1:       return "SEQ_CTRL";
    2:       return "CUT_THRESH";
    3:       return "RESCUE";
    4:       return "SEARCH";
    5:       return "COARSE_CTRL";
    6:       return "COARSE_SEED";
    7:       return "COARSE_PENALTY";
    8:       return "REFINE_CTRL";
    9:       return "OCC_CTRL";
    10:      return "FADE_CTRL";
    11:      return "CAD_CTRL";
    12:      return "CAD_THRESH";
    13:      return "SERVO_GAIN";
    14:      return "SERVO_OFFSET";
    15:      return "LOCK_THRESH";
    16:      return "VRR_LIMITS";
    17:      return "NUM_BUF";
    18:      return "V_TOTAL";
    19:      return "SERVO_CTRL";
    default: return "FIELD_BASE";
  endcase
endfunction

function automatic int unsigned random_reg_count();
  return frc_tb_arg_int("+SHADOW_ALL", 0) != 0 ? NumRandomRegsAll : NumRandomRegs;
endfunction

// Legal values only. The servo and the cadence detector stay off, so their
// fields are written without effect on the run.
function automatic logic [31:0] random_reg_value(string name);
  case (name)
    "SEQ_LATENCY":    return 32'(cfg_latency - 4000 + rng.range(0, 12000));
    "SEQ_CTRL":       return 32'(rng.range(0, 3));
    "CUT_THRESH":     return rng.chance(500) ? 32'hFFFF_FFFF : 32'(rng.range(0, 32'hF_FFFF));
    "RESCUE":         return 32'(rng.range(1, 4));
    "SEARCH":         return {9'b0, 7'(rng.range(0, 72)), 8'b0, 8'(rng.range(0, 144))};
    "COARSE_CTRL":    return {8'b0, 8'(rng.next()), 4'b0, 12'(rng.next())};
    "REFINE_CTRL":    return {23'b0, 1'(rng.next()), 1'b0, 7'(rng.range(0, 80))};
    "OCC_CTRL":       return {5'b0, 11'(rng.next()), 3'b0, 13'(rng.next())};
    "FADE_CTRL":      return {3'b0, 5'(rng.range(0, 20)), 4'b0, 4'(rng.next()), 3'b0, 13'(rng.next())};
    "CAD_CTRL":       return 32'(rng.range(1, 15));
    "VRR_LIMITS":
    return {4'b0, 12'(rng.range(cfg_v_total, 400)), 4'b0, 12'(rng.range(cfg_height + 4, cfg_v_total))};
    "NUM_BUF":        return 32'(rng.range(cfg_num_buf, MaxBuffers));
    "FIELD_BASE":     return 32'(cfg_field_base + 32'h100 * rng.range(0, 2));
    "V_TOTAL":
    return 32'(rng.range(frc_tb_arg_int("+SHADOW_VMIN", cfg_v_total),
                         frc_tb_arg_int("+SHADOW_VMAX", cfg_v_total)));
    "SERVO_CTRL":
    return {8'b0, 8'(rng.range(0, frc_tb_arg_int("+SHADOW_TRIM", 0))), 1'b0, 3'(rng.range(0, 7)),
            4'(rng.range(1, 5)), 4'(rng.range(1, 5)), 3'b0, 1'(rng.next())};
    default:          return rng.next();
  endcase
endfunction

task automatic write_random_reg();
  string name;
  name = random_reg_name(rng.range(0, random_reg_count() - 1));
  write_shadow(name, random_reg_value(name));
endtask

// The panel takes new sync positions at line HEIGHT of the frame after the
// one in which they were written. They are given to it on the falling edge
// before that cycle, because a new polarity shows in the cycle itself.
task automatic follow_sync(int unsigned frame, int unsigned v_start, int unsigned v_end,
                           int unsigned h_start, int unsigned h_end, int unsigned polarity);
  while (u_panel.frames == frame) @(u_panel.frame_captured);
  wait_panel_position(cfg_height - 1, cfg_h_total / GroupPixels - 1);
  cfg_v_sync_start = v_start;
  cfg_v_sync_end   = v_end;
  cfg_h_sync_start = h_start;
  cfg_h_sync_end   = h_end;
  cfg_sync_pol     = polarity;
  configure_panel();
endtask

// A new line length is taken after the edge that starts line HEIGHT.
task automatic follow_sync_line(int unsigned frame, int unsigned v_start, int unsigned v_end,
                                int unsigned h_start, int unsigned h_end, int unsigned polarity,
                                int unsigned h_total);
  follow_sync(frame, v_start, v_end, h_start, h_end, polarity);
  if (h_total == cfg_h_total) return;
  wait_panel_position(cfg_height);
  cfg_h_total = h_total;
  u_panel.h_total = cfg_h_total / GroupPixels;
endtask

task automatic test_shadow_random();
  longint unsigned        predicted;
  int unsigned            frames;
  int unsigned            positions[$];
  int unsigned            count;
  int unsigned            v_start;
  int unsigned            v_end;
  int unsigned            h_start;
  int unsigned            h_end;
  int unsigned            polarity;
  int unsigned            blanking;
  int unsigned            aimed;
  logic            [31:0] ctrl;
  bit                     sync_done;
  int unsigned            base_h;
  int unsigned            h_total;
  frames = frc_tb_arg_int("+SHADOW_FRAMES", 12);
  start_run();
  blanking = frc_tb_arg_int("+SHADOW_VMIN", cfg_v_total) - frc_tb_arg_int("+SHADOW_TRIM", 0)
      - cfg_height;
  base_h   = cfg_h_total;
  wait_out_frames(3);

  // Copy leads for the first predictions
  while (copy_leads.size() < 4) trigger_frame_start(predicted, 1'b1);

  ctrl  = cfg_ctrl;
  aimed = 0;
  for (int unsigned frame = 0; frame < frames; frame++) begin
    update_copy_leads();

    // Sync positions alone in the active lines of every third frame
    if (frame % 3 == 1 && ctrl == cfg_ctrl) begin
      v_start = rng.range(1, blanking - 3);
      h_start = rng.range(cfg_width / GroupPixels + 1, base_h / GroupPixels - 4) * GroupPixels;
      v_end = v_start + rng.range(1, blanking - 1 - v_start);
      h_end = h_start + GroupPixels * rng.range(1, (base_h - h_start) / GroupPixels);
      polarity = rng.range(0, 3);
      h_total = cfg_h_total;
      if (random_reg_count() == NumRandomRegsAll)
        h_total = base_h + GroupPixels * rng.range(0, frc_tb_arg_int("+SHADOW_HGROW", 0) / GroupPixels);
      wait_mid_frame();
      write_shadow("V_SYNC", {4'b0, 12'(v_end), 4'b0, 12'(v_start)});
      write_shadow("H_SYNC", {3'b0, 13'(h_end), 3'b0, 13'(h_start)});
      write_shadow("SYNC_POL", 32'(polarity));
      if (h_total != cfg_h_total) write_shadow("H_TOTAL", 32'(h_total));
      fork
        follow_sync_line(u_panel.frames, v_start, v_end, h_start, h_end, polarity, h_total);
      join_none
      sync_done = 1'b1;
    end else begin
      sync_done = 1'b0;
      count = rng.range(1, 4);
      positions.delete();
      for (int unsigned i = 0; i < count; i++)
        positions.push_back(rng.range(0, (cfg_height - 3) * cfg_h_total / GroupPixels - 1));
      positions.sort();
      foreach (positions[i]) begin
        wait_panel_position(positions[i] / (cfg_h_total / GroupPixels),
                            positions[i] % (cfg_h_total / GroupPixels));
        write_random_reg();
      end
    end

    // At the copy cycle or next to it, a register or CTRL.HOLD
    // A prediction from fewer than four leads can miss by a cycle, because
    // the nearest phase is then far off.
    trigger_frame_start(predicted, 1'b1);
    if (!sync_done && copy_leads.size() >= 4) begin
      pause_poller();
      predicted = predicted + (aimed / 2 % 3 == 1) - (aimed / 2 % 3 == 2);
      if (aimed % 2 == 1) begin
        ctrl ^= CtrlHold;
        write_at("CTRL", ctrl, predicted);
      end else begin
        string name;
        name = random_reg_name(rng.range(0, random_reg_count() - 1));
        write_at(name, random_reg_value(name), predicted);
      end
      u_apb.poll_enable = 1'b1;
      aimed++;
    end

    // In the blanking after the frame start
    if (!sync_done) begin
      wait_panel_position(cfg_height + rng.range(1, blanking - 1),
                          rng.range(0, cfg_h_total / GroupPixels - 1));
      write_random_reg();
      if (rng.chance(300)) begin
        ctrl ^= CtrlHold;
        write_shadow("CTRL", ctrl);
      end
    end
  end

  if (ctrl != cfg_ctrl) begin
    wait_mid_frame();
    write_shadow("CTRL", cfg_ctrl);
  end
  wait_out_frames(4);
  end_run();
  check_input_counts(0, 0, 1'b0);
  check_output_counts(frc_tb_arg_int("+ALLOW_UNDERFLOW", 0));
endtask

// ==========================================================================
// Raster totals in mid-run
// ==========================================================================
// Totals written in the active lines of panel frame k are taken by the
// raster at line HEIGHT of panel frame k+1, as the sync positions are. The
// panel advances its pixel count on the rising edge, so the new line
// length is given to it only after the edge that starts that line, and the
// new vertical total before the first DE that ends the frame.
task automatic follow_raster(int unsigned frame, int unsigned h_total, int unsigned v_total);
  while (u_panel.frames == frame) @(u_panel.frame_captured);
  wait_panel_position(cfg_height - 1, cfg_h_total / GroupPixels - 1);
  cfg_v_total = v_total;
  configure_panel();
  wait_panel_position(cfg_height);
  cfg_h_total = h_total;
  u_panel.h_total = cfg_h_total / GroupPixels;
endtask

task automatic change_raster(int unsigned h_total, int unsigned v_total);
  int unsigned frame;
  wait_mid_frame();
  frame = u_panel.frames;
  if (h_total != cfg_h_total) write_shadow("H_TOTAL", 32'(h_total));
  if (v_total != cfg_v_total) write_shadow("V_TOTAL", 32'(v_total));
  follow_raster(frame, h_total, v_total);
endtask

// A vertical total aimed at the copy cycle, or the cycle after it, is taken
// one frame later when the prediction misses, so the panel accepts both
// totals for two frames and the checkers decide from the frame starts.
task automatic aim_v_total(int unsigned v_total, int unsigned offset);
  longint unsigned predicted;
  int unsigned     previous_total;
  int unsigned     frame;
  previous_total = cfg_v_total;
  do begin
    wait_mid_frame();
    trigger_frame_start(predicted);
  end while (predicted == 0);
  frame = u_panel.frames;
  pause_poller();
  write_at("V_TOTAL", 32'(v_total), predicted + offset);
  u_apb.poll_enable = 1'b1;
  u_panel.v_total_min = previous_total < v_total ? previous_total : v_total;
  u_panel.v_total_max = previous_total < v_total ? v_total : previous_total;
  cfg_v_total = v_total;
  repeat (3) begin
    while (u_panel.frames == frame) @(u_panel.frame_captured);
    frame = u_panel.frames;
  end
  configure_panel();
endtask

task automatic test_shadow_raster();
  int unsigned base_h;
  int unsigned base_v;
  start_run();
  wait_out_frames(6);
  base_h = cfg_h_total;
  base_v = cfg_v_total;

  // Longer frames, longer lines, then both back in one frame
  change_raster(base_h, base_v + 4);
  change_raster(base_h + 48, base_v + 4);
  change_raster(base_h + 48, base_v + 2);
  change_raster(base_h, base_v);

  // Held over two frame starts and released in mid-frame
  begin
    int unsigned frame;
    wait_mid_frame();
    write_shadow("CTRL", cfg_ctrl | CtrlHold);
    write_shadow("V_TOTAL", 32'(base_v + 3));
    write_shadow("H_TOTAL", 32'(base_h + 32));
    repeat (2) wait_mid_frame();
    frame = u_panel.frames;
    write_shadow("CTRL", cfg_ctrl);
    follow_raster(frame, base_h + 32, base_v + 3);
  end
  change_raster(base_h, base_v);

  // In the copy cycle and in the cycle after it
  aim_v_total(base_v + 5, 0);
  aim_v_total(base_v + 1, 1);
  aim_v_total(base_v, 0);

  wait_out_frames(4);
  end_run();
  check_input_counts(0, 0, 1'b0);
  check_output_counts(frc_tb_arg_int("+ALLOW_UNDERFLOW", 0));
endtask

// ==========================================================================
// Lock servo started, retuned and stopped in mid-run
// ==========================================================================
// The servo takes its fields from the frame after the one whose start made
// them active. Its gains and offset are written first, while it is still
// off. The panel accepts every total within the trim and the checkers
// judge each frame's total against the values in force for it.
task automatic test_shadow_servo();
  logic [31:0] servo;
  servo = {8'b0, 8'(frc_tb_arg_int("+SHADOW_TRIM", 2)), 1'b0, 3'd6,
           4'(frc_tb_arg_int("+SERVO_M", 1)), 4'(frc_tb_arg_int("+SERVO_N", 1)), 4'b0001};
  start_run();
  wait_out_frames(4);

  wait_mid_frame();
  write_shadow("SERVO_GAIN", frc_tb_arg_int("+SERVO_GAIN", 0));
  write_shadow("SERVO_OFFSET", frc_tb_arg_int("+SERVO_OFFSET", 0));
  write_shadow("LOCK_THRESH", frc_tb_arg_int("+LOCK_THRESH", 0));
  wait_mid_frame();
  write_shadow("SERVO_CTRL", servo);
  repeat (frc_tb_arg_int("+SERVO_FRAMES", 10)) wait_mid_frame();

  // Narrower trim while running, then off
  write_shadow("SERVO_CTRL", {servo[31:24], servo[23:16] - 8'd1, servo[15:0]});
  repeat (4) wait_mid_frame();
  write_shadow("SERVO_CTRL", 32'h0);

  wait_out_frames(5);
  end_run();
  check_input_counts(0, 0, 1'b0);
  check_output_counts(frc_tb_arg_int("+ALLOW_UNDERFLOW", 0));
endtask

// ==========================================================================
// Servo ratio written while it runs
// ==========================================================================
// The servo runs from the enable with the N and M of the case. Once it is
// locked, SERVO_CTRL is written in the active lines of frame n-1 with N and
// M doubled, which keeps the ratio. The values become active at S(n), and
// by S(n+1) the servo has restarted: LOCKED is clear, SERVO_UNLOCK has
// counted once, LOCK_ERROR reads zero and frame n+1 runs at V_TOTAL. It
// must then lock afresh. Later the source takes RATIO_IN_VTOTAL lines a
// frame from its next frame but one, and the servo fields of that ratio are
// written in the same frame, with the same checks.
longint unsigned input_starts[$];
longint unsigned output_starts[int];

function automatic logic [31:0] arg_hex(string name);
  string       text;
  logic [31:0] value;
  text = frc_tb_arg_str(name, "");
  check(text != "" && $sscanf(text, "%h", value) == 1, $sformatf("%s=%s is a hex value", name,
                                                                 text));
  return value;
endfunction

// V(n) is the total of the panel frame that shows frame n-1, which runs
// from its first active line to that of frame n.
task automatic check_frame_total(int unsigned seq, int unsigned expected);
  bit found;
  found = 1'b0;
  while (!found) begin
    foreach (u_panel.frame_q[i])
      if (u_panel.frame_q[i].tag == int'(seq) - 1) begin
        check(u_panel.frame_q[i].v_total == expected, $sformatf(
              "frame %0d runs %0d lines, %0d expected", seq, u_panel.frame_q[i].v_total,
              expected));
        found = 1'b1;
      end
    if (!found) @(u_panel.frame_captured);
  end
endtask

// LOCK_STATUS is read in the active lines of every frame, so it holds what
// the frame start before it left. The servo restarts at S(n) or S(n+1) when
// new values become active at S(n), and every frame listed after that
// started at most one input period before S(n). Lock needs 14 of them, and
// the target allows 16 input starts of frame from the restart to the lock.
task automatic wait_servo_lock(longint unsigned from_low, longint unsigned from_high,
                               int unsigned limit, string what);
  logic [31:0] status;
  logic [31:0] seq;
  int unsigned starts;
  int unsigned listed;
  bit          locked;
  locked = 1'b0;
  for (int unsigned frame = 0; frame < limit && !locked; frame++) begin
    wait_mid_frame();
    u_apb.read_reg("DESC_SEQ", seq);
    u_apb.read_reg("LOCK_STATUS", status);
    locked = status[0];
  end
  check(locked, $sformatf("servo locked %s within %0d frames", what, limit));
  if (!locked) return;
  listed = 0;
  starts = 0;
  foreach (input_starts[i]) begin
    listed += input_starts[i] > from_low && input_starts[i] <= output_starts[seq];
    starts += input_starts[i] > from_high && input_starts[i] <= output_starts[seq];
  end
  info("servo_lock", $sformatf("%0d %0d %0d %0d", output_starts[seq], seq, listed, starts));
  check(listed >= 14, $sformatf("servo locked %s at S(%0d) with at most %0d frames listed",
                                what, seq, listed));
  check(starts <= 16, $sformatf("servo locked %s at S(%0d), %0d input starts of frame after %s",
                                what, seq, starts, "it started"));
endtask

task automatic change_servo_ratio(logic [31:0] servo, logic [31:0] gain, logic [31:0] offset,
                                  int unsigned in_vtotal, string what);
  logic [31:0] seq;
  logic [31:0] seq_after;
  logic [31:0] status;
  logic [31:0] error;
  int unsigned locks;
  int unsigned unlocks;
  int unsigned locks_after;
  int unsigned unlocks_after;
  wait_mid_frame();
  u_apb.read_reg("DESC_SEQ", seq);
  u_apb.read_reg("LOCK_STATUS", status);
  check(status[0] == 1'b1, $sformatf("servo locked before %s", what));
  read_stat(FRC_EV_SERVO_LOCK, locks);
  read_stat(FRC_EV_SERVO_UNLOCK, unlocks);
  u_src.v_total = in_vtotal;
  if (gain != shadow_values["SERVO_GAIN"]) write_shadow("SERVO_GAIN", gain);
  if (offset != shadow_values["SERVO_OFFSET"]) write_shadow("SERVO_OFFSET", offset);
  write_shadow("SERVO_CTRL", servo);
  u_apb.read_reg("DESC_SEQ", seq_after);
  check(seq_after == seq, $sformatf("servo fields written in frame %0d", seq));
  info("servo_ratio", $sformatf("%0d %0d %h", core_cycles, seq + 1, servo));

  // In the active lines of frame n+1
  wait_desc_seq(seq + 2);
  wait_mid_frame();
  u_apb.read_reg("DESC_SEQ", seq_after);
  u_apb.read_reg("LOCK_STATUS", status);
  u_apb.read_reg("LOCK_ERROR", error);
  read_stat(FRC_EV_SERVO_LOCK, locks_after);
  read_stat(FRC_EV_SERVO_UNLOCK, unlocks_after);
  check(seq_after == seq + 2, $sformatf("frame %0d shown, %0d expected", seq_after, seq + 2));
  check(status[0] == 1'b0, $sformatf("LOCK_STATUS %h after %s, LOCKED clear expected", status,
                                      what));
  check(error == 0, $sformatf("LOCK_ERROR %h after %s, zero expected", error, what));
  check(unlocks_after == unlocks + 1, $sformatf(
        "SERVO_UNLOCK stepped by %0d after %s, 1 expected", unlocks_after - unlocks, what));
  check(locks_after == locks, $sformatf("SERVO_LOCK stepped by %0d after %s",
                                        locks_after - locks, what));
  check_frame_total(seq + 2, cfg_v_total);
  wait_servo_lock(output_starts[seq + 1] - longint'(real'(u_src.h_total * u_src.v_total) *
                                                    clk_in_ps / clk_core_ps),
                  output_starts[seq + 2], frc_tb_arg_int("+LOCK_FRAMES", 48),
                  $sformatf("after %s", what));
endtask

task automatic test_servo_ratio();
  logic [31:0] servo;
  int unsigned vtotal;
  u_panel.keep_frames = 1'b1;
  fork
    forever begin
      @(u_src.frame_started);
      input_starts.push_back(core_cycles);
    end
    forever begin
      wait_panel_position(cfg_height);
      output_starts[int'(u_apb.desc_seq) + 1] = core_cycles;
    end
  join_none
  start_run();
  servo = '0;
  foreach (CaseRegs[i]) if (CaseRegs[i] == "SERVO_CTRL" && case_given[i]) servo = case_values[i];
  check(servo[0], "the case starts the servo at the enable");

  // First lock, counted from the enable
  wait_desc_seq(1);
  wait_servo_lock(0, 0, frc_tb_arg_int("+LOCK_FRAMES", 48), "from the enable");
  wait_out_frames(4);

  // Same ratio, N and M doubled
  servo[7:4]  = servo[7:4] * 2;
  servo[11:8] = servo[11:8] * 2;
  change_servo_ratio(servo, shadow_values["SERVO_GAIN"], shadow_values["SERVO_OFFSET"],
                     cfg_in_v_total, "N and M doubled");
  wait_out_frames(4);

  // A new input rate and the servo fields of its ratio
  vtotal = frc_tb_arg_int("+RATIO_IN_VTOTAL", 0);
  if (vtotal != 0) begin
    change_servo_ratio(arg_hex("+RATIO_SERVO_CTRL"), arg_hex("+RATIO_SERVO_GAIN"),
                       arg_hex("+RATIO_SERVO_OFFSET"), vtotal, "a new ratio");
    wait_out_frames(4);
  end

  end_run();
  check_input_counts(0, 0, 1'b0);
  check_output_counts(frc_tb_arg_int("+ALLOW_UNDERFLOW", 0));
endtask

// ==========================================================================
// Frame buffer layout in mid-run
// ==========================================================================
// A write aimed at a cycle next to the copy reports whether it landed
// there, which the descriptor of the frame after tells. A prediction can
// miss by a cycle, so the callers aim again in a later frame.
task automatic aim_write(string name, logic [31:0] value, int offset, output bit landed);
  longint unsigned predicted;
  longint unsigned aimed;
  int              frame;
  do begin
    wait_mid_frame();
    trigger_frame_start(predicted, 1'b1);
  end while (predicted == 0);
  frame = int'(u_apb.desc_seq) + 1;
  pause_poller();
  aimed = longint'(predicted) + longint'(offset);
  write_at(name, value, aimed);
  u_apb.poll_enable = 1'b1;
  repeat (3)
    if (!copy_leads.exists(frame)) begin
      wait_mid_frame();
      update_copy_leads();
    end
  landed = copy_leads.exists(frame) &&
      longint'(trigger_cycles[frame]) + copy_leads[frame] + longint'(offset) == longint'(aimed);
  info("aimed_write", $sformatf(
       "%s %h offset %0d frame %0d landed %0d", name, value, offset, frame, landed));
endtask

task automatic aim_layout(string name, int offset);
  bit landed;
  for (int attempt = 0; attempt < 3; attempt++) begin
    aim_write(name, other_layout_value(name), offset, landed);
    if (landed) return;
  end
endtask

// CTRL.HOLD set in a copy cycle, or cleared in the cycle after one, keeps
// that copy from being made.
task automatic aim_hold(bit hold, int offset);
  bit landed;
  for (int attempt = 0; attempt < 3; attempt++) begin
    if (attempt > 0) begin
      wait_mid_frame();
      write_shadow("CTRL", hold ? cfg_ctrl : cfg_ctrl | CtrlHold);
    end
    aim_write("CTRL", hold ? cfg_ctrl | CtrlHold : cfg_ctrl, offset, landed);
    if (landed) return;
  end
endtask

task automatic test_shadow_layout();
  longint unsigned predicted;
  int unsigned     spacing;
  setup_layouts();
  spacing = frc_tb_arg_int("+LAYOUT_SPACING", 3);
  start_run();
  wait_out_frames(3);
  while (copy_leads.size() < 4) trigger_frame_start(predicted, 1'b1);

  // All four in the active lines of one frame
  wait_mid_frame();
  foreach (LayoutRegs[i]) write_layout(LayoutRegs[i]);
  wait_out_frames(spacing);

  // Both bases under CTRL.HOLD, released in mid-frame
  wait_mid_frame();
  write_shadow("CTRL", cfg_ctrl | CtrlHold);
  write_layout("FB_BASE");
  wait_mid_frame();
  write_layout("QTR_BASE");
  wait_mid_frame();
  write_shadow("CTRL", cfg_ctrl);
  wait_out_frames(spacing);

  // In the copy cycle, the cycle after it and the cycle before it
  aim_layout("FB_STRIDE", 0);
  wait_out_frames(spacing);
  aim_layout("QTR_STRIDE", 1);
  wait_out_frames(spacing);
  aim_layout("QTR_BASE", -1);
  wait_out_frames(spacing);

  // Held back by CTRL.HOLD set in the copy cycle, released in the cycle
  // after the next one
  wait_mid_frame();
  write_layout("FB_STRIDE");
  aim_hold(1'b1, 0);
  aim_hold(1'b0, 1);
  wait_out_frames(spacing);

  // In the blanking after a frame start
  wait_panel_position(cfg_height + 2);
  write_layout("FB_BASE");
  wait_out_frames(spacing);

  // Back to the programmed layout in one frame
  wait_mid_frame();
  foreach (LayoutRegs[i])
    if (shadow_values[LayoutRegs[i]] != layout_home[LayoutRegs[i]])
      write_shadow(LayoutRegs[i], layout_home[LayoutRegs[i]]);

  wait_out_frames(4);
  end_run();
  check_input_counts(0, 0, 1'b0);
  check_output_counts(frc_tb_arg_int("+ALLOW_UNDERFLOW", 0));
endtask
