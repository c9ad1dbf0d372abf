// ============================================================================
// frc_tb_selftest.svh : model self-test scenarios on the loopback
// ============================================================================

// ==========================================================================
// Loopback programming
// ==========================================================================
localparam logic [39:0] StFbBase = 40'h00_1000_0000;
localparam int unsigned StFrameStride = 256 * 1024;

int unsigned st_width;
int unsigned st_height;
int unsigned st_out_v_total;
int unsigned st_clip_frames;
int unsigned desc_frames_of[int];

initial begin
  forever begin
    @(u_apb.desc_changed);
    desc_frames_of[int'(u_apb.desc_seq)] = u_apb.desc_frames;
  end
end

// ==========================================================================
// Self-test library
// ==========================================================================
class frc_tb_selftest_lib;

  function automatic logic [RegAddrBits-1:0] st_stat_addr(frc_event_e index);
    return u_apb.addr_of("STAT_BASE") + RegAddrBits'(4 * index);
  endfunction

  task automatic st_read_stat(frc_event_e index, output int unsigned value);
    logic [31:0] data;
    u_apb.read(st_stat_addr(index), data);
    value = data;
  endtask

  // Source and output rasters, the output at twice the input frame rate
  task automatic st_setup();
    int unsigned h_total;
    string       clip;
    st_width       = frc_tb_arg_int("+WIDTH", 256);
    st_height      = frc_tb_arg_int("+HEIGHT", 64);
    h_total        = st_width / GroupPixels + 16;
    st_out_v_total = st_height + 6;
    clip           = frc_tb_arg_str("+CLIP", out_path("clip.yuv"));
    st_clip_frames = u_src.load_clip(clip, st_width, st_height, frc_tb_arg_int("+FRAMES", 8));
    check(st_clip_frames > 1, $sformatf("clip %s loaded", clip));
    u_src.h_total = h_total;
    u_src.v_total = st_height + 6;
    u_src.jitter  = frc_tb_jitter_e'(frc_tb_arg_int("+SRC_JITTER", 1));
    info("width", $sformatf("%0d", st_width));
    info("height", $sformatf("%0d", st_height));
    info("in_htotal", $sformatf("%0d", h_total));
    info("in_vtotal", $sformatf("%0d", st_height + 6));

    u_panel.h_total      = h_total;
    u_panel.h_active     = st_width / GroupPixels;
    u_panel.h_sync_start = (st_width + 16) / GroupPixels;
    u_panel.h_sync_end   = (st_width + 32) / GroupPixels;
    u_panel.v_active     = st_height;
    u_panel.v_total      = st_out_v_total;
    u_panel.v_total_min  = st_out_v_total;
    u_panel.v_total_max  = st_out_v_total + frc_tb_arg_int("+ST_VTRIM_ALLOWED", 0);
    u_panel.v_sync_start = st_height + 1;
    u_panel.v_sync_end   = st_height + 3;
    u_panel.v_sync_x     = 0;
    u_panel.hsync_high   = 1'b1;
    u_panel.vsync_high   = 1'b0;
    u_panel.keep_frames  = 1'b1;
    u_panel.enabled      = 1'b1;
    follow_desc          = 1'b0;
  endtask

  task automatic st_program();
    u_apb.expect_reg("ID", {IdMagic, 4'h0, IdVersion});
    u_apb.write_reg("PIC_SIZE", {4'h0, 12'(st_height), 4'h0, 12'(st_width)});
    u_apb.write_reg("FB_BASE", 32'(StFbBase >> 12));
    u_apb.write_reg("H_TOTAL", {3'b0, 13'(st_width), 3'b0, 13'(u_panel.h_total * GroupPixels)});
    u_apb.write_reg("H_SYNC", {3'b0, 13'(st_width + 32), 3'b0, 13'(st_width + 16)});
    u_apb.write_reg("V_TOTAL", {4'b0, 12'(st_height), 4'b0, 12'(st_out_v_total)});
    u_apb.write_reg("V_SYNC", {4'b0, 12'(st_height + 3), 4'b0, 12'(st_height + 1)});
    u_apb.write_reg("SYNC_POL", 32'h1);
    u_apb.expect_reg("H_SYNC", {3'b0, 13'(st_width + 32), 3'b0, 13'(st_width + 16)});
    u_apb.write_reg("CTRL", 32'h1);
    u_apb.poll_enable = 1'b1;
  endtask

  // ==========================================================================
  // Frame checks
  // ==========================================================================
  function automatic bit st_matches(frc_tb_frame frame, int unsigned clip_frame);
    int unsigned groups;
    groups = frame.width / GroupPixels;
    for (int unsigned y = 0; y < frame.height; y++)
    for (int unsigned g = 0; g < groups; g++)
    if (frame.pix[y*groups+g] != u_src.clip_group(clip_frame, g, y)) return 1'b0;
    return 1'b1;
  endfunction

  // Every captured frame from the given descriptor on is the clip frame that
  // its descriptor names.
  function automatic void st_check_frames(int first_tag, int unsigned min_frames);
    int unsigned matched;
    matched = 0;
    foreach (u_panel.frame_q[i]) begin
      frc_tb_frame frame;
      int unsigned clip_frame;
      frame = u_panel.frame_q[i];
      if (frame.tag < first_tag || !desc_frames_of.exists(frame.tag)) continue;
      if (desc_frames_of[frame.tag] == '1) continue;
      clip_frame = desc_frames_of[frame.tag] % st_clip_frames;
      check(frame.complete, $sformatf("output frame %0d complete", frame.index));
      check(st_matches(frame, clip_frame), $sformatf(
            "output frame %0d (descriptor %0d) equals clip frame %0d",
            frame.index,
            frame.tag,
            clip_frame
            ));
      matched++;
    end
    check(matched >= min_frames, $sformatf(
          "%0d output frames compared, at least %0d expected", matched, min_frames));
  endfunction

  task automatic st_start();
    release_all_resets();
    st_setup();
    st_program();
    u_src.start(40);
  endtask

  task automatic st_finish();
    u_src.stop();
    wait_core(2000);
    u_apb.poll_enable = 1'b0;
    wait_core(200);
  endtask

  // ==========================================================================
  // Scenarios
  // ==========================================================================
  task automatic st_basic();
    logic [31:0] data;
    int unsigned in_frames;
    int unsigned out_frames;
    st_start();
    u_apb.write(12'h00C, 32'h1234_5678, 1'b1);
    u_apb.read(12'hFFC, data, 1'b1);
    u_apb.read(12'h102, data, 1'b1);
    wait_out_frames(16);
    st_finish();
    st_check_frames(4, 8);
    check(u_src.frames_intact == u_src.frames_sent, "every source frame sent intact");
    check(u_dut.probe_checks == 2 && u_dut.probe_errors == 0, $sformatf(
          "DRAM write visibility probe, %0d checks, %0d errors",
          u_dut.probe_checks,
          u_dut.probe_errors
          ));
    st_read_stat(FRC_EV_IN_FRAME, in_frames);
    st_read_stat(FRC_EV_OUT_FRAME, out_frames);
    check(in_frames + 1 == u_src.frames_sent, $sformatf(
          "%0d input frames counted for %0d sent", in_frames, u_src.frames_sent));
    check(out_frames > 2 * in_frames - 2, $sformatf(
          "%0d output frames for %0d input frames", out_frames, in_frames));
    check(u_dram.reads_peak > 1, "reads overlapped in the DRAM model");
  endtask

  // Each format error is followed by a clean frame
  task automatic st_format();
    int unsigned dropped;
    int unsigned expected;
    st_start();
    for (int e = int'(FRC_TB_ERR_EARLY_SOF); e <= int'(FRC_TB_ERR_EXTRA_LINES); e++) begin
      u_src.inject(frc_tb_err_e'(e));
      u_src.inject(FRC_TB_ERR_NONE);
    end
    wait_src_frames(12);
    st_finish();
    expected = 0;
    for (int i = 0; i + 1 < u_src.intact_log.size(); i++) if (!u_src.intact_log[i]) expected++;
    st_read_stat(FRC_EV_IN_DROP_FORMAT, dropped);
    check(expected >= 5, $sformatf("%0d damaged frames sent", expected));
    check(dropped == expected, $sformatf(
          "%0d frames dropped by the loopback, %0d damaged sent", dropped, expected));
    check(u_src.beats_lost == 0 || frc_tb_arg_int("+LB_TREADY_GAP", 0) != 0,
          "no beat lost without TREADY gaps");
    st_check_frames(4, 6);
  endtask

  task automatic st_dram_errors();
    int unsigned write_drops;
    int unsigned read_errors;
    u_dram.add_error_range(1'b1, StFbBase + StFrameStride, StFbBase + StFrameStride + 1023,
                           FRC_RESP_SLVERR);
    u_dram.add_error_range(1'b0, StFbBase + 2 * StFrameStride + 5 * 1024,
                           StFbBase + 2 * StFrameStride + 5 * 1024 + 31, FRC_RESP_DECERR);
    st_start();
    wait_out_frames(24);
    st_finish();
    st_read_stat(FRC_EV_IN_DROP_WRESP, write_drops);
    st_read_stat(FRC_EV_CACHE_RRESP_ERR, read_errors);
    check(u_dram.write_errors_sent > 0 && write_drops > 0, $sformatf(
          "%0d write errors sent, %0d frames dropped", u_dram.write_errors_sent, write_drops));
    check(u_dram.read_errors_sent > 0 && read_errors > 0, $sformatf(
          "%0d read errors sent, %0d fetches failed", u_dram.read_errors_sent, read_errors));
    st_check_frames(4, 4);
  endtask

  // Each domain reset alone in mid-traffic
  task automatic st_resets();
    logic [31:0] data;
    st_start();
    wait_out_frames(4);

    // Output
    while (!(u_panel.capturing && u_panel.line > 10)) @(posedge clk_out);
    pulse_reset("out", 20);
    wait_out_frames(3);

    // Input, released while a line is being sent
    while (!u_src.in_line) @(posedge clk_in);
    pulse_reset("in", 10);
    check(u_src.in_line, "source sends a beat in the first cycle after the input reset");
    wait_out_frames(3);

    // Core, with DRAM traffic in flight and an APB read in the first cycle
    while (u_dram.reads_outstanding() == 0) @(posedge clk_core);
    pulse_reset("core", 10);
    u_apb.read_reg("ID", data);
    check(data == {IdMagic, 4'h0, IdVersion}, $sformatf("ID right after the core reset %h", data));
    check(u_dram.resets_seen == 1, "DRAM model dropped its traffic at the core reset");
    st_program();
    wait_out_frames(8);
    st_finish();
    desc_frames_of.delete();
    check(u_dut.probe_errors == 0, "DRAM write visibility probe after the reset");
  endtask

  // ==========================================================================
  // Faults that the models must catch
  // ==========================================================================
  task automatic st_negative_panel();
    st_start();
    wait_out_frames(8);
    st_finish();
    check(u_panel.errors > 0, "panel model flags a broken HSYNC");
    u_panel.errors = 0;
  endtask

  task automatic st_negative_dram();
    st_start();
    wait_out_frames(6);
    st_finish();
    check(u_dram.errors > 0, "DRAM model flags a burst across 4 KiB");
    u_dram.errors = 0;
  endtask

  task automatic st_vtrim(bit allowed);
    st_start();
    wait_out_frames(8);
    st_finish();
    if (allowed) st_check_frames(4, 4);
    else begin
      check(u_panel.errors > 0, "panel model flags a vertical total outside its limits");
      u_panel.errors = 0;
    end
  endtask

  task automatic run(string name, output bit known);
    known = 1'b1;
    case (name)
      "selftest_basic":       st_basic();
      "selftest_format":      st_format();
      "selftest_dram_errors": st_dram_errors();
      "selftest_resets":      st_resets();
      "selftest_neg_panel":   st_negative_panel();
      "selftest_neg_dram":    st_negative_dram();
      "selftest_vtrim":       st_vtrim(1'b1);
      "selftest_neg_vtrim":   st_vtrim(1'b0);
      default:                known = 1'b0;
    endcase
  endtask

endclass

frc_tb_selftest_lib selftest_lib = new();

task automatic run_selftest_scenario(string name, output bit known);
  selftest_lib.run(name, known);
endtask
