// ============================================================================
// tb_frc_regs_header.sv : C register header against package and RTL
// ============================================================================

module tb_frc_regs_header;
  import frc_pkg::*;
  import frc_reg_pkg::*;

  import "DPI-C" function int frc_hdr_count();
  import "DPI-C" function string frc_hdr_name(input int index);
  import "DPI-C" function longint frc_hdr_value(input int index);
  import "DPI-C" function int frc_hdr_stat(input int index);
  import "DPI-C" function int frc_hdr_irq_bit(input int irq);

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
      .pprot_i      (3'b000),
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
  // Header contents
  // ==========================================================================
  longint header   [string];
  bit     checked  [string];
  string  reg_names[$];

  function automatic bit starts(string text, string prefix);
    return text.len() >= prefix.len() && text.substr(0, prefix.len() - 1) == prefix;
  endfunction

  function automatic bit ends(string text, string suffix);
    return text.len() >= suffix.len() &&
        text.substr(text.len() - suffix.len(), text.len() - 1) == suffix;
  endfunction

  function automatic string middle(string text, int head, int tail);
    return text.substr(head, text.len() - tail - 1);
  endfunction

  // Value of a macro, which counts as checked once asked for
  function automatic longint value_of(string name);
    if (!header.exists(name)) begin
      check(1'b0, $sformatf("header defines %s", name));
      return 0;
    end
    checked[name] = 1'b1;
    return header[name];
  endfunction

  function automatic void load_header();
    for (int i = 0; i < frc_hdr_count(); i++) begin
      header[frc_hdr_name(i)] = frc_hdr_value(i);
    end
    $display("%0d macros in the register header", header.num());
  endfunction

  // ==========================================================================
  // Names and values against the packages
  // ==========================================================================
  task automatic check_offsets();
    frc_reg_e reg_id = reg_id.first();
    do begin
      string name = reg_id.name();
      check(value_of(name) == longint'(reg_id), $sformatf(
            "%s is 0x%03h in the header, 0x%03h in RTL", name, header[name], reg_id));
      reg_names.push_back(middle(name, 8, 0));
      reg_id = reg_id.next();
    end while (reg_id != reg_id.first());
    foreach (header[name]) begin
      if (starts(name, "FRC_REG_")) begin
        check(checked.exists(name), $sformatf("header offset %s exists in frc_reg_e", name));
        checked[name] = 1'b1;
      end
    end
    for (int i = 0; i < NumEvents; i++) begin
      check(frc_hdr_stat(i) == 32'(FRC_REG_STAT_BASE) + 4 * i, $sformatf("FRC_REG_STAT(%0d)", i));
    end
  endtask

  task automatic check_enums();
    frc_irq_e irq_id = irq_id.first();
    frc_event_e event_id = event_id.first();
    frc_step_e step_id = step_id.first();
    frc_cadence_e cadence_id = cadence_id.first();
    do begin
      check(value_of(irq_id.name()) == longint'(irq_id), $sformatf("%s", irq_id.name()));
      check(frc_hdr_irq_bit(irq_id) == (1 << irq_id), $sformatf("FRC_IRQ_BIT(%s)", irq_id.name()));
      irq_id = irq_id.next();
    end while (irq_id != irq_id.first());
    do begin
      check(value_of(event_id.name()) == longint'(event_id), $sformatf("%s", event_id.name()));
      event_id = event_id.next();
    end while (event_id != event_id.first());
    do begin
      check(value_of(step_id.name()) == longint'(step_id), $sformatf("%s", step_id.name()));
      step_id = step_id.next();
    end while (step_id != step_id.first());
    do begin
      check(value_of(cadence_id.name()) == longint'(cadence_id), $sformatf("%s", cadence_id.name()
            ));
      cadence_id = cadence_id.next();
    end while (cadence_id != cadence_id.first());
    foreach (header[name]) begin
      if ((starts(
              name, "FRC_IRQ_"
          ) || starts(
              name, "FRC_EV_"
          ) || starts(
              name, "FRC_STEP_"
          ) || starts(
              name, "FRC_CADENCE_"
          )) && !checked.exists(
              name
          ) && name != "FRC_IRQ_ALL_MASK" && !ends(
              name, "_RESET"
          )) begin
        check(1'b0, $sformatf("%s has no counterpart in frc_reg_pkg", name));
        checked[name] = 1'b1;
      end
    end
    check(value_of("FRC_NUM_IRQS") == NumIrqs, "FRC_NUM_IRQS");
    check(value_of("FRC_NUM_EVENTS") == NumEvents, "FRC_NUM_EVENTS");
    check(value_of("FRC_IRQ_ALL_MASK") == (longint'(1) << NumIrqs) - 1, "FRC_IRQ_ALL_MASK");
    check(value_of("FRC_ID_MAGIC_VALUE") == IdMagic, "FRC_ID_MAGIC_VALUE");
    check(value_of("FRC_ID_VERSION_VALUE") == IdVersion, "FRC_ID_VERSION_VALUE");
  endtask

  // ==========================================================================
  // Reset values through APB
  // ==========================================================================
  task automatic check_resets();
    logic [31:0] value;
    foreach (header[name]) begin
      if (ends(name, "_RESET")) begin
        string reg_name = middle(name, 4, 6);
        logic [11:0] offset = 12'(value_of({"FRC_REG_", reg_name}));
        rd(offset, value);
        check(value == 32'(value_of(name)), $sformatf(
              "%s is %h, register reads %h", name, header[name], value));
      end
    end
  endtask

  // ==========================================================================
  // Fields
  // ==========================================================================
  typedef struct {
    string       reg_name;
    string       field;
    logic [31:0] mask;
    int          shift;
  } field_t;

  field_t fields[$];

  // Register a field name belongs to, the longest register name that fits
  function automatic string owner(string rest);
    string best = "";
    foreach (reg_names[i]) begin
      if (starts(rest, {reg_names[i], "_"}) && reg_names[i].len() > best.len()) begin
        best = reg_names[i];
      end
    end
    return best;
  endfunction

  function automatic void collect_fields();
    foreach (header[name]) begin
      if (ends(name, "_MASK") && name != "FRC_IRQ_ALL_MASK" && name != "FRC_DESC_HI_MASK") begin
        string  rest = middle(name, 4, 5);
        string  reg_name = owner(rest);
        field_t field;
        if (reg_name == "") begin
          check(1'b0, $sformatf("%s belongs to no register", name));
          checked[name] = 1'b1;
          continue;
        end
        field.reg_name = reg_name;
        field.field    = middle(rest, reg_name.len() + 1, 0);
        field.mask     = 32'(value_of(name));
        field.shift    = int'(value_of({"FRC_", rest, "_SHIFT"}));
        fields.push_back(field);
      end
    end
    foreach (header[name]) begin
      if (ends(name, "_SHIFT") && !checked.exists(name)) begin
        check(1'b0, $sformatf("%s has no mask", name));
        checked[name] = 1'b1;
      end
    end
  endfunction

  function automatic void check_field_shape(field_t field);
    logic [31:0] low = field.mask & -field.mask;
    logic [31:0] run = field.mask + low;
    check(field.mask != 0 && (run & field.mask) == 0 && low == (32'd1 << field.shift), $sformatf(
          "%s.%s mask %h and shift %0d form one field",
          field.reg_name,
          field.field,
          field.mask,
          field.shift
          ));
  endfunction

  // Active configuration field written through a register field, if any
  function automatic bit cfg_field(string name, output logic [31:0] value);
    value = 'x;
    case (name)
      "CTRL.ENABLE":             value = 32'(cfg.enable);
      "CTRL.STOP":               value = 32'(cfg.stop);
      "CTRL.FILM":               value = 32'(cfg.film_mode);
      "PIC_SIZE.WIDTH":          value = 32'(cfg.width);
      "PIC_SIZE.HEIGHT":         value = 32'(cfg.height);
      "NUM_BUF.COUNT":           value = 32'(cfg.num_buffers);
      "FB_BASE.PAGE":            value = 32'(cfg.fb_base);
      "FB_STRIDE.PAGES":         value = 32'(cfg.fb_stride);
      "QTR_BASE.PAGE":           value = 32'(cfg.qtr_base);
      "QTR_STRIDE.PAGES":        value = 32'(cfg.qtr_stride);
      "FIELD_BASE.PAGE":         value = 32'(cfg.field_base);
      "SEQ_LATENCY.CYCLES":      value = cfg.latency;
      "SEQ_CTRL.STEP":           value = 32'(cfg.phase_step);
      "CUT_THRESH.VALUE":        value = cfg.cut_threshold;
      "H_TOTAL.PIXELS":          value = 32'(cfg.raster.h_total);
      "H_SYNC.START":            value = 32'(cfg.raster.h_sync_start);
      "H_SYNC.END":              value = 32'(cfg.raster.h_sync_end);
      "V_TOTAL.LINES":           value = 32'(cfg.raster.v_total);
      "V_SYNC.START":            value = 32'(cfg.raster.v_sync_start);
      "V_SYNC.END":              value = 32'(cfg.raster.v_sync_end);
      "SYNC_POL.HSYNC_HIGH":     value = 32'(cfg.raster.hsync_high);
      "SYNC_POL.VSYNC_HIGH":     value = 32'(cfg.raster.vsync_high);
      "RESCUE.MARK":             value = 32'(cfg.rescue_mark);
      "MEM_QOS.CAPTURE":         value = 32'(cfg.qos_capture);
      "MEM_QOS.CACHE":           value = 32'(cfg.qos_cache);
      "MEM_QOS.RESCUE":          value = 32'(cfg.qos_rescue);
      "MEM_QOS.COARSE_RD":       value = 32'(cfg.qos_coarse_rd);
      "MEM_QOS.COARSE_WR":       value = 32'(cfg.qos_coarse_wr);
      "MEM_LIMIT.CACHE":         value = 32'(cfg.limit_cache);
      "MEM_LIMIT.RESCUE":        value = 32'(cfg.limit_rescue);
      "MEM_LIMIT.COARSE":        value = 32'(cfg.limit_coarse);
      "SERVO_CTRL.ENABLE":       value = 32'(cfg.servo.enable);
      "SERVO_CTRL.VRR":          value = 32'(cfg.servo.vrr);
      "SERVO_CTRL.N":            value = 32'(cfg.servo.ratio_n);
      "SERVO_CTRL.M":            value = 32'(cfg.servo.ratio_m);
      "SERVO_CTRL.BOOST":        value = 32'(cfg.servo.boost);
      "SERVO_CTRL.TRIM":         value = 32'(cfg.servo.trim);
      "SERVO_GAIN.KP":           value = 32'(cfg.servo.kp);
      "SERVO_GAIN.KI":           value = 32'(cfg.servo.ki);
      "SERVO_OFFSET.CYCLES":     value = cfg.servo.offset;
      "LOCK_THRESH.LOCK":        value = 32'(cfg.servo.lock_thresh);
      "LOCK_THRESH.UNLOCK":      value = 32'(cfg.servo.unlock_thresh);
      "VRR_LIMITS.V_MIN":        value = 32'(cfg.servo.vrr_min);
      "VRR_LIMITS.V_MAX":        value = 32'(cfg.servo.vrr_max);
      "SEARCH.X":                value = 32'(cfg.search.x);
      "SEARCH.Y":                value = 32'(cfg.search.y);
      "COARSE_CTRL.THRESH":      value = 32'(cfg.coarse.thresh);
      "COARSE_CTRL.PENALTY":     value = 32'(cfg.coarse.penalty);
      "COARSE_SEED.VALUE":       value = cfg.coarse.seed;
      "REFINE_CTRL.K":           value = 32'(cfg.refine.k);
      "REFINE_CTRL.CENTER":      value = 32'(cfg.refine.center_coarse);
      "OCC_CTRL.BME":            value = 32'(cfg.occ.occ_bme);
      "OCC_CTRL.DIV":            value = 32'(cfg.occ.occ_div);
      "FADE_CTRL.BME":           value = 32'(cfg.occ.fade_bme);
      "FADE_CTRL.SHIFT":         value = 32'(cfg.occ.fade_shift);
      "FADE_CTRL.UNRELIABLE":    value = 32'(cfg.occ.fade_unreliable);
      "CAD_CTRL.LOCK_PERIODS":   value = 32'(cfg.cadence.lock_periods);
      "CAD_THRESH.VALUE":        value = cfg.cadence.repeat_thresh;
      "COARSE_PENALTY.SPATIAL":  value = 32'(cfg.coarse.spatial_penalty);
      "COARSE_PENALTY.TEMPORAL": value = 32'(cfg.coarse.temporal_penalty);
      "COARSE_PENALTY.ZERO":     value = 32'(cfg.coarse.zero_penalty);
      "COARSE_PENALTY.GLOBAL":   value = 32'(cfg.coarse.global_penalty);
      default:                   return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // Descriptor input driving a read-only field, if any
  function automatic bit desc_field(string name, logic [31:0] value);
    case (name)
      "DESC_SEQ.NUMBER":           desc.seq = value;
      "DESC_FLAGS.HAS_A":          desc.has_a = value[0];
      "DESC_FLAGS.HAS_B":          desc.has_b = value[0];
      "DESC_FLAGS.COPY":           desc.copy = value[0];
      "DESC_FLAGS.SOURCE_LATE":    desc.source_late = value[0];
      "DESC_FLAGS.ESTIMATOR_LATE": desc.estimator_late = value[0];
      "DESC_FLAGS.SCENE_CUT":      desc.scene_cut = value[0];
      "DESC_FLAGS.K":              desc.k = value[3:0];
      "DESC_FLAGS.BUF_A":          desc.buf_a = value[3:0];
      "DESC_FLAGS.BUF_B":          desc.buf_b = value[3:0];
      "DESC_FRAMES.FRAME_A":       desc.frame_a = value[15:0];
      "DESC_FRAMES.FRAME_B":       desc.frame_b = value[15:0];
      "STATUS.IDLE":               status.mem_idle = value[0];
      "STATUS.RUNNING":            status.running = value[0];
      "GLOBAL_VEC.X":              status.global_vec.x = value[8:0];
      "GLOBAL_VEC.Y":              status.global_vec.y = value[7:0];
      "CAD_STATUS.CADENCE":        status.cadence.cadence = frc_cadence_e'(value[1:0]);
      "CAD_STATUS.LOCKED":         status.cadence.locked = value[0];
      "CAD_STATUS.POSITION":       status.cadence.position = value[3:0];
      "LOCK_STATUS.LOCKED":        status.lock.locked = value[0];
      "LOCK_ERROR.CYCLES":         status.lock.error = value;
      default:                     return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // Event whose count over the last output frame a read-only field holds
  function automatic int frame_event(string name);
    case (name)
      "FRAME_UNREL.COUNT": return FRC_EV_COARSE_UNRELIABLE;
      "FRAME_PREV.COUNT":  return FRC_EV_OCC_PREV;
      "FRAME_NEXT.COUNT":  return FRC_EV_OCC_NEXT;
      "FRAME_FADE.COUNT":  return FRC_EV_FADE;
      default:             return -1;
    endcase
  endfunction

  task automatic pulse_frame_apply();
    frame_apply = 1'b1;
    @(negedge clk);
    frame_apply = 1'b0;
  endtask

  task automatic restore(string reg_name);
    wr(12'(value_of({"FRC_REG_", reg_name})), 32'(value_of({"FRC_", reg_name, "_RESET"})));
    frame_apply = 1'b1;
    @(negedge clk);
    frame_apply = 1'b0;
  endtask

  task automatic check_fields();
    logic [31:0] union_mask  [string];
    logic [31:0] value;
    logic [31:0] field_value;
    logic [31:0] active;
    bit          err;

    foreach (fields[i]) begin
      check_field_shape(fields[i]);
      if (!union_mask.exists(fields[i].reg_name)) union_mask[fields[i].reg_name] = '0;
      check((union_mask[fields[i].reg_name] & fields[i].mask) == 0, $sformatf(
            "%s.%s overlaps another field", fields[i].reg_name, fields[i].field));
      union_mask[fields[i].reg_name] |= fields[i].mask;
    end

    // writable registers read back exactly their fields
    foreach (union_mask[reg_name]) begin
      logic [11:0] offset = 12'(value_of({"FRC_REG_", reg_name}));
      if (reg_name == "STAT_CLEAR") continue;
      apb_write(offset, '1, 4'hF, err);
      if (!err) begin
        rd(offset, value);
        check(value == union_mask[reg_name], $sformatf(
              "%s reads %h after writing ones, header fields cover %h",
              reg_name,
              value,
              union_mask[reg_name]
              ));
        restore(reg_name);
      end
    end

    foreach (fields[i]) begin
      string        name = {fields[i].reg_name, ".", fields[i].field};
      logic  [11:0] offset = 12'(value_of({"FRC_REG_", fields[i].reg_name}));
      logic  [31:0] limit = fields[i].mask >> fields[i].shift;

      field_value = ($urandom() & limit) | 32'd1;
      if (field_value == limit && limit > 1) field_value = limit - 1;

      if (fields[i].reg_name == "STAT_CLEAR") begin
        events[FRC_EV_CACHE_HIT] = 3'd3;
        @(negedge clk);
        events = '0;
        rd(12'(frc_hdr_stat(FRC_EV_CACHE_HIT)), value);
        check(value == 3, "counter counts before the clear");
        wr(offset, fields[i].mask);
        rd(12'(frc_hdr_stat(FRC_EV_CACHE_HIT)), value);
        check(value == 0, "STAT_CLEAR.ALL clears the counters");
      end else if (fields[i].reg_name == "ID") begin
        rd(offset, value);
        value = (value & fields[i].mask) >> fields[i].shift;
        case (fields[i].field)
          "MAGIC":   check(value == IdMagic, "ID.MAGIC");
          "VERSION": check(value == IdVersion, "ID.VERSION");
          "GAMING":  check(value == 32'(IsGaming), "ID.GAMING");
          default:   check(1'b0, {"no check for ", name});
        endcase
      end else if (frame_event(name) >= 0) begin
        int total = 0;
        pulse_frame_apply();
        repeat ($urandom_range(
            1, 20
        )) begin
          events[frame_event(name)] = 3'($urandom_range(0, 7));
          total += int'(events[frame_event(name)]);
          @(negedge clk);
        end
        events = '0;
        pulse_frame_apply();
        rd(offset, value);
        check((value & fields[i].mask) >> fields[i].shift == total, $sformatf(
              "%s reads %0d after a frame of %0d events", name, value, total));
        check((value & ~fields[i].mask) == 0, $sformatf("%s sets no other bit", name));
      end else if (desc_field(name, 0)) begin
        desc   = '0;
        status = '0;
        void'(desc_field(name, field_value));
        @(negedge clk);
        rd(offset, value);
        check((value & fields[i].mask) >> fields[i].shift == field_value, $sformatf(
              "%s reads %h from its input, expected %h", name, value, field_value));
        check((value & ~fields[i].mask) == 0, $sformatf("%s sets no other bit", name));
        desc   = '0;
        status = '{mem_idle: 1'b1, running: 1'b0, default: '0};
      end else begin
        wr(offset, field_value << fields[i].shift);
        rd(offset, value);
        check(value == field_value << fields[i].shift, $sformatf(
              "%s reads %h after writing %h", name, value, field_value << fields[i].shift));
        if (cfg_field(name, active)) begin
          check(active == field_value, $sformatf(
                "%s reaches the active configuration as %h, expected %h", name, active, field_value
                ));
        end else begin
          check(name == "CTRL.HOLD", $sformatf("%s has no configuration field", name));
        end
        restore(fields[i].reg_name);
      end
    end

    // the high descriptor words
    desc.start = '1;
    @(negedge clk);
    rd(12'(value_of("FRC_REG_DESC_S_HI")), value);
    check(value == 32'(value_of("FRC_DESC_HI_MASK")), "FRC_DESC_HI_MASK");
    desc = '0;
  endtask

  // ==========================================================================
  // Counter and interrupt numbering through the register block
  // ==========================================================================
  task automatic check_numbering();
    logic [31:0] value;
    int          source[string];

    foreach (header[name]) begin
      if (starts(name, "FRC_EV_")) begin
        int index = int'(header[name]);
        wr(12'(value_of("FRC_REG_STAT_CLEAR")), 32'(value_of("FRC_STAT_CLEAR_ALL_MASK")));
        events[index] = 3'd1;
        @(negedge clk);
        events = '0;
        for (int i = 0; i < int'(value_of("FRC_NUM_EVENTS")); i++) begin
          rd(12'(frc_hdr_stat(i)), value);
          check(value == 32'(i == index), $sformatf("%s counts at FRC_REG_STAT(%0d)", name, i));
        end
      end
    end

    // sources from the interrupt table of the specification
    source["FRC_IRQ_IN_FRAME"]       = FRC_EV_IN_FRAME;
    source["FRC_IRQ_OUT_FRAME"]      = FRC_EV_OUT_FRAME;
    source["FRC_IRQ_FORMAT_ERR"]     = FRC_EV_IN_DROP_FORMAT;
    source["FRC_IRQ_DROP"]           = FRC_EV_IN_DROP_NOBUF;
    source["FRC_IRQ_WRESP_ERR"]      = FRC_EV_IN_DROP_WRESP;
    source["FRC_IRQ_RRESP_ERR"]      = FRC_EV_CACHE_RRESP_ERR;
    source["FRC_IRQ_UNDERFLOW"]      = FRC_EV_UNDERFLOW;
    source["FRC_IRQ_HARD_UNDERFLOW"] = FRC_EV_HARD_UNDERFLOW;
    source["FRC_IRQ_SOURCE_LATE"]    = FRC_EV_SOURCE_LATE;
    source["FRC_IRQ_ESTIMATOR_LATE"] = FRC_EV_ESTIMATOR_LATE;
    source["FRC_IRQ_IDLE"]           = -1;
    source["FRC_IRQ_CADENCE"]        = FRC_EV_CADENCE_LOCK;
    source["FRC_IRQ_LOCK"]           = FRC_EV_SERVO_LOCK;

    wr(12'(value_of("FRC_REG_IRQ_ENABLE")), 32'(value_of("FRC_IRQ_ALL_MASK")));
    rd(12'(value_of("FRC_REG_IRQ_ENABLE")), value);
    check(value == 32'(value_of("FRC_IRQ_ALL_MASK")), "IRQ_ENABLE holds FRC_IRQ_ALL_MASK");
    wr(12'(value_of("FRC_REG_IRQ_RAW")), '1);
    foreach (source[name]) begin
      int irq_bit = int'(value_of(name));
      if (source[name] >= 0) begin
        events[source[name]] = 3'd1;
        @(negedge clk);
        events = '0;
      end else begin
        wr(12'(value_of("FRC_REG_CTRL")), 32'(value_of("FRC_CTRL_STOP_MASK")));
      end
      @(negedge clk);
      rd(12'(value_of("FRC_REG_IRQ_RAW")), value);
      check(value == 32'(frc_hdr_irq_bit(irq_bit)), $sformatf(
            "%s raises bit %0d, IRQ_RAW %h", name, irq_bit, value));
      rd(12'(value_of("FRC_REG_IRQ_STATUS")), value);
      check(value == 32'(frc_hdr_irq_bit(irq_bit)) && irq, $sformatf("%s in IRQ_STATUS", name));
      wr(12'(value_of("FRC_REG_IRQ_RAW")), 32'(frc_hdr_irq_bit(irq_bit)));
      wr(12'(value_of("FRC_REG_CTRL")), 32'(value_of("FRC_CTRL_RESET")));
      @(negedge clk);
      check(!irq, $sformatf("%s cleared by W1C", name));
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    mon_waits = 0;
    @(negedge clk);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    load_header();
    check(header.num() > 0, "header table is not empty");
    check_offsets();
    check_enums();
    check_resets();
    collect_fields();
    check_fields();
    check_numbering();

    foreach (header[name]) begin
      check(checked.exists(name), $sformatf("%s is checked", name));
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "register header test failed");
    $finish;
  end

  initial begin
    #10ms;
    $display("FAIL: timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "timeout");
  end

endmodule
