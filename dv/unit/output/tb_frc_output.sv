// ============================================================================
// tb_frc_output.sv : output timing test with a raster checker
// ============================================================================

module tb_frc_output;
  import frc_pkg::*;
  import frc_reg_pkg::*;

  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned shown_failures = 0;
  int unsigned fail_limit = 40;

  initial void'($value$plusargs("FAIL_LIMIT=%d", fail_limit));

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      shown_failures++;
      if (shown_failures <= fail_limit) $display("FAIL %0t: %s", $time, what);
    end
  endfunction

  // Checks that run every cycle count once at the end, with their failures
  int unsigned cycle_failures = 0;
  int unsigned cycle_checks = 0;

  function automatic void cycle_check(bit ok, string what);
    cycle_checks++;
    if (!ok) begin
      cycle_failures++;
      shown_failures++;
      if (shown_failures <= fail_limit) $display("FAIL %0t: %s", $time, what);
    end
  endfunction

  // ==========================================================================
  // Clocks and resets
  // ==========================================================================
  localparam real CorePeriod = 2.5;
  localparam real OutPeriod = 3.368;

  // longest time from a raster frame start to its apply in the core (ns)
  localparam real ApplyWindow = 45.0;

  logic clk = 1'b0;
  logic clk_out = 1'b0;
  logic rst_n = 1'b0;
  logic rst_out_n = 1'b0;

  always #1.25 clk = !clk;

  // A held output clock stops low and keeps its phase.
  bit clk_out_held = 1'b0;

  initial begin
    #0.7;
    forever begin
      #1.684;
      if (clk_out || !clk_out_held) clk_out = !clk_out;
    end
  end

  // ==========================================================================
  // Design under test
  // ==========================================================================
  frc_cfg_t                         cfg;
  frc_time_t                        now;
  logic                             frame_apply;
  logic                             frame_start;
  frc_time_t                        frame_stamp;
  frc_time_t                        frame_length;
  logic                             active_soon;
  logic                             active_near;
  logic                             word_valid;
  logic                             word_ready;
  frc_out_word_t                    word;
  logic                             word_low;
  logic                             word_live;
  logic                             vid_de;
  logic                             vid_hsync;
  logic                             vid_vsync;
  logic             [GroupBits-1:0] vid_data;
  frc_events_t                      events;
  logic                             in_frame_valid;
  frc_time_t                        in_frame_stamp;
  frc_lock_status_t                 lock_status;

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
      .active_near_o   (active_near),
      .word_valid_i    (word_valid),
      .word_ready_o    (word_ready),
      .word_i          (word),
      .word_low_o      (word_low),
      .word_live_o     (word_live),
      .vid_de_o        (vid_de),
      .vid_hsync_o     (vid_hsync),
      .vid_vsync_o     (vid_vsync),
      .vid_data_o      (vid_data),
      .events_o        (events)
  );

  // ==========================================================================
  // Configuration registers
  // ==========================================================================
  // Shadow and active copies as the register block keeps them: the active
  // copy follows at once while disabled and at frame_apply otherwise.
  frc_cfg_t shadow;
  frc_cfg_t reset_cfg;
  realtime  cfg_changed_at = 0;

  function automatic frc_cfg_t make_cfg(
      bit enable, int width, int height, int h_total, int h_sync_start, int h_sync_end, int v_total,
      int v_sync_start, int v_sync_end, bit hsync_high, bit vsync_high);
    frc_cfg_t value = '0;
    value.enable              = enable;
    value.width               = CoordBits'(width);
    value.height              = CoordBits'(height);
    value.raster.enable       = enable;
    value.raster.hsync_high   = hsync_high;
    value.raster.vsync_high   = vsync_high;
    value.raster.h_total      = HTimeBits'(h_total);
    value.raster.h_active     = HTimeBits'(width);
    value.raster.h_sync_start = HTimeBits'(h_sync_start);
    value.raster.h_sync_end   = HTimeBits'(h_sync_end);
    value.raster.v_total      = VTimeBits'(v_total);
    value.raster.v_active     = VTimeBits'(height);
    value.raster.v_sync_start = VTimeBits'(v_sync_start);
    value.raster.v_sync_end   = VTimeBits'(v_sync_end);
    return value;
  endfunction

  initial begin
    reset_cfg   = make_cfg(0, 3840, 2160, 4400, 4016, 4104, 2250, 8, 18, 1, 1);
    shadow      = reset_cfg;
    cfg         = reset_cfg;
    raster_next = '{hsync_high: 1'b1, vsync_high: 1'b1, default: '0};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cfg <= reset_cfg;
      shadow = reset_cfg;
    end else if (!cfg.enable || frame_apply) begin
      if (cfg != shadow) cfg_changed_at = $realtime;
      cfg <= shadow;
    end
  end

  // Small raster: 64x16 active in 96x22, so 24 clk_out cycles a line
  localparam int Width = 64;
  localparam int Height = 16;
  localparam int HTotal = 96;
  localparam int Groups = HTotal / 4;
  localparam int HTotalLong = 200;
  localparam int WordsPerFrame = Width / 4 * Height;

  // ==========================================================================
  // Raster configuration as sent
  // ==========================================================================
  // The core sends the active raster whenever it differs from the last one
  // sent while enabled, and once with enable low. A reset of either domain
  // forgets the last one sent.
  frc_raster_t sent;
  frc_raster_t raster_next;  // last configuration the raster will take
  realtime     sent_at = 0;

  always @(posedge clk) begin
    if (!rst_n || !rst_out_n) begin
      sent = '0;
    end else if (cfg.raster != sent && (cfg.raster.enable || sent.enable)) begin
      sent        = cfg.raster;
      raster_next = cfg.raster;
      sent_at     = $realtime;
    end
  end

  // ==========================================================================
  // Word source
  // ==========================================================================
  // Produces one frame of words for every frame start, in order, and starts
  // a frame only after its frame start. Modes disturb chosen frames.
  typedef struct {
    frc_out_word_t word;
    realtime       pushed_at;
  } pushed_t;

  // A half of the word FIFO follows the other side's reset on the third or
  // fourth edge of its own clock. Until the core half follows an output
  // reset, the words it takes are lost with the flush.
  int unsigned out_reset_edges = 0;
  bit          out_reset_drop = 1'b0;

  always @(posedge clk) out_reset_edges <= rst_out_n ? 0 : out_reset_edges + 1;
  always @(negedge rst_out_n) out_reset_drop = 1'b1;

  // output resets swept over the cycles after a frame start
  localparam int SweptResets = 24;

  realtime swept_start_at = -1000.0;
  realtime out_reset_at = -1000.0;

  always @(negedge rst_out_n) out_reset_at = $realtime;

  pushed_t     pushed             [$];
  pushed_t     grace              [$];
  realtime     grace_until = 0;
  int          src_pending = 0;
  int          src_frame = 0;
  int          src_index = 0;
  bit          src_busy = 1'b0;
  int          src_wait = 0;
  int unsigned pushes = 0;

  // disturbances, each for the frame number given
  int          late_frame = -1;
  int          late_cycles = 0;
  int          stall_frame = -1;
  int          stall_index = 0;
  int          stall_cycles = 0;
  int          nofirst_frame = -1;
  int          inject_frame = -1;
  int          inject_index = 0;
  int          stray_frame = -1;
  int          stray_words = 0;
  int          strays_left = 0;
  bit          probe_armed = 1'b0;
  int          probe_frame = -1;

  function automatic frc_group_t pixels(int frame_no, int index);
    logic [95:0] bits;
    int unsigned seed = frame_no * 7919 + index * 104729 + 17;
    for (int part = 0; part < 3; part++) begin
      seed = seed * 1103515245 + 12345;
      seed ^= seed >> 13;
      bits[32*part+:32] = seed * 2654435761;
    end
    return frc_group_t'(bits[GroupBits-1:0]);
  endfunction

  function automatic frc_out_word_t make_word(int frame_no, int index);
    frc_out_word_t value;
    value.pix   = pixels(frame_no, index);
    value.first = (index == 0) && (frame_no != nofirst_frame);
    if (frame_no == inject_frame && index == inject_index) value.first = 1'b1;
    return value;
  endfunction

  task automatic offer_next();
    if (strays_left > 0) begin
      word_valid <= 1'b1;
      word       <= '{first: 1'b0, pix: pixels(-1, strays_left)};
      return;
    end
    if (src_busy && src_index < WordsPerFrame) begin
      if (src_frame == stall_frame && src_index == stall_index && src_wait == 0) begin
        src_wait    = stall_cycles;
        stall_frame = -1;
      end
      if (src_wait > 0) begin
        src_wait--;
        word_valid <= 1'b0;
        return;
      end
      word_valid <= 1'b1;
      word       <= make_word(src_frame, src_index);
      return;
    end
    src_busy = 1'b0;
    word_valid <= 1'b0;
    if (src_pending > 0) begin
      if (src_wait == 0 && src_frame + 1 == late_frame) begin
        src_wait   = late_cycles;
        late_frame = -1;
      end
      if (src_wait > 0) begin
        src_wait--;
        return;
      end
      src_pending--;
      src_frame++;
      src_index = 0;
      src_busy  = 1'b1;
      if (src_frame == stray_frame) strays_left = stray_words;
      if (strays_left > 0) begin
        word_valid <= 1'b1;
        word       <= '{first: 1'b0, pix: pixels(-1, strays_left)};
      end else begin
        word_valid <= 1'b1;
        word       <= make_word(src_frame, 0);
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      src_pending = 0;
      src_busy    = 1'b0;
      src_wait    = 0;
      strays_left = 0;
      if (probe_armed) begin
        // a frame offered from inside the reset
        src_frame = probe_frame;
        src_index = 0;
        src_busy  = 1'b1;
        word_valid <= 1'b1;
        word       <= make_word(probe_frame, 0);
      end else begin
        word_valid <= 1'b0;
      end
    end else begin
      if (word_valid && word_ready) begin
        pushed.push_back('{word: word, pushed_at: $realtime});
        if (collect_stale) stale_pix.push_back(word.pix);
        pushes++;
        if (strays_left > 0) strays_left--;
        else src_index++;
      end
      if (frame_start) src_pending++;
      if (!word_valid || word_ready) offer_next();
    end

    if (out_reset_drop && !dut.u_word_fifo.wr_rst_n) begin
      out_reset_drop = 1'b0;
      pushed.delete();
      pushes = 0;
    end
  end

  // ==========================================================================
  // Source frames for the servo
  // ==========================================================================
  // A start of frame every source_period core cycles, stamped with the
  // timebase and listed one period later.
  bit        source_on = 1'b0;
  int        source_period = 0;
  int        source_count = 0;
  frc_time_t source_stamps     [$];

  initial begin
    in_frame_valid = 1'b0;
    in_frame_stamp = '0;
  end

  always @(posedge clk) begin
    in_frame_valid <= 1'b0;
    if (!rst_n || !source_on) begin
      source_count = 0;
      source_stamps.delete();
    end else begin
      source_count++;
      if (source_count >= source_period) begin
        source_count = 0;
        source_stamps.push_back(now);
        if (source_stamps.size() > 1) begin
          in_frame_valid <= 1'b1;
          in_frame_stamp <= source_stamps.pop_front();
        end
      end
    end
  end

  // ==========================================================================
  // Raster checker
  // ==========================================================================
  localparam frc_pix_t BlackPix = '{c: 10'd512, y: 10'd64};

  typedef struct {
    realtime              at;
    logic                 de;
    logic                 hsync;
    logic                 vsync;
    logic [GroupBits-1:0] data;
    bit                   release_seen;
    int                   release_total;
    bit                   cfg_seen;
    frc_raster_t          cfg;
  } sample_t;

  typedef struct {
    realtime at;
    int      v_total;
    int      lines;         // line starts counted while enabled
    bit      window_known;  // a 64-line window had completed before
    bit      must_apply;
    bit      must_skip;     // first frame start after the raster starts
    bit      matched;
    int      serial;
    int      groups;
  } start_t;

  bit          synced = 1'b0;
  bit          raster_starting = 1'b0;
  sample_t     history                [$];
  logic        stopped_hsync = 1'b0;
  logic        stopped_vsync = 1'b0;
  realtime     stopped_at = 0;
  frc_raster_t cur;
  int          pos_h;
  int          pos_v;
  bit          frame_black;
  bit          seeking;
  start_t      starts                 [$];
  int          start_serial = 0;
  int          frames_seen = 0;
  int          frames_shown = 0;
  int          frames_black = 0;
  bit          frame_all_shown;
  int          lines_enabled = 0;
  bit          window_known = 1'b0;
  realtime     disturbed_at = 0;
  int unsigned pops = 0;
  bit          core_reset_drain = 1'b0;
  int unsigned beats_shown = 0;
  realtime     pop_times              [$];

  // Until the first DE after a raster start, its frame starts are recorded
  // only then, after the core has applied them. An apply that finds no
  // start waits here for one recorded late.
  typedef struct {
    realtime at;
    bit      excused;  // within the sweep window of a reset
  } apply_t;

  apply_t      applies_waiting        [$];

  function automatic void applies_unclaimed();
    foreach (applies_waiting[i]) begin
      check(applies_waiting[i].excused, $sformatf(
            "frame_apply at %0.1f belongs to a raster frame start", applies_waiting[i].at));
    end
    applies_waiting.delete();
  endfunction

  // Word states at an active beat
  typedef enum {
    HEAD_NONE,    // nothing waits, so the FIFO is empty
    HEAD_RECENT,  // pushed too recently to be sure it is visible
    HEAD_FIRST,
    HEAD_NEXT
  } head_e;

  function automatic head_e head_state(realtime at);
    if (pushed.size() == 0) return HEAD_NONE;
    if (pushed[0].pushed_at + 5 * OutPeriod > at) return HEAD_RECENT;
    return pushed[0].word.first ? HEAD_FIRST : HEAD_NEXT;
  endfunction

  // A stop flushes every word up to the end of the first frame after the
  // next start. Words pushed while stopped are kept as stale, and no frame
  // after the start may show one.
  bit                          flush_pending = 1'b0;
  bit                          frame_flushed = 1'b0;
  bit                          collect_stale = 1'b0;
  logic        [GroupBits-1:0] stale_pix               [$];
  int                          stale_frames_left = 0;
  int unsigned                 stale_beats_checked = 0;
  int unsigned                 flushed_beats = 0;
  realtime                     frame_begin_at = 0;
  realtime                     last_frame_at = 0;

  function automatic bit expected_de(frc_raster_t c, int h, int v);
    return (v >= int'(c.v_total) - int'(c.v_active)) && (4 * h < int'(c.h_active));
  endfunction

  function automatic void check_position(sample_t s, frc_raster_t c, int h, int v);
    bit de = expected_de(c, h, v);
    bit hs = (4 * h >= int'(c.h_sync_start)) && (4 * h < int'(c.h_sync_end));
    bit vs = (v >= int'(c.v_sync_start)) && (v < int'(c.v_sync_end));
    cycle_check(s.de == de, $sformatf("DE %0d at h=%0d v=%0d", s.de, 4 * h, v));
    cycle_check(s.hsync == (hs ~^ c.hsync_high), $sformatf(
                "HSYNC %0d at h=%0d v=%0d", s.hsync, 4 * h, v));
    cycle_check(s.vsync == (vs ~^ c.vsync_high), $sformatf(
                "VSYNC %0d at h=%0d v=%0d", s.vsync, 4 * h, v));
    if (!de) cycle_check(s.data == '0, $sformatf("data zero outside DE at h=%0d v=%0d", 4 * h, v));
  endfunction

  // Data of one active beat against the alignment rule
  function automatic void check_beat(sample_t s, bit first_beat);
    head_e state;
    bit    black = (s.data == {GroupPixels{BlackPix}});
    bit    shown;

    if (stale_frames_left > 0) begin
      foreach (stale_pix[i]) begin
        cycle_check(black || s.data != stale_pix[i], $sformatf(
                    "word pushed while stopped shown at v=%0d h=%0d", pos_v, 4 * pos_h));
      end
      stale_beats_checked++;
    end

    if (frame_flushed) begin
      while (pushed.size() != 0 && pushed[0].pushed_at + 5 * OutPeriod <= s.at)
      void'(pushed.pop_front());
      cycle_check(black, $sformatf(
                  "black in the first frame after a stop, v=%0d h=%0d", pos_v, 4 * pos_h));
      flushed_beats++;
      frame_all_shown = 1'b0;
      seeking         = 1'b1;
      return;
    end

    if (frame_black) begin
      cycle_check(black, $sformatf("black after a miss, v=%0d h=%0d", pos_v, 4 * pos_h));
      frame_all_shown = 1'b0;
      return;
    end

    // words a seeking raster has dropped in the meantime
    if (seeking) begin
      while (pushed.size() != 0 && !pushed[0].word.first && pushed[0].pushed_at + 5 * OutPeriod <= s.at)
      void'(pushed.pop_front());
      if (pushed.size() != 0 && pushed[0].word.first) seeking = 1'b0;
    end

    // a word popped just before a flush
    if (grace.size() != 0 && s.at <= grace_until && !black && s.data == grace[0].word.pix) begin
      void'(grace.pop_front());
      return;
    end

    state = head_state(s.at);
    shown = (pushed.size() != 0) && !black && (s.data == pushed[0].word.pix);
    if (first_beat) begin
      case (state)
        HEAD_FIRST: cycle_check(shown, "first word shown at the first beat");
        HEAD_NEXT: cycle_check(black, "black when the head is not a first word");
        HEAD_NONE: cycle_check(black, "black when no word is there at the first beat");
        HEAD_RECENT: cycle_check(shown && pushed[0].word.first || black, "recent head");
        default: ;
      endcase
    end else begin
      case (state)
        HEAD_NEXT: cycle_check(shown, $sformatf("word shown, v=%0d h=%0d", pos_v, 4 * pos_h));
        HEAD_FIRST: cycle_check(black, "black when a first word comes in the frame");
        HEAD_NONE: cycle_check(black, "black when the FIFO runs empty");
        HEAD_RECENT: cycle_check(shown && !pushed[0].word.first || black, "recent head");
        default: ;
      endcase
    end
    if (shown) begin
      beats_shown++;
      void'(pushed.pop_front());
    end else begin
      cycle_check(black, $sformatf("data is a queued word or black, v=%0d h=%0d", pos_v, 4 * pos_h
                  ));
      frame_black     = 1'b1;
      seeking         = 1'b1;
      frame_all_shown = 1'b0;
    end
  endfunction

  function automatic void frame_begins(sample_t s);
    start_t start;
    frames_seen++;
    start.at = s.at;
    start.v_total = int'(cur.v_total);
    start.lines = lines_enabled;
    start.window_known = window_known;
    start.must_apply   = cfg.enable && (s.at - disturbed_at > 150.0) &&
        (s.at - cfg_changed_at > 150.0) && (s.at - sent_at > 150.0);
    start.must_skip = raster_starting;
    raster_starting = 1'b0;
    start.matched = 1'b0;
    foreach (applies_waiting[i]) begin
      if (applies_waiting[i].at >= s.at && applies_waiting[i].at - s.at < ApplyWindow) begin
        start.matched = 1'b1;
        applies_waiting.delete(i);
        break;
      end
    end
    start.serial = start_serial++;
    start.groups = int'(cur.h_total) / 4;
    frame_groups[start.serial] = start.groups;
    // P64 mixes both line lengths for a while after H_TOTAL changes.
    if (frame_groups.exists(start.serial - 1)) begin
      if (frame_groups[start.serial-1] != start.groups) begin
        lengths_mixed_until = s.at + 140.0 * real'(HTotalLong / 4) * OutPeriod;
      end
    end
    starts.push_back(start);
    frame_black     = 1'b0;
    frame_all_shown = 1'b1;
    frame_applied   = 1'b0;
    frame_begin_at  = s.at;
    frame_flushed   = flush_pending;
    flush_pending   = 1'b0;
    if (stale_frames_left > 0) stale_frames_left--;
  endfunction

  int      frame_totals            [$];
  int      frame_final_total       [int];
  int      frame_groups            [int];
  realtime lengths_mixed_until = 0;

  function automatic void frame_ends();
    if (servo_on) frame_totals.push_back(int'(cur.v_total));
    frame_final_total[start_serial-1] = int'(cur.v_total);
    if (frame_all_shown) frames_shown++;
    else frames_black++;
  endfunction

  // active_soon of a frame whose start was applied: low when the line before
  // the first active line begins, high at the first active beat
  bit          frame_applied = 1'b0;
  bit          soon_unchecked = 1'b0;
  realtime     soon_high_checked_at = 0;
  int unsigned soon_lows_checked = 0;
  int unsigned soon_highs_checked = 0;

  function automatic void check_soon_at_line(sample_t s);
    int first_active = int'(cur.v_total) - int'(cur.v_active);
    if (pos_h != 0 || !frame_applied || soon_unchecked) return;
    if (pos_v == first_active - 1) begin
      cycle_check(!active_soon, $sformatf("active_soon low at the start of line %0d", pos_v));
      soon_lows_checked++;
    end else if (pos_v == first_active) begin
      cycle_check(active_soon, "active_soon high at the first active beat");
      soon_highs_checked++;
      soon_high_checked_at = s.at;
    end
  endfunction

  // Walks the sample of one running cycle and moves the position on
  // A release sampled at one clk_out edge met the raster in the cycle shown
  // by the next sample, so it is judged there. It is taken while two
  // blanking lines remain under both totals.
  bit          release_pending = 1'b0;
  int          release_value;
  int unsigned releases_taken = 0;
  int unsigned releases_ignored = 0;

  int          frame_release          [int];
  int unsigned releases_changed = 0;

  function automatic void apply_release(sample_t s);
    if (release_pending) begin
      int lead = pos_v + 2 + int'(cur.v_active);
      frame_release[start_serial-1] = release_value;
      if (lead <= int'(cur.v_total) && lead <= release_value) begin
        cur.v_total = VTimeBits'(release_value);
        if (starts.size() != 0) starts[starts.size()-1].v_total = release_value;
        releases_taken++;
      end else begin
        releases_ignored++;
        if (release_value != int'(cur.v_total)) releases_changed++;
      end
    end
    release_pending = s.release_seen;
    release_value   = s.release_total;
  endfunction

  // Configurations as they reach the raster. One sampled at a clk_out edge
  // met the raster in the cycle of the next sample, like a release.
  frc_raster_t raster_arrived;
  bit          arrival_pending = 1'b0;
  frc_raster_t arrival_cfg;
  int unsigned arrivals = 0;
  int          arrival_to_end = 0;  // cycles left in the frame, -1 while stopped
  int unsigned arrivals_at_end = 0;
  int unsigned model_stops = 0;

  initial raster_arrived = '{hsync_high: 1'b1, vsync_high: 1'b1, default: '0};

  function automatic int cycles_to_end();
    int groups = int'(cur.h_total) / 4;
    return (int'(cur.v_total) - 1 - pos_v) * groups + groups - 1 - pos_h;
  endfunction

  function automatic void step_running(sample_t s);
    if (arrival_pending) begin
      raster_arrived = arrival_cfg;
      arrival_to_end = cycles_to_end();
      if (arrival_to_end == 0) arrivals_at_end++;
      arrivals++;
    end
    arrival_pending = s.cfg_seen;
    arrival_cfg     = s.cfg;
    if (pos_h == 0) begin
      if (cfg.enable) lines_enabled++;
      if (lines_enabled >= 67) window_known = 1'b1;
      if (pos_v == 0) frame_begins(s);
    end
    check_position(s, cur, pos_h, pos_v);
    check_soon_at_line(s);
    if (s.de) begin
      check_beat(s, (pos_h == 0) && (pos_v == int'(cur.v_total) - int'(cur.v_active)));
    end
    apply_release(s);
    pos_h++;
    if (pos_h == int'(cur.h_total) / 4) begin
      pos_h = 0;
      pos_v++;
      if (pos_v == int'(cur.v_total)) begin
        pos_v = 0;
        frame_ends();
        cur = raster_arrived;
        if (!cur.enable) begin
          model_stops++;
          flush_pending = 1'b1;
          collect_stale = 1'b1;
          last_frame_at = frame_begin_at;
          stale_pix.delete();
          synced        = 1'b0;
          stopped_hsync = !cur.hsync_high;
          stopped_vsync = !cur.vsync_high;
          stopped_at    = s.at;
          history.delete();
        end
      end
    end
  endfunction

  // While stopped, samples wait until the first DE shows where the start was
  function automatic void step_stopped(sample_t s);
    int first_active;
    int start;
    history.push_back(s);
    if (!s.de) begin
      if (history.size() > 4000) begin
        cycle_check(!raster_next.enable, "raster starts once enabled");
        void'(history.pop_front());
      end
      return;
    end
    cycle_check(raster_next.enable, "DE only after an enabled configuration");
    cur          = raster_next;
    first_active = (int'(cur.v_total) - int'(cur.v_active)) * int'(cur.h_total) / 4;
    start        = history.size() - 1 - first_active;
    check(start >= 0, "blanking before the first DE is complete");
    if (start < 0) start = 0;
    for (int i = 0; i < start; i++) begin
      cycle_check(
          !history[i].de && history[i].hsync == stopped_hsync &&
                  history[i].vsync == stopped_vsync && history[i].data == '0,
          "outputs inactive while stopped");
    end
    check(history[start].at - stopped_at < 16 * OutPeriod, $sformatf(
          "raster starts %0.1f ns after it was allowed to", history[start].at - stopped_at));
    raster_starting   = 1'b1;
    collect_stale     = 1'b0;
    stale_frames_left = 4;
    $display("%0t: raster starts %0.1f ns after it was allowed to", $time,
             history[start].at - stopped_at);
    synced      = 1'b1;
    pos_h       = 0;
    pos_v       = 0;
    frame_black = 1'b0;
    seeking     = 1'b0;
    for (int i = start; i < history.size(); i++) step_running(history[i]);
    history.delete();
    applies_unclaimed();
  endfunction

  always @(posedge clk_out) begin
    sample_t s;
    s.at            = $realtime;
    s.de            = vid_de;
    s.hsync         = vid_hsync;
    s.vsync         = vid_vsync;
    s.data          = vid_data;
    s.release_seen  = dut.release_arrive;
    s.release_total = int'(dut.release_recv);
    s.cfg_seen      = dut.raster_arrive;
    s.cfg           = dut.raster_recv;
    // Until the output half follows a core reset, it pops words from before it.
    if (core_reset_drain) begin
      if (!dut.u_word_fifo.rd_rst_n) core_reset_drain = 1'b0;
    end else if (dut.u_word_fifo.rd_valid_o && dut.u_word_fifo.rd_ready_i) begin
      pops++;
      pop_times.push_back($realtime);
      if (pop_times.size() > 16) void'(pop_times.pop_front());
    end
    if (!rst_out_n) begin
      cycle_check(!vid_de && !vid_hsync && !vid_vsync && vid_data == '0,
                  "outputs low in output reset");
    end else if (synced) begin
      step_running(s);
    end else begin
      if (raster_next.enable && stopped_at < sent_at) stopped_at = sent_at;
      // one sampled in the last cycle before the stop meets the stopped raster
      if (arrival_pending) begin
        raster_arrived = arrival_cfg;
        arrival_to_end = -1;
        arrivals++;
      end
      if (s.cfg_seen) begin
        raster_arrived = s.cfg;
        arrival_to_end = -1;
        arrivals++;
      end
      arrival_pending = 1'b0;
      step_stopped(s);
    end
  end

  // Reset of either domain: what the crossings held is gone. After a core
  // reset the raster can still show the words popped until the output half
  // of the word FIFO follows it.
  function automatic void flush_words(int words, int periods);
    grace.delete();
    for (int i = 0; i < words && i < pushed.size(); i++) grace.push_back(pushed[i]);
    grace_until = $realtime + periods * OutPeriod;
    pushed.delete();
  endfunction

  always @(negedge rst_n) begin
    flush_words(6, 7);
    core_reset_drain = 1'b1;
    disturbed_at  = $realtime;
    lines_enabled = 0;
    window_known  = 1'b0;
    starts.delete();
    applies_unclaimed();
  end

  always @(negedge rst_out_n) begin
    flush_words(2, 3);
    disturbed_at           = $realtime;
    lines_enabled          = 0;
    synced                 = 1'b0;
    stopped_hsync          = 1'b0;
    stopped_vsync          = 1'b0;
    stopped_at             = $realtime;
    raster_next            = '0;
    raster_next.hsync_high = 1'b1;
    raster_next.vsync_high = 1'b1;
    raster_arrived         = raster_next;
    arrival_pending        = 1'b0;
    flush_pending          = 1'b0;
    frame_flushed          = 1'b0;
    collect_stale          = 1'b0;
    stale_frames_left      = 0;
    history.delete();
    applies_unclaimed();
  end

  always @(posedge rst_out_n) begin
    stopped_at = $realtime;
  end

  always @(negedge cfg.enable) begin
    lines_enabled = 0;
  end

  // ==========================================================================
  // Core side checks
  // ==========================================================================
  frc_time_t now_expected;
  bit        now_known = 1'b0;
  frc_time_t apply_now;
  bit        apply_seen = 1'b0;
  int        apply_serial;
  bit        last_known = 1'b0;
  int        last_serial;
  frc_time_t last_stamp;
  int        last_v_total;

  typedef struct {
    int        serial;
    frc_time_t length;
    bit        zero_ok;
    bit        known;
    bit        saturated_ok;
    int        lines;
    int        groups;
  } length_wait_t;

  // P64 after a window of 2^24 cycles or more
  localparam longint PeriodMax = (longint'(1) << 24) - 1;

  realtime      saturated_until = 0;
  int unsigned  lengths_saturated = 0;

  length_wait_t length_waits          [$];

  always @(posedge clk) begin
    // a frame cut short by a reset never ends, and its length is not judged
    while (length_waits.size() != 0 && !frame_final_total.exists(
        length_waits[0].serial
    ) && length_waits[0].serial < start_serial - 2)
    void'(length_waits.pop_front());
    while (length_waits.size() != 0 && frame_final_total.exists(
        length_waits[0].serial
    )) begin
      automatic length_wait_t w = length_waits.pop_front();
      automatic int total = frame_final_total[w.serial];
      automatic bit saturated;
      automatic bit ok;
      if (frame_release.exists(w.serial)) total = frame_release[w.serial];
      saturated = w.length == frc_time_t'((longint'(total) * PeriodMax) >> 6);
      ok = length_ok(w.length, total, w.groups, w.zero_ok, w.known);
      check(ok || (w.saturated_ok && saturated), $sformatf(
            "E(n) = %0d for V = %0d after %0d lines", w.length, total, w.lines));
      if (saturated) lengths_saturated++;
      lengths_checked++;
    end
    if (!rst_n) length_waits.delete();
  end
  int unsigned applies = 0;
  int unsigned lengths_checked = 0;
  int unsigned periods_checked = 0;
  int unsigned pushes_before;
  int unsigned lengths_nonzero = 0;
  int unsigned skips_checked = 0;
  int unsigned lows_seen = 0;
  int          lock_events = 0;
  int          unlock_events = 0;
  int          loss_events = 0;
  bit          servo_on = 1'b0;
  int unsigned highs_seen = 0;

  function automatic int frame_cycles_low(int v_total, int groups);
    return $floor(v_total * groups * OutPeriod / CorePeriod);
  endfunction

  // The synchronizer model takes a line or frame start one cycle late at
  // random, so a measured interval may be one cycle shorter or longer than
  // the clocks alone allow.
  function automatic bit length_ok(frc_time_t length, int v_total, int groups, bit zero_ok,
                                   bit known_ok);
    longint window_low = longint'($floor(64.0 * groups * OutPeriod / CorePeriod));
    bit ok = 1'b0;
    if (zero_ok && length == 0) ok = 1'b1;
    if (known_ok) begin
      for (longint p = window_low - 1; p <= window_low + 2; p++) begin
        if (length == frc_time_t'((longint'(v_total) * p) >> 6)) ok = 1'b1;
      end
    end
    return ok;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      now_known  = 1'b0;
      apply_seen = 1'b0;
      last_known = 1'b0;
      cycle_check(!frame_apply && !frame_start, "no frame start in core reset");
    end else begin
      // timebase
      if (now_known) cycle_check(now == now_expected, "timebase counts every cycle");
      else cycle_check(now == 0, "timebase is zero in the first cycle after reset");
      now_expected = now + 1;
      now_known    = 1'b1;

      // events
      begin
        automatic frc_events_t timing_events = events;
        timing_events[FRC_EV_SERVO_LOCK]   = '0;
        timing_events[FRC_EV_SERVO_UNLOCK] = '0;
        timing_events[FRC_EV_INPUT_LOSS]   = '0;
        cycle_check(
            timing_events == frc_events_t'(frame_apply) << (EventIncBits * FRC_EV_OUT_FRAME),
            "events carry OUT_FRAME on frame_apply only");
        cycle_check(events[FRC_EV_VRR_INSERT] == '0, "no VRR_INSERT in the television build");
        lock_events += int'(events[FRC_EV_SERVO_LOCK]);
        unlock_events += int'(events[FRC_EV_SERVO_UNLOCK]);
        loss_events += int'(events[FRC_EV_INPUT_LOSS]);
        if (!servo_on) begin
          cycle_check(events[FRC_EV_SERVO_LOCK] == '0 && events[FRC_EV_INPUT_LOSS] == '0,
                      "no servo event while the servo is off");
        end
      end

      // frame start follows frame apply
      cycle_check(frame_start == apply_seen, "frame_start one cycle after frame_apply");
      if (frame_start) begin
        automatic start_t match;
        automatic bit     found = 1'b0;
        cycle_check(frame_stamp == apply_now, "frame_stamp is the timebase at frame_apply");
        foreach (starts[i]) begin
          if (starts[i].serial == apply_serial) begin
            match = starts[i];
            found = 1'b1;
          end
        end
        if (found) begin
          automatic bit known = match.window_known || match.lines >= 67;
          automatic bit zero_ok = !match.window_known && match.lines <= 66;
          // E(n) is judged once the frame has ended, with the total it ran
          if ($realtime >= lengths_mixed_until) begin
            length_waits.push_back('{serial: match.serial, length: frame_length,
                                   zero_ok: zero_ok, known: known,
                                   saturated_ok: $realtime < saturated_until, lines: match.lines,
                                   groups: match.groups});
          end
          if (frame_length != 0) lengths_nonzero++;
          if (last_known && match.serial == last_serial + 1) begin
            automatic longint delta = longint'(frame_stamp - last_stamp);
            automatic int last_total = last_v_total;
            automatic int low;
            if (frame_final_total.exists(last_serial)) last_total = frame_final_total[last_serial];
            low = frame_cycles_low(last_total, frame_groups[last_serial]);
            check(delta >= low - 1 && delta <= low + 2, $sformatf(
                  "frame period %0d cycles, expected %0d to %0d", delta, low - 1, low + 2));
            periods_checked++;
          end
          last_known   = 1'b1;
          last_serial  = match.serial;
          last_stamp   = frame_stamp;
          last_v_total = match.v_total;
        end
      end
      apply_seen = frame_apply;

      // every frame_apply matches one raster frame start
      if (frame_apply) begin
        automatic bit found = 1'b0;
        applies++;
        apply_now = now;
        cycle_check(cfg.enable, "frame_apply only while enabled");
        foreach (starts[i]) begin
          if (!found && !starts[i].matched && $realtime - starts[i].at < ApplyWindow) begin
            starts[i].matched = 1'b1;
            apply_serial      = starts[i].serial;
            found             = 1'b1;
            if (starts[i].serial == start_serial - 1) frame_applied = 1'b1;
          end
        end
        if (!found && !synced) begin
          applies_waiting.push_back(
              '{at: $realtime, excused: $realtime - swept_start_at < ApplyWindow});
        end else begin
          check(found || $realtime - swept_start_at < ApplyWindow,
                "frame_apply belongs to a raster frame start");
        end
      end
      while (starts.size() != 0 && $realtime - starts[0].at >= ApplyWindow) begin
        check(starts[0].matched || !starts[0].must_apply ||
                  (out_reset_at >= starts[0].at && out_reset_at - starts[0].at < 15.0), $sformatf(
              "raster frame start at %0.1f reached the core", starts[0].at));
        if (starts[0].must_skip) begin
          check(!starts[0].matched, "first frame start after the raster starts is ignored");
          skips_checked++;
        end
        void'(starts.pop_front());
      end

      // word level as seen from the write side
      begin
        automatic int occupancy = int'(pushes_before) - int'(pops);
        automatic int recent = 0;
        foreach (pop_times[i]) if ($realtime - pop_times[i] < 12.0) recent++;
        if (rst_out_n && $realtime - disturbed_at > 30.0) begin
          if (word_low)
            cycle_check(occupancy < 16, $sformatf("word_low with %0d words", occupancy));
          if (occupancy + recent < 16)
            cycle_check(word_low, $sformatf("word_low missing with %0d words", occupancy));
          if (word_low) lows_seen++;
          else highs_seen++;
        end
      end
    end
    pushes_before = pushes;
    if (!rst_n || out_reset_edges > 4) begin
      cycle_check(!word_ready, "no word taken while a domain is in reset");
    end
  end

  always @(negedge rst_n) begin
    pushes = 0;
    pops   = 0;
    pop_times.delete();
  end

  // active_soon rises within a few cycles of the start of the line before
  // the first active line, and falls only at a frame start or through a
  // reset, so the last frame before a disable has it as well.
  logic        soon_before = 1'b0;
  realtime     reset_at = 0;
  int unsigned soon_rises_checked = 0;
  bit          soon_at_start = 1'b0;
  int unsigned soon_starts_checked = 0;
  realtime     soon_rise_checked_at = 0;

  always @(negedge rst_n or negedge rst_out_n) reset_at = $realtime;

  // Word crossing live level
  realtime release_at = 0;

  always @(posedge rst_n or posedge rst_out_n) release_at = $realtime;

  always @(posedge clk) begin
    if (!rst_n || out_reset_edges > 4) begin
      cycle_check(!word_live, "word_live high while a domain is in reset");
    end else if (rst_out_n && $realtime - release_at > 30.0) begin
      cycle_check(word_live, "word_live low after both resets ended");
    end
  end

  always @(posedge clk) begin
    bit settled;
    settled = rst_n && rst_out_n && synced && $realtime - reset_at > 30.0;
    if (active_soon && !soon_before && settled && !soon_unchecked) begin
      cycle_check(pos_v == int'(cur.v_total) - int'(cur.v_active) - 1 && pos_h < 8, $sformatf(
                  "active_soon rises at v=%0d h=%0d", pos_v, 4 * pos_h));
      soon_rises_checked++;
      soon_rise_checked_at = $realtime;
    end
    if (!active_soon && soon_before) begin
      cycle_check(frame_start || !rst_n || $realtime - reset_at < 30.0,
                  "active_soon falls only at a frame start");
    end
    if (frame_start && soon_at_start) begin
      cycle_check(active_soon, "active_soon high at a frame start after one blanking line");
      soon_starts_checked++;
    end
    soon_before = active_soon;
  end

  // The test line of 32 core cycles is shorter than the lead of active_near,
  // so active_near must rise together with active_soon and never without it.
  // On a line of more than 35 cycles it rises 32 cycles before the next line
  // start is expected, which is the line period less 34 cycles after
  // active_soon, within a cycle of synchronizer jitter either way.
  logic        near_before = 1'b0;
  logic        soon_seen_near = 1'b0;
  longint      core_cycle = 0;
  longint      soon_rose_at = 0;
  int unsigned near_rises_checked = 0;
  int unsigned near_late_checked = 0;
  realtime     near_late_checked_at = 0;

  always @(posedge clk) begin
    real line_cycles;
    bit  long_line;
    line_cycles = real'(int'(cur.h_total) / 4) * OutPeriod / CorePeriod;
    long_line   = line_cycles > 35.0;
    core_cycle++;
    cycle_check(!active_near || active_soon, "active_near only while active_soon is high");
    if (active_soon && !soon_seen_near) soon_rose_at = core_cycle;
    if (active_near && !near_before) begin
      if (long_line) begin
        automatic longint delay = core_cycle - soon_rose_at;
        automatic longint earliest = longint'($floor(line_cycles)) - 35;
        automatic longint latest = longint'($ceil(line_cycles)) - 33;
        cycle_check(soon_seen_near && delay >= earliest && delay <= latest, $sformatf(
                    "active_near rises %0d cycles after active_soon on a line of %0.1f cycles",
                    delay,
                    line_cycles
                    ));
        near_late_checked++;
        near_late_checked_at = $realtime;
      end else begin
        cycle_check(!soon_seen_near, "active_near rises with active_soon on a short line");
      end
      near_rises_checked++;
    end
    if (active_soon && !soon_seen_near) begin
      if (long_line) cycle_check(!active_near, "active_near after active_soon on a long line");
      else cycle_check(active_near, "active_soon rises with active_near on a short line");
    end
    near_before    = active_near;
    soon_seen_near = active_soon;
  end

  always @(negedge rst_out_n) begin
    pushes = 0;
    pops   = 0;
    pop_times.delete();
  end

  // The frame timer counts line starts from the frame start, so after the
  // line start of raster line k of a frame whose start was accepted its count
  // is k. The raster line of every line start sent is queued in clk_out and
  // taken off in the core as each one arrives.
  localparam int CountSaturated = (1 << VTimeBits) - 1;

  int          sent_lines              [$];
  longint      accept_cycle = -100;
  longint      line0_cycle = -100;
  bit          frame_counted = 1'b0;
  bit          count_due = 1'b0;
  int          count_expected;
  int          count_line;
  realtime     count_flushed_at = 0;
  int unsigned line_counts_checked = 0;
  int unsigned line_counts_wrong = 0;

  always @(posedge clk_out) begin
    if (rst_out_n && dut.line_pulse) sent_lines.push_back(int'(dut.u_raster.line_q));
  end

  always @(negedge rst_n or negedge rst_out_n) begin
    sent_lines.delete();
    count_flushed_at = $realtime;
  end

  always @(posedge clk) begin
    if (!rst_n || !rst_out_n || $realtime - count_flushed_at < 60.0) begin
      count_due     = 1'b0;
      frame_counted = 1'b0;
    end else begin
      if (count_due) begin
        cycle_check(int'(dut.u_frame_timer.line_count_q) == count_expected, $sformatf(
                    "line start of raster line %0d counted as line %0d",
                    count_line,
                    dut.u_frame_timer.line_count_q
                    ));
        if (int'(dut.u_frame_timer.line_count_q) != count_expected) line_counts_wrong++;
        line_counts_checked++;
        count_due = 1'b0;
      end
      if (dut.u_frame_timer.accept_o) accept_cycle = core_cycle;
      if (dut.line_arrive) begin
        cycle_check(sent_lines.size() != 0, "line start arrives after one was sent");
        if (sent_lines.size() != 0) begin
          count_line = sent_lines.pop_front();
          if (count_line == 0) begin
            line0_cycle   = core_cycle;
            frame_counted = 1'b0;
          end
        end
      end
      // an accept up to two cycles either side of the line 0 arrival
      if (!frame_counted && core_cycle - line0_cycle <= 2 && core_cycle - accept_cycle <= 4 &&
          accept_cycle - line0_cycle <= 2) begin
        frame_counted = 1'b1;
      end
      if (dut.line_arrive && frame_counted && count_line < CountSaturated) begin
        count_due      = 1'b1;
        count_expected = count_line;
      end
    end
  end

  // ==========================================================================
  // Stimulus tasks
  // ==========================================================================
  // A frame start taken while the sent configuration is cleared would give
  // a frame length of zero.
  int starts_without_raster = 0;

  always @(posedge clk) begin
    if (rst_n && (dut.u_frame_timer.accept || dut.u_frame_timer.restart) &&
        dut.u_frame_timer.sent_q.v_total == '0) begin
      starts_without_raster++;
    end
  end

  task automatic core_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_frames(int count);
    int target = frames_seen + count;
    while (frames_seen < target) @(negedge clk);
  endtask

  // Wait for the raster to reach a line of the current frame
  task automatic wait_line(int line);
    while (!(synced && pos_v == line)) @(negedge clk);
  endtask

  task automatic set_shadow(frc_cfg_t value);
    @(negedge clk);
    shadow = value;
  endtask

  function automatic frc_cfg_t small_cfg(bit enable, int v_total, bit hsync_high, bit vsync_high);
    return make_cfg(enable, Width, Height, HTotal, 72, 84, v_total, 2, 4, hsync_high, vsync_high);
  endfunction

  function automatic frc_cfg_t blanking_one_cfg();
    return make_cfg(1, Width, Height, HTotal, 72, 84, Height + 1, 0, 1, 1, 1);
  endfunction

  // Servo for a source at half the output rate, with the gains of the first run
  function automatic frc_cfg_t with_servo(frc_cfg_t value, int trim, longint offset);
    real line_cycles = real'(Groups) * OutPeriod / CorePeriod;
    value.servo.enable        = 1'b1;
    value.servo.ratio_n       = 4'd1;
    value.servo.ratio_m       = 4'd2;
    value.servo.trim          = 8'(trim);
    value.servo.boost         = 3'd4;
    value.servo.kp            = 16'(longint'(16777216.0 / 16.0 / line_cycles));
    value.servo.ki            = 16'(longint'(268435456.0 / 256.0 / (2.0 * line_cycles)));
    value.servo.offset        = 32'(offset);
    value.servo.lock_thresh   = 16'(longint'(line_cycles));
    value.servo.unlock_thresh = 16'(longint'(5.0 * line_cycles));
    return value;
  endfunction

  task automatic servo_off();
    wait_line(3);
    set_shadow(small_cfg(1, 22, 1, 1));
    wait_frames(3);
    servo_on = 1'b0;
    wait_frames(3);
  endtask

  task automatic expect_frames_shown(int count, string what);
    int shown_before = frames_shown;
    wait_frames(count);
    check(frames_shown - shown_before >= count - 2, $sformatf(
          "%s: %0d of %0d frames shown whole", what, frames_shown - shown_before, count));
  endtask

  task automatic expect_black_frame(string what);
    int black_before = frames_black;
    wait_frames(3);
    check(frames_black > black_before, $sformatf("%s: a frame was blacked", what));
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    word_valid = 1'b0;
    word       = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk_out);
    rst_out_n = 1'b1;
    core_cycles(20);

    $display("%0t: nothing is sent while disabled, so the raster stays stopped", $time);
    core_cycles(2000);
    check(!synced && history.size() > 1000, "raster stays stopped until enabled");

    $display("%0t: start with both syncs high and show frames", $time);
    set_shadow(small_cfg(1, 22, 1, 1));
    expect_frames_shown(8, "enabled raster");

    $display("%0t: vertical total and polarity change at a frame boundary", $time);
    wait_line(3);
    set_shadow(small_cfg(1, 26, 0, 0));
    expect_frames_shown(5, "vertical total 26, syncs low");
    wait_line(3);
    set_shadow(small_cfg(1, 22, 1, 0));
    expect_frames_shown(4, "vertical total 22, HSYNC high, VSYNC low");

    $display("%0t: first word late: that frame is black and the raster realigns", $time);
    wait_line(1);
    late_frame  = src_frame + 2;
    late_cycles = 400;
    expect_black_frame("first word after the first active beat");
    expect_frames_shown(4, "after a late first word");

    $display("%0t: frame without a first word", $time);
    wait_line(1);
    nofirst_frame = src_frame + 2;
    expect_black_frame("frame without a first word");
    expect_frames_shown(4, "after a frame without a first word");

    $display("%0t: words stop in mid-frame", $time);
    wait_line(1);
    stall_frame  = src_frame + 2;
    stall_index  = 100;
    stall_cycles = 300;
    expect_black_frame("words stop in mid-frame");
    expect_frames_shown(4, "after a stall");

    $display("%0t: stray words ahead of a first word", $time);
    wait_line(1);
    stray_frame = src_frame + 2;
    stray_words = 5;
    expect_black_frame("stray words before a first word");
    expect_frames_shown(4, "after stray words");

    $display("%0t: a first word in mid-frame", $time);
    wait_line(1);
    inject_frame = src_frame + 2;
    inject_index = 60;
    expect_black_frame("first word in mid-frame");
    expect_frames_shown(4, "after a first word in mid-frame");

    $display("%0t: disable stops the raster at a frame end, enable starts it again", $time);
    wait_line(3);
    set_shadow(small_cfg(0, 22, 1, 0));
    core_cycles(4000);
    check(!synced, "raster stopped after ENABLE was cleared");
    set_shadow(small_cfg(1, 22, 1, 0));
    expect_frames_shown(6, "enabled again");

    $display("%0t: core reset alone in mid-frame, with a frame offered from inside it", $time);
    wait_line(10);
    probe_armed = 1'b1;
    probe_frame = 1000;
    rst_n       = 1'b0;
    core_cycles(20);
    check(word_valid && !word_ready, "word held off during core reset");
    rst_n = 1'b1;
    // A crossing takes transfers again within seven cycles of each clock
    // after the later release, and clk_out is the slower clock here.
    begin
      automatic int waited = 0;
      automatic int limit = int'($ceil(7.0 * OutPeriod / CorePeriod));
      while (!word_ready && waited < 20) begin
        @(negedge clk);
        waited++;
      end
      check(word_ready && waited <= limit, $sformatf(
            "word offered through the reset taken %0d cycles after it, limit %0d", waited, limit));
    end
    probe_armed = 1'b0;
    wait_frames(1);
    check(synced, "raster keeps its timing through a core reset");
    begin
      automatic int shown_before = frames_shown;
      wait_frames(3);
      check(frames_shown > shown_before,
            "frame pushed from the first cycle after a core reset shown");
    end

    $display("%0t: disabled after the reset: the raster keeps the old timing", $time);
    wait_frames(2);
    check(synced && cur.v_total == 22, "old timing kept while the core is disabled");
    wait_line(2);
    set_shadow(small_cfg(1, 24, 1, 1));
    wait_frames(2);
    check(cur.v_total == 24, "new timing taken at a frame start after enable");
    expect_frames_shown(6, "after core reset");

    $display("%0t: output reset alone in mid-frame", $time);
    wait_line(12);
    @(negedge clk_out);
    rst_out_n = 1'b0;
    repeat (12) @(negedge clk_out);
    check(!word_ready, "no word taken during output reset");
    rst_out_n = 1'b1;
    begin
      automatic int waited = 0;
      while (!synced && waited < 2000) begin
        @(negedge clk);
        waited++;
      end
      check(synced, "raster restarts after the output reset");
    end
    wait_frames(3);
    expect_frames_shown(6, "after output reset");

    $display("%0t: output reset held long, then released with words waiting", $time);
    wait_line(5);
    @(negedge clk_out);
    rst_out_n = 1'b0;
    core_cycles(500);
    rst_out_n = 1'b1;
    wait_frames(4);
    expect_frames_shown(4, "after a long output reset");

    // The line start crossing and the link reset resolve the reset through
    // their own synchronizers, so a frame start in flight can arrive in either
    // order against the link reset.
    $display("%0t: output resets swept over the core cycles after a frame start", $time);
    // A start sent just before the reset may arrive or be lost, and the
    // raster's samples of it may be cut off by the reset.
    for (int step = 0; step < SweptResets; step++) begin
      automatic int waited = 0;
      do @(posedge clk_out); while (!(dut.frame_pulse && dut.line_ready));
      swept_start_at = $realtime;
      /* verilator lint_off ZERODLY */
      #(real'(step) * 0.25);
      /* verilator lint_on ZERODLY */
      rst_out_n = 1'b0;
      repeat (12) @(negedge clk_out);
      rst_out_n = 1'b1;
      while (!synced && waited < 2000) begin
        @(negedge clk);
        waited++;
      end
      check(synced, "raster restarts after an output reset that follows a frame start");
      wait_frames(2);
    end
    check(starts_without_raster == 0, $sformatf(
          "%0d frame starts taken after the link reset cleared the raster configuration",
          starts_without_raster));
    expect_frames_shown(6, "after the swept output resets");

    $display("%0t: lock servo with a source at half the output rate", $time);
    begin
      automatic frc_cfg_t value = small_cfg(1, 22, 1, 1);
      automatic real      line_cycles = real'(Groups) * OutPeriod / CorePeriod;
      automatic int       frame_cycles = int'(22.0 * line_cycles);
      automatic int       totals_before;
      source_period             = 2 * frame_cycles + 7;
      value.servo.enable        = 1'b1;
      value.servo.ratio_n       = 4'd1;
      value.servo.ratio_m       = 4'd2;
      value.servo.trim          = 8'd2;
      value.servo.boost         = 3'd4;
      value.servo.kp            = 16'(longint'(16777216.0 / 16.0 / line_cycles));
      value.servo.ki            = 16'(longint'(268435456.0 / 256.0 / (2.0 * line_cycles)));
      value.servo.offset        = 32'(source_period + 2 * frame_cycles);
      value.servo.lock_thresh   = 16'(longint'(line_cycles));
      value.servo.unlock_thresh = 16'(longint'(5.0 * line_cycles));
      source_on                 = 1'b1;
      wait_line(3);
      set_shadow(value);
      servo_on = 1'b1;
      wait_frames(80);
      check(lock_events == 1 && lock_status.locked, $sformatf(
            "servo locked (%0d lock events)", lock_events));
      check(releases_taken >= 70 && releases_ignored == 0, $sformatf(
            "%0d releases taken, %0d ignored", releases_taken, releases_ignored));
      foreach (frame_totals[i]) begin
        check(frame_totals[i] >= 20 && frame_totals[i] <= 24, $sformatf(
              "servo frame of %0d lines within the trim of 2", frame_totals[i]));
      end
      check(frame_totals.size() >= 75, $sformatf("%0d servo frames", frame_totals.size()));
      begin
        automatic int changed = 0;
        foreach (frame_totals[i]) if (frame_totals[i] != 22) changed++;
        check(changed >= 5, $sformatf("%0d servo frames off the nominal total", changed));
        $display("%0d of %0d servo frames off the nominal total, %0d releases taken", changed,
                 frame_totals.size(), releases_taken);
      end

      $display("%0t: the source stops", $time);
      source_on = 1'b0;
      wait_frames(8);
      check(loss_events == 1, $sformatf("INPUT_LOSS counted %0d times", loss_events));
      check(unlock_events == 1 && !lock_status.locked, "lock lost with the source");
      totals_before = frame_totals.size();
      wait_frames(4);
      for (int i = totals_before; i < frame_totals.size(); i++) begin
        check(frame_totals[i] == 22, $sformatf("free-running frame of %0d lines", frame_totals[i]));
      end

      $display("%0t: servo off", $time);
      servo_off();
    end

    // Every target is removed unmeasured, so the frames keep V_TOTAL.
    $display("%0t: servo offset one frame short of the listing delay", $time);
    begin
      automatic int frame_cycles = int'(22.0 * real'(Groups) * OutPeriod / CorePeriod);
      automatic int locks_before = lock_events;
      automatic int taken_before = releases_taken;
      source_period = 2 * frame_cycles + 7;
      source_on     = 1'b1;
      wait_line(3);
      set_shadow(with_servo(small_cfg(1, 22, 1, 1), 2, source_period - frame_cycles));
      servo_on = 1'b1;
      frame_totals.delete();
      wait_frames(24);
      check(lock_events == locks_before && !lock_status.locked && lock_status.error == 0,
            "no measurement is made from late targets");
      foreach (frame_totals[i]) begin
        check(frame_totals[i] == 22, $sformatf(
              "frame of %0d lines with late targets", frame_totals[i]));
      end
      check(frame_totals.size() >= 20 && releases_taken - taken_before >= 20, $sformatf(
            "%0d frames and %0d releases with late targets",
            frame_totals.size(),
            releases_taken - taken_before
            ));
      servo_off();
    end

    $display("%0t: one blanking line, so active_soon is high at every frame start", $time);
    begin
      automatic int checked_before;
      wait_line(3);
      set_shadow(blanking_one_cfg());
      wait_frames(3);
      checked_before = soon_starts_checked;
      soon_at_start  = 1'b1;
      wait_frames(8);
      soon_at_start = 1'b0;
      check(soon_starts_checked - checked_before >= 6, $sformatf(
            "active_soon checked at %0d frame starts", soon_starts_checked - checked_before));
    end

    // A release can only arrive after line 0, which leaves fewer than two
    // blanking lines, so the raster ignores every one and keeps 17 lines.
    // Outside the raster rules active_soon follows the commanded total, so
    // it is not judged here.
    $display("%0t: servo on one blanking line, every release too late", $time);
    begin
      automatic int frame_cycles = int'(17.0 * real'(Groups) * OutPeriod / CorePeriod);
      automatic int taken_before = releases_taken;
      automatic int ignored_before = releases_ignored;
      automatic int changed_before = releases_changed;
      source_period  = 2 * frame_cycles + 7;
      soon_unchecked = 1'b1;
      wait_line(3);
      set_shadow(with_servo(blanking_one_cfg(), 1, source_period + 2 * frame_cycles));
      servo_on = 1'b1;
      frame_totals.delete();
      wait_frames(40);
      check(releases_taken == taken_before && releases_ignored - ignored_before >= 30, $sformatf(
            "releases on one blanking line: %0d taken, %0d ignored",
            releases_taken - taken_before,
            releases_ignored - ignored_before
            ));
      check(releases_changed > changed_before, $sformatf(
            "%0d ignored releases commanded another total", releases_changed - changed_before));
      foreach (frame_totals[i]) begin
        check(frame_totals[i] == 17, $sformatf(
              "frame of %0d lines with late releases", frame_totals[i]));
      end
      servo_off();
      source_on      = 1'b0;
      soon_unchecked = 1'b0;
      expect_frames_shown(4, "after late releases");
    end

    $display("%0t: lines of %0d pixels, so active_near rises after active_soon", $time, HTotalLong);
    begin
      automatic int checked_before = near_late_checked;
      wait_line(3);
      set_shadow(make_cfg(1, Width, Height, HTotalLong, 72, 84, 22, 2, 4, 1, 1));
      wait_frames(3);
      expect_frames_shown(10, "long lines");
      check(near_late_checked - checked_before >= 8, $sformatf(
            "active_near checked on %0d long lines", near_late_checked - checked_before));
      wait_line(3);
      set_shadow(small_cfg(1, 22, 1, 1));
      expect_frames_shown(4, "short lines again");
    end

    // The frame that takes the cleared ENABLE is the last one. Its words are
    // held until after the raster has stopped, so it is black, and the
    // raster must drop them instead of showing them after the next enable.
    $display("%0t: last frame before a disable, its words held past the stop", $time);
    begin
      automatic frc_cfg_t long_cfg = make_cfg(1, Width, Height, HTotalLong, 72, 84, 22, 2, 4, 1, 1);
      automatic frc_cfg_t stop_cfg = long_cfg;
      automatic int flushed_before;
      stop_cfg.enable        = 1'b0;
      stop_cfg.raster.enable = 1'b0;
      wait_line(3);
      set_shadow(long_cfg);
      expect_frames_shown(8, "long lines before the disable");
      wait_line(3);
      late_frame  = src_frame + 1;
      late_cycles = 2500;
      set_shadow(stop_cfg);
      while (synced) @(negedge clk);
      check(soon_rise_checked_at > last_frame_at && soon_high_checked_at > last_frame_at,
            "active_soon of the last frame rises as in an enabled frame");
      check(near_late_checked_at > last_frame_at,
            "active_near of the last frame rises as in an enabled frame");
      core_cycles(3500);
      check(stale_pix.size() > 0, $sformatf("%0d words pushed while stopped", stale_pix.size()));
      $display("%0d words pushed while stopped", stale_pix.size());
      flushed_before = flushed_beats;
      set_shadow(long_cfg);
      expect_frames_shown(6, "after the enable");
      check(flushed_beats - flushed_before == WordsPerFrame, $sformatf(
            "%0d beats of the first frame after the enable checked black",
            flushed_beats - flushed_before
            ));
      wait_line(3);
      set_shadow(small_cfg(1, 22, 1, 1));
      expect_frames_shown(8, "short lines after the enable");
    end

    // The ENABLE written after a disable is timed to meet the raster in the
    // last cycle of the frame that would stop it, where it is still taken.
    // Each try moves the write by the cycles that the one before missed by.
    $display("%0t: ENABLE meets the raster in the last cycle of a frame", $time);
    begin
      automatic int lead = 12;
      automatic int tries = 0;
      while (arrivals_at_end == 0 && tries < 12) begin
        automatic int arrivals_before;
        tries++;
        wait_line(3);
        set_shadow(small_cfg(0, 22, 1, 1));
        wait_frames(1);
        while (!(synced && cycles_to_end() <= lead)) @(negedge clk);
        arrivals_before = arrivals;
        set_shadow(small_cfg(1, 22, 1, 1));
        while (arrivals == arrivals_before) @(negedge clk);
        if (arrival_to_end < 0) lead += 3;
        else lead -= arrival_to_end;
        wait_frames(2);
      end
      check(arrivals_at_end > 0, $sformatf(
            "ENABLE met the last cycle of a frame after %0d tries", tries));
      $display("ENABLE met the last cycle of a frame after %0d tries", tries);
      expect_frames_shown(4, "after ENABLE in the last cycle of a frame");
    end

    // P64 saturates, and the frames that start while it is held get the
    // saturated length.
    $display("%0t: output clock held for more than 2^24 core cycles", $time);
    begin
      automatic int saturated_before = lengths_saturated;
      wait_line(3);
      clk_out_held = 1'b1;
      core_cycles(16_800_000);
      last_known      = 1'b0;
      clk_out_held    = 1'b0;
      saturated_until = $realtime + 140.0 * real'(Groups) * OutPeriod;
      wait_frames(8);
      check(lengths_saturated > saturated_before, $sformatf(
            "%0d frame lengths from a saturated P64", lengths_saturated - saturated_before));
      expect_frames_shown(4, "after the output clock was held");
    end

    wait_frames(2);
    check(lengths_checked >= 40, $sformatf("%0d frame lengths checked", lengths_checked));
    check(periods_checked >= 30, $sformatf("%0d frame periods checked", periods_checked));
    check(skips_checked == model_stops + 3 + SweptResets, $sformatf(
          "%0d raster starts checked after %0d stops", skips_checked, model_stops));
    check(lengths_nonzero >= 30, $sformatf("%0d nonzero frame lengths", lengths_nonzero));
    check(lows_seen > 1000 && highs_seen > 1000, $sformatf(
          "word level seen low %0d and high %0d cycles", lows_seen, highs_seen));
    check(soon_rises_checked >= 40 && soon_lows_checked >= 40 && soon_highs_checked >= 40,
          $sformatf(
          "active_soon checked at %0d rises, %0d line starts and %0d first beats",
          soon_rises_checked,
          soon_lows_checked,
          soon_highs_checked
          ));
    check(near_rises_checked >= 40, $sformatf("%0d active_near rises", near_rises_checked));
    check(beats_shown > 10000, $sformatf("%0d active beats showed words", beats_shown));
    check(stale_beats_checked >= 3 * WordsPerFrame, $sformatf(
          "%0d active beats checked against words pushed while stopped", stale_beats_checked));
    check(line_counts_checked > 5000 && line_counts_wrong == 0, $sformatf(
          "%0d of %0d line counts wrong", line_counts_wrong, line_counts_checked));
    check(dut.u_line_sync.u_req_sync.late_count > 0, $sformatf(
          "line start synchronizer resolved late %0d times", dut.u_line_sync.u_req_sync.late_count
          ));
    check(cycle_failures == 0, $sformatf(
          "%0d of %0d cycle checks failed", cycle_failures, cycle_checks));
    $display("%0d frames, %0d shown whole, %0d with black, %0d frame starts applied", frames_seen,
             frames_shown, frames_black, applies);
    $display("%0d cycle checks", cycle_checks);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "output test failed");
    $finish;
  end

  initial begin
    #60ms;
    $display("FAIL: timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "timeout");
  end

endmodule
