// ============================================================================
// tb_frc_regs.sv : register block test against a register model
// ============================================================================

module tb_frc_regs;
  import frc_pkg::*;
  import frc_reg_pkg::*;

  int unsigned passed = 0;
  int unsigned failed = 0;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.25 clk = !clk;

  logic               psel = 1'b0;
  logic               penable = 1'b0;
  logic               pwrite = 1'b0;
  logic        [11:0] paddr = '0;
  logic        [31:0] pwdata = '0;
  logic        [ 3:0] pstrb = '0;
  logic        [ 2:0] pprot = '0;
  logic        [31:0] prdata;
  logic               pready;
  logic               pslverr;
  logic               frame_apply = 1'b0;
  frc_desc_t          desc = '0;
  frc_status_t        status = '{mem_idle: 1'b1, running: 1'b0, default: '0};
  frc_events_t        events = '0;
  frc_cfg_t           cfg;
  logic               irq;

  frc_regs dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .psel_i       (psel),
      .penable_i    (penable),
      .pwrite_i     (pwrite),
      .paddr_i      (paddr),
      .pwdata_i     (pwdata),
      .pstrb_i      (pstrb),
      .pprot_i      (pprot),
      .prdata_o     (prdata),
      .pready_o     (pready),
      .pslverr_o    (pslverr),
      .frame_apply_i(frame_apply),
      .desc_i       (desc),
      .status_i     (status),
      .events_i     (events),
      .cfg_o        (cfg),
      .irq_o        (irq)
  );

  `include "tb_regs_apb.svh"

  // ==========================================================================
  // Register map as specified
  // ==========================================================================
  typedef enum {
    ACC_RO,
    ACC_RW,
    ACC_WO,
    ACC_W1C
  } access_e;

  typedef struct {
    string           name;
    logic [11:0]     addr;
    access_e access;
    logic [31:0]     mask;    // implemented bits
    logic [31:0]     shadow;  // shadowed bits
    logic [31:0]     reset;
  } reg_info_t;

  localparam logic [31:0] PicReset = IsGaming ? 32'h05A0_0A00 : 32'h0870_0F00;
  localparam int NumEv = 47;
  localparam int NumIrq = 13;
  localparam logic [31:0] IrqMask = 32'h1FFF;

  reg_info_t map[$];

  function automatic void add(string name, int addr, access_e access, logic [31:0] mask,
                              logic [31:0] shadow, logic [31:0] reset);
    reg_info_t info;
    info.name   = name;
    info.addr   = 12'(addr);
    info.access = access;
    info.mask   = mask;
    info.shadow = shadow;
    info.reset  = reset;
    map.push_back(info);
  endfunction

  function automatic void build_map();
    add("ID", 'h000, ACC_RO, 0, 0, 32'h4652_4310 | 32'(IsGaming));
    add("CTRL", 'h004, ACC_RW, 32'hF, 32'h9, 0);
    add("STATUS", 'h008, ACC_RO, 0, 0, 32'h1);
    add("IRQ_RAW", 'h010, ACC_W1C, IrqMask, 0, 0);
    add("IRQ_ENABLE", 'h014, ACC_RW, IrqMask, 0, 0);
    add("IRQ_STATUS", 'h018, ACC_RO, 0, 0, 0);
    add("STAT_CLEAR", 'h01C, ACC_WO, 0, 0, 0);
    add("PIC_SIZE", 'h020, ACC_RW, 32'h0FFF_0FFF, 32'h0FFF_0FFF, PicReset);
    add("NUM_BUF", 'h024, ACC_RW, 32'h1F, 32'h1F, 4);
    add("FB_BASE", 'h028, ACC_RW, 32'h0FFF_FFFF, 32'h0FFF_FFFF, 0);
    add("FB_STRIDE", 'h02C, ACC_RW, 32'h000F_FFFF, 32'h000F_FFFF, 0);
    add("QTR_BASE", 'h030, ACC_RW, 32'h0FFF_FFFF, 32'h0FFF_FFFF, 0);
    add("QTR_STRIDE", 'h034, ACC_RW, 32'h000F_FFFF, 32'h000F_FFFF, 0);
    add("FIELD_BASE", 'h038, ACC_RW, 32'h0FFF_FFFF, 32'h0FFF_FFFF, 0);
    add("SEQ_LATENCY", 'h040, ACC_RW, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 0);
    add("SEQ_CTRL", 'h044, ACC_RW, 32'h3, 32'h3, 3);
    add("CUT_THRESH", 'h048, ACC_RW, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF);
    add("H_TOTAL", 'h050, ACC_RW, 32'h1FFF, 32'h1FFF, 4400);
    add("H_SYNC", 'h054, ACC_RW, 32'h1FFF_1FFF, 32'h1FFF_1FFF, (4104 << 16) | 4016);
    add("V_TOTAL", 'h058, ACC_RW, 32'hFFF, 32'hFFF, 2250);
    add("V_SYNC", 'h05C, ACC_RW, 32'h0FFF_0FFF, 32'h0FFF_0FFF, (18 << 16) | 8);
    add("SYNC_POL", 'h060, ACC_RW, 32'h3, 32'h3, 3);
    add("SERVO_CTRL", 'h064, ACC_RW, 32'h00FF_7FF3, 32'h00FF_7FF3, 0);
    add("SERVO_GAIN", 'h068, ACC_RW, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 0);
    add("SERVO_OFFSET", 'h06C, ACC_RW, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 0);
    add("LOCK_THRESH", 'h074, ACC_RW, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 0);
    add("VRR_LIMITS", 'h078, ACC_RW, 32'h0FFF_0FFF, 32'h0FFF_0FFF, 0);
    add("RESCUE", 'h070, ACC_RW, 32'h7, 32'h7, 2);
    add("MEM_QOS", 'h080, ACC_RW, 32'h000F_FFFF, 0, 32'h0004_4E8F);
    add("MEM_LIMIT", 'h084, ACC_RW, 32'h003F_3F3F, 0, 32'h0004_1014);
    add("SEARCH", 'h088, ACC_RW, 32'h007F_00FF, 32'h007F_00FF, 32'h0040_0080);
    add("COARSE_CTRL", 'h08C, ACC_RW, 32'h00FF_0FFF, 32'h00FF_0FFF, 32'h0000_0FFF);
    add("COARSE_SEED", 'h090, ACC_RW, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 1);
    add("REFINE_CTRL", 'h094, ACC_RW, 32'h0000_017F, 32'h0000_017F, 0);
    add("OCC_CTRL", 'h098, ACC_RW, 32'h07FF_1FFF, 32'h07FF_1FFF, 32'h0000_1FFF);
    add("FADE_CTRL", 'h09C, ACC_RW, 32'h1F0F_1FFF, 32'h1F0F_1FFF, 32'h0000_1FFF);
    add("CAD_CTRL", 'h0A0, ACC_RW, 32'hF, 32'hF, 4);
    add("CAD_THRESH", 'h0A4, ACC_RW, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 0);
    add("COARSE_PENALTY", 'h0A8, ACC_RW, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'h00C0_1804);
    add("GLOBAL_VEC", 'h0C0, ACC_RO, 0, 0, 0);
    add("CAD_STATUS", 'h0C4, ACC_RO, 0, 0, 0);
    add("LOCK_STATUS", 'h0C8, ACC_RO, 0, 0, 0);
    add("LOCK_ERROR", 'h0CC, ACC_RO, 0, 0, 0);
    add("FRAME_UNREL", 'h0D0, ACC_RO, 0, 0, 0);
    add("FRAME_PREV", 'h0D4, ACC_RO, 0, 0, 0);
    add("FRAME_NEXT", 'h0D8, ACC_RO, 0, 0, 0);
    add("FRAME_FADE", 'h0DC, ACC_RO, 0, 0, 0);
    add("DESC_SEQ", 'h100, ACC_RO, 0, 0, 0);
    add("DESC_FLAGS", 'h104, ACC_RO, 0, 0, 0);
    add("DESC_FRAMES", 'h108, ACC_RO, 0, 0, 0);
    for (int word = 0; word < 14; word++) begin
      add($sformatf("DESC_TIME%0d", word), 'h110 + 4 * word, ACC_RO, 0, 0, 0);
    end
    for (int index = 0; index < NumEv; index++) begin
      add($sformatf("STAT%0d", index), 'h200 + 4 * index, ACC_RO, 0, 0, 0);
    end
  endfunction

  function automatic int find(logic [11:0] addr);
    foreach (map[i]) begin
      if (map[i].addr == addr) return i;
    end
    return -1;
  endfunction

  // ==========================================================================
  // Register model
  // ==========================================================================
  logic        [31:0] m_shadow       [logic   [11:0]];
  logic        [31:0] m_active       [logic   [11:0]];
  logic        [12:0] m_raw;
  logic               m_idle_stop;
  logic        [31:0] m_count        [NumEv];
  logic        [31:0] m_frame_run    [    4];
  logic        [31:0] m_frame        [    4];
  logic               m_ready;
  int unsigned        cycle_failures;
  int unsigned        cycle_checks;

  localparam logic [11:0] ACtrl = 12'h004;
  localparam logic [11:0] AIrqRaw = 12'h010;
  localparam logic [11:0] AIrqEnable = 12'h014;
  localparam logic [11:0] AStatClear = 12'h01C;

  function automatic void model_reset();
    foreach (map[i]) begin
      if (map[i].access == ACC_RW) begin
        m_shadow[map[i].addr] = map[i].reset;
        m_active[map[i].addr] = map[i].reset;
      end
    end
    m_raw       = '0;
    m_idle_stop = 1'b0;
    foreach (m_count[i]) m_count[i] = '0;
    foreach (m_frame[i]) begin
      m_frame[i]     = '0;
      m_frame_run[i] = '0;
    end
  endfunction

  // Events behind FRAME_UNREL, FRAME_PREV, FRAME_NEXT and FRAME_FADE
  function automatic int frame_event(int index);
    case (index)
      0:       return FRC_EV_COARSE_UNRELIABLE;
      1:       return FRC_EV_OCC_PREV;
      2:       return FRC_EV_OCC_NEXT;
      default: return FRC_EV_FADE;
    endcase
  endfunction

  function automatic logic [31:0] time_word(frc_time_t value, bit high);
    return high ? 32'(value[47:32]) : value[31:0];
  endfunction

  function automatic logic [31:0] model_read(logic [11:0] addr);
    int index = find(addr);
    if (index < 0) return '0;
    if (map[index].access == ACC_RW) return m_shadow[addr];
    case (addr)
      12'h000: return map[index].reset;
      12'h008: return {30'd0, status.running, status.mem_idle};
      12'h010: return 32'(m_raw);
      12'h018: return 32'(m_raw & m_shadow[AIrqEnable][12:0]);
      12'h01C: return '0;
      12'h0C0: return {8'd0, status.global_vec.y, 7'd0, status.global_vec.x};
      12'h0C4: begin
        return {
          20'd0,
          status.cadence.position,
          3'd0,
          status.cadence.locked,
          2'd0,
          2'(status.cadence.cadence)
        };
      end
      12'h0C8: return 32'(status.lock.locked);
      12'h0CC: return status.lock.error;
      12'h0D0, 12'h0D4, 12'h0D8, 12'h0DC: return m_frame[(addr-12'h0D0)>>2];
      12'h100: return desc.seq;
      12'h104: begin
        return {
          8'd0,
          desc.buf_b,
          desc.buf_a,
          4'd0,
          desc.k,
          2'd0,
          desc.scene_cut,
          desc.estimator_late,
          desc.source_late,
          desc.copy,
          desc.has_b,
          desc.has_a
        };
      end
      12'h108: return {desc.frame_b, desc.frame_a};
      12'h110, 12'h114: return time_word(desc.start, addr[2]);
      12'h118, 12'h11C: return time_word(desc.length, addr[2]);
      12'h120, 12'h124: return time_word(desc.t, addr[2]);
      12'h128, 12'h12C: return time_word(desc.t_a, addr[2]);
      12'h130, 12'h134: return time_word(desc.t_b, addr[2]);
      12'h138, 12'h13C: return time_word(desc.num, addr[2]);
      12'h140, 12'h144: return time_word(desc.den, addr[2]);
      default: return m_count[(addr-12'h200)>>2];
    endcase
  endfunction

  function automatic bit model_error(logic [11:0] addr, bit write);
    int index = find(addr);
    if (index < 0) return 1'b1;
    return write && (map[index].access == ACC_RO);
  endfunction

  function automatic frc_cfg_t model_cfg();
    frc_cfg_t expect_cfg;
    logic [31:0] ctrl = m_active[ACtrl];
    logic [31:0] pic = m_active[12'h020];
    logic [31:0] hsync = m_active[12'h054];
    logic [31:0] vsync = m_active[12'h05C];
    logic [31:0] qos = m_shadow[12'h080];
    logic [31:0] limit = m_shadow[12'h084];
    logic [31:0] servo_ctrl = m_active[12'h064];
    logic [31:0] gain = m_active[12'h068];
    logic [31:0] thresh = m_active[12'h074];
    logic [31:0] vrr = m_active[12'h078];
    logic [31:0] search = m_active[12'h088];
    logic [31:0] coarse = m_active[12'h08C];
    logic [31:0] penalty = m_active[12'h0A8];
    logic [31:0] refine = m_active[12'h094];
    logic [31:0] occ = m_active[12'h098];
    logic [31:0] fade = m_active[12'h09C];
    expect_cfg                         = '0;
    expect_cfg.enable                  = ctrl[0];
    expect_cfg.stop                    = m_shadow[ACtrl][1];
    expect_cfg.film_mode               = ctrl[3];
    expect_cfg.width                   = pic[11:0];
    expect_cfg.height                  = pic[27:16];
    expect_cfg.num_buffers             = m_active[12'h024][4:0];
    expect_cfg.fb_base                 = m_active[12'h028][27:0];
    expect_cfg.fb_stride               = m_active[12'h02C][19:0];
    expect_cfg.qtr_base                = m_active[12'h030][27:0];
    expect_cfg.qtr_stride              = m_active[12'h034][19:0];
    expect_cfg.field_base              = m_active[12'h038][27:0];
    expect_cfg.latency                 = m_active[12'h040];
    expect_cfg.phase_step              = frc_step_e'(m_active[12'h044][1:0]);
    expect_cfg.cut_threshold           = m_active[12'h048];
    expect_cfg.raster.enable           = ctrl[0];
    expect_cfg.raster.hsync_high       = m_active[12'h060][0];
    expect_cfg.raster.vsync_high       = m_active[12'h060][1];
    expect_cfg.raster.h_total          = m_active[12'h050][12:0];
    expect_cfg.raster.h_active         = 13'(pic[11:0]);
    expect_cfg.raster.h_sync_start     = hsync[12:0];
    expect_cfg.raster.h_sync_end       = hsync[28:16];
    expect_cfg.raster.v_total          = m_active[12'h058][11:0];
    expect_cfg.raster.v_active         = pic[27:16];
    expect_cfg.raster.v_sync_start     = vsync[11:0];
    expect_cfg.raster.v_sync_end       = vsync[27:16];
    expect_cfg.rescue_mark             = m_active[12'h070][2:0];
    expect_cfg.qos_capture             = qos[3:0];
    expect_cfg.qos_cache               = qos[7:4];
    expect_cfg.qos_rescue              = qos[11:8];
    expect_cfg.qos_coarse_rd           = qos[15:12];
    expect_cfg.qos_coarse_wr           = qos[19:16];
    expect_cfg.limit_cache             = limit[5:0];
    expect_cfg.limit_rescue            = limit[13:8];
    expect_cfg.limit_coarse            = limit[21:16];
    expect_cfg.servo.enable            = servo_ctrl[0];
    expect_cfg.servo.vrr               = servo_ctrl[1];
    expect_cfg.servo.ratio_n           = servo_ctrl[7:4];
    expect_cfg.servo.ratio_m           = servo_ctrl[11:8];
    expect_cfg.servo.boost             = servo_ctrl[14:12];
    expect_cfg.servo.trim              = servo_ctrl[23:16];
    expect_cfg.servo.kp                = gain[15:0];
    expect_cfg.servo.ki                = gain[31:16];
    expect_cfg.servo.offset            = m_active[12'h06C];
    expect_cfg.servo.lock_thresh       = thresh[15:0];
    expect_cfg.servo.unlock_thresh     = thresh[31:16];
    expect_cfg.servo.vrr_min           = vrr[11:0];
    expect_cfg.servo.vrr_max           = vrr[27:16];
    expect_cfg.search.x                = search[7:0];
    expect_cfg.search.y                = search[22:16];
    expect_cfg.coarse.thresh           = coarse[11:0];
    expect_cfg.coarse.penalty          = coarse[23:16];
    expect_cfg.coarse.seed             = m_active[12'h090];
    expect_cfg.coarse.spatial_penalty  = penalty[7:0];
    expect_cfg.coarse.temporal_penalty = penalty[15:8];
    expect_cfg.coarse.zero_penalty     = penalty[23:16];
    expect_cfg.coarse.global_penalty   = penalty[31:24];
    expect_cfg.refine.k                = refine[6:0];
    expect_cfg.refine.center_coarse    = refine[8];
    expect_cfg.occ.occ_bme             = occ[12:0];
    expect_cfg.occ.occ_div             = occ[26:16];
    expect_cfg.occ.fade_bme            = fade[12:0];
    expect_cfg.occ.fade_shift          = fade[19:16];
    expect_cfg.occ.fade_unreliable     = fade[28:24];
    expect_cfg.cadence.lock_periods    = m_active[12'h0A0][3:0];
    expect_cfg.cadence.repeat_thresh   = m_active[12'h0A4];
    return expect_cfg;
  endfunction

  // Sources from the interrupt table, by counter index
  function automatic logic [12:0] irq_sources(frc_events_t ev, logic idle_edge);
    logic [12:0] set;
    set[0]  = ev[0] != 0;
    set[1]  = ev[5] != 0;
    set[2]  = ev[1] != 0;
    set[3]  = (ev[2] != 0) || (ev[3] != 0);
    set[4]  = (ev[4] != 0) || (ev[30] != 0);
    set[5]  = (ev[15] != 0) || (ev[19] != 0) || (ev[29] != 0) || (ev[33] != 0);
    set[6]  = ev[9] != 0;
    set[7]  = ev[10] != 0;
    set[8]  = ev[6] != 0;
    set[9]  = ev[7] != 0;
    set[10] = idle_edge;
    set[11] = (ev[37] != 0) || (ev[38] != 0);
    set[12] = (ev[40] != 0) || (ev[41] != 0) || (ev[42] != 0);
    return set;
  endfunction

  // One model cycle, applied at the rising edge with the inputs of the cycle
  function automatic void model_step(bit write, logic [11:0] addr, logic [31:0] data,
                                     logic [3:0] strb, bit apply, frc_events_t ev);
    logic [31:0] byte_mask;
    logic [12:0] clear;
    logic        clear_stats;
    logic        idle_stop;
    int          index;

    for (int b = 0; b < 4; b++) byte_mask[8*b+:8] = {8{strb[b]}};
    clear       = '0;
    clear_stats = 1'b0;
    idle_stop   = status.mem_idle && m_shadow[ACtrl][1];

    if (write && !model_error(addr, 1'b1)) begin
      index = find(addr);
      case (map[index].access)
        ACC_RW: begin
          m_shadow[addr] = ((m_shadow[addr] & ~byte_mask) | (data & byte_mask)) & map[index].mask;
        end
        ACC_W1C: clear = data[12:0] & byte_mask[12:0];
        ACC_WO:  clear_stats = strb[0] && data[0];
        default: ;
      endcase
    end

    if (!m_active[ACtrl][0] || (apply && !m_shadow[ACtrl][2])) begin
      foreach (map[i]) begin
        if (map[i].shadow != 0) begin
          m_active[map[i].addr] = m_shadow[map[i].addr] & map[i].shadow;
        end
      end
    end

    m_raw       = (m_raw & ~clear) | irq_sources(ev, idle_stop && !m_idle_stop);
    m_idle_stop = idle_stop;

    foreach (m_count[i]) begin
      m_count[i] = (clear_stats ? 32'd0 : m_count[i]) + 32'(ev[i]);
    end

    foreach (m_frame[i]) begin
      logic [31:0] total = m_frame_run[i] + 32'(ev[frame_event(i)]);
      if (apply) begin
        m_frame[i]     = total;
        m_frame_run[i] = '0;
      end else begin
        m_frame_run[i] = total;
      end
    end
  endfunction

  // ==========================================================================
  // Cycle checker
  // ==========================================================================
  logic [31:0] expect_rdata;
  logic        expect_err;
  bit          model_live = 1'b0;

  function automatic void cycle_check(bit ok, string what);
    cycle_checks++;
    if (!ok) begin
      cycle_failures++;
      if (cycle_failures <= 20) $display("FAIL %0t: %s", $time, what);
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle_check(!pready, "PREADY is low in reset");
      model_reset();
      m_ready    = 1'b0;
      model_live = 1'b1;
    end else if (model_live) begin
      frc_cfg_t expect_cfg;
      bit       complete;

      expect_cfg = model_cfg();
      cycle_check(cfg == expect_cfg, $sformatf("cfg_o %h, expected %h", cfg, expect_cfg));
      cycle_check(irq == |(m_raw & m_shadow[AIrqEnable][12:0]), "irq_o follows IRQ_STATUS");
      cycle_check(pready == m_ready, "PREADY high from the second cycle after reset");

      complete = psel && penable && m_ready;
      if (complete) begin
        cycle_check(prdata == expect_rdata || pwrite, $sformatf(
                    "read 0x%03h returned %h, expected %h", paddr, prdata, expect_rdata));
        cycle_check(pslverr == expect_err, $sformatf(
                    "PSLVERR %0d on %s 0x%03h", pslverr, pwrite ? "write" : "read", paddr));
      end else begin
        cycle_check(!pslverr, "PSLVERR only in a completing access");
        if (psel) begin
          expect_rdata = model_read(paddr);
          expect_err   = model_error(paddr, pwrite);
        end
      end
      model_step(complete && pwrite, paddr, pwdata, pstrb, frame_apply, events);
      m_ready = 1'b1;
    end
  end

  // ==========================================================================
  // Stimulus tasks
  // ==========================================================================
  function automatic logic [31:0] word_of(string name);
    foreach (map[i]) begin
      if (map[i].name == name) return 32'(map[i].addr);
    end
    $fatal(1, "no register %s", name);
  endfunction

  function automatic frc_status_t random_status();
    frc_status_t value;
    for (int b = 0; b < $bits(frc_status_t); b += 32) begin
      value = (value << 32) | frc_status_t'($urandom());
    end
    return value;
  endfunction

  function automatic frc_desc_t random_desc();
    frc_desc_t value;
    for (int b = 0; b < $bits(frc_desc_t); b += 32) begin
      value = (value << 32) | frc_desc_t'($urandom());
    end
    return value;
  endfunction

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic pulse_apply();
    frame_apply = 1'b1;
    @(negedge clk);
    frame_apply = 1'b0;
  endtask

  task automatic pulse_event(int index, logic [2:0] amount = 3'd1);
    events[index] = amount;
    @(negedge clk);
    events[index] = '0;
  endtask

  task automatic reset_dut(int cycles);
    rst_n = 1'b0;
    idle(cycles);
    rst_n = 1'b1;
  endtask

  // ==========================================================================
  // Directed tests
  // ==========================================================================
  task automatic test_reset_values();
    logic [31:0] value;
    foreach (map[i]) begin
      rd(map[i].addr, value);
      check(value == map[i].reset, $sformatf(
            "%s reset value %h, expected %h", map[i].name, value, map[i].reset));
    end
  endtask

  task automatic test_access_types();
    logic [31:0] value;
    logic [31:0] prior;
    bit          err;
    foreach (map[i]) begin
      if (map[i].access == ACC_RW && map[i].addr != ACtrl) begin
        wr(map[i].addr, '1);
        rd(map[i].addr, value);
        check(value == map[i].mask, $sformatf(
              "%s ones read %h, expected %h", map[i].name, value, map[i].mask));
        wr(map[i].addr, '0);
        rd(map[i].addr, value);
        check(value == 0, $sformatf("%s zero read %h", map[i].name, value));
        wr(map[i].addr, map[i].reset);
      end
      if (map[i].access == ACC_RO) begin
        rd(map[i].addr, prior);
        apb_write(map[i].addr, '1, 4'hF, err);
        check(err, $sformatf("write to read-only %s gets PSLVERR", map[i].name));
        rd(map[i].addr, value);
        check(value == prior, $sformatf("write to read-only %s has no effect", map[i].name));
      end
    end
  endtask

  task automatic test_unmapped();
    logic [31:0] value;
    bit          err;
    int          errors_expected;
    int          errors_seen;
    errors_expected = 0;
    errors_seen     = 0;
    for (int addr = 0; addr < 4096; addr += 4) begin
      apb_read(12'(addr), value, err);
      errors_expected += (find(12'(addr)) < 0);
      errors_seen += err;
      check(err == (find(12'(addr)) < 0), $sformatf("read 0x%03h error %0d", addr, err));
      if (find(12'(addr)) < 0) begin
        check(value == 0, $sformatf("unmapped read 0x%03h returns zero", addr));
        apb_write(12'(addr), $urandom(), 4'hF, err);
        check(err, $sformatf("unmapped write 0x%03h gets PSLVERR", addr));
      end
    end
    for (int addr = 1; addr < 4; addr++) begin
      apb_write(12'h040 + 12'(addr), '1, 4'hF, err);
      check(err, $sformatf("unaligned write 0x%03h gets PSLVERR", 12'h040 + addr));
      apb_read(12'h004 + 12'(addr), value, err);
      check(err, $sformatf("unaligned read 0x%03h gets PSLVERR", 12'h004 + addr));
    end
    rd(12'h040, value);
    check(value == 0, "unaligned writes leave SEQ_LATENCY alone");
    $display("unmapped sweep: %0d errors, %0d expected", errors_seen, errors_expected);
  endtask

  task automatic test_strobes();
    logic [31:0] value;
    wr(12'h040, 32'h1122_3344);
    for (int b = 0; b < 4; b++) begin
      wr(12'h040, 32'hFFFF_FFFF, 4'(1 << b));
      rd(12'h040, value);
      check(value[8*b+:8] == 8'hFF, $sformatf("PSTRB[%0d] writes its byte", b));
    end
    wr(12'h040, 32'hA5A5_A5A5, 4'b0000);
    rd(12'h040, value);
    check(value == 32'hFFFF_FFFF, "PSTRB of zero writes nothing");
    wr(12'h040, 32'h0000_0000, 4'b1010);
    rd(12'h040, value);
    check(value == 32'h00FF_00FF, "PSTRB 1010 writes bytes 1 and 3");
    wr(12'h014, 32'h0000_07FF, 4'b0001);
    rd(12'h014, value);
    check(value == 32'h0000_00FF, "IRQ_ENABLE takes only its strobed byte");
    wr(12'h014, 32'h0);
  endtask

  task automatic test_shadow();
    logic [31:0] value;
    wr(12'h050, 1000);
    check(cfg.raster.h_total == 1000, "disabled: active follows shadow at once");
    wr(ACtrl, 32'h1);
    check(cfg.enable, "enable takes effect at once while disabled");
    wr(12'h050, 2000);
    idle(3);
    check(cfg.raster.h_total == 1000, "enabled: shadow write waits for the frame start");
    rd(12'h050, value);
    check(value == 2000, "read returns the shadow copy");
    pulse_apply();
    check(cfg.raster.h_total == 2000, "frame start copies the shadow");
    wr(ACtrl, 32'h5);
    wr(12'h050, 3000);
    wr(12'h058, 1200);
    pulse_apply();
    check(cfg.raster.h_total == 2000 && cfg.raster.v_total == 2250, "HOLD keeps the active copy");
    wr(ACtrl, 32'h1);
    check(cfg.raster.h_total == 2000, "clearing HOLD alone changes nothing");
    pulse_apply();
    check(cfg.raster.h_total == 3000 && cfg.raster.v_total == 1200, "group taken after HOLD");
    wr(ACtrl, 32'h3);
    check(cfg.stop && cfg.enable, "STOP is not shadowed");
    wr(ACtrl, 32'h0);
    check(cfg.enable && !cfg.stop, "clearing ENABLE waits for the frame start");
    pulse_apply();
    check(!cfg.enable, "ENABLE cleared at the frame start");
    wr(12'h084, 32'h0001_0203);
    check(cfg.limit_cache == 3 && cfg.limit_rescue == 2 && cfg.limit_coarse == 1,
          "memory limits are not shadowed");
    wr(12'h084, 32'h0004_1014);

    // a write in the cycle of the frame start is part of the copy
    wr(ACtrl, 32'h1);
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = 12'h058;
    pwdata = 32'd777;
    pstrb  = 4'hF;
    @(negedge clk);
    penable     = 1'b1;
    frame_apply = 1'b1;
    @(negedge clk);
    frame_apply = 1'b0;
    psel        = 1'b0;
    penable     = 1'b0;
    check(cfg.raster.v_total == 777, "write in the frame-start cycle is copied");

    // HOLD written in the frame-start cycle decides that copy
    wr(12'h058, 32'd555);
    write_with_apply(ACtrl, 32'h5);
    check(cfg.raster.v_total == 777, "HOLD set in the frame-start cycle blocks the copy");
    wr(12'h058, 32'd556);
    write_with_apply(ACtrl, 32'h1);
    check(cfg.raster.v_total == 556, "HOLD cleared in the frame-start cycle lets the copy run");
    wr(ACtrl, 32'h0);
    pulse_apply();
  endtask

  task automatic write_with_apply(logic [11:0] addr, logic [31:0] data);
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = addr;
    pwdata = data;
    pstrb  = 4'hF;
    @(negedge clk);
    penable     = 1'b1;
    frame_apply = 1'b1;
    @(negedge clk);
    frame_apply = 1'b0;
    psel        = 1'b0;
    penable     = 1'b0;
  endtask

  task automatic test_counters();
    logic [31:0] value;
    int          expected[NumEv];
    wr(AStatClear, 32'h1);
    foreach (expected[i]) expected[i] = 0;
    for (int step = 0; step < 300; step++) begin
      for (int i = 0; i < NumEv; i++) begin
        events[i] = ($urandom_range(0, 3) == 0) ? 3'($urandom_range(0, 7)) : 3'd0;
        expected[i] += events[i];
      end
      @(negedge clk);
    end
    events = '0;
    for (int i = 0; i < NumEv; i++) begin
      rd(12'h200 + 12'(4 * i), value);
      check(value == expected[i], $sformatf(
            "counter %0d is %0d, expected %0d", i, value, expected[i]));
    end
    wr(AStatClear, 32'h0);
    rd(12'h200, value);
    check(value == expected[0], "STAT_CLEAR with bit 0 low clears nothing");
    wr(AStatClear, 32'h1, 4'b1110);
    rd(12'h200, value);
    check(value == expected[0], "STAT_CLEAR without byte 0 strobe clears nothing");

    // clear in the same cycle as events keeps those events
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = AStatClear;
    pwdata = 32'h1;
    pstrb  = 4'hF;
    @(negedge clk);
    penable   = 1'b1;
    events[3] = 3'd2;
    @(negedge clk);
    events  = '0;
    psel    = 1'b0;
    penable = 1'b0;
    rd(12'h20C, value);
    check(value == 2, "events in the clearing cycle are counted");
    rd(12'h200, value);
    check(value == 0, "STAT_CLEAR clears every counter");

    // wrap at 2^32, reached by loading the counter directly
    @(negedge clk);
    dut.u_stat.count_q[7] = 32'hFFFF_FFFE;
    m_count[7]            = 32'hFFFF_FFFE;
    events[7]             = 3'd3;
    @(negedge clk);
    events[7] = 3'd0;
    rd(12'h21C, value);
    check(value == 32'd1, $sformatf("counter wraps at 2^32, read %h", value));

    // seven in one cycle on the last counter
    events[NumEv-1] = 3'd7;
    @(negedge clk);
    events[NumEv-1] = 3'd7;
    @(negedge clk);
    events = '0;
    rd(12'h200 + 12'(4 * (NumEv - 1)), value);
    check(value == 32'd14, $sformatf("last counter takes 7 a cycle, read %0d", value));
    wr(AStatClear, 32'h1);
  endtask

  task automatic test_interrupts();
    logic [31:0] value;
    int          source[NumIrq];
    int          second[     $];
    source = '{0, 5, 1, 2, 4, 15, 9, 10, 6, 7, -1, 37, 40};
    wr(AIrqRaw, IrqMask);
    wr(AIrqEnable, 32'h0);
    for (int bit_idx = 0; bit_idx < NumIrq; bit_idx++) begin
      if (source[bit_idx] < 0) continue;
      pulse_event(source[bit_idx]);
      rd(AIrqRaw, value);
      check(value == (1 << bit_idx), $sformatf("IRQ_RAW bit %0d raised, read %h", bit_idx, value));
      check(!irq, "irq_o low while the bit is disabled");
      wr(AIrqEnable, 32'(1 << bit_idx));
      idle(1);
      check(irq, $sformatf("irq_o high for enabled bit %0d", bit_idx));
      rd(12'h018, value);
      check(value == (1 << bit_idx), "IRQ_STATUS shows the enabled bit");
      wr(AIrqRaw, 32'(1 << bit_idx));
      idle(1);
      check(!irq, "irq_o low after W1C");
      wr(AIrqEnable, 32'h0);
    end
    pulse_event(3);
    pulse_event(19);
    rd(AIrqRaw, value);
    check(value == 32'h28, "DROP and RRESP_ERR from their second sources");
    wr(AIrqRaw, 32'h28, 4'b0000);
    rd(AIrqRaw, value);
    check(value == 32'h28, "W1C without strobes clears nothing");
    wr(AIrqRaw, 32'h20);
    rd(AIrqRaw, value);
    check(value == 32'h08, "W1C clears only the bits written");
    wr(AIrqRaw, 32'h08);

    // every further source of the interrupt table, with its bit
    second = '{30, 4, 29, 5, 33, 5, 38, 11, 41, 12, 42, 12};
    for (int n = 0; n < second.size(); n += 2) begin
      pulse_event(second[n], 3'($urandom_range(1, 7)));
      rd(AIrqRaw, value);
      check(value == (1 << second[n+1]), $sformatf(
            "event %0d raises bit %0d, IRQ_RAW %h", second[n], second[n+1], value));
      wr(AIrqRaw, IrqMask);
    end

    // events that raise no interrupt
    for (int i = 0; i < NumEv; i++) begin
      if (i inside {31, 32, 34, 35, 36, 39, 43} || (i >= 11 && i <= 14) ||
          (i >= 16 && i <= 18) || (i >= 20 && i <= 28) || i == 8) begin
        pulse_event(i, 3'd7);
      end
    end
    rd(AIrqRaw, value);
    check(value == 0, $sformatf("counters without an interrupt raise none, IRQ_RAW %h", value));

    // IDLE: rising of STATUS.IDLE while STOP is set, or STOP set while idle
    status.mem_idle = 1'b0;
    wr(ACtrl, 32'h2);
    rd(AIrqRaw, value);
    check(value == 0, "STOP while busy raises nothing");
    status.mem_idle = 1'b1;
    idle(2);
    rd(AIrqRaw, value);
    check(value == 32'h400, "IDLE raised when STATUS.IDLE rises under STOP");
    wr(AIrqRaw, 32'h400);
    idle(4);
    rd(AIrqRaw, value);
    check(value == 0, "IDLE raised once per rising edge");
    wr(ACtrl, 32'h0);
    wr(ACtrl, 32'h2);
    idle(1);
    rd(AIrqRaw, value);
    check(value == 32'h400, "IDLE raised when STOP is set while idle");
    wr(AIrqRaw, 32'h400);
    wr(ACtrl, 32'h0);
    status.mem_idle = 1'b0;
    idle(2);
    status.mem_idle = 1'b1;
    idle(2);
    rd(AIrqRaw, value);
    check(value == 0, "no IDLE without STOP");

    // a bit raised in the cycle of its clearing write stays set
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = AIrqRaw;
    pwdata = 32'h2;
    pstrb  = 4'hF;
    @(negedge clk);
    penable   = 1'b1;
    events[5] = 3'd1;
    @(negedge clk);
    events  = '0;
    psel    = 1'b0;
    penable = 1'b0;
    rd(AIrqRaw, value);
    check(value == 32'h2, "raise wins over a clear in the same cycle");
    wr(AIrqRaw, IrqMask);
  endtask

  task automatic test_descriptor();
    logic [31:0] value;
    for (int trial = 0; trial < 8; trial++) begin
      desc = random_desc();
      foreach (map[i]) begin
        if (map[i].addr >= 12'h100 && map[i].addr < 12'h200) begin
          rd(map[i].addr, value);
          check(value == model_read(map[i].addr), $sformatf("%s mirrors desc_i", map[i].name));
        end
      end
    end
    check(model_read(12'h104
          ) == {8'd0, desc.buf_b, desc.buf_a, 4'd0, desc.k, 2'd0, desc.scene_cut,
                desc.estimator_late, desc.source_late, desc.copy, desc.has_b, desc.has_a},
          "flags layout");
  endtask

  // Status words of the estimators, cadence detector and servo
  task automatic test_status();
    logic [31:0] value;
    for (int trial = 0; trial < 16; trial++) begin
      status = random_status();
      @(negedge clk);
      rd(12'h0C0, value);
      check(value == {8'd0, status.global_vec.y, 7'd0, status.global_vec.x}, $sformatf(
            "GLOBAL_VEC reads %h", value));
      rd(12'h0C4, value);
      check(
          value[1:0] == 2'(status.cadence.cadence) && value[4] == status.cadence.locked &&
            value[11:8] == status.cadence.position && value[31:12] == 0 && value[7:5] == 0 &&
            value[3:2] == 0,
          $sformatf("CAD_STATUS reads %h", value));
      rd(12'h0C8, value);
      check(value == 32'(status.lock.locked), $sformatf("LOCK_STATUS reads %h", value));
      rd(12'h0CC, value);
      check(value == status.lock.error, $sformatf("LOCK_ERROR reads %h", value));
      rd(12'h008, value);
      check(value == {30'd0, status.running, status.mem_idle}, "STATUS beside the new fields");
    end
    status = '{mem_idle: 1'b1, running: 1'b0, default: '0};
  endtask

  // Counts over one output frame period, closed by the frame-start pulse
  task automatic test_frame_counts();
    logic [31:0] value;
    int          total   [4];
    int          expected[4];

    // periods of random length, with events also in the apply cycle
    pulse_apply();
    for (int period = 0; period < 6; period++) begin
      foreach (total[i]) total[i] = 0;
      repeat ($urandom_range(
          1, 60
      )) begin
        for (int i = 0; i < 4; i++) begin
          events[frame_event(i)] = 3'($urandom_range(0, 7));
          total[i] += int'(events[frame_event(i)]);
        end
        @(negedge clk);
      end
      for (int i = 0; i < 4; i++) begin
        events[frame_event(i)] = 3'($urandom_range(0, 7));
        total[i] += int'(events[frame_event(i)]);
      end
      frame_apply = 1'b1;
      @(negedge clk);
      frame_apply = 1'b0;
      for (int i = 0; i < 4; i++) begin
        events[frame_event(i)] = 3'($urandom_range(1, 7));
        expected[i] = total[i];
        total[i] = int'(events[frame_event(i)]);
      end
      @(negedge clk);
      events = '0;
      for (int i = 0; i < 4; i++) begin
        rd(12'h0D0 + 12'(4 * i), value);
        check(value == expected[i], $sformatf(
              "FRAME count %0d is %0d after period %0d, expected %0d", i, value, period, expected[i]
              ));
      end
      // the events after the frame start belong to the next period
      for (int i = 0; i < 4; i++) begin
        expected[i] = total[i];
      end
      pulse_apply();
      for (int i = 0; i < 4; i++) begin
        rd(12'h0D0 + 12'(4 * i), value);
        check(value == expected[i], $sformatf(
              "FRAME count %0d holds only the next period, %0d, expected %0d", i, value, expected[i]
              ));
      end
    end

    // a frame without events reads zero, and STAT_CLEAR leaves the frame counts
    pulse_event(FRC_EV_OCC_PREV, 3'd5);
    pulse_apply();
    wr(AStatClear, 32'h1);
    rd(12'h0D4, value);
    check(value == 5, "STAT_CLEAR keeps FRAME_PREV");
    pulse_apply();
    rd(12'h0D4, value);
    check(value == 0, "a frame without events reads zero");

    // HOLD keeps the shadow copy back, not the frame counts
    wr(ACtrl, 32'h5);
    pulse_event(FRC_EV_COARSE_UNRELIABLE, 3'd6);
    pulse_event(FRC_EV_COARSE_UNRELIABLE, 3'd7);
    pulse_apply();
    rd(12'h0D0, value);
    check(value == 13, $sformatf("FRAME_UNREL loaded under HOLD, read %0d", value));
    wr(ACtrl, 32'h0);
    pulse_apply();
  endtask

  // Motion, cadence and servo registers follow the shadow rules
  task automatic test_new_shadow();
    logic [31:0] written[logic [11:0]];
    logic [31:0] value;
    frc_cfg_t    held;

    wr(ACtrl, 32'h1);
    pulse_apply();
    held = cfg;
    foreach (map[i]) begin
      if (map[i].access == ACC_RW && map[i].shadow != 0 && map[i].addr >= 12'h064 &&
          map[i].addr != 12'h070 && map[i].addr <= 12'h0A4) begin
        written[map[i].addr] = $urandom() & map[i].mask;
        wr(map[i].addr, written[map[i].addr]);
      end
    end
    idle(3);
    check(cfg == held, "new shadowed registers wait for the frame start");
    foreach (written[addr]) begin
      rd(addr, value);
      check(value == written[addr], $sformatf("0x%03h reads the shadow copy %h", addr, value));
    end
    pulse_apply();
    check(cfg.search.x == written[12'h088][7:0] && cfg.search.y == written[12'h088][22:16],
          "SEARCH applied at the frame start");
    check(
        cfg.cadence.repeat_thresh == written[12'h0A4] &&
          cfg.cadence.lock_periods == written[12'h0A0][3:0],
        "CAD registers applied");
    check(cfg.servo.offset == written[12'h06C] && cfg.coarse.seed == written[12'h090],
          "SERVO_OFFSET and COARSE_SEED applied");
    check(
        cfg.occ.fade_unreliable == written[12'h09C][28:24] &&
          cfg.occ.occ_div == written[12'h098][26:16],
        "OCC_CTRL and FADE_CTRL applied");
    foreach (map[i]) begin
      if (written.exists(map[i].addr)) wr(map[i].addr, map[i].reset);
    end
    wr(ACtrl, 32'h0);
    pulse_apply();
  endtask

  // ==========================================================================
  // First cycle after reset
  // ==========================================================================
  task automatic test_after_reset();
    logic [31:0] value;
    bit          err;

    // setup phase in the first cycle after reset
    @(negedge clk);
    rst_n = 1'b0;
    idle(3);
    rst_n = 1'b1;
    apb_write(12'h040, 32'hCAFE_0001, 4'hF, err);
    check(!err && mon_waits == 0, "write in the first cycle after reset, no wait state");
    rd(12'h040, value);
    check(value == 32'hCAFE_0001, "write in the first cycle after reset lands");

    // access phase held through reset completes after it
    rst_n   = 1'b0;
    psel    = 1'b1;
    pwrite  = 1'b0;
    paddr   = 12'h080;
    penable = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    idle(3);
    rst_n = 1'b1;
    do begin
      @(negedge clk);
    end while (!mon_done);
    psel    = 1'b0;
    penable = 1'b0;
    check(mon_rdata == 32'h0004_4E8F && !mon_err, "access held through reset reads MEM_QOS");
    mon_waits = 0;
  endtask

  // Counter 0 carries the counter assertions, which compare every cycle with
  // the one before, so it is loaded in the last reset cycle, where they are
  // disabled.
  task automatic test_first_counter_wrap();
    logic [31:0] value;

    @(negedge clk);
    rst_n = 1'b0;
    idle(2);
    dut.u_stat.count_q[0] = 32'hFFFF_FFFD;
    m_count[0]            = 32'hFFFF_FFFD;
    events[0]             = 3'd2;
    rst_n                 = 1'b1;
    @(negedge clk);
    events[0] = 3'd1;
    @(negedge clk);
    events[0] = 3'd0;
    rd(12'h200, value);
    check(value == 32'd0, $sformatf("counter 0 wraps to zero, read %h", value));
    events[0] = 3'd5;
    @(negedge clk);
    events[0] = 3'd0;
    rd(12'h200, value);
    check(value == 32'd5, $sformatf("counter 0 counts on after the wrap, read %0d", value));
    wr(AStatClear, 32'h1);
  endtask

  // ==========================================================================
  // Random traffic
  // ==========================================================================
  bit traffic_stop;

  task automatic test_random(int transfers);
    logic [31:0] value;
    bit          err;
    logic [11:0] addr;
    traffic_stop = 1'b0;
    fork
      begin
        for (int n = 0; n < transfers && !traffic_stop; n++) begin
          int pick = $urandom_range(0, 99);
          if (pick < 80) addr = map[$urandom_range(0, map.size()-1)].addr;
          else addr = 12'($urandom());
          if (addr == ACtrl && $urandom_range(0, 3) != 0) addr = 12'h054;
          if ($urandom_range(0, 1) == 0) begin
            apb_write(addr, $urandom(), 4'($urandom()), err);
          end else begin
            apb_read(addr, value, err);
          end
          if ($urandom_range(0, 3) == 0) idle($urandom_range(1, 3));
        end
        traffic_stop = 1'b1;
      end
      begin
        while (!traffic_stop) begin
          @(negedge clk);
          frame_apply = ($urandom_range(0, 40) == 0);
          for (int i = 0; i < NumEv; i++) begin
            events[i] = ($urandom_range(0, 30) == 0) ? 3'($urandom_range(1, 7)) : 3'd0;
          end
          if ($urandom_range(0, 50) == 0) status = random_status();
          if ($urandom_range(0, 100) == 0) desc = random_desc();
        end
        frame_apply = 1'b0;
        events      = '0;
      end
    join
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    build_map();
    mon_waits = 0;
    @(negedge clk);
    reset_dut(4);

    test_reset_values();
    test_access_types();
    test_unmapped();
    test_strobes();
    test_shadow();
    test_counters();
    test_interrupts();
    test_descriptor();
    test_status();
    test_frame_counts();
    test_new_shadow();
    test_after_reset();
    test_first_counter_wrap();

    reset_dut(2);
    test_random(20000);

    // reset in the middle of random traffic, then check the reset values
    fork
      test_random(100000);
      begin
        idle(3000);
        rst_n        = 1'b0;
        apb_abort    = 1'b1;
        traffic_stop = 1'b1;
      end
    join
    @(negedge clk);
    apb_abort = 1'b0;
    psel      = 1'b0;
    penable   = 1'b0;
    status    = '{mem_idle: 1'b1, running: 1'b0, default: '0};
    desc      = '0;
    idle(3);
    rst_n = 1'b1;
    test_reset_values();

    check(cycle_failures == 0, $sformatf(
          "cycle model comparison, %0d of %0d cycle checks failed", cycle_failures, cycle_checks));
    $display("%0d cycle checks against the register model", cycle_checks);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "register test failed");
    $finish;
  end

  initial begin
    #50ms;
    $display("FAIL: timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "timeout");
  end

endmodule
