// ============================================================================
// frc_tb_scenarios.svh : top-level test scenarios
// ============================================================================

// ==========================================================================
// Programmed configuration
// ==========================================================================
localparam logic [31:0] IdValue = {IdMagic, IdVersion, 3'b000, IsGaming};
localparam frc_pix_t BlackPixel = '{c: 10'd512, y: 10'd64};

int unsigned        cfg_width;
int unsigned        cfg_height;
int unsigned        cfg_frames;
int unsigned        cfg_in_h_total;
int unsigned        cfg_in_v_total;
int unsigned        cfg_h_total;
int unsigned        cfg_h_sync_start;
int unsigned        cfg_h_sync_end;
int unsigned        cfg_v_total;
int unsigned        cfg_v_sync_start;
int unsigned        cfg_v_sync_end;
int unsigned        cfg_sync_pol;
int unsigned        cfg_num_buf;
int unsigned        cfg_fb_base;
int unsigned        cfg_fb_stride;
int unsigned        cfg_qtr_base;
int unsigned        cfg_qtr_stride;
int unsigned        cfg_field_base;
int unsigned        seen_fb_bases           [$];
int unsigned        seen_fb_strides         [$];
int unsigned        seen_qtr_bases          [$];
int unsigned        seen_qtr_strides        [$];
int unsigned        cfg_latency;
int unsigned        cfg_step;
int unsigned        cfg_cut_thresh;
int unsigned        cfg_rescue;
int unsigned        cfg_irq_enable;
int unsigned        cfg_out_frames;
logic        [31:0] cfg_ctrl = 32'h1;
bit                 cfg_enabled_once = 1'b0;
logic        [31:0] enable_values           [string];
logic        [31:0] shadow_values           [string];

// Shadowed registers, as the checkers read them from run_info.txt
localparam int NumShadowed = 31;
localparam string ShadowedRegs[NumShadowed] = '{
    "CTRL",
    "PIC_SIZE",
    "NUM_BUF",
    "FB_BASE",
    "FB_STRIDE",
    "QTR_BASE",
    "QTR_STRIDE",
    "FIELD_BASE",
    "SEQ_LATENCY",
    "SEQ_CTRL",
    "CUT_THRESH",
    "H_TOTAL",
    "H_SYNC",
    "V_TOTAL",
    "V_SYNC",
    "SYNC_POL",
    "RESCUE",
    "SEARCH",
    "COARSE_CTRL",
    "COARSE_SEED",
    "COARSE_PENALTY",
    "REFINE_CTRL",
    "OCC_CTRL",
    "FADE_CTRL",
    "CAD_CTRL",
    "CAD_THRESH",
    "SERVO_CTRL",
    "SERVO_GAIN",
    "SERVO_OFFSET",
    "LOCK_THRESH",
    "VRR_LIMITS"
};

// Registers a case may set with +REG_<name>=<hex>, written before the enable
localparam int NumCaseRegs = 14;
localparam string CaseRegs[NumCaseRegs] = '{
    "SEARCH",
    "COARSE_CTRL",
    "COARSE_SEED",
    "COARSE_PENALTY",
    "REFINE_CTRL",
    "OCC_CTRL",
    "FADE_CTRL",
    "CAD_CTRL",
    "CAD_THRESH",
    "SERVO_CTRL",
    "SERVO_GAIN",
    "SERVO_OFFSET",
    "LOCK_THRESH",
    "VRR_LIMITS"
};

// Interrupts that a case expects raised by its end, as a decimal mask
logic [31:0] expect_irq = frc_tb_arg_int("+EXPECT_IRQ", 0);

logic [31:0] case_values[NumCaseRegs];
bit          case_given [NumCaseRegs];

// Read-only status, logged after every new descriptor
localparam int NumStatusRegs = 8;
localparam string StatusRegs[NumStatusRegs] = '{
    "GLOBAL_VEC",
    "CAD_STATUS",
    "LOCK_STATUS",
    "LOCK_ERROR",
    "FRAME_UNREL",
    "FRAME_PREV",
    "FRAME_NEXT",
    "FRAME_FADE"
};

bit                 video_ready = 1'b0;
int unsigned        active_ends = 0;

initial forever begin
  @(u_panel.active_end);
  active_ends++;
end

// ==========================================================================
// Descriptor follower
// ==========================================================================
// Every new descriptor is checked against the rules that need no model,
// and the buffers it names are marked in use in the DRAM model.
logic        [31:0] last_seq = '1;
logic        [15:0] last_frame_a;
logic        [ 3:0] last_k;
bit                 last_has_a = 1'b0;
bit                 follow_desc = 1'b1;
int unsigned        desc_gaps = 0;

