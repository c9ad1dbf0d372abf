// ============================================================================
// frc_interp_tb.sv : interpolator unit testbench
// ============================================================================

`include "frc_assert.svh"

module frc_interp_tb;

  import frc_pkg::*;
  import frc_mem_pkg::*;
  import frc_reg_pkg::*;
  import frc_interp_tb_pkg::*;

  localparam int NumBuffers = 4;
  localparam int MaxFrames = 64;
  localparam int LowWords = 16;
  localparam longint FbBase = 64'h100;

  // ==========================================================================
  // Clock and reset
  // ==========================================================================
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // ==========================================================================
  // Device under test
  // ==========================================================================
  frc_cfg_t                            cfg;
  logic                                frame_start = 1'b0;
  frc_desc_t                           desc;
  logic                                motion_valid = 1'b0;
  logic                                motion_ready;
  frc_group_motion_t                   motion;
  logic              [            1:0] win_req_valid;
  logic              [            1:0] win_req_ready = '0;
  frc_win_req_t      [            1:0] win_req;
  logic              [            1:0] win_rsp_valid = '0;
  frc_win_rsp_t      [            1:0] win_rsp;
  logic              [TileRowBits-1:0] consume_row;
  logic                                rd_req_valid;
  logic                                rescue_first;
  logic                                rd_req_ready = 1'b0;
  frc_mem_req_t                        rd_req;
  logic                                rd_rsp_valid = 1'b0;
  frc_rd_rsp_t                         rd_rsp;
  logic                                out_valid;
  logic                                out_ready = 1'b0;
  logic                                out_low = 1'b0;
  logic                                out_live = 1'b0;
  frc_out_word_t                       out_word;
  logic                                active_soon = 1'b0;
  logic                                active_near = 1'b0;
  logic                                retire;
  frc_events_t                         events;
  frc_buf_pages_t    [ MaxBuffers-1:0] buf_pages = '0;

  frc_interp dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .frame_start_i  (frame_start),
      .desc_i         (desc),
      .buf_pages_i    (buf_pages),
      .motion_valid_i (motion_valid),
      .motion_ready_o (motion_ready),
      .motion_i       (motion),
      .win_req_valid_o(win_req_valid),
      .win_req_ready_i(win_req_ready),
      .win_req_o      (win_req),
      .win_rsp_valid_i(win_rsp_valid),
      .win_rsp_i      (win_rsp),
      .consume_row_o  (consume_row),
      .rd_req_valid_o (rd_req_valid),
      .rd_req_ready_i (rd_req_ready),
      .rd_req_o       (rd_req),
      .rd_rsp_valid_i (rd_rsp_valid),
      .rd_rsp_i       (rd_rsp),
      .rescue_first_o (rescue_first),
      .out_valid_o    (out_valid),
      .out_ready_i    (out_ready),
      .out_low_i      (out_low),
      .out_live_i     (out_live),
      .out_o          (out_word),
      .active_soon_i  (active_soon),
      .active_near_i  (active_near),
      .retire_o       (retire),
      .events_o       (events)
  );

  // ==========================================================================
  // Results
  // ==========================================================================
  int passed = 0;
  int failed = 0;
  int reported = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (reported < 40) begin
        $display("FAIL @%0d: %s", cycle, what);
        reported++;
      end
    end
  endfunction

  function automatic void note(string what);
    if (reported < 40) begin
      $display("FAIL @%0d: %s", cycle, what);
      reported++;
    end
  endfunction

  // ==========================================================================
  // Test knobs
  // ==========================================================================
  string         test_name;
  int            seed;
  frc_rand       rng;

  int            width = 128;
  int            height = 32;
  int            mark = 2;
  longint        fb_stride = 64'h40;

  // output side: strict sinks never raise urgency, the raster mode models
  // the output FIFO and the panel's line timing
  bit            raster_mode = 1'b0;
  int            ready_pct = 80;
  int            blank_lines = 8;
  int            line_period = 100;
  int            fifo_depth = 32;

  // cache model
  int            cache_lat_min = 3;
  int            cache_lat_max = 12;
  int            cache_ready_pct = 90;
  longint        burst_start = -1;
  longint        burst_end = -1;
  bit            bad_tile               [NumBuffers] [int];

  // memory model
  int            mem_lat_min = 20;
  int            mem_lat_max = 60;
  int            mem_ready_pct = 80;
  int            mem_rsp_pct = 90;
  int            mem_err_pct = 0;
  bit            mem_err_partial = 1'b0;
  int            mem_max_reads = 16;
  longint        mem_stall_start = -1;
  longint        mem_stall_end = -1;

  int            motion_pct = 85;

  // An output reset flushes the word crossing, which then refuses words
  // while it holds none.
  bit            link_down = 1'b0;
  int            burst_tenths = 0;

  // ==========================================================================
  // Pictures and frames
  // ==========================================================================
  frc_picture    pictures               [NumBuffers];
  frc_frame_spec frames                 [ MaxFrames];
  int            num_frames = 0;
  byte unsigned  memory                 [longint];

  function automatic void build_memory();
    int rows;
    int cols;
    logic [639:0] row_bits;
    longint base;
    memory.delete();
    cols = width / 32;
    rows = height / 8;
    for (int buffer = 0; buffer < NumBuffers; buffer++) begin
      for (int ty = 0; ty < rows; ty++) begin
        for (int tx = 0; tx < cols; tx++) begin
          base = tile_address(FbBase, fb_stride, buffer, width, tx, ty);
          for (int row = 0; row < 8; row++) begin
            for (int pixel = 0; pixel < 32; pixel++) begin
              row_bits[20*pixel+:20] = pictures[buffer].at(32 * tx + pixel, 8 * ty + row);
            end
            for (int b = 0; b < 80; b++) begin
              memory[base+80*row+b] = row_bits[8*b+:8];
            end
          end
        end
      end
    end
  endfunction

  function automatic void random_pictures();
    for (int buffer = 0; buffer < NumBuffers; buffer++) begin
      pictures[buffer] = new(width, height);
      foreach (pictures[buffer].pix[i]) begin
        pictures[buffer].pix[i].y = frc_sample_t'(rng.range(0, 1023));
        pictures[buffer].pix[i].c = frc_sample_t'(rng.range(0, 1023));
      end
    end
  endfunction

  // B is A moved by (wx, wy), with edges repeated
  function automatic void shifted_picture(int from, int to, int wx, int wy);
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        pictures[to].pix[y*width+x] =
            pictures[from].at(clampi(x - wx, 0, width - 1), clampi(y - wy, 0, height - 1));
      end
    end
  endfunction

  function automatic frc_frame_spec add_frame(bit has_a, bit has_b, bit copy, int k, int buf_a,
                                              int buf_b);
    frc_frame_spec spec;
    spec               = new(width, height);
    spec.has_a         = has_a;
    spec.has_b         = has_b;
    spec.copy          = copy;
    spec.k             = k;
    spec.buf_a         = buf_a;
    spec.buf_b         = buf_b;
    frames[num_frames] = spec;
    num_frames++;
    return spec;
  endfunction

  function automatic void uniform_field(frc_frame_spec spec, int wx, int wy, int fetch, int fade);
    foreach (spec.field[i]) begin
      spec.field[i] = '{wx: wx, wy: wy, fetch: fetch, fade: fade};
    end
  endfunction

  function automatic void random_field(frc_frame_spec spec, int range_x, int range_y, bit modes);
    foreach (spec.field[i]) begin
      spec.field[i].wx    = rng.range(-range_x, range_x);
      spec.field[i].wy    = rng.range(-range_y, range_y);
      spec.field[i].fetch = modes ? rng.range(0, 2) : 0;
      spec.field[i].fade  = (modes && rng.chance(30)) ? rng.range(0, 16) : 0;
    end
  endfunction

  // Vectors that change every few pixels, so groups split only sometimes
  function automatic void blocky_field(frc_frame_spec spec, int range_x, int range_y);
    int wx;
    int wy;
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        if (x % 3 == 0 || x == 0) begin
          wx = rng.range(-range_x, range_x);
          wy = rng.chance(80) ? 0 : rng.range(-range_y, range_y);
        end
        spec.field[y*width+x] = '{wx: wx, wy: wy, fetch: 0, fade: 0};
      end
    end
  endfunction

  // ==========================================================================
  // Frame starts and descriptors
  // ==========================================================================
  int     started = 0;
  longint start_cycle       [MaxFrames];
  int     current_spec = -1;

  task automatic start_frame(int index);
    frc_frame_spec spec;
    spec = frames[index];
    @(posedge clk);
    frame_start <= 1'b1;
    if (debug) $display("%0d: start %0d", cycle, started);
    start_cycle[started] = cycle;
    started++;
    @(posedge clk);
    frame_start <= 1'b0;
    current_spec = index;
    desc       <= '0;
    desc.has_a <= spec.has_a;
    desc.has_b <= spec.has_b;
    desc.copy  <= spec.copy;
    desc.k     <= frc_phase_t'(spec.k);
    desc.buf_a <= frc_buf_t'(spec.buf_a);
    desc.buf_b <= frc_buf_t'(spec.buf_b);
    desc.seq   <= 32'(index);
  endtask

  // ==========================================================================
  // Motion source, raster order from every frame start
  // ==========================================================================
  int motion_group = 0;

  function automatic frc_group_motion_t motion_of(int group_index);
    frc_group_motion_t result;
    frc_frame_spec     spec;
    motion_t           m;
    int                x;
    int                y;
    result = '0;
    if (current_spec < 0) return result;
    spec = frames[current_spec];
    y = group_index / (width / 4);
    x = 4 * (group_index % (width / 4));
    if (y >= height) return result;
    for (int pixel = 0; pixel < 4; pixel++) begin
      m = spec.field[y*width+x+pixel];
      result[pixel].vec.x = VecXBits'(m.wx);
      result[pixel].vec.y = VecYBits'(m.wy);
      result[pixel].fetch = frc_fetch_e'(m.fetch);
      result[pixel].fade = FadeBits'(m.fade);
    end
    return result;
  endfunction

  // A replayed frame takes its motion again from the first group. The
  // source follows the interpolator's restart, as a motion unit must.
  always @(posedge clk) begin
    if (frame_start || dut.restart_frame) begin
      motion_group = 0;
      motion_valid <= 1'b0;
    end else begin
      if (motion_valid && motion_ready) begin
        motion_group++;
      end
      motion_valid <= rng.chance(motion_pct);
    end
  end

  assign motion = motion_of(motion_group);

  // ==========================================================================
  // Cache model, in order per port
  // ==========================================================================
  typedef struct {
    frc_win_req_t req;
    longint       due;
  } cache_req_t;

  cache_req_t cache_queue   [2]           [$];
  int         cache_requests[2] = '{0, 0};

  function automatic bit window_bad(frc_win_req_t req);
    for (int ty = int'(req.y) / 8; ty <= (int'(req.y) + 1) / 8; ty++) begin
      for (int tx = int'(req.x) / 32; tx <= (int'(req.x) + 7) / 32; tx++) begin
        if (bad_tile[req.buf_idx].exists(ty * 256 + tx)) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit in_window(longint from, longint upto);
    return (from >= 0) && (cycle >= from) && (cycle < upto);
  endfunction

  always @(posedge clk) begin
    for (int port = 0; port < 2; port++) begin
      cache_req_t entry;
      longint     earliest;
      if (win_req_valid[port] && win_req_ready[port]) begin
        check(
            !win_req[port].x[0] && int'(win_req[port].x) <= width - 8 &&
              int'(win_req[port].y) <= height - 2,
            "window inside the picture");
        earliest = cycle + rng.range(cache_lat_min, cache_lat_max);
        if (cache_queue[port].size() > 0 && cache_queue[port][$].due >= earliest) begin
          earliest = cache_queue[port][$].due + 1;
        end
        entry.req = win_req[port];
        entry.due = earliest;
        cache_queue[port].push_back(entry);
        cache_requests[port]++;
      end
      win_req_ready[port] <= rng.chance(cache_ready_pct) && !in_window(burst_start, burst_end);
      win_rsp_valid[port] <= 1'b0;
      if (cache_queue[port].size() > 0 && cache_queue[port][0].due <= cycle && !in_window(
              burst_start, burst_end
          )) begin
        entry = cache_queue[port].pop_front();
        win_rsp_valid[port] <= 1'b1;
        win_rsp[port].err   <= window_bad(entry.req);
        for (int row = 0; row < 2; row++) begin
          for (int col = 0; col < 8; col++) begin
            win_rsp[port].pix[row][col] <=
                pictures[entry.req.buf_idx].at(int'(entry.req.x) + col, int'(entry.req.y) + row);
          end
        end
      end
    end
  end

  // ==========================================================================
  // Memory model for rescue reads, beats interleaved across tags
  // ==========================================================================
  typedef struct {
    int     tag;
    longint addr;
    int     len;
    int     beat;
    longint due;
    bit     err;
    int     err_beat;
  } mem_read_t;

  mem_read_t mem_reads         [ $];
  int        rescue_reads = 0;
  int        rescue_errors = 0;
  int        rescue_beats = 0;
  bit        tag_busy          [16];

  always @(posedge clk) begin
    mem_read_t read;
    int        pick;
    int        ready_count;
    if (rd_req_valid && rd_req_ready) begin
      check(rd_req.tag < 16 && !tag_busy[rd_req.tag], "rescue tag free");
      check(
          rd_req.addr[4:0] == 0 && int'(rd_req.len) < 20 &&
            int'(rd_req.addr[11:0]) + 32 * (int'(rd_req.len) + 1) <= 4096,
          "rescue burst shape");
      tag_busy[rd_req.tag] = 1'b1;
      read.tag = int'(rd_req.tag);
      read.addr = longint'(rd_req.addr);
      read.len = int'(rd_req.len);
      read.beat = 0;
      read.due = cycle + rng.range(mem_lat_min, mem_lat_max);
      read.err = rng.chance(mem_err_pct);
      read.err_beat = (read.err && mem_err_partial) ? rng.range(0, read.len) : 0;
      mem_reads.push_back(read);
      rescue_reads++;
      if (read.err) rescue_errors++;
    end
    // The limit counts the read offered in the cycle the ready is seen.
    rd_req_ready <= rng.chance(mem_ready_pct) && (mem_reads.size() < mem_max_reads);
    rd_rsp_valid <= 1'b0;
    ready_count = 0;
    foreach (mem_reads[i]) begin
      if (mem_reads[i].due <= cycle) ready_count++;
    end
    if (ready_count > 0 && !in_window(
            mem_stall_start, mem_stall_end
        ) && rng.chance(
            mem_rsp_pct
        )) begin
      pick = rng.range(0, ready_count - 1);
      foreach (mem_reads[i]) begin
        if (mem_reads[i].due <= cycle) begin
          if (pick == 0) begin
            rd_rsp_valid <= 1'b1;
            rd_rsp.tag <= frc_tag_t'(mem_reads[i].tag);
            rd_rsp.resp   <= (mem_reads[i].err && mem_reads[i].beat >= mem_reads[i].err_beat) ?
                FRC_RESP_SLVERR : FRC_RESP_OKAY;
            rd_rsp.last <= mem_reads[i].beat == mem_reads[i].len;
            for (int b = 0; b < 32; b++) begin
              longint a;
              a = mem_reads[i].addr + 32 * mem_reads[i].beat + b;
              rd_rsp.data[8*b+:8] <= memory.exists(a) ? memory[a] : 8'h00;
            end
            rescue_beats++;
            if (mem_reads[i].beat == mem_reads[i].len) begin
              tag_busy[mem_reads[i].tag] = 1'b0;
              mem_reads.delete(i);
            end else begin
              mem_reads[i].beat++;
            end
            break;
          end
          pick--;
        end
      end
    end
  end

  // ==========================================================================
  // Output side
  // ==========================================================================
  // In raster mode the FIFO level seen by the writer lags the reads by three
  // cycles, as through a pointer synchronizer.
  longint raster_origin = -1;
  int     fifo_level = 0;
  int     pops_seen            [$];
  int     seen_level = 0;
  int     raster_underruns = 0;
  int     expected_misses = 0;
  int     line_pops = 0;
  int     pop_phase = 0;
  int     group_count;

  function automatic longint raster_line(longint t);
    if (raster_origin < 0 || t < raster_origin) return -1;
    return ((t - raster_origin) % (longint'(blank_lines + height) * line_period)) / line_period;
  endfunction

  function automatic bit raster_active(longint t);
    return raster_line(t) >= blank_lines;
  endfunction

  function automatic int raster_frame(longint t);
    return int'((t - raster_origin) / (longint'(blank_lines + height) * line_period));
  endfunction

  // The raster shows a frame only while the words line up with it, as the
  // output unit does: a first word at the first active beat and a following
  // word at every later beat. After a miss the frame is black and words are
  // dropped until a first word is at the head.
  bit fifo_first          [        $];
  bit raster_black = 1'b0;
  bit raster_seek = 1'b0;
  bit raster_aligned      [MaxFrames];
  bit raster_missed       [MaxFrames];

  always @(posedge clk) begin
    bit accepted;
    bit pop;
    bit beat;
    bit first_beat;
    accepted   = out_valid && out_ready;
    pop        = 1'b0;
    beat       = 1'b0;
    first_beat = 1'b0;
    if (raster_mode) begin
      if (raster_active(cycle)) begin
        if ((cycle - raster_origin) % line_period == 0) begin
          line_pops = 0;
        end
        pop_phase += 297;
        if (pop_phase >= 400 && line_pops < group_count) begin
          pop_phase -= 400;
          first_beat = (line_pops == 0) && (raster_line(cycle) == blank_lines);
          line_pops++;
          beat = 1'b1;
        end
      end
      if (first_beat) begin
        raster_black = 1'b0;
      end
      if (beat && !raster_black) begin
        if (fifo_first.size() != 0 && fifo_first[0] == first_beat) begin
          pop = 1'b1;
          if (first_beat && raster_frame(cycle) < MaxFrames) begin
            raster_aligned[raster_frame(cycle)] = 1'b1;
          end
        end else begin
          raster_underruns++;
          raster_black = 1'b1;
          raster_seek  = 1'b1;
          if (raster_frame(cycle) < MaxFrames) raster_missed[raster_frame(cycle)] = 1'b1;
        end
      end
      if (raster_seek && fifo_first.size() != 0) begin
        if (fifo_first[0]) begin
          raster_seek = 1'b0;
        end else if (!pop) begin
          pop = 1'b1;
        end
      end
      if (pop) void'(fifo_first.pop_front());
      if (accepted) fifo_first.push_back(out_word.first);
      fifo_level = fifo_first.size();
      pops_seen.push_back(int'(pop));
      if (pops_seen.size() > 3) begin
        seen_level = seen_level - pops_seen.pop_front();
      end
      seen_level = seen_level + int'(accepted);
      out_ready <= seen_level + 1 < fifo_depth;
      out_low   <= seen_level < LowWords;
    end else begin
      out_ready <= rng.chance(ready_pct) && !link_down;
      out_low   <= link_down;
    end
    out_live <= !link_down;
  end

  // ==========================================================================
  // Active soon
  // ==========================================================================
  // In raster mode active_soon rises a few cycles after the line before the
  // first active line begins, as through the line start synchronizer. A
  // strict sink has no raster, so it raises active_soon once the frame's
  // first word is taken. Either way it falls at the next frame start.
  localparam int SoonDelay = 3;

  int early_rescue_reads = 0;
  int soon_rescue_reads = 0;
  int soon_low_cycles = 0;

  // After an output reset active_soon is held low until the next frame
  // start. This raster model does not restart, so the levels that the
  // restarted raster gives a replay are left to the top-level cases.
  bit soon_blocked = 1'b0;

  always @(posedge clk) begin
    if (frame_start) begin
      soon_blocked = 1'b0;
    end else if (link_down) begin
      soon_blocked = 1'b1;
    end
    if (frame_start || soon_blocked) begin
      active_soon <= 1'b0;
    end else if (raster_mode) begin
      if (raster_line(cycle - SoonDelay) == blank_lines - 1) active_soon <= 1'b1;
    end else if (out_valid && out_ready && out_word.first) begin
      active_soon <= 1'b1;
    end
  end

  // active_near rises NearLead cycles before the first active line start is
  // seen, or with active_soon on a line no longer than the lead and its two
  // register cycles. A strict sink raises both together.
  localparam int NearLead = 32;

  always @(posedge clk) begin
    if (frame_start || soon_blocked) begin
      active_near <= 1'b0;
    end else if (!raster_mode) begin
      if (out_valid && out_ready && out_word.first) active_near <= 1'b1;
    end else if (line_period <= NearLead + 2) begin
      if (raster_line(cycle - SoonDelay) == blank_lines - 1) active_near <= 1'b1;
    end else if (raster_line(cycle - SoonDelay + NearLead) == blank_lines) begin
      active_near <= 1'b1;
    end
  end

  // A rescue read may be offered from active_soon on, and before it only in
  // the early window of the first band, at most 512 cycles before the rise
  // and one read per tile column. One offered just after a frame start was
  // chosen before it.
  localparam int EarlyWindow = 512 + 8;

  bit     req_waiting = 1'b0;
  bit     soon_seen = 1'b0;
  longint early_cycles       [$];
  int     early_bad = 0;

  always @(posedge clk) begin
    soon_low_cycles = active_soon ? 0 : soon_low_cycles + 1;
    if (frame_start) begin
      early_cycles.delete();
    end
    if (rd_req_valid && !req_waiting) begin
      if (soon_low_cycles > 4) begin
        early_rescue_reads++;
        early_cycles.push_back(cycle);
      end else begin
        soon_rescue_reads++;
      end
    end
    if (active_soon && !soon_seen) begin
      if (early_cycles.size() > width / 32) early_bad++;
      foreach (early_cycles[i]) begin
        if (cycle - early_cycles[i] > EarlyWindow) early_bad++;
      end
      early_cycles.delete();
    end
    soon_seen   = active_soon;
    req_waiting = rd_req_valid && !rd_req_ready;
  end

  // Only the first band is read before active_soon, so every early read is
  // marked for the memory port. The mark falls soon after the band's last
  // read has returned, at most one sweep of the columns later.
  localparam int FirstIdleLimit = 160;

  int first_unmarked = 0;
  int first_idle = 0;
  int first_idle_bad = 0;
  int first_cycles = 0;

  always @(posedge clk) begin
    if (rd_req_valid && soon_low_cycles > 4 && !rescue_first) first_unmarked++;
    if (rescue_first) first_cycles++;
    if (rescue_first && mem_reads.size() == 0 && !rd_req_valid) begin
      first_idle++;
      if (first_idle == FirstIdleLimit) first_idle_bad++;
    end else begin
      first_idle = 0;
    end
  end

  // ==========================================================================
  // Word checker
  // ==========================================================================
  typedef struct {
    int     words;
    int     mismatches;
    int     interp;
    int     cosited;
    int     black;
    int     ambiguous;
    longint first_word;
    longint last_word;
  } frame_result_t;

  frame_result_t results             [MaxFrames];
  int            out_frame = -1;
  int            out_pos = 0;
  bit            expect_first = 1'b1;
  int            identified = -1;
  int            replays = 0;
  bit            debug = 1'b0;
  int            debug_level;

  function automatic frc_group_t expected_group(int index, int line, int group);
    frc_group_t result;
    frc_frame_spec spec;
    spec = frames[index];
    for (int pixel = 0; pixel < 4; pixel++) begin
      result[pixel] = reference_pixel(spec, pictures[spec.buf_a], pictures[spec.buf_b],
                                      4 * group + pixel, line);
    end
    return result;
  endfunction

  function automatic frc_group_t cosited_group(int index, int line, int group);
    frc_group_t result;
    for (int pixel = 0; pixel < 4; pixel++) begin
      result[pixel] = pictures[frames[index].buf_a].at(4 * group + pixel, line);
    end
    return result;
  endfunction

  function automatic frc_group_t black_group();
    frc_group_t result;
    for (int pixel = 0; pixel < 4; pixel++) begin
      result[pixel] = frc_pix_t'(Black);
    end
    return result;
  endfunction

  // A group whose taps read a bad tile may drain co-sited.
  function automatic bit group_touches_bad(int index, int line, int group);
    frc_frame_spec spec;
    motion_t m;
    int src[2];
    int dx;
    int dy;
    int x;
    spec   = frames[index];
    src[0] = spec.buf_a;
    src[1] = spec.buf_b;
    for (int pixel = 0; pixel < 4; pixel++) begin
      x = 4 * group + pixel;
      m = spec.field[line*width+x];
      for (int s = 0; s < 2; s++) begin
        dx = (s == 0) ? -spec.k * m.wx : (16 - spec.k) * m.wx;
        dy = (s == 0) ? -spec.k * m.wy : (16 - spec.k) * m.wy;
        for (int ty = ((16 * line + dy) >>> 4) - 2; ty <= ((16 * line + dy) >>> 4) + 2; ty++) begin
          for (int tx = ((16 * x + dx) >>> 4) - 3; tx <= ((16 * x + dx) >>> 4) + 4; tx++) begin
            if (bad_tile[src[s]].exists(
                    (clampi(ty, 0, height - 1) / 8) * 256 + clampi(tx, 0, width - 1) / 32
                )) begin
              return 1'b1;
            end
          end
        end
      end
    end
    return 1'b0;
  endfunction

  int replays_allowed = 0;
  int restarts = 0;
  longint words_out = 0;

  // first flags of the words taken after the link returns
  bit returned_firsts[$];
  bit link_returned = 1'b0;

  always @(posedge clk) begin
    if (dut.replay_o) restarts++;
    if (out_valid && out_ready) words_out++;
    if (link_returned && out_valid && out_ready && returned_firsts.size() < 3) begin
      returned_firsts.push_back(out_word.first);
    end
  end

  int given_up_groups = 0;
  bit allow_cosited = 1'b0;
  bit allow_black = 1'b0;
  bit allow_cosited_bad_only = 1'b0;
  bit allow_black_bad_only = 1'b0;

  always @(posedge clk) begin
    int line;
    int group;
    int candidate;
    frc_group_t got;
    frc_group_t want;
    frc_group_t cos;
    if (out_valid && out_ready) begin
      got = out_word.pix;
      if (out_word.first) begin
        candidate = -1;
        for (int i = identified + 1; i < started; i++) begin
          if (start_cycle[i] < cycle) candidate = i;
        end
        // After a lost link the frame shown starts again from its first word.
        if (candidate < 0 && replays_allowed > replays && identified >= 0) begin
          candidate = identified;
          results[candidate] = '{default: 0};
          replays++;
        end
        if (candidate < 0) begin
          note("first word without a started frame");
          failed++;
        end else begin
          if (debug) $display("%0d: first word of frame %0d", cycle, candidate);
          identified = candidate;
          out_frame  = candidate;
          out_pos    = 0;
          results[candidate].first_word = cycle;
        end
        expect_first = 1'b0;
      end else begin
        if (expect_first) begin
          note("word after retire that is not a first word");
          failed++;
        end
        out_pos++;
      end
      if (out_frame >= 0) begin
        line  = out_pos / group_count;
        group = out_pos % group_count;
        results[out_frame].words++;
        results[out_frame].last_word = cycle;
        if (line >= height) begin
          note("word beyond the last line");
          failed++;
        end else if (!frames[out_frame].has_a) begin
          if (got != black_group()) begin
            results[out_frame].mismatches++;
          end
        end else begin
          want = expected_group(out_frame, line, group);
          cos  = cosited_group(out_frame, line, group);
          if (got == want) begin
            results[out_frame].interp++;
            if (want == cos) results[out_frame].ambiguous++;
          end else if (got == cos && (allow_cosited || (allow_cosited_bad_only && group_touches_bad(
                  out_frame, line, group
              )))) begin
            results[out_frame].cosited++;
          end else if (got == black_group() && (allow_black ||
                                                (allow_black_bad_only &&
                                                 group_touches_bad(
                  out_frame, line, group
              )))) begin
            results[out_frame].black++;
          end else begin
            results[out_frame].mismatches++;
            if (results[out_frame].mismatches <= 3) begin
              note($sformatf(
                   "frame %0d line %0d group %0d: got %h want %h co-sited %h",
                   out_frame,
                   line,
                   group,
                   got,
                   want,
                   cos
                   ));
            end
          end
        end
      end
    end
  end

  // ==========================================================================
  // Retire checks
  // ==========================================================================
  int     retired = 0;
  longint retire_cycle[MaxFrames];
  longint retire_hard [MaxFrames];
  longint hard_seen = 0;

  // HARD_UNDERFLOW up to each retire pulse, as seen at the pulse
  always @(posedge clk) begin
    if (rst_n) hard_seen += longint'(events[FRC_EV_HARD_UNDERFLOW]);
    if (retire) begin
      check(retired < started, "retire only for a started frame");
      check(cache_queue[0].size() == 0 && cache_queue[1].size() == 0 && win_req_valid == '0,
            "no window request outstanding at retire");
      check(mem_reads.size() == 0 && !rd_req_valid, "no rescue read outstanding at retire");
      if (retired > identified) begin
        check(started > retired + 1, "a frame without words retires only when replaced");
      end else if (retired == identified && results[retired].words != group_count * height) begin
        check(started > retired + 1, "an incomplete frame retires only when replaced");
      end
      if (debug) $display("%0d: retire %0d", cycle, retired);
      retire_cycle[retired] = cycle;
      retire_hard[retired]  = hard_seen;
      retired++;
      expect_first = 1'b1;
    end
  end

  // ==========================================================================
  // Event totals
  // ==========================================================================
  longint ev_total[NumEvents];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < NumEvents; i++) begin
        ev_total[i] += longint'(events[i]);
      end
    end
  end

  // ==========================================================================
  // Scenarios
  // ==========================================================================
  int frames_done_timeout = 400000;

  task automatic wait_frame_words(int index, int timeout);
    longint limit;
    limit = cycle + timeout;
    while (results[index].words < group_count * height && cycle < limit) begin
      @(posedge clk);
    end
    check(results[index].words == group_count * height, $sformatf(
          "frame %0d complete (%0d words)", index, results[index].words));
  endtask

  // The last frame started has no successor, so it stays unretired: a
  // finished frame retires only at the next frame start.
  task automatic wait_retired(int count, int timeout);
    longint limit;
    limit = cycle + timeout;
    while (retired < count - 1 && cycle < limit) begin
      @(posedge clk);
    end
    repeat (200) @(posedge clk);
    check(retired == count - 1, $sformatf("%0d frames retired (%0d)", count - 1, retired));
    if (retired != count - 1) begin
      $display("state %0d fetch %0d gather %0d outbuf %0d rescue %0d drain %0d holes %0d",
               dut.state_q, dut.fetch_idle, dut.gather_idle, dut.outbuf_idle, dut.rescue_idle,
               dut.drain_idle, dut.hole_valid);
      $display("rescue gen %0d addr %0d req %0d busy %h beat %0d row %0d mem %0d",
               dut.u_rescue.gen_valid_q, dut.u_rescue.addr_valid_q, dut.u_rescue.req_valid_q,
               dut.u_rescue.busy_q, dut.u_rescue.beat_valid_q, dut.u_rescue.row_o.valid,
               mem_reads.size());
    end
  endtask

  // Frames one after the other, each started once the one before is out
  task automatic run_sequential();
    for (int index = 0; index < num_frames; index++) begin
      start_frame(index);
      wait_frame_words(index, frames_done_timeout);
      repeat (rng.range(0, 30)) @(posedge clk);
    end
    wait_retired(num_frames, 20000);
  endtask

  // Frames on the raster's own period
  task automatic run_raster();
    longint period;
    period = longint'(blank_lines + height) * line_period;
    @(posedge clk);
    raster_origin = cycle + 2;
    for (int index = 0; index < num_frames; index++) begin
      while (cycle + 1 < raster_origin + index * period) @(posedge clk);
      start_frame(index);
    end
    while (cycle < raster_origin + num_frames * period) @(posedge clk);
    wait_retired(num_frames, 20000);
  endtask

  function automatic void check_frame(int index, bit all_interp);
    frame_result_t r;
    r = results[index];
    check(r.words == group_count * height, $sformatf("frame %0d words %0d", index, r.words));
    check(r.mismatches == 0, $sformatf("frame %0d mismatches %0d", index, r.mismatches));
    if (all_interp && frames[index].has_a) begin
      check(r.interp == group_count * height, $sformatf(
            "frame %0d all interpolated (%0d co-sited, %0d black)", index, r.cosited, r.black));
    end
  endfunction

  function automatic void check_counts();
    int cosited;
    int black;
    int ambiguous;
    cosited = 0;
    black = 0;
    ambiguous = 0;
    for (int i = 0; i < num_frames; i++) begin
      cosited += results[i].cosited;
      black += results[i].black;
      ambiguous += results[i].ambiguous;
    end
    check(ev_total[FRC_EV_HARD_UNDERFLOW] == black + given_up_groups, $sformatf(
          "HARD_UNDERFLOW %0d equals black groups %0d and given-up groups %0d",
          ev_total[FRC_EV_HARD_UNDERFLOW],
          black,
          given_up_groups
          ));
    check(
        ev_total[FRC_EV_UNDERFLOW] >= cosited && ev_total[FRC_EV_UNDERFLOW] <= cosited + ambiguous,
        $sformatf(
        "UNDERFLOW %0d matches co-sited groups %0d (+%0d ambiguous)",
        ev_total[FRC_EV_UNDERFLOW],
        cosited,
        ambiguous
        ));
    check(ev_total[FRC_EV_RESCUE_READ] == rescue_reads, $sformatf(
          "RESCUE_READ %0d equals reads %0d", ev_total[FRC_EV_RESCUE_READ], rescue_reads));
    check(ev_total[FRC_EV_RESCUE_RRESP_ERR] == rescue_errors, $sformatf(
          "RESCUE_RRESP_ERR %0d equals error reads %0d",
          ev_total[FRC_EV_RESCUE_RRESP_ERR],
          rescue_errors
          ));
    check(retired == started - 1, $sformatf(
          "every frame but the last retired (%0d of %0d)", retired, started));
    check(raster_underruns == expected_misses, $sformatf(
          "raster misses %0d, expected %0d", raster_underruns, expected_misses));
    check(first_unmarked == 0, $sformatf(
          "%0d cycles with an early rescue read not marked as first band", first_unmarked));
    check(first_idle_bad == 0, $sformatf(
          "first-band mark held %0d times for %0d cycles with no rescue read", first_idle_bad,
          FirstIdleLimit));
    check(early_bad == 0 && early_cycles.size() == 0, $sformatf(
          "%0d rescue reads offered before active_soon, %0d of them outside the early window",
          early_rescue_reads,
          early_bad + early_cycles.size()
          ));
    if (ev_total[FRC_EV_INTERP_CYCLES] != 0) begin
      $display("rate: %0.3f pixels per clock over %0d busy cycles",
               4.0 * ev_total[FRC_EV_INTERP_GROUPS] / ev_total[FRC_EV_INTERP_CYCLES],
               ev_total[FRC_EV_INTERP_CYCLES]);
    end
  endfunction

  function automatic int interp_groups_expected();
    int total;
    total = 0;
    for (int i = 0; i < num_frames; i++) begin
      if (frames[i].has_a) total += group_count * height;
    end
    return total;
  endfunction

  function automatic void check_hard_underflow(longint groups, string what);
    check(ev_total[FRC_EV_HARD_UNDERFLOW] == groups, $sformatf(
          "HARD_UNDERFLOW %0d %s", ev_total[FRC_EV_HARD_UNDERFLOW], what));
  endfunction

  task automatic run_frame(int index);
    start_frame(index);
    wait_frame_words(index, frames_done_timeout);
  endtask

  // Frame 0 whole, then frame 1 up to half of its words
  task automatic run_to_middle_of_frame_1();
    run_frame(0);
    start_frame(1);
    while (results[1].words < group_count * height / 2) @(posedge clk);
  endtask

  // Remaining frames in turn, then their retires
  task automatic run_last_frames(int first);
    for (int index = first; index < num_frames; index++) run_frame(index);
    wait_retired(num_frames, 20000);
  endtask

  // --------------------------------------------------------------------------
  // Output link loss
  // --------------------------------------------------------------------------
  task automatic link_frames(int count, int copy);
    frc_frame_spec spec;
    for (int i = 0; i < count; i++) begin
      spec = add_frame(1'b1, 1'b1, i == copy, 4 + 2 * i, i % 2, 2 + i % 2);
      uniform_field(spec, 2 * i - 3, 1 - i, 0, 0);
    end
  endtask

  task automatic lose_link();
    link_down = 1'b1;
    repeat (60) @(posedge clk);
    link_down = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  task automatic scenario_zero();
    frc_frame_spec spec;
    int ks[4] = '{0, 3, 8, 13};
    foreach (ks[i]) begin
      spec = add_frame(1'b1, 1'b1, ks[i] == 0, ks[i], i % NumBuffers, (i + 1) % NumBuffers);
    end
    void'(add_frame(1'b0, 1'b0, 1'b0, 0, 0, 0));
    spec = add_frame(1'b1, 1'b1, 1'b0, 8, 2, 3);
    run_sequential();
    for (int i = 0; i < num_frames; i++) check_frame(i, 1'b1);
    check_counts();
    check(ev_total[FRC_EV_INTERP_GROUPS] == interp_groups_expected(), "INTERP_GROUPS per group");
  endtask

  task automatic scenario_uniform();
    frc_frame_spec spec;
    int vectors[12][2] = '{
        '{1, 0},
        '{0, 1},
        '{1, 1},
        '{3, -5},
        '{-7, 3},
        '{2, 0},
        '{4, 2},
        '{-6, -4},
        '{8, 4},
        '{100, 0},
        '{-120, 40},
        '{37, -63}
    };
    int ks[12] = '{8, 8, 8, 8, 8, 8, 8, 3, 13, 5, 8, 15};
    foreach (vectors[i]) begin
      spec = add_frame(1'b1, 1'b1, 1'b0, ks[i], i % 2, 2 + i % 2);
      uniform_field(spec, vectors[i][0], vectors[i][1], 0, 0);
    end
    run_sequential();
    for (int i = 0; i < num_frames; i++) check_frame(i, 1'b1);
    check_counts();
  endtask

  // An even pan at half phase gives back the shifted original exactly in
  // luma, and in chroma for wx a multiple of four, away from the borders.
  task automatic scenario_pan();
    frc_frame_spec spec;
    int vectors[4][2] = '{'{4, 0}, '{8, 2}, '{-12, -6}, '{2, 4}};
    int mismatches;
    int x0;
    int y0;
    frc_pix_t want;
    frc_pix_t got;
    foreach (vectors[i]) begin
      shifted_picture(0, 1 + i % 3, vectors[i][0], vectors[i][1]);
    end
    build_memory();
    foreach (vectors[i]) begin
      spec = add_frame(1'b1, 1'b1, 1'b0, 8, 0, 1 + i % 3);
      uniform_field(spec, vectors[i][0], vectors[i][1], 0, 0);
    end
    // the property is checked on the reference model here, and the words
    // are compared with that model by the checker
    foreach (vectors[i]) begin
      mismatches = 0;
      for (int y = 16; y < height - 16; y++) begin
        for (int x = 32; x < width - 32; x++) begin
          x0   = x - vectors[i][0] / 2;
          y0   = y - vectors[i][1] / 2;
          want = pictures[0].at(x0, y0);
          got  = reference_pixel(frames[i], pictures[0], pictures[1+i%3], x, y);
          if (got.y != want.y) mismatches++;
          if (vectors[i][0] % 4 == 0 && got.c != want.c) mismatches++;
        end
      end
      check(mismatches == 0, $sformatf("pan %0d reproduces the shifted original", i));
    end
    run_sequential();
    for (int i = 0; i < num_frames; i++) check_frame(i, 1'b1);
    check_counts();
  endtask

  task automatic scenario_perpixel();
    frc_frame_spec spec;
    for (int i = 0; i < 6; i++) begin
      spec = add_frame(1'b1, 1'b1, 1'b0, rng.range(1, 15), i % 2, 2 + i % 2);
      if (i < 2) begin
        blocky_field(spec, 20, 6);
      end else if (i < 4) begin
        random_field(spec, 128, 64, 1'b1);
      end else begin
        random_field(spec, 6, 3, 1'b1);
      end
    end
    run_sequential();
    for (int i = 0; i < num_frames; i++) check_frame(i, 1'b1);
    check_counts();
  endtask

  task automatic scenario_fade();
    frc_frame_spec spec;
    int fetches[6] = '{1, 2, 0, 0, 1, 2};
    int fades[6] = '{0, 0, 16, 7, 3, 12};
    int ks[6] = '{5, 11, 8, 4, 12, 9};
    foreach (fetches[i]) begin
      spec = add_frame(1'b1, 1'b1, 1'b0, ks[i], 0, 1);
      uniform_field(spec, 5 - 2 * i, i - 3, fetches[i], fades[i]);
    end
    run_sequential();
    for (int i = 0; i < num_frames; i++) check_frame(i, 1'b1);
    check_counts();
  endtask

  // Copies read one co-sited window of A per group, black frames nothing.
  task automatic scenario_copy_black();
    frc_frame_spec spec;
    int copies;
    mark = 0;
    spec = add_frame(1'b0, 1'b0, 1'b0, 0, 0, 0);
    spec = add_frame(1'b1, 1'b0, 1'b1, 0, 1, 0);
    random_field(spec, 50, 20, 1'b1);
    spec = add_frame(1'b1, 1'b1, 1'b1, 6, 2, 3);
    random_field(spec, 50, 20, 1'b1);
    spec = add_frame(1'b0, 1'b0, 1'b0, 0, 0, 0);
    spec = add_frame(1'b1, 1'b1, 1'b0, 0, 3, 0);
    run_sequential();
    for (int i = 0; i < num_frames; i++) check_frame(i, 1'b1);
    check_counts();
    copies = 3;
    check(cache_requests[0] == copies * group_count * height, $sformatf(
          "one A window per copied group (%0d)", cache_requests[0]));
    check(cache_requests[1] == 0, "no B window in copies and black frames");
    check(rescue_reads == 0, "no rescue read with a zero mark");
  endtask

  task automatic scenario_abort();
    frc_frame_spec spec;
    for (int i = 0; i < 6; i++) begin
      spec = add_frame(1'b1, 1'b1, 1'b0, 3 + 2 * i, i % 2, 2 + i % 2);
      uniform_field(spec, 3 * i - 7, 2 - i, 0, 0);
    end
    // frame 0 completes, frame 1 is cut in the middle, frames 2 and 3 start
    // back to back so that 2 is retired unstarted, then 4 and 5 complete
    given_up_groups = group_count * height;
    run_to_middle_of_frame_1();
    start_frame(2);
    run_frame(3);
    start_frame(4);
    while (results[4].words < 3) @(posedge clk);
    run_last_frames(5);
    check_frame(0, 1'b1);
    check(results[1].words > 0 && results[1].words < group_count * height, "frame 1 cut");
    check(results[1].mismatches == 0, "frame 1 prefix correct");
    check(results[2].words == 0, "frame 2 skipped");
    check_frame(3, 1'b1);
    check(results[4].mismatches == 0 && results[4].words < group_count * height, "frame 4 cut");
    check_frame(5, 1'b1);
    check(retire_cycle[2] > start_cycle[3], "skipped frame retires after its successor starts");
    check(retire_cycle[1] > start_cycle[2], "aborted frame retires after the next start");
    // The skipped frame has A, so every one of its groups is counted black.
    check_counts();
  endtask

  // Datapath rate with hits only
  task automatic scenario_throughput();
    frc_frame_spec spec;
    real rate;
    cache_lat_min   = 6;
    cache_lat_max   = 6;
    cache_ready_pct = 100;
    ready_pct       = 100;
    motion_pct      = 100;
    mark            = 0;
    spec            = add_frame(1'b1, 1'b1, 1'b0, 8, 0, 1);
    uniform_field(spec, 3, -1, 0, 0);
    spec = add_frame(1'b1, 1'b1, 1'b0, 5, 1, 2);
    uniform_field(spec, -17, 4, 0, 0);
    spec = add_frame(1'b1, 1'b1, 1'b1, 0, 2, 0);
    run_sequential();
    for (int i = 0; i < num_frames; i++) check_frame(i, 1'b1);
    rate = 4.0 * ev_total[FRC_EV_INTERP_GROUPS] / ev_total[FRC_EV_INTERP_CYCLES];
    $display("throughput: %0d groups in %0d cycles, %0.3f pixels per clock",
             ev_total[FRC_EV_INTERP_GROUPS], ev_total[FRC_EV_INTERP_CYCLES], rate);
    check(rate >= 3.6, $sformatf("uniform vectors at %0.3f pixels per clock", rate));
    check_counts();
  endtask

  // --------------------------------------------------------------------------
  // Raster-paced scenarios
  // --------------------------------------------------------------------------
  task automatic raster_frames(int count);
    frc_frame_spec spec;
    for (int i = 0; i < count; i++) begin
      spec = add_frame(1'b1, 1'b1, 1'b0, 8, i % 2, 2 + i % 2);
      uniform_field(spec, 6 - i, 1, 0, 0);
    end
  endtask

  function automatic longint frame_line_cycle(int frame, int line);
    return raster_origin + longint'(frame) * (blank_lines + height) * line_period +
        longint'(blank_lines + line) * line_period;
  endfunction

  // Raster-paced frames with a cache burst between two lines
  task automatic run_raster_burst(int first_frame, int first_line, int last_frame, int last_line,
                                  bit stall_memory);
    fork
      run_raster();
      begin
        while (raster_origin < 0) @(posedge clk);
        burst_start = frame_line_cycle(first_frame, first_line);
        burst_end   = frame_line_cycle(last_frame, last_line);
        if (stall_memory) begin
          mem_stall_start = burst_start;
          mem_stall_end   = burst_end;
        end
      end
    join
  endtask

  task automatic setup_raster();
    raster_mode = 1'b1;
    width       = 256;
    height      = 48;
    blank_lines = 8;
    line_period = 100;
    group_count = width / 4;
  endtask

  task automatic scenario_lead(int burst_tenths, int mode);
    raster_frames(4);
    fork
      run_raster();
      begin
        while (raster_origin < 0) @(posedge clk);
        burst_start = frame_line_cycle(1, 12);
        burst_end   = burst_start + burst_tenths * line_period / 10;
        // Rescue reads stall long enough for black groups, and resume before
        // the burst ends, so rows six lines below the drain are rescued
        // before the late interpolator writes arrive.
        if (mode == 1) begin
          mem_stall_start = burst_start;
          mem_stall_end   = burst_end - 2 * line_period;
        end
      end
    join
    check_counts();
  endtask

  // The cache stops from the start of frame 1 until its third active line,
  // so its first groups are not interpolated in time. They go out co-sited
  // or black on time and every frame stays aligned.
  task automatic scenario_soon_late();
    allow_cosited = 1'b1;
    allow_black   = 1'b1;
    raster_frames(4);
    fork
      run_raster();
      begin
        while (raster_origin < 0) @(posedge clk);
        burst_start = frame_line_cycle(1, -blank_lines) + 4;
        burst_end   = frame_line_cycle(1, 3);
      end
    join
    check_frame(0, 1'b1);
    check_frame(1, 1'b0);
    check_frame(2, 1'b1);
    check_frame(3, 1'b1);
    check(results[1].interp < group_count * height, "frame 1 starts without interpolated data");
    for (int frame = 0; frame < num_frames; frame++) begin
      check(raster_aligned[frame] && !raster_missed[frame], $sformatf(
            "raster frame %0d shown whole", frame));
    end
    check(soon_rescue_reads > 0, "rescue reads after active_soon");
    check_counts();
  endtask

  // Frame 0 keeps window responses outstanding from its last lines until
  // after the first active line of frame 1, so frame 1 begins too late for
  // its first word. It is given up and shown black, and frame 2 is aligned.
  task automatic scenario_soon_missed();
    allow_cosited = 1'b1;
    allow_black   = 1'b1;
    raster_frames(4);
    expected_misses = 1;
    // The given-up frame shows black and counts every group.
    given_up_groups = group_count * height;
    run_raster_burst(0, height - 12, 1, 2, 1'b0);
    check_frame(0, 1'b0);
    check(results[1].words == 0, $sformatf("frame 1 given up (%0d words)", results[1].words));
    check_frame(2, 1'b1);
    check_frame(3, 1'b1);
    check(raster_missed[1] && !raster_aligned[1], "raster frame 1 black");
    for (int frame = 0; frame < num_frames; frame++) begin
      if (frame != 1) begin
        check(raster_aligned[frame] && !raster_missed[frame], $sformatf(
              "raster frame %0d shown whole", frame));
      end
    end
    check_counts();
  endtask

  // The cache and the memory stop answering in the last lines of frame 1
  // and stay silent until frame 4 has passed its first active line. Frame 1
  // cannot retire, so frames 2 and 3 retire without starting and frame 4
  // begins too late and is given up. Frames 2 and 4 have A, so each counts
  // all of its groups. Frame 3 has none and is black without a count.
  task automatic scenario_skip_count();
    frc_frame_spec spec;
    allow_cosited = 1'b1;
    allow_black   = 1'b1;
    for (int i = 0; i < 6; i++) begin
      if (i == 3) begin
        void'(add_frame(1'b0, 1'b0, 1'b0, 0, 0, 0));
      end else begin
        spec = add_frame(1'b1, 1'b1, 1'b0, 8, i % 2, 2 + i % 2);
        uniform_field(spec, 6 - i, 1, 0, 0);
      end
    end
    expected_misses = 3;
    given_up_groups = 2 * group_count * height;
    run_raster_burst(1, 30, 4, 2, 1'b1);
    check_frame(0, 1'b1);
    check_frame(1, 1'b0);
    for (int frame = 2; frame <= 4; frame++) begin
      check(results[frame].words == 0, $sformatf(
            "frame %0d sends no word (%0d)", frame, results[frame].words));
      check(raster_missed[frame] && !raster_aligned[frame], $sformatf(
            "raster frame %0d black", frame));
    end
    check_frame(5, 1'b1);
    check(raster_aligned[5] && !raster_missed[5], "raster frame 5 shown whole");
    check_hard_underflow(results[1].black + 2 * group_count * height, $sformatf(
                         "with %0d black groups of frame 1 and every group of frames 2 and 4",
                         results[1].black));
    check_counts();
  endtask

  // Frame 1 is aborted with window responses and rescue reads held, and 48
  // frame starts arrive before they are released. Frames 2 to 48 then
  // retire without starting. The frames with A among them are counted
  // first, so the first of those retire pulses, one for each frame with A,
  // each follow the count of one frame's groups. Frame 49 then begins with
  // its own descriptor.
  localparam int WaitingStarts = 48;

  task automatic scenario_skip_many();
    frc_frame_spec spec;
    int            newest;
    int            owing;
    int            counted;
    longint        held;
    longint        released;
    longint        frame_groups;
    bit            seen_a;
    bit            seen_black;
    newest       = 1 + WaitingStarts;
    frame_groups = longint'(group_count) * height;
    owing        = 0;
    seen_a       = 1'b0;
    seen_black   = 1'b0;

    // Frames
    link_frames(2, -1);
    for (int i = 2; i < newest; i++) begin
      if ((i == 2) || (i != 3 && rng.chance(40))) begin
        void'(add_frame(1'b0, 1'b0, 1'b0, 0, 0, 0));
        seen_black = 1'b1;
      end else begin
        void'(add_frame(1'b1, 1'b1, 1'b1, 0, rng.range(0, NumBuffers - 1), 0));
        owing++;
        seen_a = 1'b1;
      end
    end
    spec = add_frame(1'b1, 1'b1, 1'b0, 11, 1, 2);
    uniform_field(spec, -5, 2, 0, 0);
    check(seen_a && seen_black, "waiting frames with and without A");
    given_up_groups = owing * frame_groups;

    // Reads of frame 1 held across the frame starts
    run_to_middle_of_frame_1();
    burst_start     = cycle;
    burst_end       = cycle + 64'd1_000_000_000;
    mem_stall_start = burst_start;
    mem_stall_end   = burst_end;
    repeat (10) @(posedge clk);
    held = cache_queue[0].size() + cache_queue[1].size() + mem_reads.size();
    check(held != 0, $sformatf("reads of frame 1 held at its abort (%0d)", held));
    for (int i = 2; i <= newest; i++) begin
      start_frame(i);
      repeat (rng.range(0, 30)) @(posedge clk);
    end
    repeat (500) @(posedge clk);
    check(retired == 1, $sformatf("only frame 0 retired while frame 1 is held (%0d)", retired));
    check(ev_total[FRC_EV_HARD_UNDERFLOW] == 0, "nothing counted while frame 1 is held");

    // Release
    released      = cycle;
    burst_end     = cycle;
    mem_stall_end = cycle;
    wait_frame_words(newest, frames_done_timeout);
    wait_retired(num_frames, 20000);

    check_frame(0, 1'b1);
    check(results[1].mismatches == 0 && results[1].words < frame_groups, "frame 1 cut");
    check(retire_cycle[1] > released, "frame 1 retires after its reads return");
    check(retire_hard[1] == 0, "frame 1 counts nothing");
    for (int i = 2; i < newest; i++) begin
      counted = (i - 1 < owing) ? i - 1 : owing;
      check(results[i].words == 0, $sformatf("frame %0d sends no word (%0d)", i, results[i].words));
      check(retire_hard[i] == counted * frame_groups, $sformatf(
            "HARD_UNDERFLOW %0d at the retire of frame %0d, expected %0d", retire_hard[i], i,
            counted * frame_groups));
    end
    check(results[newest].first_word > retire_cycle[newest-1],
          "newest frame begins after every waiting frame retired");
    check_frame(newest, 1'b1);
    check_hard_underflow(owing * frame_groups, $sformatf(
                         "with every group of the %0d waiting frames with A", owing));
    check_counts();
  endtask

  // A slow cache keeps the lead below the mark through the blanking. The
  // rescue reader waits for active_soon and then reads.
  task automatic scenario_rescue_soon();
    allow_cosited   = 1'b1;
    allow_black     = 1'b1;
    mark            = 4;
    cfg.rescue_mark = 3'(mark);
    cache_lat_min   = 40;
    cache_lat_max   = 80;
    raster_frames(3);
    run_raster();
    for (int i = 0; i < num_frames; i++) check_frame(i, 1'b0);
    check(soon_rescue_reads > 0, "rescue reads after active_soon");
    check_counts();
  endtask

  // Every tile of the first tile row of buffer 0 is bad, so each segment of
  // the first lines of frame 0 leaves a hole request before active_soon.
  // Four requests wait and the holes of later ones stay empty, so frame 0
  // drains black groups. Frame 1 reads no bad tile.
  task automatic scenario_hole_queue();
    allow_cosited_bad_only = 1'b1;
    allow_black_bad_only   = 1'b1;
    raster_frames(3);
    run_raster();
    for (int i = 0; i < num_frames; i++) check_frame(i, 1'b0);
    check(results[0].black > 0, $sformatf(
          "holes past the queue drain black (%0d co-sited, %0d black)",
          results[0].cosited,
          results[0].black
          ));
    check(results[1].interp == group_count * height, "frame without bad tiles fully interpolated");
    for (int frame = 0; frame < num_frames; frame++) begin
      check(raster_aligned[frame] && !raster_missed[frame], $sformatf(
            "raster frame %0d shown whole", frame));
    end
    check_counts();
  endtask

  // Mixed frames on the raster with random bursts, errors and latencies
  task automatic scenario_random();
    frc_frame_spec spec;
    int kind;
    allow_cosited = 1'b1;
    allow_black   = 1'b1;
    cache_lat_max = rng.range(4, 30);
    mem_lat_max   = rng.range(25, 150);
    mem_err_pct   = rng.range(0, 10);
    mem_err_partial = 1'b1;
    motion_pct    = rng.range(70, 100);
    for (int i = 0; i < 8; i++) begin
      kind = rng.range(0, 9);
      if (kind == 0) begin
        void'(add_frame(1'b0, 1'b0, 1'b0, 0, 0, 0));
      end else if (kind <= 2) begin
        void'(add_frame(1'b1, 1'b1, 1'b1, 0, rng.range(0, 3), 0));
      end else begin
        spec = add_frame(1'b1, 1'b1, 1'b0, rng.range(1, 15), rng.range(0, 1), rng.range(2, 3));
        if (kind <= 5) begin
          uniform_field(spec, rng.range(-40, 40), rng.range(-20, 20), rng.range(0, 2), rng.chance(30
                        ) ? rng.range(0, 16) : 0);
        end else begin
          random_field(spec, rng.range(1, 128), rng.range(1, 64), 1'b1);
        end
      end
    end
    fork
      run_raster();
      begin
        while (raster_origin < 0) @(posedge clk);
        for (int frame = 1; frame < num_frames; frame++) begin
          while (cycle < frame_line_cycle(frame, rng.range(0, height - 10))) @(posedge clk);
          burst_start = cycle;
          burst_end   = cycle + rng.range(1, 90) * line_period / 10;
          if (rng.chance(30)) begin
            mem_stall_start = burst_start;
            mem_stall_end   = burst_end;
          end
        end
      end
    join
    for (int i = 0; i < num_frames; i++) check_frame(i, 1'b0);
    check_counts();
  endtask

  // --------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "zero";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    rng = new(seed);
    if (!$value$plusargs("DEBUG=%d", debug_level)) debug_level = 0;
    debug = debug_level != 0;
    if (!$value$plusargs("BURST=%d", burst_tenths)) burst_tenths = 0;
    void'($value$plusargs("MARK=%d", mark));

    if (test_name == "lead_ok" || test_name == "lead_over" || test_name == "rescue_stall" ||
        test_name == "rescue_err" || test_name == "rescue_err_partial" ||
        test_name == "cache_err_raster" || test_name == "random" || test_name == "soon_late" ||
        test_name == "soon_missed" || test_name == "rescue_soon" || test_name == "hole_queue" ||
        test_name == "skip_count") begin
      setup_raster();
    end
    if (test_name == "perpixel") begin
      width  = 192;
      height = 24;
    end
    if (test_name == "wide" || test_name == "wide_rescue") begin
      width  = 3840;
      height = 16;
    end
    // A 3840-wide raster at 120 Hz has a line period of 1481.5 core cycles.
    // The memory answers every rescue read after 250 cycles without stalls,
    // and the reader may keep as many reads in flight as it has tags.
    if (test_name == "wide_stall") begin
      width         = 3840;
      height        = 96;
      raster_mode   = 1'b1;
      blank_lines   = 8;
      line_period   = 1481;
      mem_lat_min   = 250;
      mem_lat_max   = 250;
      mem_ready_pct = 100;
      mem_rsp_pct   = 100;
      mem_max_reads = 16;
      mark          = 2;
      fb_stride     = 64'h100;
    end
    if (test_name == "wide_rescue") begin
      raster_mode   = 1'b1;
      blank_lines   = 6;
      line_period   = 1500;
      mem_lat_min   = 240;
      mem_lat_max   = 260;
      mem_max_reads = 8;
      mark          = 4;
    end
    void'($value$plusargs("MEM_READS=%d", mem_max_reads));
    group_count = width / 4;
    random_pictures();

    if (test_name == "cache_err" || test_name == "cache_err_raster") begin
      bad_tile[0][1*256+1] = 1'b1;
      bad_tile[3][2*256+3] = 1'b1;
    end
    if (test_name == "hole_queue") begin
      for (int tx = 0; tx < width / 32; tx++) bad_tile[0][tx] = 1'b1;
    end
    build_memory();

    cfg             = '0;
    cfg.enable      = 1'b1;
    cfg.width       = frc_coord_t'(width);
    cfg.height      = frc_coord_t'(height);
    cfg.rescue_mark = 3'(mark);
    desc            = '0;

    // Tile pages of each buffer from the test's own layout
    for (int b = 0; b < MaxBuffers; b++) begin
      buf_pages[b].fb_page = frc_page_t'(tile_address(FbBase, fb_stride, b, width, 0, 0) >> 12);
    end

    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);

    case (test_name)
      "zero":        scenario_zero();
      "uniform":     scenario_uniform();
      "pan":         scenario_pan();
      "perpixel":    scenario_perpixel();
      "fade":        scenario_fade();
      "copy_black": begin
        cfg.rescue_mark = '0;
        scenario_copy_black();
      end
      "abort":       scenario_abort();
      "throughput": begin
        cfg.rescue_mark = '0;
        scenario_throughput();
      end
      "cache_err": begin
        allow_cosited_bad_only = 1'b1;
        for (int i = 0; i < 4; i++) begin
          frc_frame_spec spec;
          spec = add_frame(1'b1, 1'b1, i == 3, 4 + 2 * i, 0, 3);
          uniform_field(spec, 2 * i - 3, 1 - i, 0, 0);
        end
        run_sequential();
        for (int i = 0; i < num_frames; i++) check_frame(i, 1'b0);
        check_counts();
        check(ev_total[FRC_EV_UNDERFLOW] > 0, "bad tiles drain co-sited");
        check(ev_total[FRC_EV_HARD_UNDERFLOW] == 0, "every hole rescued");
      end
      "lead_ok": begin
        scenario_lead(burst_tenths > 0 ? burst_tenths : 45, 0);
        for (int i = 0; i < num_frames; i++) check_frame(i, 1'b1);
        check(ev_total[FRC_EV_UNDERFLOW] == 0 && ev_total[FRC_EV_HARD_UNDERFLOW] == 0,
              "a miss burst within the lead causes no underflow");
      end
      "lead_over": begin
        allow_cosited = 1'b1;
        scenario_lead(90, 0);
        for (int i = 0; i < num_frames; i++) check_frame(i, 1'b0);
        check(ev_total[FRC_EV_UNDERFLOW] > 0, "a long miss burst drains co-sited groups");
        check(ev_total[FRC_EV_HARD_UNDERFLOW] == 0, "rescue reads keep up");
        check(results[2].interp == group_count * height, "next frame fully interpolated");
      end
      "rescue_stall": begin
        allow_cosited = 1'b1;
        allow_black   = 1'b1;
        scenario_lead(90, 1);
        for (int i = 0; i < num_frames; i++) check_frame(i, 1'b0);
        check(ev_total[FRC_EV_HARD_UNDERFLOW] > 0, "stalled rescue reads drain black");
        check(ev_total[FRC_EV_LATE_WRITE] > 0, "late interpolator writes are counted");
        check(results[2].interp == group_count * height, "next frame fully interpolated");
      end
      "rescue_err": begin
        allow_black = 1'b1;
        mem_err_pct = 100;
        scenario_lead(90, 0);
        for (int i = 0; i < num_frames; i++) check_frame(i, 1'b0);
        check(ev_total[FRC_EV_HARD_UNDERFLOW] > 0, "failed rescue reads drain black");
        check(rescue_errors > 0, "rescue reads were made");
      end
      "black": begin
        for (int i = 0; i < 3; i++) void'(add_frame(1'b0, 1'b0, 1'b0, 0, 0, 0));
        run_sequential();
        for (int i = 0; i < num_frames; i++) check_frame(i, 1'b0);
        check_counts();
        check(cache_requests[0] == 0 && cache_requests[1] == 0 && rescue_reads == 0,
              "black frames read nothing");
        check(ev_total[FRC_EV_INTERP_CYCLES] == 0 && ev_total[FRC_EV_INTERP_GROUPS] == 0,
              "black frames are not interpolator work");
      end
      "rescue_err_partial": begin
        allow_cosited   = 1'b1;
        allow_black     = 1'b1;
        mem_err_pct     = 50;
        mem_err_partial = 1'b1;
        scenario_lead(90, 0);
        for (int i = 0; i < num_frames; i++) check_frame(i, 1'b0);
        check(ev_total[FRC_EV_HARD_UNDERFLOW] + ev_total[FRC_EV_UNDERFLOW] > 0, "underflow seen");
        check(rescue_errors > 0, "some rescue reads failed");
      end
      "cache_err_raster": begin
        allow_cosited_bad_only = 1'b1;
        allow_black_bad_only   = 1'b1;
        scenario_lead(20, 0);
        for (int i = 0; i < num_frames; i++) check_frame(i, 1'b0);
        check(ev_total[FRC_EV_UNDERFLOW] + ev_total[FRC_EV_HARD_UNDERFLOW] > 0,
              "bad tiles leave groups to the rescue path");
        // The holes are rescued well ahead of the drain, so none drains black.
        check(ev_total[FRC_EV_HARD_UNDERFLOW] == 0, "every hole rescued before the drain");
      end
      "random":      scenario_random();
      "hole_queue":  scenario_hole_queue();
      "soon_late":   scenario_soon_late();
      "soon_missed": scenario_soon_missed();
      "rescue_soon": scenario_rescue_soon();
      "skip_count":  scenario_skip_count();
      "skip_many":   scenario_skip_many();
      "abort_quick", "abort_trickle": begin
        // No rescue reads, so a flush waits only for the interpolator's own
        // pipeline, and frames are cut at many points. Trickling windows
        // leave single groups in flight when a frame is cut.
        frc_frame_spec spec;
        cfg.rescue_mark = '0;
        cache_lat_min   = 2;
        cache_lat_max   = (test_name == "abort_trickle") ? 40 : 4;
        cache_ready_pct = (test_name == "abort_trickle") ? 10 : 100;
        motion_pct      = 100;
        for (int i = 0; i < 12; i++) begin
          spec = add_frame(1'b1, 1'b1, i % 3 == 2, 2 + i, i % 2, 2 + i % 2);
          uniform_field(spec, 3 - i, i % 3, 0, 0);
        end
        for (int i = 0; i < 11; i++) begin
          start_frame(i);
          while (results[i].words < 40 + 37 * i) @(posedge clk);
          repeat (i % 4) @(posedge clk);
        end
        start_frame(11);
        wait_frame_words(11, frames_done_timeout);
        wait_retired(num_frames, 20000);
        for (int i = 0; i < num_frames; i++) begin
          check(results[i].mismatches == 0, $sformatf("frame %0d words correct", i));
        end
        check_frame(11, 1'b1);
        check_counts();
      end
      "wide": begin
        frc_frame_spec spec;
        spec = add_frame(1'b1, 1'b1, 1'b0, 8, 0, 1);
        uniform_field(spec, -90, 5, 0, 0);
        spec = add_frame(1'b1, 1'b1, 1'b1, 0, 3, 0);
        spec = add_frame(1'b1, 1'b1, 1'b0, 13, 2, 3);
        blocky_field(spec, 128, 10);
        run_sequential();
        for (int i = 0; i < num_frames; i++) check_frame(i, 1'b1);
        check_counts();
        check(rescue_reads > 0, "rescue reads across the width");
      end
      "wide_rescue": begin
        frc_frame_spec spec;
        allow_cosited = 1'b1;
        allow_black = 1'b1;
        spec = add_frame(1'b1, 1'b1, 1'b0, 8, 0, 1);
        uniform_field(spec, -90, 5, 0, 0);
        spec = add_frame(1'b1, 1'b1, 1'b1, 0, 3, 0);
        run_raster_burst(0, 2, 0, 12, 1'b0);
        for (int i = 0; i < num_frames; i++) check_frame(i, 1'b0);
        check_counts();
        // With eight reads of 250 cycles in flight the reader supplies all but
        // the first columns after it starts.
        check(results[0].cosited > group_count * 4, "co-sited rows across the width");
        check(results[0].black * 20 < results[0].cosited, $sformatf(
              "rescue supplies 95%% of underflowed groups (%0d black)", results[0].black));
      end
      "replay": begin
        int retired_before;
        replays_allowed = 1;
        link_frames(3, 2);
        run_to_middle_of_frame_1();
        retired_before = retired;
        lose_link();
        wait_frame_words(1, frames_done_timeout);
        check(replays == 1, $sformatf("frame 1 replayed from its first word (%0d)", replays));
        check(retired == retired_before, "a replay sends no retire pulse");
        run_last_frames(2);
        for (int i = 0; i < num_frames; i++) check_frame(i, 1'b1);
        check_counts();
      end
      // The link is lost in the cycle in which the drain queues the first
      // word of frame 1, so the word waits ahead of the crossing. Once the
      // link is back, the first words taken must be the replay's first word
      // and the two after it, because the raster keeps a first word at its
      // head for the next first active beat.
      "replay_queued": begin
        longint limit;
        link_frames(3, 2);
        run_frame(0);
        start_frame(1);
        @(negedge clk iff (dut.u_drain.send && !dut.u_drain.sent_any_q));
        link_down = 1'b1;
        @(negedge clk);
        check(out_valid && out_word.first && !out_ready,
              "first word of frame 1 queued as the link is lost");
        repeat (60) @(posedge clk);
        link_down     = 1'b0;
        link_returned = 1'b1;
        limit         = cycle + frames_done_timeout;
        while (returned_firsts.size() < 3 && cycle < limit) @(posedge clk);
        check(returned_firsts.size() == 3 && returned_firsts[0] && !returned_firsts[1] &&
                  !returned_firsts[2], $sformatf(
              "replay's first word and the two after it taken first (%p)", returned_firsts));
        wait_frame_words(1, frames_done_timeout);
        check(restarts == 1, $sformatf("frame 1 replayed once (%0d)", restarts));
        run_last_frames(2);
        for (int i = 0; i < num_frames; i++) check_frame(i, 1'b1);
        check_counts();
      end
      // The cache stops while the link is down, so frame 1 is still
      // flushing when frame 2 starts. Its replay never begins, and the
      // restarted raster would have shown it black, so every one of its
      // groups is counted.
      "replay_cut": begin
        link_frames(3, 2);
        given_up_groups = group_count * height;
        run_to_middle_of_frame_1();
        burst_start = cycle;
        burst_end   = cycle + 3000;
        lose_link();
        repeat (500) @(posedge clk);
        run_last_frames(2);
        check_frame(0, 1'b1);
        check(results[1].mismatches == 0 && results[1].words < group_count * height,
              "frame 1 cut and not replayed");
        check(retire_cycle[1] > burst_end, "frame 1 retires after its flush");
        check_frame(2, 1'b1);
        check_hard_underflow(group_count * height, "counts every group of frame 1");
        check_counts();
      end
      // Frame 1 is cut by frame 2 before its first word and counts its
      // groups. The link is lost during the count, and no replay follows
      // because frame 2 waits, so the groups are counted once.
      "lost_counting": begin
        longint limit;
        link_frames(4, 3);
        given_up_groups = group_count * height;
        run_frame(0);
        burst_start = cycle;
        burst_end   = cycle + 2000;
        start_frame(1);
        repeat (300) @(posedge clk);
        start_frame(2);
        limit = cycle + 10000;
        while (!dut.count_q && cycle < limit) @(posedge clk);
        check(dut.count_q, "frame 1 counted after its flush");
        repeat (20) @(posedge clk);
        check(!dut.u_drain.idle_o, "link lost during the count");
        lose_link();
        wait_frame_words(2, frames_done_timeout);
        run_last_frames(3);
        check_frame(0, 1'b1);
        check(results[1].words == 0, $sformatf("frame 1 sends no word (%0d)", results[1].words));
        check_frame(2, 1'b1);
        check_frame(3, 1'b1);
        check(replays == 0 && restarts == 0, "no replay");
        check_hard_underflow(group_count * height, "counts every group of frame 1 once");
        check_counts();
      end
      // Frame 1 has sent every word when frame 2 starts, and rescue reads
      // held by the memory keep it from retiring. The link is lost in that
      // wait. The raster has shown frame 1 whole, so nothing is counted.
      "lost_after_start": begin
        link_frames(4, 2);
        run_to_middle_of_frame_1();
        mem_stall_start = cycle;
        mem_stall_end   = cycle + 4000;
        wait_frame_words(1, frames_done_timeout);
        start_frame(2);
        repeat (20) @(posedge clk);
        check(retired == 1 && mem_reads.size() != 0, "frame 1 waits for its rescue reads");
        lose_link();
        wait_frame_words(2, frames_done_timeout);
        run_last_frames(3);
        for (int i = 0; i < num_frames; i++) check_frame(i, 1'b1);
        check(retire_cycle[1] > mem_stall_end, "frame 1 retires after its rescue reads");
        check(replays == 0 && restarts == 0, "no replay");
        check_hard_underflow(0, "with every frame shown whole");
        check_counts();
      end
      // The active CTRL.ENABLE is cleared for frame 1, after which the raster
      // stops. The link is lost while frame 1 is held, once before and once
      // after the enable is set again. Frame 1 is not replayed and no word
      // is sent until frame 2, the black frame 0 of the new run, starts.
      // Frame 1 was shown whole, so its retire counts nothing.
      "lost_disabled": begin
        frc_frame_spec spec;
        longint        held;
        for (int i = 0; i < 2; i++) begin
          spec = add_frame(1'b1, 1'b1, 1'b0, 6 + 2 * i, i, 2 + i);
          uniform_field(spec, 2 * i - 3, 1 - i, 0, 0);
        end
        void'(add_frame(1'b0, 1'b0, 1'b0, 0, 0, 0));
        spec = add_frame(1'b1, 1'b1, 1'b1, 0, 2, 0);
        run_frame(0);
        @(posedge clk);
        cfg.enable <= 1'b0;
        run_frame(1);
        repeat (200) @(posedge clk);
        held = words_out;
        for (int loss = 0; loss < 2; loss++) begin
          if (loss == 1) begin
            cfg.enable <= 1'b1;
            repeat (300) @(posedge clk);
          end
          lose_link();
          repeat (3000) @(posedge clk);
          check(
              words_out == held && restarts == 0, $sformatf(
              "no replay after loss %0d (%0d words, %0d restarts)", loss, words_out - held, restarts
              ));
          check(retired == 1, $sformatf("frame 1 held after loss %0d", loss));
        end
        run_last_frames(2);
        for (int i = 0; i < num_frames; i++) check_frame(i, 1'b1);
        check(retire_cycle[1] > start_cycle[2], "frame 1 retires at the next frame start");
        check_hard_underflow(0, "with every frame shown whole");
        check_counts();
      end
      "wide_stall": begin
        frc_frame_spec spec;
        int stalled_lines;
        allow_cosited = 1'b1;
        allow_black = 1'b1;
        spec = add_frame(1'b1, 1'b1, 1'b0, 8, 0, 1);
        uniform_field(spec, -90, 5, 0, 0);
        spec = add_frame(1'b1, 1'b1, 1'b1, 0, 3, 0);
        run_raster_burst(0, 2, 0, 2 + 72, 1'b0);
        for (int i = 0; i < num_frames; i++) check_frame(i, 1'b0);
        check_counts();
        stalled_lines = results[0].cosited / group_count;
        check(
            stalled_lines >= 64, $sformatf(
            "at least 64 lines without interpolated data (%0d co-sited groups)", results[0].cosited
            ));
        check(results[0].black == 0 && ev_total[FRC_EV_HARD_UNDERFLOW] == 0, $sformatf(
              "every group co-sited, none black (%0d black, %0d hard underflows)",
              results[0].black,
              ev_total[FRC_EV_HARD_UNDERFLOW]
              ));
        check(results[1].interp == group_count * height, "copy frame after the stall whole");
        check(first_cycles > 0, "first band of the stall marked for the memory port");
        for (int frame = 0; frame < num_frames; frame++) begin
          check(raster_aligned[frame] && !raster_missed[frame], $sformatf(
                "raster frame %0d shown whole", frame));
        end
        $display("wide_stall: %0d co-sited, %0d black, %0d rescue reads, %0d beats",
                 results[0].cosited, results[0].black, rescue_reads, rescue_beats);
      end
      default: begin
        note($sformatf("unknown test %s", test_name));
        failed++;
      end
    endcase

    repeat (20) @(posedge clk);
    $display("%s seed %0d: events underflow %0d hard %0d late %0d rescue %0d errors %0d early %0d",
             test_name, seed, ev_total[FRC_EV_UNDERFLOW], ev_total[FRC_EV_HARD_UNDERFLOW],
             ev_total[FRC_EV_LATE_WRITE], ev_total[FRC_EV_RESCUE_READ],
             ev_total[FRC_EV_RESCUE_RRESP_ERR], early_rescue_reads);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "test %s failed", test_name);
    $finish;
  end

  // ==========================================================================
  // Watchdog
  // ==========================================================================
  initial begin
    longint limit;
    if (!$value$plusargs("MAX_CYCLES=%d", limit)) limit = 3000000;
    while (cycle < limit) @(posedge clk);
    $display("watchdog: %0d cycles", cycle);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

endmodule
