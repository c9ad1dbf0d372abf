// ============================================================================
// frc_tb_panel_model.sv : raster timing checker and frame capture
// ============================================================================

module frc_tb_panel_model
  import frc_pkg::*;
  import frc_tb_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 de_i,
    input logic                 hsync_i,
    input logic                 vsync_i,
    input logic [GroupBits-1:0] data_i
);

  // ==========================================================================
  // Expected raster
  // ==========================================================================
  // Horizontal values are clk_out cycles (four pixels each) and vertical ones
  // lines, both counted from the first DE of the frame. The sync intervals
  // are [start, end) and may wrap around the line or the frame.
  int unsigned     h_total = 80;
  int unsigned     h_active = 64;
  int unsigned     h_sync_start = 68;
  int unsigned     h_sync_end = 72;
  int unsigned     v_active = 128;
  int unsigned     v_total = 134;
  int unsigned     v_total_min = 134;
  int unsigned     v_total_max = 134;
  int unsigned     v_sync_start = 130;
  int unsigned     v_sync_end = 132;
  int unsigned     v_sync_x = 0;
  bit              v_sync_from_end = 1'b0;
  bit              hsync_high = 1'b1;
  bit              vsync_high = 1'b1;

  // ==========================================================================
  // Controls and results
  // ==========================================================================
  bit              enabled = 1'b0;
  bit              check_blank_data = 1'b1;
  bit              keep_frames = 1'b0;
  int              tag = -1;
  int unsigned     max_messages = 20;
  int unsigned     errors = 0;
  int unsigned     checks = 0;
  int unsigned     frames = 0;
  int unsigned     complete_frames = 0;
  longint unsigned cycle_q = 0;
  int              yuv_fd = 0;
  int              log_fd = 0;
  frc_tb_frame     frame_q                 [$];
  event            frame_captured;
  event            active_begin;
  event            active_end;

  // ==========================================================================
  // Tracking state
  // ==========================================================================
  bit              locked = 1'b0;
  int unsigned     x = 0;
  int unsigned     line = 0;
  int unsigned     idle_cycles = 0;
  int unsigned     frame_errors = 0;
  int              vs_on_line = -1;
  int              vs_off_line = -1;
  logic            de_q = 1'b0;
  logic            hs_q = 1'b0;
  logic            vs_q = 1'b0;
  bit              capturing = 1'b0;
  bit              active_done = 1'b0;
  frc_tb_frame     current;

  always @(posedge clk_i) cycle_q <= cycle_q + 1;

  // ==========================================================================
  // Files
  // ==========================================================================
  function automatic void open_files(string yuv_path, string log_path);
    yuv_fd = $fopen(yuv_path, "wb");
    log_fd = $fopen(log_path, "w");
    if (yuv_fd == 0 || log_fd == 0) begin
      $display("ERROR: panel: cannot open %s or %s", yuv_path, log_path);
      errors++;
    end else
      $fwrite(
          log_fd, "# index first_de_cycle first_de_ps vtotal complete timing_errors desc_seq\n"
      );
  endfunction

  function automatic void close_files();
    if (yuv_fd != 0) $fclose(yuv_fd);
    if (log_fd != 0) $fclose(log_fd);
    yuv_fd = 0;
    log_fd = 0;
  endfunction

  // One yuv422p10le frame, Cb from even columns and Cr from odd ones
  function automatic void write_frame(frc_tb_frame frame);
    int unsigned groups;
    groups = frame.width / GroupPixels;
    if (yuv_fd == 0) return;
    for (int unsigned plane = 0; plane < 3; plane++) begin
      for (int unsigned y = 0; y < frame.height; y++) begin
        for (int unsigned col = 0; col < frame.width; col++) begin
          frc_pix_t pix;
          pix = frame.pix[y*groups+col/GroupPixels][col%GroupPixels];
          if (plane == 0) $fwrite(yuv_fd, "%c%c", pix.y[7:0], 8'(pix.y[9:8]));
          else if ((plane == 1 && col % 2 == 0) || (plane == 2 && col % 2 == 1))
            $fwrite(yuv_fd, "%c%c", pix.c[7:0], 8'(pix.c[9:8]));
        end
      end
    end
  endfunction

  // ==========================================================================
  // Error reporting
  // ==========================================================================
  function automatic void fail(string message);
    errors++;
    frame_errors++;
    if (errors <= max_messages)
      $display("ERROR: panel: frame %0d line %0d cycle %0d: %s", frames, line, x, message);
    else if (errors == max_messages + 1) $display("panel: further timing errors not printed");
  endfunction

  function automatic bit in_interval(int unsigned value, int unsigned first, int unsigned last);
    if (first <= last) return value >= first && value < last;
    return value >= first || value < last;
  endfunction

  // ==========================================================================
  // Frame boundaries
  // ==========================================================================
  function automatic void begin_frame();
    current             = new(h_active * GroupPixels, v_active);
    current.index       = frames;
    current.tag         = tag;
    current.first_cycle = cycle_q;
    current.first_time  = $realtime;
    capturing           = 1'b1;
    active_done         = 1'b0;
    frame_errors        = 0;
    vs_on_line          = -1;
    vs_off_line         = -1;
    ->active_begin;
  endfunction

  function automatic void end_frame(int unsigned measured_total, bit cut);
    if (!capturing) return;
    capturing        = 1'b0;
    current.v_total  = measured_total;
    current.errors   = frame_errors;
    current.complete = (!cut || active_done) && frame_errors == 0;
    if (current.complete) complete_frames++;
    write_frame(current);
    if (log_fd != 0)
      $fwrite(
          log_fd,
          "%0d %0d %0.0f %0d %0d %0d %0d\n",
          current.index,
          current.first_cycle,
          current.first_time,
          measured_total,
          current.complete,
          frame_errors,
          current.tag
      );
    if (keep_frames) frame_q.push_back(current);
    frames++;
    ->frame_captured;
  endfunction

  // Vertical sync of the frame that just ended, counted from its start or
  // from the start of the next frame
  function automatic void check_vsync(int unsigned measured_total);
    int expected_on;
    int expected_off;
    if (v_sync_from_end) begin
      expected_on  = int'(measured_total) - int'(v_total - v_sync_start);
      expected_off = int'(measured_total) - int'(v_total - v_sync_end);
    end else begin
      expected_on  = int'(v_sync_start);
      expected_off = int'(v_sync_end);
    end
    checks++;
    if (vs_on_line != expected_on)
      fail($sformatf("vsync asserted on line %0d, expected %0d", vs_on_line, expected_on));
    if (vs_off_line != expected_off && !(vs_off_line == -1 && expected_off >= int'(measured_total)))
      fail($sformatf("vsync released on line %0d, expected %0d", vs_off_line, expected_off));
  endfunction

  // Drops the lock, so the next frame is found afresh
  function automatic void resync();
    if (locked && capturing) end_frame(line, 1'b1);
    locked      = 1'b0;
    idle_cycles = 0;
  endfunction

  // Closes the frame in progress at the end of a test
  function automatic void flush();
    if (locked && capturing) end_frame(0, 1'b1);
    locked = 1'b0;
  endfunction

  // ==========================================================================
  // Cycle checker
  // ==========================================================================
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      if (locked) end_frame(line, 1'b1);
      locked = 1'b0;
      idle_cycles = 0;
      de_q <= 1'b0;
    end else if (enabled) begin
      automatic bit hs_active = (hsync_i == hsync_high);
      automatic bit vs_active = (vsync_i == vsync_high);
      automatic int unsigned next_x;
      automatic int unsigned next_line;

      if (!locked) begin
        // Lock on a DE that follows at least one blank line.
        if (de_i && !de_q && idle_cycles >= h_total) begin
          locked = 1'b1;
          x      = 0;
          line   = 0;
          begin_frame();
        end
      end else begin
        // Advance the expected position
        next_x    = x + 1;
        next_line = line;
        if (next_x == h_total) begin
          next_x    = 0;
          next_line = line + 1;
        end
        x    = next_x;
        line = next_line;

        // Next frame starts at its first DE
        if (x == 0 && line >= v_active && de_i) begin
          if (line < v_total_min || line > v_total_max)
            fail($sformatf("vertical total %0d outside %0d..%0d", line, v_total_min, v_total_max));
          check_vsync(line);
          end_frame(line, 1'b0);
          line = 0;
          begin_frame();
        end else if (line > v_total_max) begin
          fail("no frame start within the longest vertical total");
          end_frame(line, 1'b1);
          locked = 1'b0;
        end
      end

      if (locked) begin
        // DE
        automatic bit expected_de = (line < v_active) && (x < h_active);
        checks++;
        if (de_i != expected_de) fail($sformatf("DE is %0d, expected %0d", de_i, expected_de));
        if (de_i && expected_de && capturing) current.pix[line*h_active+x] = frc_group_t'(data_i);
        if (!de_i && check_blank_data && data_i != '0) fail("data not zero outside DE");

        // HSYNC
        if (hs_active != in_interval(x, h_sync_start, h_sync_end))
          fail(
              $sformatf(
              "HSYNC is %0d, expected active %0d", hsync_i, in_interval(x, h_sync_start, h_sync_end)
              ));

        // VSYNC changes only at its own horizontal position
        if (vs_active != (vs_q == vsync_high)) begin
          if (x != v_sync_x)
            fail($sformatf("VSYNC changed at cycle %0d of the line, expected %0d", x, v_sync_x));
          if (vs_active) vs_on_line = int'(line);
          else vs_off_line = int'(line);
        end

        if (line == v_active - 1 && x == h_active - 1) begin
          active_done = 1'b1;
          ->active_end;
        end
      end

      idle_cycles = de_i ? 0 : idle_cycles + 1;
      de_q <= de_i;
      hs_q <= hsync_i;
      vs_q <= vsync_i;
    end
  end

endmodule