localparam longint unsigned TimeMask = (longint'(1) << TimeBits) - 1;

// Forget the descriptor history across a core reset
always @(negedge rst_core_n) begin
  last_seq   = '1;
  last_has_a = 1'b0;
  u_dram.unmark_all();
end

// ==========================================================================
// Common checks
// ==========================================================================
// TREADY is high whenever neither the input nor the core domain is in
// reset, after a settling time for the synchronizers.
int unsigned tready_settle = frc_tb_arg_int("+TREADY_SETTLE", 16);
int unsigned settle_count = 0;
int unsigned tready_errors = 0;

always @(posedge clk_in) begin
  if (!rst_in_n || !rst_core_n) settle_count <= 0;
  else if (settle_count < tready_settle) settle_count <= settle_count + 1;
  else if (!s_axis_tready && cfg_enabled_once) begin
    tready_errors++;
    if (tready_errors <= 10) $display("ERROR: TREADY low outside reset");
  end
end

// PREADY is low during a core reset and the raster is quiet during an
// output reset.
always @(posedge clk_core) begin
  if (!rst_core_n && !rst_core_q && pready) begin
    port_errors++;
    if (port_errors <= 10) $display("ERROR: PREADY high during core reset");
  end
end

always @(posedge clk_out) begin
  if (!rst_out_n && !rst_out_q && (vid_de || vid_hsync || vid_vsync || vid_data != '0)) begin
    port_errors++;
    if (port_errors <= 10) $display("ERROR: raster output not low during output reset");
  end
end

// RREADY and BREADY are high except in reset and the cycles after it
int unsigned core_settle = 0;

always @(posedge clk_core) begin
  if (!rst_core_n) core_settle <= 0;
  else if (core_settle < 4) core_settle <= core_settle + 1;
  else if (!rready || !bready) begin
    port_errors++;
    if (port_errors <= 10) $display("ERROR: RREADY or BREADY low outside reset");
  end
end

// The raster is stopped until the block is first enabled
`ifndef FRC_TB_SELFTEST
always @(posedge clk_out) begin
  if (rst_out_n && !cfg_enabled_once && (vid_de || vid_data != '0)) begin
    port_errors++;
    if (port_errors <= 10) $display("ERROR: DE or data active before CTRL.ENABLE is set");
  end
end
`endif

// ==========================================================================
// Scenario library
// ==========================================================================
// The tasks live in a class, so the simulator compiles each one once
// instead of expanding it at every call.
class frc_tb_scenario_lib;

  // Size of one buffer's tiles and quarter copy in bytes
  function automatic longint unsigned tile_bytes();
    longint unsigned pages_per_row;
    pages_per_row = (cfg_width / TileWidth + TilesPerPage - 1) / TilesPerPage;
    return longint'((cfg_height + TileHeight - 1) / TileHeight) * pages_per_row * PageBytes;
  endfunction

  function automatic longint unsigned buffer_base(int unsigned index);
    return (longint'(cfg_fb_base) + longint'(index) * cfg_fb_stride) * PageBytes;
  endfunction

  function automatic longint unsigned quarter_base(int unsigned index);
    return (longint'(cfg_qtr_base) + longint'(index) * cfg_qtr_stride) * PageBytes;
  endfunction

  function automatic logic [RegAddrBits-1:0] stat_addr(frc_event_e index);
    return u_apb.addr_of("STAT_BASE") + RegAddrBits'(4 * index);
  endfunction

  // Rates default to 60 to 120 frames per second on a 256x128 picture
  // with the blanking proportions of the 4400x2250 raster.

  task automatic setup_video();
    string clip;
    if (video_ready) return;
    video_ready = 1'b1;
    cfg_width = frc_tb_arg_int("+WIDTH", 256);
    cfg_height = frc_tb_arg_int("+HEIGHT", 128);
    cfg_frames = frc_tb_arg_int("+FRAMES", 8);
    cfg_in_h_total = frc_tb_arg_int("+IN_HTOTAL", 74);
    cfg_in_v_total = frc_tb_arg_int("+IN_VTOTAL", 133);
    cfg_h_total = frc_tb_arg_int("+H_TOTAL", 296);
    cfg_h_sync_start = frc_tb_arg_int("+H_SYNC_START", cfg_width + 12);
    cfg_h_sync_end = frc_tb_arg_int("+H_SYNC_END", cfg_width + 20);
    cfg_v_total = frc_tb_arg_int("+V_TOTAL", 133);
    cfg_v_sync_start = frc_tb_arg_int("+V_SYNC_START", 1);
    cfg_v_sync_end = frc_tb_arg_int("+V_SYNC_END", 3);
    cfg_sync_pol = frc_tb_arg_int("+SYNC_POL", 3);
    cfg_num_buf = frc_tb_arg_int("+NUM_BUF", 6);
    cfg_fb_base = frc_tb_arg_int("+FB_BASE", 32'h100);
    cfg_fb_stride = frc_tb_arg_int("+FB_STRIDE", int'(tile_bytes() / PageBytes));
    cfg_qtr_base = frc_tb_arg_int("+QTR_BASE", 32'h800);
    cfg_qtr_stride =
        frc_tb_arg_int("+QTR_STRIDE", (cfg_height / 2 * 2048 + PageBytes - 1) / PageBytes);
    cfg_field_base = frc_tb_arg_int("+FIELD_BASE", 32'hC00);
    seen_fb_bases = '{cfg_fb_base};
    seen_fb_strides = '{cfg_fb_stride};
    seen_qtr_bases = '{cfg_qtr_base};
    seen_qtr_strides = '{cfg_qtr_stride};
    cfg_latency = frc_tb_arg_int("+SEQ_LATENCY", 60000);
    cfg_step = frc_tb_arg_int("+STEP", 3);
    cfg_cut_thresh = frc_tb_arg_int("+CUT_THRESH", 32'hFFFF_FFFF);
    cfg_rescue = frc_tb_arg_int("+RESCUE_MARK", 2);
    cfg_irq_enable = frc_tb_arg_int("+IRQ_ENABLE", cfg_irq_enable);
    cfg_out_frames = frc_tb_arg_int("+OUT_FRAMES", 24);
    cfg_ctrl = {28'h0, 1'(frc_tb_arg_int("+FILM", 0)), 3'b001};

    clip = frc_tb_arg_str("+CLIP", out_path("clip.yuv"));
    check(u_src.load_clip(clip, cfg_width, cfg_height, cfg_frames) == cfg_frames, $sformatf(
          "clip %s holds %0d frames", clip, cfg_frames));
    u_src.h_total        = cfg_in_h_total;
    u_src.v_total        = cfg_in_v_total;
    u_src.jitter         = frc_tb_jitter_e'(frc_tb_arg_int("+SRC_JITTER", 1));
    u_src.error_permille = frc_tb_arg_int("+SRC_ERRORS", 0);

    info("width", $sformatf("%0d", cfg_width));
    info("height", $sformatf("%0d", cfg_height));
    info("frames", $sformatf("%0d", cfg_frames));
    info("in_htotal", $sformatf("%0d", cfg_in_h_total));
    info("in_vtotal", $sformatf("%0d", cfg_in_v_total));
    info("dram_latency", $sformatf("%0d", u_dram.read_latency));
    info("dram_coarse_slow", $sformatf("%0d", u_dram.coarse_slow));
    configure_panel();
    add_motion_errors();
    add_fill_errors();
    u_apb.zero_wait      = 1'b1;
    u_dram.expect_cache  = 4'b0011;
    u_dram.expect_prot   = 3'b000;
    u_dram.mem_qos       = 32'h0004_4E8F;
    u_dram.check_clients = 1'b1;
  endtask

  function automatic longint unsigned tile_address(int unsigned index, int unsigned column,
                                                   int unsigned row);
    longint unsigned pages_per_row;
    pages_per_row = (cfg_width / TileWidth + TilesPerPage - 1) / TilesPerPage;
    return buffer_base(index) + (longint'(row) * pages_per_row + column / TilesPerPage) *
        PageBytes + longint'(column % TilesPerPage) * TileBytes;
  endfunction

  // SLVERR on every cache fill of the tiles listed as
  // +RERR_FILL_TILES=<column>:<row>,... in every buffer. Rescue reads of
  // the same bytes are answered without error.
  function automatic void add_fill_errors();
    string           text;
    int unsigned     numbers[$];
    int unsigned     value;
    bit              digits;
    byte             letter;
    longint unsigned address;
    text   = frc_tb_arg_str("+RERR_FILL_TILES", "");
    value  = 0;
    digits = 1'b0;
    for (int i = 0; i <= text.len(); i++) begin
      letter = (i < text.len()) ? text[i] : 8'd0;
      if (letter >= 8'd48 && letter <= 8'd57) begin
        value  = value * 10 + int'(letter - 8'd48);
        digits = 1'b1;
      end else if (digits) begin
        numbers.push_back(value);
        value  = 0;
        digits = 1'b0;
      end
    end
    check(numbers.size() % 2 == 0, $sformatf("+RERR_FILL_TILES=%s holds column:row pairs", text));
    for (int pair = 0; pair + 1 < numbers.size(); pair += 2) begin
      check(numbers[pair] < cfg_width / TileWidth && numbers[pair+1] < cfg_height / TileHeight,
            $sformatf("fill error tile (%0d, %0d) lies in the picture", numbers[pair],
                      numbers[pair+1]));
      for (int unsigned index = 0; index < cfg_num_buf; index++) begin
        address = tile_address(index, numbers[pair], numbers[pair+1]);
        u_dram.add_error_range(1'b0, address, address + TileBytes - 1, FRC_RESP_SLVERR, 0,
                               6'h20, 6'h00);
      end
      info("rerr_fill_tile", $sformatf("%0d %0d", numbers[pair], numbers[pair+1]));
    end
  endfunction

  // Error responses on one quarter line of every buffer (every read) and
  // on one row of field slot 1 (first write)
  function automatic void add_motion_errors();
    int unsigned line;
    longint unsigned row_base;
    line = frc_tb_arg_int("+RERR_QUARTER_LINE", 32'hFFFF_FFFF);
    if (line != 32'hFFFF_FFFF)
      for (int unsigned i = 0; i < cfg_num_buf; i++)
        u_dram.add_error_range(1'b0, quarter_base(i) + 2048 * line,
                               quarter_base(i) + 2048 * line + 2047,
                               (i % 2 == 0) ? FRC_RESP_SLVERR : FRC_RESP_DECERR);
    line = frc_tb_arg_int("+WERR_FIELD_ROW", 32'hFFFF_FFFF);
    if (line != 32'hFFFF_FFFF) begin
      row_base = (longint'(cfg_field_base) + 68) * PageBytes + 1024 * line;
      u_dram.add_error_range(1'b1, row_base, row_base + 1023, FRC_RESP_SLVERR, 1);
    end
  endfunction

  // The panel counts lines from the first DE, so the frame start and its
  // vertical sync come HEIGHT lines later.
  function automatic void configure_panel();
    u_panel.h_total         = cfg_h_total / GroupPixels;
    u_panel.h_active        = cfg_width / GroupPixels;
    u_panel.h_sync_start    = (cfg_h_sync_start + GroupPixels - 1) / GroupPixels;
    u_panel.h_sync_end      = (cfg_h_sync_end + GroupPixels - 1) / GroupPixels;
    u_panel.v_active        = cfg_height;
    u_panel.v_total         = cfg_v_total;
    u_panel.v_total_min     = frc_tb_arg_int("+PANEL_VMIN",
                                             cfg_v_total - frc_tb_arg_int("+VTOTAL_TRIM", 0));
    u_panel.v_total_max     = frc_tb_arg_int("+PANEL_VMAX",
                                             cfg_v_total + frc_tb_arg_int("+VTOTAL_TRIM", 0));
    u_panel.v_sync_start    = cfg_height + cfg_v_sync_start;
    u_panel.v_sync_end      = cfg_height + cfg_v_sync_end;
    u_panel.v_sync_x        = 0;
    u_panel.v_sync_from_end = 1'b0;
    u_panel.hsync_high      = cfg_sync_pol[0];
    u_panel.vsync_high      = cfg_sync_pol[1];
  endfunction

  // Every write after the enable that changes a shadowed register is logged
  // with the count of core edges up to the one that completed it.
  task automatic write_reg(string name, logic [31:0] value);
    u_apb.write_reg(name, value);
    if (name == "STAT_CLEAR" && value[0]) info("stat_clear", $sformatf("%0d", core_cycles));
    if (cfg_enabled_once && shadow_values.exists(name) && shadow_values[name] != value) begin
      info("reg_write", $sformatf("%0d %s %h", core_cycles, name, value));
      shadow_values[name] = value;
    end
  endtask

  task automatic read_stat(frc_event_e index, output int unsigned value);
    logic [31:0] data;
    u_apb.read(stat_addr(index), data);
    value = data;
  endtask

  function automatic void read_case_regs();
    string text;
    foreach (CaseRegs[i]) begin
      text = frc_tb_arg_str({"+REG_", CaseRegs[i]}, "");
      case_given[i] = 1'b0;
      if (text == "") continue;
      case_given[i] = $sscanf(text, "%h", case_values[i]) == 1;
      if (!case_given[i])
        check(1'b0, $sformatf("+REG_%s=%s is not a hex value", CaseRegs[i], text));
    end
  endfunction

  // Registers first, then the shadowed values in force at enable, then
  // CTRL.ENABLE itself
  task automatic program_block(bit enable = 1'b1);
    logic  [31:0] value;
    string        name;
    u_apb.expect_reg("ID", IdValue);
    write_reg("PIC_SIZE", {4'h0, 12'(cfg_height), 4'h0, 12'(cfg_width)});
    write_reg("NUM_BUF", 32'(cfg_num_buf));
    write_reg("FB_BASE", 32'(cfg_fb_base));
    write_reg("FB_STRIDE", 32'(cfg_fb_stride));
    write_reg("QTR_BASE", 32'(cfg_qtr_base));
    write_reg("QTR_STRIDE", 32'(cfg_qtr_stride));
    write_reg("FIELD_BASE", 32'(cfg_field_base));
    write_reg("SEQ_LATENCY", 32'(cfg_latency));
    write_reg("SEQ_CTRL", 32'(cfg_step));
    write_reg("CUT_THRESH", 32'(cfg_cut_thresh));
    write_reg("H_TOTAL", 32'(cfg_h_total));
    write_reg("H_SYNC", {3'b0, 13'(cfg_h_sync_end), 3'b0, 13'(cfg_h_sync_start)});
    write_reg("V_TOTAL", 32'(cfg_v_total));
    write_reg("V_SYNC", {4'b0, 12'(cfg_v_sync_end), 4'b0, 12'(cfg_v_sync_start)});
    write_reg("SYNC_POL", 32'(cfg_sync_pol));
    write_reg("RESCUE", 32'(cfg_rescue));
    write_reg("IRQ_ENABLE", 32'(cfg_irq_enable));
    // A name taken straight from the array into a waiting class task is freed
    // twice by the simulator, so it is copied first.
    read_case_regs();
    for (int i = 0; i < NumCaseRegs; i++) begin
      name = CaseRegs[i];
      if (case_given[i]) write_reg(name, case_values[i]);
    end
    if (!enable) return;
    if (!cfg_enabled_once) begin
      foreach (ShadowedRegs[i]) begin
        u_apb.read_reg(ShadowedRegs[i], value);
        if (ShadowedRegs[i] == "CTRL") value = cfg_ctrl;
        info({"reg_", ShadowedRegs[i]}, $sformatf("%h", value));
        enable_values[ShadowedRegs[i]] = value;
        shadow_values[ShadowedRegs[i]] = value;
      end
    end
    write_reg("CTRL", cfg_ctrl);
    cfg_enabled_once = 1'b1;
    if (!u_panel.enabled) begin
      u_panel.resync();
      u_panel.enabled = 1'b1;
    end
    u_apb.poll_enable = 1'b1;
  endtask

  // A frame stays where it was captured, so a buffer is marked at every
  // layout of the run.
  function automatic void mark_buffer(int unsigned index, int owner);
    longint unsigned base;
    foreach (seen_fb_bases[i])
    foreach (seen_fb_strides[j]) begin
      base = (longint'(seen_fb_bases[i]) + longint'(index) * seen_fb_strides[j]) * PageBytes;
      u_dram.mark(base, base + tile_bytes() - 1, owner);
    end
    foreach (seen_qtr_bases[i])
    foreach (seen_qtr_strides[j]) begin
      base = (longint'(seen_qtr_bases[i]) + longint'(index) * seen_qtr_strides[j]) * PageBytes;
      u_dram.mark(base, base + cfg_height / 2 * 2048 - 1, owner);
    end
  endfunction

  function automatic void follow_descriptor();
    logic            [31:0] seq;
    logic            [31:0] flags;
    logic            [31:0] frames;
    bit                     has_a;
    bit                     has_b;
    bit                     copy;
    logic            [ 3:0] k;
    longint unsigned        t;
    longint unsigned        t_a;
    longint unsigned        t_b;
    longint unsigned        num;
    longint unsigned        den;
    seq    = u_apb.desc_seq;
    flags  = u_apb.desc_flags;
    frames = u_apb.desc_frames;
    has_a  = flags[0];
    has_b  = flags[1];
    copy   = flags[2];
    k      = flags[11:8];
    t      = u_apb.desc_times[2];
    t_a    = u_apb.desc_times[3];
    t_b    = u_apb.desc_times[4];
    num    = u_apb.desc_times[5];
    den    = u_apb.desc_times[6];

    if (last_seq != '1 && seq != last_seq + 1) begin
      desc_gaps++;
      $display("ERROR: descriptor %0d follows %0d", seq, last_seq);
    end
    if (!has_a && (copy || k != 0 || flags[19:16] != 0 || frames[15:0] != 0 || t_a != 0))
      check(1'b0, $sformatf("descriptor %0d without A has A fields %h %h", seq, flags, frames));
    if (!has_b && (flags[23:20] != 0 || frames[31:16] != 0 || t_b != 0 || den != 0))
      check(1'b0, $sformatf("descriptor %0d without B has B fields %h %h", seq, flags, frames));
    if (has_a && copy != (k == 0))
      check(1'b0, $sformatf("descriptor %0d copy flag %0d with k %0d", seq, copy, k));
    if (has_a && num != ((t - t_a) & TimeMask))
      check(1'b0, $sformatf("descriptor %0d numerator %h is not T - t_A", seq, num));
    if (has_b && den != ((t_b - t_a) & TimeMask))
      check(1'b0, $sformatf("descriptor %0d denominator %h is not t_B - t_A", seq, den));
    if (has_a && last_has_a && last_seq != '1) begin
      logic [15:0] step;
      step = frames[15:0] - last_frame_a;
      if (step[15] || (step == 0 && k < last_k))
        check(1'b0, $sformatf(
              "descriptor %0d shows an earlier instant (A %0d k %0d after %0d/%0d)",
              seq,
              frames[15:0],
              k,
              last_frame_a,
              last_k
              ));
    end

    u_dram.unmark(int'(last_seq));
    if (has_a) mark_buffer(flags[19:16], int'(seq));
    if (has_b) mark_buffer(flags[23:20], int'(seq));
    last_seq     = seq;
    last_has_a   = has_a;
    last_frame_a = frames[15:0];
    last_k       = k;
  endfunction

  // irq_o follows IRQ_STATUS, checked whenever IRQ_STATUS is read
  task automatic check_irq(int unsigned bit_index, bit expected, string what);
    logic [31:0] raw;
    logic [31:0] status;
    u_apb.read_reg("IRQ_RAW", raw);
    u_apb.read_reg("IRQ_STATUS", status);
    check(raw[bit_index] == expected, $sformatf(
          "IRQ_RAW bit %0d (%s) is %0d", bit_index, what, raw[bit_index]));
    check(status == (raw & 32'(cfg_irq_enable)), $sformatf("IRQ_STATUS %h from raw %h", status, raw
          ));
    check(irq == (status != 0), $sformatf("irq_o %0d with IRQ_STATUS %h", irq, status));
  endtask

  task automatic clear_irq(int unsigned bit_index);
    write_reg("IRQ_RAW", 32'(1) << bit_index);
  endtask

  // Events that raise each interrupt bit, none for IDLE
  function automatic void irq_events(int unsigned bit_index, ref int unsigned events[$]);
    events.delete();
    case (bit_index)
      FRC_IRQ_IN_FRAME: events = '{FRC_EV_IN_FRAME};
      FRC_IRQ_OUT_FRAME: events = '{FRC_EV_OUT_FRAME};
      FRC_IRQ_FORMAT_ERR: events = '{FRC_EV_IN_DROP_FORMAT};
      FRC_IRQ_DROP: events = '{FRC_EV_IN_DROP_NOBUF, FRC_EV_IN_DROP_OVERFLOW};
      FRC_IRQ_WRESP_ERR: events = '{FRC_EV_IN_DROP_WRESP, FRC_EV_COARSE_WRESP_ERR};
      FRC_IRQ_RRESP_ERR:
      events = '{
          FRC_EV_CACHE_RRESP_ERR,
          FRC_EV_RESCUE_RRESP_ERR,
          FRC_EV_COARSE_RRESP_ERR,
          FRC_EV_REFINE_RRESP_ERR
      };
      FRC_IRQ_UNDERFLOW: events = '{FRC_EV_UNDERFLOW};
      FRC_IRQ_HARD_UNDERFLOW: events = '{FRC_EV_HARD_UNDERFLOW};
      FRC_IRQ_SOURCE_LATE: events = '{FRC_EV_SOURCE_LATE};
      FRC_IRQ_ESTIMATOR_LATE: events = '{FRC_EV_ESTIMATOR_LATE};
      FRC_IRQ_CADENCE: events = '{FRC_EV_CADENCE_LOCK, FRC_EV_CADENCE_RELEASE};
      FRC_IRQ_LOCK: events = '{FRC_EV_SERVO_LOCK, FRC_EV_SERVO_UNLOCK, FRC_EV_INPUT_LOSS};
      default: ;
    endcase
  endfunction

  // Every IRQ_RAW bit against the counters of its events, in a run that
  // neither clears IRQ_RAW nor restarts the counters. The counters are read
  // before and after IRQ_RAW, because events go on while it is read.
  task automatic check_irq_events();
    int unsigned        counts_before[NumEvents];
    int unsigned        counts_after [NumEvents];
    logic        [31:0] raw;
    bit                 seen_before;
    bit                 seen_after;
    int unsigned        events       [        $];
    for (int i = 0; i < NumEvents; i++) read_stat(frc_event_e'(i), counts_before[i]);
    u_apb.read_reg("IRQ_RAW", raw);
    for (int i = 0; i < NumEvents; i++) read_stat(frc_event_e'(i), counts_after[i]);
    for (int unsigned b = 0; b < NumIrqs; b++) begin
      irq_events(b, events);
      if (events.size() == 0) continue;
      seen_before = 1'b0;
      seen_after  = 1'b0;
      foreach (events[j]) begin
        seen_before |= counts_before[events[j]] != 0;
        seen_after |= counts_after[events[j]] != 0;
      end
      if (seen_before)
        check(raw[b], $sformatf("IRQ_RAW bit %0d clear after its events were counted", b));
      if (raw[b]) check(seen_after, $sformatf("IRQ_RAW bit %0d set without a counted event", b));
    end
  endtask

  // Counters of frames against what the source sent
  task automatic check_input_counts(int unsigned expect_format, int unsigned expect_wresp,
                                    bit allow_nobuf);
    int unsigned listed;
    int unsigned format;
    int unsigned nobuf;
    int unsigned overflow;
    int unsigned wresp;
    int unsigned extra;
    read_stat(FRC_EV_IN_FRAME, listed);
    read_stat(FRC_EV_IN_DROP_FORMAT, format);
    read_stat(FRC_EV_IN_DROP_NOBUF, nobuf);
    read_stat(FRC_EV_IN_DROP_OVERFLOW, overflow);
    read_stat(FRC_EV_IN_DROP_WRESP, wresp);
    check(format == expect_format, $sformatf(
          "IN_DROP_FORMAT %0d, expected %0d", format, expect_format));
    check(wresp == expect_wresp, $sformatf("IN_DROP_WRESP %0d, expected %0d", wresp, expect_wresp));
    check(overflow == 0, $sformatf("IN_DROP_OVERFLOW %0d", overflow));
    read_stat(FRC_EV_IN_EXTRA_LINES, extra);
    check(extra == u_src.extra_beats, $sformatf(
          "IN_EXTRA_LINES %0d, %0d extra beats sent", extra, u_src.extra_beats));
    check(allow_nobuf || nobuf == 0, $sformatf("IN_DROP_NOBUF %0d", nobuf));
    check(listed + format + nobuf + overflow + wresp == u_src.frames_sent, $sformatf(
          "%0d listed and %0d dropped for %0d frames sent",
          listed,
          format + nobuf + overflow + wresp,
          u_src.frames_sent
          ));
  endtask

  // A counter with the cycle of its read, as a count_<name> line
  task automatic log_count(frc_event_e index);
    int unsigned value;
    string       name;
    read_stat(index, value);
    name = index.name();
    info({"count_", name.substr(7, name.len() - 1)}, $sformatf("%0d %0d", core_cycles, value));
  endtask

  // ==========================================================================
  // Drain counters at the end of every scenario
  // ==========================================================================
  // The counters are read early in a vertical blanking, after the drain has
  // sent the last group of the frame before and before active_soon lets the
  // next frame drain anything but interpolated groups, so every raster frame
  // recorded so far is counted whole.
  task automatic log_drain_counts();
    int unsigned ends;
    int unsigned waited;
    int unsigned limit;
    bit          polling;
    if (!resets_released || !rst_core_n) return;

    // The poller runs meanwhile, so the frame that ends is logged with its
    // descriptor.
    polling = u_apb.poll_enable;
    u_apb.poll_enable = 1'b1;
    if (u_panel.enabled && rst_out_n) begin
      limit  = int'(real'(3 * cfg_h_total / GroupPixels * u_panel.v_total_max) * clk_out_ps /
                     clk_core_ps);
      ends   = active_ends;
      waited = 0;
      while (active_ends == ends && waited < limit) begin
        @(posedge clk_core);
        waited++;
      end
    end
    wait_core(8);
    log_count(FRC_EV_UNDERFLOW);
    log_count(FRC_EV_HARD_UNDERFLOW);
    log_count(FRC_EV_LATE_WRITE);
    log_count(FRC_EV_VRR_INSERT);
    log_count(FRC_EV_INPUT_LOSS);
    u_apb.poll_enable = polling;
  endtask

  // Output frames, descriptors and underflow after a clean run. With
  // allow_underflow at 2 only co-sited groups may be drained, and every
  // late write belongs to a group that was drained before it.
  task automatic check_output_counts(int unsigned allow_underflow);
    logic [31:0] seq_before;
    logic [31:0] seq_after;
    int unsigned out_frames;
    int unsigned underflow;
    int unsigned hard;
    int unsigned late;
    do begin
      u_apb.read_reg("DESC_SEQ", seq_before);
      read_stat(FRC_EV_OUT_FRAME, out_frames);
      u_apb.read_reg("DESC_SEQ", seq_after);
    end while (seq_before != seq_after);
    check(out_frames == seq_after + 1, $sformatf(
          "OUT_FRAME %0d while frame %0d is shown", out_frames, seq_after));
    check(desc_gaps == 0, $sformatf("%0d descriptors missed by the poller", desc_gaps));
    read_stat(FRC_EV_UNDERFLOW, underflow);
    read_stat(FRC_EV_HARD_UNDERFLOW, hard);
    read_stat(FRC_EV_LATE_WRITE, late);
    log_count(FRC_EV_CACHE_FILL);
    log_count(FRC_EV_CACHE_RRESP_ERR);
    log_count(FRC_EV_RESCUE_READ);
    log_count(FRC_EV_RESCUE_RRESP_ERR);
    log_count(FRC_EV_REFINE_RRESP_ERR);
    if (allow_underflow == 2)
      check(hard == 0 && late <= underflow, $sformatf(
            "hard underflow %0d, late writes %0d for %0d co-sited groups", hard, late, underflow));
    else
      check(allow_underflow != 0 || (underflow == 0 && hard == 0 && late == 0), $sformatf(
            "underflow %0d, hard underflow %0d, late writes %0d", underflow, hard, late));
    check(
        u_panel.complete_frames >= cfg_out_frames, $sformatf(
        "%0d complete output frames, at least %0d expected", u_panel.complete_frames, cfg_out_frames
        ));
  endtask

  // The first start of frame comes after the enable has crossed to the
  // input domain, even when it is drawn a whole line early.
  function automatic int unsigned start_delay();
    return 2 * cfg_in_h_total + 64;
  endfunction

  task automatic start_run();
    release_all_resets();
    setup_video();
    program_block();
    u_src.start(start_delay());
  endtask

  task automatic end_run();
    u_src.stop();
    wait_out_frames(3);
    u_apb.poll_enable = 1'b0;
    wait_core(100);
  endtask

  // ==========================================================================
  // Conversion
  // ==========================================================================
  // VRR_INSERT is counted with the release of a frame, within 8 core
  // cycles of its frame start, so a read in the active lines between two
  // equal reads of DESC_SEQ counts every frame up to the one shown.
  task automatic log_vrr_insert();
    logic [31:0] seq_before;
    logic [31:0] seq_after;
    int unsigned value;
    longint unsigned cycle;
    do begin
      wait_mid_frame();
      u_apb.read_reg("DESC_SEQ", seq_before);
      cycle = core_cycles;
      read_stat(FRC_EV_VRR_INSERT, value);
      u_apb.read_reg("DESC_SEQ", seq_after);
    end while (seq_before != seq_after);
    info("vrr_insert", $sformatf("%0d %0d %0d", cycle, seq_after, value));
  endtask

  function automatic bit vrr_case();
    foreach (CaseRegs[i]) if (CaseRegs[i] == "SERVO_CTRL" && case_given[i]) return case_values[i][1];
    return 1'b0;
  endfunction

  task automatic test_conversion();
    start_run();
    wait_out_frames(cfg_out_frames);
    if (vrr_case()) log_vrr_insert();
    end_run();
    check_input_counts(0, 0, 1'b0);
    check_output_counts(frc_tb_arg_int("+ALLOW_UNDERFLOW", 0));
    check_irq(FRC_IRQ_OUT_FRAME, 1'b1, "OUT_FRAME");
    check_irq(FRC_IRQ_IN_FRAME, 1'b1, "IN_FRAME");
    for (int i = 0; i < NumIrqs; i++)
      if (expect_irq[i]) check_irq(i, 1'b1, "raised as the case expects");
    check_irq_events();
  endtask

  // ==========================================================================
  // Throughput
  // ==========================================================================
  // The counters are cleared once the fields have settled and read after a
  // window of output frames. Both ends of the window go into run_info.txt.
  task automatic test_throughput();
    logic        [31:0] seq;
    int unsigned        value;
    frc_event_e         index;
    start_run();
    wait_out_frames(frc_tb_arg_int("+WARM_FRAMES", 6));

    // The window runs from the end of the active lines of one frame to the
    // end of those of the last frame measured, so every frame in it is
    // whole. Its first frame is the one after the frame being shown.
    @(u_panel.active_end);
    u_apb.read_reg("DESC_SEQ", seq);
    write_reg("STAT_CLEAR", 32'h1);
    info("window_start", $sformatf("%0d %0d", core_cycles, seq + 1));
    repeat (cfg_out_frames) @(u_panel.active_end);
    u_apb.read_reg("DESC_SEQ", seq);
    info("window_end", $sformatf("%0d %0d", core_cycles, seq + 1));
    for (int i = 0; i < NumEvents; i++) begin
      index = frc_event_e'(i);
      read_stat(index, value);
      info({"stat_", index.name()}, $sformatf("%0d", value));
    end
    end_run();

    // The counters restarted in the window, so only the frames are counted
    // here and check_throughput judges the window.
    check(desc_gaps == 0, $sformatf("%0d descriptors missed by the poller", desc_gaps));
    check(u_panel.complete_frames >= cfg_out_frames, $sformatf(
          "%0d complete output frames, at least %0d expected", u_panel.complete_frames,
          cfg_out_frames));
  endtask

  // ==========================================================================
  // Stream format errors, each followed by a clean frame
  // ==========================================================================
  task automatic test_format_errors();
    start_run();
    wait_src_frames(2);
    for (int e = int'(FRC_TB_ERR_EARLY_SOF); e <= int'(FRC_TB_ERR_EXTRA_LINES); e++) begin
      u_src.inject(frc_tb_err_e'(e));
      u_src.inject(FRC_TB_ERR_NONE);
    end
    wait_src_frames(12);
    end_run();

    // Extra lines are ignored beats, and the frame before them stands.
    check_input_counts(4, 0, 1'b0);
    check(u_src.extra_beats > 0, "extra lines were sent");
    check_irq(FRC_IRQ_FORMAT_ERR, 1'b1, "FORMAT_ERR");
    clear_irq(FRC_IRQ_FORMAT_ERR);
    check_irq(FRC_IRQ_FORMAT_ERR, 1'b0, "FORMAT_ERR after clearing");
    check_output_counts(1'b0);
  endtask

  // ==========================================================================
  // Memory response errors
  // ==========================================================================
  // One SLVERR and one DECERR write response, on the first tile of two
  // buffers, each discarding one frame
  task automatic test_wresp_error();
    setup_video();
    u_dram.add_error_range(1'b1, buffer_base(1), buffer_base(1) + 639, FRC_RESP_SLVERR, 1);
    u_dram.add_error_range(1'b1, buffer_base(2), buffer_base(2) + 639, FRC_RESP_DECERR, 1);
    start_run();
    wait_out_frames(cfg_out_frames);
    end_run();
    check(u_dram.write_errors_sent == 2, $sformatf("%0d write errors sent", u_dram.write_errors_sent
          ));
    check_input_counts(0, 2, 1'b0);
    check_irq(FRC_IRQ_WRESP_ERR, 1'b1, "WRESP_ERR");
    check_output_counts(1'b0);
    check_irq_events();
  endtask

  // One error on a tile read of each buffer in turn, so the first fill of
  // an interpolated frame fails and the rescue path covers it
  task automatic test_rresp_error();
    int unsigned fill_errors;
    int unsigned rescue_errors;
    setup_video();
    for (int unsigned i = 0; i < cfg_num_buf; i++)
      u_dram.add_error_range(1'b0, buffer_base(i) + 4096, buffer_base(i) + 4096 + 639,
                             (i % 2 == 0) ? FRC_RESP_SLVERR : FRC_RESP_DECERR, 1);
    start_run();
    wait_out_frames(cfg_out_frames);
    end_run();
    read_stat(FRC_EV_CACHE_RRESP_ERR, fill_errors);
    read_stat(FRC_EV_RESCUE_RRESP_ERR, rescue_errors);
    check(u_dram.read_errors_sent > 0, $sformatf("%0d read errors sent", u_dram.read_errors_sent));
    check(fill_errors + rescue_errors == u_dram.read_errors_sent, $sformatf(
          "%0d fill and %0d rescue errors counted for %0d sent",
          fill_errors,
          rescue_errors,
          u_dram.read_errors_sent
          ));
    check_irq(FRC_IRQ_RRESP_ERR, 1'b1, "RRESP_ERR");
    check_input_counts(0, 0, 1'b0);
    check_output_counts(1'b1);
    check_irq_events();
  endtask

  // ==========================================================================
  // No free buffer
  // ==========================================================================
  // Three buffers with a latency of several source frames leave none free.
  task automatic test_no_buffer();
    int unsigned nobuf;
    start_run();
    wait_out_frames(cfg_out_frames);
    end_run();
    read_stat(FRC_EV_IN_DROP_NOBUF, nobuf);
    check(nobuf > 0, $sformatf("%0d frames dropped for lack of a buffer", nobuf));
    check_input_counts(0, 0, 1'b1);
    check_irq(FRC_IRQ_DROP, 1'b1, "DROP");
    check_output_counts(1'b0);
    check_irq_events();
  endtask

  // ==========================================================================
  // Resets of one domain
  // ==========================================================================
  // A few beats into a fresh line, so the line is still on the wire a
  // reset later
  task automatic wait_active_line();
    while (u_src.in_line) @(posedge clk_in);
    while (!u_src.in_line) @(posedge clk_in);
    repeat (3) @(posedge clk_in);
  endtask

  // An ID read whose setup phase is sampled in the first core cycle after
  // the release
  task automatic read_id_now(string when);
    logic [31:0] data;
    u_apb.read_reg("ID", data);
    check(data == IdValue, $sformatf("ID %h read %s", data, when));
  endtask

  // The input reset cuts the frame on the wire, which is discarded as a
  // format error. A beat is due in the first clk_in cycle after release.
  // With +RESET_IN_AFTER_SOF=<ps> the reset asserts that long after the
  // clk_in edge at which a start of frame is accepted.
  task automatic test_reset_in();
    int unsigned format;
    int unsigned after_sof;
    start_run();
    wait_out_frames(6);
    after_sof = frc_tb_arg_int("+RESET_IN_AFTER_SOF", 32'hFFFF_FFFF);
    if (after_sof != 32'hFFFF_FFFF) begin
      do @(posedge clk_in); while (!(s_axis_tvalid && s_axis_tready && s_axis_tuser[0]));
      #(real'(after_sof));
      rst_in_n = 1'b0;
      repeat (20) @(posedge clk_in);
      #(clk_in_ps / 4.0) rst_in_n = 1'b1;
    end else begin
      wait_active_line();
      pulse_reset("in", 20);
    end
    check(u_src.in_line, "a stream beat is due in the first cycle after the input reset");
    read_id_now("after the input reset");
    wait_out_frames(cfg_out_frames);
    end_run();
    check_input_counts(1, 0, 1'b0);
    check_output_counts(1'b0);
    check_irq_events();
  endtask

  // The output reset stops the raster, which starts again at its frame
  // start. Output frame numbers carry on.
  // With +RESET_OUT_ON_FILL=1 the reset comes instead at the start of the
  // first interpolated frame after an estimator-late frame, while cache fills
  // are on the bus.
  // With +RESET_OUT_AFTER_START_PS=d it asserts d ps after the clk_out edge
  // that sends the next frame start, taken from the ports. That edge begins
  // line 0 at the ports, h_total - h_active cycles after the last active beat.
  // With +REPLAY_HOLD_LINES=<lines> the reset comes two lines into the
  // vertical blanking of frame n, and the memory sends no R beat from the
  // first cache fill of frame n until that many lines after the first active
  // beat of the restarted raster. AR is still accepted.
  // With +RESET_OUT_AFTER_START=<resets> the output domain is reset that many
  // times, three raster frames apart, each time just after a frame start of
  // the raster, the first within a clk_out cycle of it and each later one
  // half a cycle further on, so that the frame start may still be on its way
  // through the core.
  task automatic test_reset_out();
    int unsigned     late;
    int unsigned     hold_lines;
    int unsigned     resets;
    longint unsigned hold_at;
    hold_lines = frc_tb_arg_int("+REPLAY_HOLD_LINES", 0);
    resets     = frc_tb_arg_int("+RESET_OUT_AFTER_START", 0);
    start_run();
    wait_out_frames(6);
    if (resets != 0) begin
      reset_out_after_starts(resets);
    end else if ($test$plusargs("RESET_OUT_AFTER_START_PS=")) begin
      @(u_panel.active_end);
      repeat (u_panel.h_total - u_panel.h_active) @(posedge clk_out);
      info("frame_start_edge", $sformatf("%0.0f", $realtime));
      if (frc_tb_arg_int("+RESET_OUT_AFTER_START_PS", 0) != 0)
        #(real'(frc_tb_arg_int("+RESET_OUT_AFTER_START_PS", 0)));
      rst_out_n = 1'b0;
      repeat (40) @(posedge clk_out);
      #(clk_out_ps / 4.0) rst_out_n = 1'b1;
      read_id_now("after the output reset");
    end else begin
      if (frc_tb_arg_int("+RESET_OUT_ON_FILL", 0) != 0) begin
        late = 0;
        while (late == 0) begin
          @(u_apb.desc_changed);
          read_stat(FRC_EV_ESTIMATOR_LATE, late);
        end
        do @(u_apb.desc_changed);
        while (!(u_apb.desc_flags[1] && !u_apb.desc_flags[2] && u_apb.desc_flags[11:8] != 0));
        while (u_dram.cache_reads_outstanding() == 0) @(posedge clk_core);
        info("reset_out_frame", $sformatf("%0d %0d", core_cycles, u_apb.desc_seq));
      end else if (hold_lines != 0) begin
        hold_replay_fills(hold_at);
      end else begin
        while (!(u_panel.capturing && u_panel.line == cfg_height / 2)) @(posedge clk_out);
      end
      pulse_reset("out", 40);
      read_id_now("after the output reset");
      if (hold_lines != 0) release_replay_fills(hold_at, hold_lines);
    end
    wait_out_frames(cfg_out_frames);
    end_run();
    check_input_counts(0, 0, 1'b0);
    check_output_counts(frc_tb_arg_int("+ALLOW_UNDERFLOW", 0));
    check_irq_events();
  endtask

  // The cache fills of frame n are made in frame n-1. From the first fill
  // after S(n-1), at line HEIGHT of the panel, the R channel is held, and the
  // reset is left for two lines after S(n).
  task automatic hold_replay_fills(output longint unsigned hold_at);
    int unsigned waited;
    int unsigned limit;
    wait_panel_position(cfg_height);
    limit  = frame_core_cycles();
    waited = 0;
    while (u_dram.cache_reads_outstanding() == 0 && waited < limit) begin
      @(posedge clk_core);
      waited++;
    end
    check(u_dram.cache_reads_outstanding() != 0, "a cache fill was on the bus after S(n-1)");
    u_dram.hold_reads(u_dram.cycle_q, 64'hFFFF_FFFF);
    hold_at = core_cycles;
    @(u_panel.frame_captured);
    wait_panel_position(cfg_height + 2);
    info("reset_out_frame", $sformatf("%0d %0d", core_cycles, u_apb.desc_seq));
  endtask

  // The panel locks again at the first DE of the restarted raster.
  task automatic release_replay_fills(longint unsigned hold_at, int unsigned lines);
    int unsigned line_cycles;
    line_cycles = int'(real'(cfg_h_total / GroupPixels) * clk_out_ps / clk_core_ps);
    @(u_panel.active_begin);
    check(u_dram.beats_outstanding() != 0, "read data was still held at the first active beat");
    wait_core(lines * line_cycles);
    u_dram.hold_reads(u_dram.cycle_q, 0);
    info("read_hold", $sformatf("%0d %0d", hold_at, core_cycles - hold_at));
  endtask

  // DESC_SEQ is read as the reset asserts, with the poller paused, and again
  // after the reset. A frame start that was still on its way through the
  // core shows as a step between the two reads.
  task automatic reset_out_after_starts(int unsigned resets);
    logic [31:0] seq_before;
    logic [31:0] seq_at;
    logic [31:0] seq_after;
    int unsigned on_way;
    on_way = 0;
    for (int unsigned offset = 1; offset <= resets; offset++) begin
      u_apb.read_reg("DESC_SEQ", seq_before);
      pause_poller();
      wait_panel_position(cfg_height);
      if (offset > 1) #(real'(offset - 1) * clk_out_ps / 2.0);
      fork
        pulse_reset("out", 40);
        begin
          @(negedge rst_out_n);
          u_apb.read_reg("DESC_SEQ", seq_at);
        end
      join
      u_apb.read_reg("DESC_SEQ", seq_after);
      u_apb.poll_enable = 1'b1;
      info("reset_out_after_start", $sformatf(
           "%0d %0d %0d %0d %0d", core_cycles, offset, seq_before, seq_at, seq_after));
      check(seq_after == seq_before || seq_after == seq_before + 1, $sformatf(
            "DESC_SEQ %0d after an output reset at a frame start, %0d before", seq_after, seq_before
            ));
      on_way += seq_at == seq_before && seq_after == seq_before + 1;
      wait_out_frames(3);
    end
    check(on_way != 0, $sformatf(
          "the frame start was on its way through the core at %0d of %0d output resets",
          on_way,
          resets
          ));
  endtask

  // The core reset drops DRAM traffic in flight, keeps the raster timing
  // with black pixels and leaves the block disabled.
  task automatic test_reset_core();
    realtime            reset_start;
    realtime            enable_time;
    int unsigned        frame_cycles;
    int unsigned        listed;
    logic        [31:0] value;
    start_run();
    wait_out_frames(6);
    frame_cycles = int'(1.5 * real'(cfg_h_total / GroupPixels * cfg_v_total) * clk_out_ps /
                      clk_core_ps);
    u_panel.keep_frames = 1'b1;
    u_apb.poll_enable = 1'b0;

    // Asserted with reads outstanding, released while a stream line is on
    // the wire
    // A case may ask for the reset in the middle of a field estimate.
    if (frc_tb_arg_int("+RESET_ON_COARSE", 0) != 0)
      while (u_dram.coarse_reads_outstanding() == 0) @(posedge clk_core);
    else while (u_dram.reads_outstanding() == 0) @(posedge clk_core);
    #(clk_core_ps / 3.0);
    rst_core_n  = 1'b0;
    reset_start = $realtime;
    repeat (frame_cycles) @(posedge clk_core);
    wait_active_line();
    @(posedge clk_core);
    #(clk_core_ps / 4.0);
    rst_core_n = 1'b1;
    check(u_src.in_line, "a stream beat is due in the first cycle after the core reset");
    read_id_now("after the core reset");
    check(u_dram.resets_seen == 1, "DRAM traffic was in flight at the core reset");
    check(u_dram.idle(), "DRAM model dropped every transaction at the core reset");

    // Registers and counters are back at reset
    u_apb.read_reg("CTRL", value);
    check(value == 0, $sformatf("CTRL %h after the core reset", value));
    u_apb.read_reg("NUM_BUF", value);
    check(value == 4, $sformatf("NUM_BUF %h after the core reset", value));
    read_stat(FRC_EV_IN_FRAME, listed);
    check(listed == 0, $sformatf("IN_FRAME %0d after the core reset", listed));

    // The raster runs on in black, disabled, for another whole frame
    wait_out_frames(2);
    enable_time = $realtime;
    begin
      int unsigned black_frames;
      black_frames = 0;
      foreach (u_panel.frame_q[i]) begin
        frc_tb_frame frame;
        bit          black;
        frame = u_panel.frame_q[i];
        if (frame.first_time < reset_start || frame.first_time + real'(
              cfg_height * cfg_h_total / GroupPixels) * clk_out_ps > enable_time)
          continue;
        black = frame.complete;
        foreach (frame.pix[j])
        for (int p = 0; p < GroupPixels; p++) if (frame.pix[j][p] != BlackPixel) black = 1'b0;
        check(black, $sformatf("output frame %0d after the core reset is black", frame.index));
        black_frames++;
      end
      check(black_frames >= 2, $sformatf(
            "%0d black frames during and after the core reset", black_frames));
    end
    u_panel.keep_frames = 1'b0;
    u_panel.frame_q.delete();

    // Programmed again, the conversion carries on with the raster unbroken
    program_block();
    wait_out_frames(cfg_out_frames);
    end_run();
    check_output_counts(1'b0);
  endtask

  // ==========================================================================
  // Stop and idle
  // ==========================================================================
  // The write clients must stop producing bursts first, so the source stops
  // and its last frame is written before STOP is set.
  task automatic test_stop_idle();
    logic        [31:0] status;
    int unsigned        waited;
    int unsigned        aw_count;
    int unsigned        ar_count;
    cfg_irq_enable = 32'(1) << FRC_IRQ_IDLE;
    start_run();
    wait_out_frames(6);
    u_src.stop();
    wait_core(int'(real'(cfg_in_h_total * cfg_in_v_total) * clk_in_ps / clk_core_ps));

    // Reads of the output frames are in flight when STOP is set
    waited = 0;
    while (u_dram.reads_outstanding() == 0 && waited < 20000) begin
      @(posedge clk_core);
      waited++;
    end
    write_reg("CTRL", 32'h3);
    waited = 0;
    do begin
      u_apb.read_reg("STATUS", status);
      waited++;
    end while (!status[0] && waited < 4000);
    check(status[0], "STATUS.IDLE set after CTRL.STOP");
    check(u_dram.idle(), "no AXI transaction outstanding while STATUS.IDLE is set");
    check_irq(FRC_IRQ_IDLE, 1'b1, "IDLE");
    aw_count = u_dram.aw_accepted;
    ar_count = u_dram.ar_accepted;
    wait_core(4000);
    check(u_dram.aw_accepted == aw_count && u_dram.ar_accepted == ar_count,
          "no AXI request granted while stopped");
    u_apb.expect_reg("STATUS", 32'h3);

    // A core reset now drops nothing, and the block starts again
    u_apb.poll_enable = 1'b0;
    pulse_reset("core", 10);
    check(u_dram.resets_seen == 0, "no DRAM traffic was in flight at the core reset");
    program_block();
    u_src.start(start_delay());
    wait_out_frames(cfg_out_frames);
    end_run();
    check_output_counts(1'b0);
  endtask

  // ==========================================================================
  // Quiesce in mid-run
  // ==========================================================================
  // Longest wait for IDLE after STOP. STOP reaches the input domain within
  // 16 clk_in cycles plus 24 core cycles, a frame taken before that is
  // captured to its end, and the last bursts of the frame and of the port
  // are answered within two input lines and a read and a write latency.
  function automatic longint unsigned idle_bound();
    real input_cycles;
    input_cycles = real'(16 + cfg_in_h_total * (cfg_in_v_total + 2));
    return longint'(input_cycles * clk_in_ps / clk_core_ps) + 24 + u_dram.read_latency +
        u_dram.read_jitter + u_dram.write_latency + u_dram.write_jitter;
  endfunction

  // Core cycles after the write of CTRL.STOP by which it has reached the
  // input domain
  function automatic longint unsigned stop_reach();
    return longint'(16.0 * clk_in_ps / clk_core_ps) + 25;
  endfunction

  // STOP is set while a coarse row burst waits on AW in the port, with the
  // source running, and the core is reset once IDLE is set.
  task automatic test_quiesce();
    logic            [31:0] status;
    longint unsigned        stop_cycle;
    longint unsigned        bound;
    int unsigned            tries;
    int unsigned            waited;
    int unsigned            aw_count;
    int unsigned            ar_count;
    int unsigned            lowered;
    longint unsigned        reach;
    longint unsigned        open_end_cycle;
    bit                     open_frame;
    bit                     held;
    int unsigned            hold_limit;
    int unsigned            overflow_before;
    int unsigned            overflow_after;
    cfg_irq_enable = 32'(1) << FRC_IRQ_IDLE;
    start_run();
    wait_out_frames(6);
    read_stat(FRC_EV_IN_DROP_OVERFLOW, overflow_before);

    // Hold AW until a coarse row burst is presented. Each hold is kept to two
    // input lines and followed by four free ones, because a quarter line that
    // is not accepted within three input lines overflows and discards the
    // frame on the wire, which then no longer holds IDLE low.
    hold_limit = int'(2.0 * cfg_in_h_total * clk_in_ps / clk_core_ps);
    held       = 1'b0;
    tries      = 0;
    while (!held && tries < 200) begin
      while (u_dram.coarse_reads_outstanding() == 0) @(posedge clk_core);
      u_dram.aw_hold = 1'b1;
      waited = 0;
      while (!(awvalid && awid[5:4] == 2'b01) && waited < hold_limit) begin
        @(posedge clk_core);
        waited++;
      end
      held = awvalid && awid[5:4] == 2'b01;
      if (!held) begin
        u_dram.aw_hold = 1'b0;
        wait_core(2 * hold_limit);
      end
      tries++;
    end
    info("aw_hold_tries", $sformatf("%0d %0d", tries, hold_limit));
    check(held, "a coarse row burst was held on AW");
    write_reg("CTRL", cfg_ctrl | 32'h2);
    stop_cycle     = core_cycles;
    u_dram.aw_hold = 1'b0;

    // A frame on the wire at STOP was taken before it and is captured to its
    // end, so IDLE waits for its last beat.
    open_frame     = u_src.in_frame;
    open_end_cycle = 0;
    if (open_frame)
      fork
        begin
          @(u_src.frame_done);
          open_end_cycle = core_cycles;
        end
      join_none

    // IDLE within the bound. A value read once STOP has reached the input
    // domain is final.
    bound = idle_bound();
    reach = stop_reach();
    do u_apb.read_reg("STATUS", status);
    while ((!status[0] || core_cycles - stop_cycle <= reach) && core_cycles - stop_cycle < bound);
    check(status[0], $sformatf("STATUS.IDLE set within %0d core cycles of CTRL.STOP", bound));
    info("idle_after_stop", $sformatf("%0d %0d", core_cycles - stop_cycle, bound));
    check(!open_frame || open_end_cycle != 0, $sformatf(
          "STATUS.IDLE set %0d cycles after CTRL.STOP while the frame taken before it was %s",
          core_cycles - stop_cycle, "still on the wire"));
    check(u_dram.idle(), "no AXI transaction outstanding while STATUS.IDLE is set");
    check_irq(FRC_IRQ_IDLE, 1'b1, "IDLE");
    read_stat(FRC_EV_IN_DROP_OVERFLOW, overflow_after);
    check(overflow_after == overflow_before, $sformatf(
          "IN_DROP_OVERFLOW stepped from %0d to %0d across the AW holds", overflow_before,
          overflow_after));
    aw_count = u_dram.aw_accepted;
    ar_count = u_dram.ar_accepted;
    lowered  = 0;
    repeat (1500) begin
      u_apb.read_reg("STATUS", status);
      lowered += !status[0];
    end
    check(lowered == 0, $sformatf("STATUS.IDLE fell in %0d reads while CTRL.STOP was set",
                                  lowered));
    check(u_dram.aw_accepted == aw_count && u_dram.ar_accepted == ar_count,
          "no AXI request granted while stopped");

    // Core reset in mid-run, an access in the first cycle after it
    u_apb.poll_enable = 1'b0;
    pulse_reset("core", 10);
    read_id_now("after the core reset");
    check(u_dram.resets_seen == 0, "no DRAM traffic was in flight at the core reset");
    program_block();
    wait_out_frames(cfg_out_frames);
    end_run();
    check_output_counts(1'b0);
  endtask

  // ==========================================================================
  // Read data held in mid-run
  // ==========================================================================
  // The memory sends no R beat from HOLD_DELAY core cycles after S(n), for
  // n = HOLD_FRAME, for HOLD_CYCLES cycles, and then returns every held read
  // in full. AR is accepted throughout. With HOLD_STOP set, CTRL.STOP is set
  // that many cycles after the first read is held and cleared
  // HOLD_STOP_FRAMES output frames later. With HOLD_SETTLE_FRAMES set, no
  // frame may be dropped for want of a buffer from that many output frames
  // after the release on.
  task automatic wait_desc_seq(int unsigned seq);
    while (!(u_apb.desc_seen && u_apb.desc_seq >= seq)) @(u_apb.desc_changed);
    check(u_apb.desc_seq == seq, $sformatf("frame %0d shown, %0d was awaited", u_apb.desc_seq,
                                           seq));
  endtask

  // Once the held frames have retired, every start of frame finds a free
  // buffer again, so IN_DROP_NOBUF may step only before the settle point.
  task automatic settle_drops(int unsigned settle, output int unsigned nobuf);
    wait_out_frames(settle);
    read_stat(FRC_EV_IN_DROP_NOBUF, nobuf);
    info("drops_settled", $sformatf("%0d %0d", core_cycles, nobuf));
  endtask

  task automatic check_settled_drops(int unsigned settle, int unsigned settled);
    int unsigned nobuf;
    if (settle == 0) return;
    read_stat(FRC_EV_IN_DROP_NOBUF, nobuf);
    check(nobuf == settled, $sformatf(
          "IN_DROP_NOBUF stepped from %0d to %0d after the held frames had retired", settled,
          nobuf));
  endtask

  task automatic test_read_hold();
    int unsigned     frame;
    int unsigned     delay;
    int unsigned     cycles;
    int unsigned     stop_after;
    int unsigned     settle;
    int unsigned     settled;
    int unsigned     target;
    int unsigned     sent;
    int unsigned     waited;
    longint unsigned hold_at;
    frame      = frc_tb_arg_int("+HOLD_FRAME", 5);
    delay      = frc_tb_arg_int("+HOLD_DELAY", 940);
    cycles     = frc_tb_arg_int("+HOLD_CYCLES", 3682);
    stop_after = frc_tb_arg_int("+HOLD_STOP", 0);
    settle     = frc_tb_arg_int("+HOLD_SETTLE_FRAMES", 0);
    settled    = 0;
    start_run();

    // S(n) shows at line HEIGHT of the panel frame that shows frame n-1.
    wait_desc_seq(frame - 1);
    wait_panel_position(cfg_height);
    hold_at = u_dram.cycle_q + delay;
    u_dram.hold_reads(hold_at, cycles);
    info("read_hold", $sformatf("%0d %0d %0d", core_cycles + delay, cycles, frame));

    // Capture ignores a start of frame that finds STOP set, so the frame on
    // the wire is the last one until STOP is cleared.
    if (stop_after != 0) begin
      fork
        u_src.stop();
      join_none
      wait_core(delay);
      waited = 0;
      while (u_dram.reads_outstanding() == 0 && waited < cycles) begin
        @(posedge clk_core);
        waited++;
      end
      wait_core(stop_after);
      check(u_dram.reads_held() && u_dram.reads_outstanding() != 0,
            "reads are held when CTRL.STOP is set");
      sent = u_src.frames_sent + u_src.in_frame;
      write_reg("CTRL", cfg_ctrl | 32'h2);
      info("stop_set", $sformatf("%0d", core_cycles));
      wait_out_frames(frc_tb_arg_int("+HOLD_STOP_FRAMES", 4));
      check(!u_src.running && u_src.frames_sent == sent,
            "no start of frame was sent while CTRL.STOP was set");
      write_reg("CTRL", cfg_ctrl);
      info("stop_cleared", $sformatf("%0d", core_cycles));
      u_src.start(start_delay());
    end

    // The run length still counts from the hold.
    target = u_panel.frames + cfg_out_frames;
    if (settle != 0) begin
      while (u_dram.cycle_q < hold_at + cycles) @(posedge clk_core);
      settle_drops(settle, settled);
    end
    while (u_panel.frames < target) @(u_panel.frame_captured);
    end_run();
    check_input_counts(0, 0, 1'b1);
    check_settled_drops(settle, settled);
    check_output_counts(1);
  endtask

  // ==========================================================================
  // CTRL.STOP held with the block enabled
  // ==========================================================================
  // CTRL.STOP is set STOP_DELAY core cycles after S(n), for n = STOP_FRAME,
  // with no read held, and cleared STOP_FRAMES output frames later. The
  // source is stopped by then and starts again once STOP is cleared.
  // HOLD_SETTLE_FRAMES counts from the clear.
  task automatic test_stop_hold();
    logic            [31:0] status;
    int unsigned            frame;
    int unsigned            delay;
    int unsigned            periods;
    int unsigned            settle;
    int unsigned            settled;
    int unsigned            source_cycles;
    int unsigned            ahead;
    int unsigned            sent;
    int unsigned            target;
    int unsigned            lowered;
    int unsigned            aw_count;
    int unsigned            ar_count;
    longint unsigned        stop_cycle;
    longint unsigned        idle_cycle;
    longint unsigned        bound;
    bit                     idle_seen;
    frame   = frc_tb_arg_int("+STOP_FRAME", 5);
    delay   = frc_tb_arg_int("+STOP_DELAY", 270);
    periods = frc_tb_arg_int("+STOP_FRAMES", 8);
    settle  = frc_tb_arg_int("+HOLD_SETTLE_FRAMES", 0);
    settled = 0;
    start_run();

    // The source is asked to stop one source frame ahead of STOP, so that it
    // sends its last start of frame before STOP. A start of frame that STOP
    // ignores would leave an intact frame uncaptured.
    source_cycles = int'(real'(cfg_in_h_total * cfg_in_v_total) * clk_in_ps / clk_core_ps);
    ahead = (source_cycles + frame_core_cycles() - 1) / frame_core_cycles();
    wait_desc_seq(frame - 1 - ahead);
    wait_panel_position(cfg_height);
    wait_core(ahead * frame_core_cycles() + delay - source_cycles);
    fork
      u_src.stop();
    join_none
    wait_desc_seq(frame - 1);
    wait_panel_position(cfg_height);
    wait_core(delay);
    check(!u_src.running || u_src.in_frame, "the source sends no start of frame after CTRL.STOP");
    sent = u_src.frames_sent + u_src.in_frame;
    write_reg("CTRL", cfg_ctrl | 32'h2);
    stop_cycle = core_cycles;
    info("stop_set", $sformatf("%0d", stop_cycle));

    // IDLE within the bound, then high until the clear. The reads leave
    // gaps, because back-to-back reads keep the descriptor poller off the
    // bus and a frame start would go unlogged.
    bound     = idle_bound();
    target    = u_panel.frames + periods;
    idle_seen = 1'b0;
    lowered   = 0;
    while (u_panel.frames < target) begin
      u_apb.read_reg("STATUS", status);
      wait_core(4);
      if (idle_seen) begin
        lowered += !status[0];
      end else if (status[0] && core_cycles - stop_cycle > stop_reach()) begin
        idle_seen  = 1'b1;
        idle_cycle = core_cycles;
        aw_count   = u_dram.aw_accepted;
        ar_count   = u_dram.ar_accepted;
      end
    end
    check(idle_seen && idle_cycle - stop_cycle <= bound, $sformatf(
          "STATUS.IDLE set within %0d core cycles of CTRL.STOP", bound));
    if (idle_seen) info("idle_after_stop", $sformatf("%0d %0d", idle_cycle - stop_cycle, bound));
    check(lowered == 0, $sformatf("STATUS.IDLE fell in %0d reads while CTRL.STOP was set",
                                  lowered));
    if (idle_seen)
      check(u_dram.aw_accepted == aw_count && u_dram.ar_accepted == ar_count,
            "no AXI request granted while stopped");
    check(!u_src.running && u_src.frames_sent == sent,
          "no start of frame was sent while CTRL.STOP was set");

    // Released without a reset, the picture must follow the source again.
    write_reg("CTRL", cfg_ctrl);
    info("stop_cleared", $sformatf("%0d", core_cycles));
    u_src.start(start_delay());
    target = u_panel.frames + cfg_out_frames;
    if (settle != 0) settle_drops(settle, settled);
    while (u_panel.frames < target) @(u_panel.frame_captured);
    end_run();
    check_input_counts(0, 0, 1'b1);
    check_settled_drops(settle, settled);
    check_output_counts(1);
  endtask

  // ==========================================================================
  // Registers
  // ==========================================================================
  typedef struct {
    string       name;
    logic [31:0] reset;
    logic [31:0] mask;
  } frc_tb_reg_t;

  task automatic test_registers();
    frc_tb_reg_t        rw_regs  [$];
    logic        [31:0] value;
    logic        [31:0] original;
    int unsigned        frames;
    release_all_resets();
    u_apb.zero_wait = 1'b1;

    u_apb.expect_reg("ID", IdValue);
    u_apb.expect_reg("STATUS", 32'h1);
    u_apb.expect_reg("IRQ_RAW", 32'h0);
    u_apb.expect_reg("IRQ_STATUS", 32'h0);
    u_apb.expect_reg("STAT_CLEAR", 32'h0);

    // Reset values, unlisted bits and byte strobes of the writable registers
    rw_regs.push_back('{"CTRL", 32'h0, 32'h0000_000E});
    rw_regs.push_back('{"IRQ_ENABLE", 32'h0, 32'h0000_1FFF});
    rw_regs.push_back('{"NUM_BUF", 32'd4, 32'h0000_001F});
    rw_regs.push_back('{"FB_BASE", 32'h0, 32'h0FFF_FFFF});
    rw_regs.push_back('{"FB_STRIDE", 32'h0, 32'h000F_FFFF});
    rw_regs.push_back('{"QTR_BASE", 32'h0, 32'h0FFF_FFFF});
    rw_regs.push_back('{"QTR_STRIDE", 32'h0, 32'h000F_FFFF});
    rw_regs.push_back('{"FIELD_BASE", 32'h0, 32'h0FFF_FFFF});
    rw_regs.push_back('{"SEQ_LATENCY", 32'h0, 32'hFFFF_FFFF});
    rw_regs.push_back('{"SEQ_CTRL", 32'd3, 32'h0000_0003});
    rw_regs.push_back('{"CUT_THRESH", 32'hFFFF_FFFF, 32'hFFFF_FFFF});
    rw_regs.push_back('{"H_TOTAL", 32'd4400, 32'h0000_1FFF});
    rw_regs.push_back('{"H_SYNC", {16'd4104, 16'd4016}, 32'h1FFF_1FFF});
    rw_regs.push_back('{"V_TOTAL", 32'd2250, 32'h0000_0FFF});
    rw_regs.push_back('{"V_SYNC", {16'd18, 16'd8}, 32'h0FFF_0FFF});
    rw_regs.push_back('{"SYNC_POL", 32'h3, 32'h0000_0003});
    rw_regs.push_back('{"RESCUE", 32'd2, 32'h0000_0007});
    rw_regs.push_back('{"MEM_QOS", 32'h0004_4E8F, 32'h000F_FFFF});
    rw_regs.push_back('{"MEM_LIMIT", 32'h0004_1014, 32'h003F_3F3F});
    rw_regs.push_back('{"PIC_SIZE", IsGaming ? 32'h05A0_0A00 : 32'h0870_0F00, 32'h0FFF_0FFF});
    rw_regs.push_back('{"SERVO_CTRL", 32'h0, 32'h00FF_7FF3});
    rw_regs.push_back('{"SERVO_GAIN", 32'h0, 32'hFFFF_FFFF});
    rw_regs.push_back('{"SERVO_OFFSET", 32'h0, 32'hFFFF_FFFF});
    rw_regs.push_back('{"LOCK_THRESH", 32'h0, 32'hFFFF_FFFF});
    rw_regs.push_back('{"VRR_LIMITS", 32'h0, 32'h0FFF_0FFF});
    rw_regs.push_back('{"SEARCH", 32'h0040_0080, 32'h007F_00FF});
    rw_regs.push_back('{"COARSE_CTRL", 32'h0000_0FFF, 32'h00FF_0FFF});
    rw_regs.push_back('{"COARSE_SEED", 32'h1, 32'hFFFF_FFFF});
    rw_regs.push_back('{"REFINE_CTRL", 32'h0, 32'h0000_017F});
    rw_regs.push_back('{"OCC_CTRL", 32'h0000_1FFF, 32'h07FF_1FFF});
    rw_regs.push_back('{"FADE_CTRL", 32'h0000_1FFF, 32'h1F0F_1FFF});
    rw_regs.push_back('{"CAD_CTRL", 32'h4, 32'h0000_000F});
    rw_regs.push_back('{"CAD_THRESH", 32'h0, 32'hFFFF_FFFF});
    rw_regs.push_back('{"COARSE_PENALTY", 32'h00C0_1804, 32'hFFFF_FFFF});
    foreach (rw_regs[i]) begin
      u_apb.expect_reg(rw_regs[i].name, rw_regs[i].reset);
      u_apb.write_reg(rw_regs[i].name, 32'hA5A5_5A5A & ~32'h1);
      u_apb.expect_reg(rw_regs[i].name, 32'hA5A5_5A5A & ~32'h1 & rw_regs[i].mask);

      // PPROT is ignored
      u_apb.write(u_apb.addr_of(rw_regs[i].name), 32'h1234_5678, 1'b0, 4'b0101, 3'b111);
      u_apb.expect_reg(rw_regs[i].name, 32'hA534_5A78 & rw_regs[i].mask);
      u_apb.write_reg(rw_regs[i].name, rw_regs[i].reset);
    end

    // Read-only registers ignore writes with PSLVERR
    begin
      string read_only[$] = '{
          "ID",
          "STATUS",
          "IRQ_STATUS",
          "DESC_SEQ",
          "DESC_FLAGS",
          "DESC_FRAMES",
          "DESC_S_LO",
          "DESC_DEN_HI",
          "GLOBAL_VEC",
          "CAD_STATUS",
          "LOCK_STATUS",
          "LOCK_ERROR",
          "FRAME_UNREL",
          "FRAME_PREV",
          "FRAME_NEXT",
          "FRAME_FADE"
      };
      foreach (read_only[i]) begin
        u_apb.read_reg(read_only[i], original);
        u_apb.write(u_apb.addr_of(read_only[i]), ~original, 1'b1);
        u_apb.expect_reg(read_only[i], original);
      end
      u_apb.read(stat_addr(FRC_EV_OUT_FRAME), original);
      u_apb.write(stat_addr(FRC_EV_OUT_FRAME), 32'h55, 1'b1);
      u_apb.read(stat_addr(FRC_EV_IN_EXTRA_LINES), original);
      u_apb.read(stat_addr(frc_event_e'(NumEvents - 1)), original);
      u_apb.write(stat_addr(frc_event_e'(NumEvents - 1)), 32'h55, 1'b1);
    end

    // Status of the estimators, cadence and lock is zero after reset
    foreach (StatusRegs[i]) u_apb.expect_reg(StatusRegs[i], 32'h0);

    // Unlisted addresses
    begin
      logic [RegAddrBits-1:0] unlisted[$] = '{
          12'h00C,
          12'h03C,
          12'h04C,
          12'h07C,
          12'h0AC,
          12'h0BC,
          12'h0E0,
          12'h0FC,
          12'h10C,
          12'h148,
          12'h1FC,
          12'h2BC,
          12'h2FC,
          12'hFFC,
          12'h005,
          12'h102
      };
      foreach (unlisted[i]) begin
        u_apb.write(unlisted[i], 32'hFFFF_FFFF, 1'b1);
        u_apb.read(unlisted[i], value, 1'b1);
      end
    end

    // IRQ_RAW is write-one-to-clear. Setting STOP while idle raises IDLE.
    u_apb.write_reg("IRQ_RAW", 32'hFFFF_FFFF);
    u_apb.expect_reg("IRQ_RAW", 32'h0);
    u_apb.write_reg("IRQ_ENABLE", 32'(1) << FRC_IRQ_IDLE);
    u_apb.write_reg("CTRL", 32'h2);
    wait_core(4);
    u_apb.expect_reg("IRQ_RAW", 32'(1) << FRC_IRQ_IDLE);
    u_apb.expect_reg("IRQ_STATUS", 32'(1) << FRC_IRQ_IDLE);
    wait_core(2);
    check(irq, "irq_o high with IDLE raised and enabled");
    u_apb.write(u_apb.addr_of("IRQ_RAW"), 32'(1) << FRC_IRQ_IDLE, 1'b0, 4'b0010);
    u_apb.expect_reg("IRQ_RAW", 32'h0);
    wait_core(2);
    check(!irq, "irq_o low after IRQ_RAW is cleared");
    u_apb.write_reg("CTRL", 32'h0);
    u_apb.write_reg("IRQ_ENABLE", 32'h0);

    // Counters restart on STAT_CLEAR only with byte 0 strobed
    read_stat(FRC_EV_OUT_FRAME, frames);
    check(frames == 0, $sformatf("OUT_FRAME %0d while never enabled", frames));
    u_apb.write(u_apb.addr_of("STAT_CLEAR"), 32'h1, 1'b0, 4'b1110);
    u_apb.write(u_apb.addr_of("STAT_CLEAR"), 32'h1);
    u_apb.expect_reg("STAT_CLEAR", 32'h0);
  endtask

  `include "frc_tb_shadow.svh"

  // ==========================================================================
  // Dispatch
  // ==========================================================================
  task automatic run(string name, output bit known);
    known = 1'b1;
    case (name)
      "conversion":         test_conversion();
      "format_errors":      test_format_errors();
      "wresp_error":        test_wresp_error();
      "rresp_error":        test_rresp_error();
      "no_buffer":          test_no_buffer();
      "reset_in":           test_reset_in();
      "reset_out":          test_reset_out();
      "reset_core":         test_reset_core();
      "stop_idle":          test_stop_idle();
      "quiesce":            test_quiesce();
      "registers":          test_registers();
      "read_hold":          test_read_hold();
      "stop_hold":          test_stop_hold();
      "throughput":         test_throughput();
      "shadow_midframe":    test_shadow_midframe();
      "shadow_hold":        test_shadow_hold();
      "shadow_frame_start": test_shadow_frame_start();
      "enable_restart":     test_enable_restart();
      "shadow_random":      test_shadow_random();
      "shadow_raster":      test_shadow_raster();
      "shadow_servo":       test_shadow_servo();
      "servo_ratio":        test_servo_ratio();
      "shadow_layout":      test_shadow_layout();
      default:              known = 1'b0;
    endcase
    log_drain_counts();
    check(tready_errors == 0, $sformatf("TREADY low outside reset %0d times", tready_errors));
  endtask

endclass

frc_tb_scenario_lib scenario_lib = new();

initial begin
  forever begin
    @(u_apb.desc_changed);
    if (follow_desc) scenario_lib.follow_descriptor();
  end
end

// ==========================================================================
// Source rate steps
// ==========================================================================
// A game that slows down: source frames SRC_SLOW_FROM to SRC_SLOW_TO take
// SRC_SLOW_VTOTAL lines each.
int unsigned slow_from = frc_tb_arg_int("+SRC_SLOW_FROM", 0);
int unsigned slow_to = frc_tb_arg_int("+SRC_SLOW_TO", 0);
int unsigned normal_vtotal;

initial begin
  if (slow_to > slow_from) begin
    wait (cfg_enabled_once);
    normal_vtotal = u_src.v_total;
    while (u_src.frames_sent < slow_from) @(u_src.frame_done);
    u_src.v_total = frc_tb_arg_int("+SRC_SLOW_VTOTAL", normal_vtotal);
    info("src_slow_from", $sformatf("%0d %0d", slow_from, core_cycles));
    while (u_src.frames_sent < slow_to) @(u_src.frame_done);
    u_src.v_total = normal_vtotal;
    info("src_slow_to", $sformatf("%0d %0d", slow_to, core_cycles));
  end
end

// ==========================================================================
// Status log
// ==========================================================================
// The status registers are read once after every new descriptor, so each
// line holds the counts of the frame period that just ended.
int status_fd = 0;
bit log_status = frc_tb_arg_int("+STATUS_LOG", 1) != 0;

`ifndef FRC_TB_SELFTEST
logic            [31:0] status_seq;
logic            [31:0] status_values[NumStatusRegs];
longint unsigned        status_cycle;

initial begin
  forever begin
    @(u_apb.desc_changed);
    if (!log_status) continue;
    if (status_fd == 0) begin
      status_fd = $fopen(out_path("status.log"), "w");
      if (status_fd == 0) continue;
      $fwrite(status_fd, "# core_cycle desc_seq");
      foreach (StatusRegs[i]) $fwrite(status_fd, " %s", StatusRegs[i]);
      $fwrite(status_fd, "\n");
    end
    status_seq   = u_apb.desc_seq;
    status_cycle = core_cycles;
    foreach (StatusRegs[i]) u_apb.read_reg(StatusRegs[i], status_values[i]);
    if (u_apb.aborted) continue;
    $fwrite(status_fd, "%0d %0d", status_cycle, status_seq);
    foreach (status_values[i]) $fwrite(status_fd, " %h", status_values[i]);
    $fwrite(status_fd, "\n");
    $fflush(status_fd);
  end
end
`endif

// ==========================================================================
// Active-line counters
// ==========================================================================
// With +ACTIVE_STATS=1 these counters are read at the first active beat of
// every raster frame and again after its last one, tagged with the
// descriptor shown.
localparam int NumActiveStats = 21;
localparam frc_event_e ActiveStats[NumActiveStats] = '{
    FRC_EV_INTERP_GROUPS,
    FRC_EV_INTERP_CYCLES,
    FRC_EV_RD_BEATS_CACHE,
    FRC_EV_RD_BEATS_RESCUE,
    FRC_EV_RD_BEATS_COARSE,
    FRC_EV_WR_BEATS_CAPTURE,
    FRC_EV_WR_BEATS_COARSE,
    FRC_EV_CACHE_HIT,
    FRC_EV_CACHE_MISS,
    FRC_EV_TILE_HIT,
    FRC_EV_TILE_MISS,
    FRC_EV_CACHE_REFETCH,
    FRC_EV_CACHE_STALL,
    FRC_EV_REFINE_WAIT,
    FRC_EV_CACHE_FILL,
    FRC_EV_CACHE_PREFETCH,
    FRC_EV_RESCUE_READ,
    FRC_EV_UNDERFLOW,
    FRC_EV_HARD_UNDERFLOW,
    FRC_EV_LATE_WRITE,
    FRC_EV_OUT_FRAME
};

int active_fd = 0;
bit log_active = frc_tb_arg_int("+ACTIVE_STATS", 0) != 0;
event active_logged;

`ifndef FRC_TB_SELFTEST
task automatic snapshot_active(string phase, int seq);
  logic            [31:0] values[NumActiveStats];
  longint unsigned        first_cycle;
  first_cycle = core_cycles;
  foreach (ActiveStats[i]) begin
    u_apb.read(scenario_lib.stat_addr(ActiveStats[i]), values[i]);
    if (u_apb.aborted) return;
  end
  $fwrite(active_fd, "%0d %s %0d %0d", seq, phase, first_cycle, core_cycles);
  foreach (values[i]) $fwrite(active_fd, " %0d", values[i]);
  $fwrite(active_fd, "\n");
  $fflush(active_fd);
  ->active_logged;
endtask

initial begin
  if (log_active) begin
    wait (cfg_enabled_once);
    active_fd = $fopen(out_path("active_stats.log"), "w");
    check(active_fd != 0, "active_stats.log can be written");
    if (active_fd != 0) begin
      $fwrite(active_fd, "# desc_seq phase first_cycle last_cycle");
      foreach (ActiveStats[i]) $fwrite(active_fd, " %s", ActiveStats[i].name());
      $fwrite(active_fd, "\n");
      fork
        forever begin
          @(u_panel.active_begin);
          snapshot_active("begin", u_panel.current.tag);
        end
        forever begin
          @(u_panel.active_end);
          snapshot_active("end", u_panel.current.tag);
        end
      join_none
    end
  end
end
`endif

task automatic run_scenario(string name, output bit known);
  scenario_lib.run(name, known);
endtask
