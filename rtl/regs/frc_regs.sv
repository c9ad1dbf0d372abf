// ============================================================================
// frc_regs.sv : APB4 register block with shadowed configuration
// ============================================================================

`include "frc_assert.svh"

module frc_regs
  import frc_pkg::*;
  import frc_reg_pkg::*;
(
    input logic clk_i,
    // Assertions sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // APB4 slave
    input  logic                   psel_i,
    input  logic                   penable_i,
    input  logic                   pwrite_i,
    input  logic [RegAddrBits-1:0] paddr_i,
    input  logic [           31:0] pwdata_i,
    input  logic [            3:0] pstrb_i,
    // The block makes no use of the protection attributes.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [            2:0] pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [           31:0] prdata_o,
    output logic                   pready_o,
    output logic                   pslverr_o,

    // units
    input  logic        frame_apply_i,
    input  frc_desc_t   desc_i,
    input  frc_status_t status_i,
    input  frc_events_t events_i,
    output frc_cfg_t    cfg_o,
    output logic        irq_o
);

  typedef logic [31:0] word_t;
  typedef logic [NumIrqs-1:0] irq_t;

  localparam int unsigned StatIndexBits = $clog2(NumEvents);
  localparam logic [2:0] StatPage = 3'b001;

  // ==========================================================================
  // Register contents
  // ==========================================================================
  typedef struct packed {
    logic                    enable;
    logic                    film_mode;
    frc_coord_t              width;
    frc_coord_t              height;
    logic [BufCountBits-1:0] num_buffers;
    logic [27:0]             fb_base;
    logic [19:0]             fb_stride;
    logic [27:0]             qtr_base;
    logic [19:0]             qtr_stride;
    logic [27:0]             field_base;
    logic [31:0]             latency;
    frc_step_e               phase_step;
    logic [31:0]             cut_threshold;
    logic [HTimeBits-1:0]    h_total;
    logic [HTimeBits-1:0]    h_sync_start;
    logic [HTimeBits-1:0]    h_sync_end;
    logic [VTimeBits-1:0]    v_total;
    logic [VTimeBits-1:0]    v_sync_start;
    logic [VTimeBits-1:0]    v_sync_end;
    logic                    hsync_high;
    logic                    vsync_high;
    logic [2:0]              rescue_mark;
    frc_search_t             search;
    frc_coarse_cfg_t         coarse;
    frc_refine_cfg_t         refine;
    frc_occ_cfg_t            occ;
    frc_cadence_cfg_t        cadence;
    frc_servo_cfg_t          servo;
  } shadow_t;

  typedef struct packed {
    logic [3:0] qos_capture;
    logic [3:0] qos_cache;
    logic [3:0] qos_rescue;
    logic [3:0] qos_coarse_rd;
    logic [3:0] qos_coarse_wr;
    logic [5:0] limit_cache;
    logic [5:0] limit_rescue;
    logic [5:0] limit_coarse;
  } mem_t;

  // Reset values, with the raster of 3840x2160 at 120 frames per second
  localparam shadow_t ShadowReset = '{
      enable: 1'b0,
      film_mode: 1'b0,
      width: CoordBits'(MaxWidth),
      height: CoordBits'(MaxHeight),
      num_buffers: BufCountBits'(4),
      fb_base: '0,
      fb_stride: '0,
      qtr_base: '0,
      qtr_stride: '0,
      field_base: '0,
      latency: '0,
      phase_step: FRC_STEP_SIXTEENTH,
      cut_threshold: '1,
      h_total: HTimeBits'(4400),
      h_sync_start: HTimeBits'(4016),
      h_sync_end: HTimeBits'(4104),
      v_total: VTimeBits'(2250),
      v_sync_start: VTimeBits'(8),
      v_sync_end: VTimeBits'(18),
      hsync_high: 1'b1,
      vsync_high: 1'b1,
      rescue_mark: 3'd2,
      search: '{x: 8'(VecRangeX), y: 7'(VecRangeY)},
      coarse: '{thresh: '1, penalty: '0, seed: 32'd1},
      refine: '{k: '0, center_coarse: 1'b0},
      occ: '{occ_bme: '1, occ_div: '0, fade_bme: '1, fade_shift: '0, fade_unreliable: '0},
      cadence: '{lock_periods: 4'd4, repeat_thresh: '0},
      servo: '0
  };

  localparam mem_t MemReset = '{
      qos_capture: 4'd15,
      qos_cache: 4'd8,
      qos_rescue: 4'd14,
      qos_coarse_rd: 4'd4,
      qos_coarse_wr: 4'd4,
      limit_cache: 6'd20,
      limit_rescue: 6'd16,
      limit_coarse: 6'd4
  };

  shadow_t shadow_q;
  shadow_t shadow_d;
  shadow_t active_q;
  shadow_t active_d;
  mem_t    mem_q;
  mem_t    mem_d;
  logic    stop_q;
  logic    stop_d;
  logic    hold_q;
  logic    hold_d;
  irq_t    irq_raw_q;
  irq_t    irq_raw_d;
  irq_t    irq_enable_q;
  irq_t    irq_enable_d;
  logic    stat_clear;

  // ==========================================================================
  // APB handshake
  // ==========================================================================
  // Read data and the error flag are taken in the cycle before the transfer
  // completes, which APB4 allows because the address is held from the setup
  // phase on. This keeps the read multiplexer off the output pins.
  logic  ready_q;
  logic  access;
  logic  capture;
  logic  write;
  word_t rdata_q;
  logic  error_q;
  word_t read_word;
  logic  mapped;
  logic  read_only;
  word_t strobe_mask;

  assign access  = psel_i && penable_i && ready_q;
  assign capture = psel_i && !access;
  assign write   = access && pwrite_i && !error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      rdata_q <= '0;
      error_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
      if (capture) begin
        rdata_q <= read_word;
        error_q <= !mapped || (pwrite_i && read_only);
      end
    end
  end

  assign pready_o  = ready_q;
  assign prdata_o  = rdata_q;
  assign pslverr_o = access && error_q;

  for (genvar byte_idx = 0; byte_idx < 4; byte_idx++) begin : gen_strobe
    assign strobe_mask[8*byte_idx+:8] = {8{pstrb_i[byte_idx]}};
  end

  function automatic word_t merge(word_t old_word, word_t new_word, word_t mask);
    return (old_word & ~mask) | (new_word & mask);
  endfunction

  // ==========================================================================
  // Register words
  // ==========================================================================
  word_t ctrl_word;
  word_t pic_size_word;
  word_t h_sync_word;
  word_t v_sync_word;
  word_t sync_pol_word;
  word_t mem_qos_word;
  word_t mem_limit_word;

  assign ctrl_word = {28'd0, shadow_q.film_mode, hold_q, stop_q, shadow_q.enable};
  assign pic_size_word = {4'd0, shadow_q.height, 4'd0, shadow_q.width};
  assign h_sync_word = {3'd0, shadow_q.h_sync_end, 3'd0, shadow_q.h_sync_start};
  assign v_sync_word = {4'd0, shadow_q.v_sync_end, 4'd0, shadow_q.v_sync_start};
  assign sync_pol_word = {30'd0, shadow_q.vsync_high, shadow_q.hsync_high};
  assign mem_qos_word = {
    12'd0,
    mem_q.qos_coarse_wr,
    mem_q.qos_coarse_rd,
    mem_q.qos_rescue,
    mem_q.qos_cache,
    mem_q.qos_capture
  };
  assign mem_limit_word = {
    10'd0, mem_q.limit_coarse, 2'd0, mem_q.limit_rescue, 2'd0, mem_q.limit_cache
  };

  // frame lock and variable refresh
  word_t servo_ctrl_word;
  word_t servo_gain_word;
  word_t lock_thresh_word;
  word_t vrr_limits_word;

  assign servo_ctrl_word = {
    8'd0,
    shadow_q.servo.trim,
    1'd0,
    shadow_q.servo.boost,
    shadow_q.servo.ratio_m,
    shadow_q.servo.ratio_n,
    2'd0,
    shadow_q.servo.vrr,
    shadow_q.servo.enable
  };
  assign servo_gain_word = {shadow_q.servo.ki, shadow_q.servo.kp};
  assign lock_thresh_word = {shadow_q.servo.unlock_thresh, shadow_q.servo.lock_thresh};
  assign vrr_limits_word = {4'd0, shadow_q.servo.vrr_max, 4'd0, shadow_q.servo.vrr_min};

  // motion estimation, occlusion and cadence
  word_t search_word;
  word_t coarse_ctrl_word;
  word_t refine_ctrl_word;
  word_t occ_ctrl_word;
  word_t fade_ctrl_word;
  word_t cad_ctrl_word;

  assign search_word = {9'd0, shadow_q.search.y, 8'd0, shadow_q.search.x};
  assign coarse_ctrl_word = {8'd0, shadow_q.coarse.penalty, 4'd0, shadow_q.coarse.thresh};
  assign refine_ctrl_word = {23'd0, shadow_q.refine.center_coarse, 1'd0, shadow_q.refine.k};
  assign occ_ctrl_word = {5'd0, shadow_q.occ.occ_div, 3'd0, shadow_q.occ.occ_bme};
  assign fade_ctrl_word = {
    3'd0, shadow_q.occ.fade_unreliable, 4'd0, shadow_q.occ.fade_shift, 3'd0, shadow_q.occ.fade_bme
  };
  assign cad_ctrl_word = {28'd0, shadow_q.cadence.lock_periods};

  // status of the units
  word_t global_vec_word;
  word_t cad_status_word;

  assign global_vec_word = {8'd0, status_i.global_vec.y, 7'd0, status_i.global_vec.x};
  assign cad_status_word = {
    20'd0, status_i.cadence.position, 3'd0, status_i.cadence.locked, 2'd0, status_i.cadence.cadence
  };

  // ==========================================================================
  // Read decode
  // ==========================================================================
  word_t stat_count;
  logic  stat_hit;
  word_t frame_unrel;
  word_t frame_prev;
  word_t frame_next;
  word_t frame_fade;

  assign stat_hit = (paddr_i[RegAddrBits-1-:3] == StatPage) && (paddr_i[1:0] == 2'd0) &&
      (32'(paddr_i[8:2]) < NumEvents);

  always_comb begin
    read_word = '0;
    mapped    = 1'b1;
    read_only = 1'b0;
    unique case (paddr_i)
      FRC_REG_ID: begin
        read_word = {IdMagic, IdVersion, 3'd0, IsGaming};
        read_only = 1'b1;
      end
      FRC_REG_CTRL:         read_word = ctrl_word;
      FRC_REG_STATUS: begin
        read_word = {30'd0, status_i.running, status_i.mem_idle};
        read_only = 1'b1;
      end
      FRC_REG_IRQ_RAW:      read_word = 32'(irq_raw_q);
      FRC_REG_IRQ_ENABLE:   read_word = 32'(irq_enable_q);
      FRC_REG_IRQ_STATUS: begin
        read_word = 32'(irq_raw_q & irq_enable_q);
        read_only = 1'b1;
      end
      FRC_REG_STAT_CLEAR:   read_word = '0;
      FRC_REG_PIC_SIZE:     read_word = pic_size_word;
      FRC_REG_NUM_BUF:      read_word = 32'(shadow_q.num_buffers);
      FRC_REG_FB_BASE:      read_word = 32'(shadow_q.fb_base);
      FRC_REG_FB_STRIDE:    read_word = 32'(shadow_q.fb_stride);
      FRC_REG_QTR_BASE:     read_word = 32'(shadow_q.qtr_base);
      FRC_REG_QTR_STRIDE:   read_word = 32'(shadow_q.qtr_stride);
      FRC_REG_FIELD_BASE:   read_word = 32'(shadow_q.field_base);
      FRC_REG_SEQ_LATENCY:  read_word = shadow_q.latency;
      FRC_REG_SEQ_CTRL:     read_word = 32'(shadow_q.phase_step);
      FRC_REG_CUT_THRESH:   read_word = shadow_q.cut_threshold;
      FRC_REG_H_TOTAL:      read_word = 32'(shadow_q.h_total);
      FRC_REG_H_SYNC:       read_word = h_sync_word;
      FRC_REG_V_TOTAL:      read_word = 32'(shadow_q.v_total);
      FRC_REG_V_SYNC:       read_word = v_sync_word;
      FRC_REG_SYNC_POL:     read_word = sync_pol_word;
      FRC_REG_SERVO_CTRL:   read_word = servo_ctrl_word;
      FRC_REG_SERVO_GAIN:   read_word = servo_gain_word;
      FRC_REG_SERVO_OFFSET: read_word = shadow_q.servo.offset;
      FRC_REG_LOCK_THRESH:  read_word = lock_thresh_word;
      FRC_REG_VRR_LIMITS:   read_word = vrr_limits_word;
      FRC_REG_RESCUE:       read_word = 32'(shadow_q.rescue_mark);
      FRC_REG_MEM_QOS:      read_word = mem_qos_word;
      FRC_REG_MEM_LIMIT:    read_word = mem_limit_word;
      FRC_REG_SEARCH:       read_word = search_word;
      FRC_REG_COARSE_CTRL:  read_word = coarse_ctrl_word;
      FRC_REG_COARSE_SEED:  read_word = shadow_q.coarse.seed;
      FRC_REG_REFINE_CTRL:  read_word = refine_ctrl_word;
      FRC_REG_OCC_CTRL:     read_word = occ_ctrl_word;
      FRC_REG_FADE_CTRL:    read_word = fade_ctrl_word;
      FRC_REG_CAD_CTRL:     read_word = cad_ctrl_word;
      FRC_REG_CAD_THRESH:   read_word = shadow_q.cadence.repeat_thresh;
      default: begin
        read_only = 1'b1;
        unique case (paddr_i)
          FRC_REG_GLOBAL_VEC: read_word = global_vec_word;
          FRC_REG_CAD_STATUS: read_word = cad_status_word;
          FRC_REG_LOCK_STATUS: read_word = 32'(status_i.lock.locked);
          FRC_REG_LOCK_ERROR: read_word = status_i.lock.error;
          FRC_REG_FRAME_UNREL: read_word = frame_unrel;
          FRC_REG_FRAME_PREV: read_word = frame_prev;
          FRC_REG_FRAME_NEXT: read_word = frame_next;
          FRC_REG_FRAME_FADE: read_word = frame_fade;
          FRC_REG_DESC_SEQ: read_word = desc_i.seq;
          FRC_REG_DESC_FLAGS: begin
            read_word = {
              8'd0,
              desc_i.buf_b,
              desc_i.buf_a,
              4'd0,
              desc_i.k,
              2'd0,
              desc_i.scene_cut,
              desc_i.estimator_late,
              desc_i.source_late,
              desc_i.copy,
              desc_i.has_b,
              desc_i.has_a
            };
          end
          FRC_REG_DESC_FRAMES: read_word = {desc_i.frame_b, desc_i.frame_a};
          FRC_REG_DESC_S_LO: read_word = desc_i.start[31:0];
          FRC_REG_DESC_S_HI: read_word = 32'(desc_i.start[TimeBits-1:32]);
          FRC_REG_DESC_E_LO: read_word = desc_i.length[31:0];
          FRC_REG_DESC_E_HI: read_word = 32'(desc_i.length[TimeBits-1:32]);
          FRC_REG_DESC_T_LO: read_word = desc_i.t[31:0];
          FRC_REG_DESC_T_HI: read_word = 32'(desc_i.t[TimeBits-1:32]);
          FRC_REG_DESC_TA_LO: read_word = desc_i.t_a[31:0];
          FRC_REG_DESC_TA_HI: read_word = 32'(desc_i.t_a[TimeBits-1:32]);
          FRC_REG_DESC_TB_LO: read_word = desc_i.t_b[31:0];
          FRC_REG_DESC_TB_HI: read_word = 32'(desc_i.t_b[TimeBits-1:32]);
          FRC_REG_DESC_NUM_LO: read_word = desc_i.num[31:0];
          FRC_REG_DESC_NUM_HI: read_word = 32'(desc_i.num[TimeBits-1:32]);
          FRC_REG_DESC_DEN_LO: read_word = desc_i.den[31:0];
          FRC_REG_DESC_DEN_HI: read_word = 32'(desc_i.den[TimeBits-1:32]);
          default: begin
            read_word = stat_hit ? stat_count : '0;
            mapped    = stat_hit;
          end
        endcase
      end
    endcase
  end

  // ==========================================================================
  // Write decode
  // ==========================================================================
  word_t write_base;
  word_t write_word;

  // Writable words only, so the counters and descriptor stay off this path
  always_comb begin
    unique case (paddr_i)
      FRC_REG_CTRL:         write_base = ctrl_word;
      FRC_REG_IRQ_ENABLE:   write_base = 32'(irq_enable_q);
      FRC_REG_PIC_SIZE:     write_base = pic_size_word;
      FRC_REG_NUM_BUF:      write_base = 32'(shadow_q.num_buffers);
      FRC_REG_FB_BASE:      write_base = 32'(shadow_q.fb_base);
      FRC_REG_FB_STRIDE:    write_base = 32'(shadow_q.fb_stride);
      FRC_REG_QTR_BASE:     write_base = 32'(shadow_q.qtr_base);
      FRC_REG_QTR_STRIDE:   write_base = 32'(shadow_q.qtr_stride);
      FRC_REG_FIELD_BASE:   write_base = 32'(shadow_q.field_base);
      FRC_REG_SEQ_LATENCY:  write_base = shadow_q.latency;
      FRC_REG_SEQ_CTRL:     write_base = 32'(shadow_q.phase_step);
      FRC_REG_CUT_THRESH:   write_base = shadow_q.cut_threshold;
      FRC_REG_H_TOTAL:      write_base = 32'(shadow_q.h_total);
      FRC_REG_H_SYNC:       write_base = h_sync_word;
      FRC_REG_V_TOTAL:      write_base = 32'(shadow_q.v_total);
      FRC_REG_V_SYNC:       write_base = v_sync_word;
      FRC_REG_SYNC_POL:     write_base = sync_pol_word;
      FRC_REG_SERVO_CTRL:   write_base = servo_ctrl_word;
      FRC_REG_SERVO_GAIN:   write_base = servo_gain_word;
      FRC_REG_SERVO_OFFSET: write_base = shadow_q.servo.offset;
      FRC_REG_LOCK_THRESH:  write_base = lock_thresh_word;
      FRC_REG_VRR_LIMITS:   write_base = vrr_limits_word;
      FRC_REG_RESCUE:       write_base = 32'(shadow_q.rescue_mark);
      FRC_REG_MEM_QOS:      write_base = mem_qos_word;
      FRC_REG_MEM_LIMIT:    write_base = mem_limit_word;
      FRC_REG_SEARCH:       write_base = search_word;
      FRC_REG_COARSE_CTRL:  write_base = coarse_ctrl_word;
      FRC_REG_COARSE_SEED:  write_base = shadow_q.coarse.seed;
      FRC_REG_REFINE_CTRL:  write_base = refine_ctrl_word;
      FRC_REG_OCC_CTRL:     write_base = occ_ctrl_word;
      FRC_REG_FADE_CTRL:    write_base = fade_ctrl_word;
      FRC_REG_CAD_CTRL:     write_base = cad_ctrl_word;
      FRC_REG_CAD_THRESH:   write_base = shadow_q.cadence.repeat_thresh;
      default:              write_base = '0;
    endcase
  end

  assign write_word = merge(write_base, pwdata_i, strobe_mask);

  always_comb begin
    shadow_d     = shadow_q;
    mem_d        = mem_q;
    stop_d       = stop_q;
    hold_d       = hold_q;
    irq_enable_d = irq_enable_q;
    stat_clear   = 1'b0;
    if (write) begin
      unique case (paddr_i)
        FRC_REG_CTRL: begin
          shadow_d.enable    = write_word[0];
          stop_d             = write_word[1];
          hold_d             = write_word[2];
          shadow_d.film_mode = write_word[3];
        end
        FRC_REG_IRQ_ENABLE:   irq_enable_d = write_word[NumIrqs-1:0];
        FRC_REG_STAT_CLEAR:   stat_clear = pstrb_i[0] && pwdata_i[0];
        FRC_REG_PIC_SIZE: begin
          shadow_d.width  = write_word[11:0];
          shadow_d.height = write_word[27:16];
        end
        FRC_REG_NUM_BUF:      shadow_d.num_buffers = write_word[BufCountBits-1:0];
        FRC_REG_FB_BASE:      shadow_d.fb_base = write_word[27:0];
        FRC_REG_FB_STRIDE:    shadow_d.fb_stride = write_word[19:0];
        FRC_REG_QTR_BASE:     shadow_d.qtr_base = write_word[27:0];
        FRC_REG_QTR_STRIDE:   shadow_d.qtr_stride = write_word[19:0];
        FRC_REG_FIELD_BASE:   shadow_d.field_base = write_word[27:0];
        FRC_REG_SEQ_LATENCY:  shadow_d.latency = write_word;
        FRC_REG_SEQ_CTRL:     shadow_d.phase_step = frc_step_e'(write_word[1:0]);
        FRC_REG_CUT_THRESH:   shadow_d.cut_threshold = write_word;
        FRC_REG_H_TOTAL:      shadow_d.h_total = write_word[HTimeBits-1:0];
        FRC_REG_H_SYNC: begin
          shadow_d.h_sync_start = write_word[HTimeBits-1:0];
          shadow_d.h_sync_end   = write_word[16+:HTimeBits];
        end
        FRC_REG_V_TOTAL:      shadow_d.v_total = write_word[VTimeBits-1:0];
        FRC_REG_V_SYNC: begin
          shadow_d.v_sync_start = write_word[VTimeBits-1:0];
          shadow_d.v_sync_end   = write_word[16+:VTimeBits];
        end
        FRC_REG_SYNC_POL: begin
          shadow_d.hsync_high = write_word[0];
          shadow_d.vsync_high = write_word[1];
        end
        FRC_REG_SERVO_CTRL: begin
          shadow_d.servo.enable  = write_word[0];
          shadow_d.servo.vrr     = write_word[1];
          shadow_d.servo.ratio_n = write_word[7:4];
          shadow_d.servo.ratio_m = write_word[11:8];
          shadow_d.servo.boost   = write_word[14:12];
          shadow_d.servo.trim    = write_word[23:16];
        end
        FRC_REG_SERVO_GAIN: begin
          shadow_d.servo.kp = write_word[15:0];
          shadow_d.servo.ki = write_word[31:16];
        end
        FRC_REG_SERVO_OFFSET: shadow_d.servo.offset = write_word;
        FRC_REG_LOCK_THRESH: begin
          shadow_d.servo.lock_thresh   = write_word[15:0];
          shadow_d.servo.unlock_thresh = write_word[31:16];
        end
        FRC_REG_VRR_LIMITS: begin
          shadow_d.servo.vrr_min = write_word[VTimeBits-1:0];
          shadow_d.servo.vrr_max = write_word[16+:VTimeBits];
        end
        FRC_REG_RESCUE:       shadow_d.rescue_mark = write_word[2:0];
        FRC_REG_MEM_QOS: begin
          mem_d.qos_capture   = write_word[3:0];
          mem_d.qos_cache     = write_word[7:4];
          mem_d.qos_rescue    = write_word[11:8];
          mem_d.qos_coarse_rd = write_word[15:12];
          mem_d.qos_coarse_wr = write_word[19:16];
        end
        FRC_REG_MEM_LIMIT: begin
          mem_d.limit_cache  = write_word[5:0];
          mem_d.limit_rescue = write_word[13:8];
          mem_d.limit_coarse = write_word[21:16];
        end
        FRC_REG_SEARCH: begin
          shadow_d.search.x = write_word[7:0];
          shadow_d.search.y = write_word[22:16];
        end
        FRC_REG_COARSE_CTRL: begin
          shadow_d.coarse.thresh  = write_word[SadBits-1:0];
          shadow_d.coarse.penalty = write_word[23:16];
        end
        FRC_REG_COARSE_SEED:  shadow_d.coarse.seed = write_word;
        FRC_REG_REFINE_CTRL: begin
          shadow_d.refine.k             = write_word[6:0];
          shadow_d.refine.center_coarse = write_word[8];
        end
        FRC_REG_OCC_CTRL: begin
          shadow_d.occ.occ_bme = write_word[BmeBits-1:0];
          shadow_d.occ.occ_div = write_word[26:16];
        end
        FRC_REG_FADE_CTRL: begin
          shadow_d.occ.fade_bme        = write_word[BmeBits-1:0];
          shadow_d.occ.fade_shift      = write_word[19:16];
          shadow_d.occ.fade_unreliable = write_word[24+:FadeBits];
        end
        FRC_REG_CAD_CTRL:     shadow_d.cadence.lock_periods = write_word[3:0];
        FRC_REG_CAD_THRESH:   shadow_d.cadence.repeat_thresh = write_word;
        default:              ;
      endcase
    end
  end

  // ==========================================================================
  // Shadow and active copies
  // ==========================================================================
  // Both the copy at a frame start and the follow while disabled take the
  // shadow value after the write of the same cycle.
  always_comb begin
    active_d = active_q;
    if (!active_q.enable || (frame_apply_i && !hold_d)) begin
      active_d = shadow_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q     <= ShadowReset;
      active_q     <= ShadowReset;
      mem_q        <= MemReset;
      stop_q       <= 1'b0;
      hold_q       <= 1'b0;
      irq_enable_q <= '0;
    end else begin
      shadow_q     <= shadow_d;
      active_q     <= active_d;
      mem_q        <= mem_d;
      stop_q       <= stop_d;
      hold_q       <= hold_d;
      irq_enable_q <= irq_enable_d;
    end
  end

  // ==========================================================================
  // Interrupts
  // ==========================================================================
  irq_t irq_set;
  irq_t irq_clear;
  logic stopped_idle;
  logic stopped_idle_q;
  logic irq_q;

  assign stopped_idle = status_i.mem_idle && stop_q;

  always_comb begin
    irq_set = '0;
    irq_set[FRC_IRQ_IN_FRAME] = |events_i[FRC_EV_IN_FRAME];
    irq_set[FRC_IRQ_OUT_FRAME] = |events_i[FRC_EV_OUT_FRAME];
    irq_set[FRC_IRQ_FORMAT_ERR] = |events_i[FRC_EV_IN_DROP_FORMAT];
    irq_set[FRC_IRQ_DROP] = |{events_i[FRC_EV_IN_DROP_NOBUF], events_i[FRC_EV_IN_DROP_OVERFLOW]};
    irq_set[FRC_IRQ_WRESP_ERR] = |{
      events_i[FRC_EV_IN_DROP_WRESP],
      events_i[FRC_EV_COARSE_WRESP_ERR]
    };
    irq_set[FRC_IRQ_RRESP_ERR] = |{
      events_i[FRC_EV_CACHE_RRESP_ERR],
      events_i[FRC_EV_RESCUE_RRESP_ERR],
      events_i[FRC_EV_COARSE_RRESP_ERR],
      events_i[FRC_EV_REFINE_RRESP_ERR]
    };
    irq_set[FRC_IRQ_UNDERFLOW] = |events_i[FRC_EV_UNDERFLOW];
    irq_set[FRC_IRQ_HARD_UNDERFLOW] = |events_i[FRC_EV_HARD_UNDERFLOW];
    irq_set[FRC_IRQ_SOURCE_LATE] = |events_i[FRC_EV_SOURCE_LATE];
    irq_set[FRC_IRQ_ESTIMATOR_LATE] = |events_i[FRC_EV_ESTIMATOR_LATE];
    irq_set[FRC_IRQ_IDLE] = stopped_idle && !stopped_idle_q;
    irq_set[FRC_IRQ_CADENCE] = |{events_i[FRC_EV_CADENCE_LOCK], events_i[FRC_EV_CADENCE_RELEASE]};
    irq_set[FRC_IRQ_LOCK] = |{
      events_i[FRC_EV_SERVO_LOCK],
      events_i[FRC_EV_SERVO_UNLOCK],
      events_i[FRC_EV_INPUT_LOSS]
    };
  end

  // A bit raised in the cycle of its clearing write stays set.
  assign irq_clear = (write && (paddr_i == FRC_REG_IRQ_RAW)) ?
      (pwdata_i[NumIrqs-1:0] & strobe_mask[NumIrqs-1:0]) : '0;
  assign irq_raw_d = (irq_raw_q & ~irq_clear) | irq_set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_raw_q      <= '0;
      stopped_idle_q <= 1'b0;
      irq_q          <= 1'b0;
    end else begin
      irq_raw_q      <= irq_raw_d;
      stopped_idle_q <= stopped_idle;
      irq_q          <= |(irq_raw_d & irq_enable_d);
    end
  end

  assign irq_o = irq_q;

  // ==========================================================================
  // Statistics
  // ==========================================================================
  frc_regs_stat u_stat (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .events_i(events_i),
      .clear_i (stat_clear),
      .index_i (paddr_i[2+:StatIndexBits]),
      .count_o (stat_count),
      .apply_i (frame_apply_i),
      .frame_unrel_o(frame_unrel),
      .frame_prev_o (frame_prev),
      .frame_next_o (frame_next),
      .frame_fade_o (frame_fade)
  );

  // ==========================================================================
  // Active configuration
  // ==========================================================================
  always_comb begin
    cfg_o                     = '0;
    cfg_o.enable              = active_q.enable;
    cfg_o.stop                = stop_q;
    cfg_o.film_mode           = active_q.film_mode;
    cfg_o.width               = active_q.width;
    cfg_o.height              = active_q.height;
    cfg_o.num_buffers         = active_q.num_buffers;
    cfg_o.fb_base             = active_q.fb_base;
    cfg_o.fb_stride           = active_q.fb_stride;
    cfg_o.qtr_base            = active_q.qtr_base;
    cfg_o.qtr_stride          = active_q.qtr_stride;
    cfg_o.field_base          = active_q.field_base;
    cfg_o.latency             = active_q.latency;
    cfg_o.phase_step          = active_q.phase_step;
    cfg_o.cut_threshold       = active_q.cut_threshold;
    cfg_o.rescue_mark         = active_q.rescue_mark;
    cfg_o.search              = active_q.search;
    cfg_o.coarse              = active_q.coarse;
    cfg_o.refine              = active_q.refine;
    cfg_o.occ                 = active_q.occ;
    cfg_o.cadence             = active_q.cadence;
    cfg_o.servo               = active_q.servo;

    cfg_o.raster.enable       = active_q.enable;
    cfg_o.raster.hsync_high   = active_q.hsync_high;
    cfg_o.raster.vsync_high   = active_q.vsync_high;
    cfg_o.raster.h_total      = active_q.h_total;
    cfg_o.raster.h_active     = HTimeBits'(active_q.width);
    cfg_o.raster.h_sync_start = active_q.h_sync_start;
    cfg_o.raster.h_sync_end   = active_q.h_sync_end;
    cfg_o.raster.v_total      = active_q.v_total;
    cfg_o.raster.v_active     = VTimeBits'(active_q.height);
    cfg_o.raster.v_sync_start = active_q.v_sync_start;
    cfg_o.raster.v_sync_end   = active_q.v_sync_end;

    cfg_o.qos_capture         = mem_q.qos_capture;
    cfg_o.qos_cache           = mem_q.qos_cache;
    cfg_o.qos_rescue          = mem_q.qos_rescue;
    cfg_o.qos_coarse_rd       = mem_q.qos_coarse_rd;
    cfg_o.qos_coarse_wr       = mem_q.qos_coarse_wr;
    cfg_o.limit_cache         = mem_q.limit_cache;
    cfg_o.limit_rescue        = mem_q.limit_rescue;
    cfg_o.limit_coarse        = mem_q.limit_coarse;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `FRC_ASSERT(ApbEnableNeedsSelect, penable_i |-> psel_i)
  `FRC_ASSERT(ApbSetupThenAccess, psel_i && !penable_i |=> psel_i && penable_i)
  `FRC_ASSERT(ApbRequestStable, capture |=> $stable(paddr_i) && $stable(pwrite_i) && $stable
                                (pwdata_i) && $stable(pstrb_i))
  `FRC_ASSERT(ErrorOnlyInAccess, pslverr_o |-> access)
  `FRC_ASSERT(IrqFollowsStatus, irq_o == |(irq_raw_q & irq_enable_q))
  `FRC_ASSERT(ActiveHeldWhileRunning, active_q.enable && !frame_apply_i |=> $stable(active_q))
  `FRC_ASSERT_KNOWN(ConfigKnown, cfg_o)
  `FRC_COVER(ApplyWhileHeld, frame_apply_i && hold_q && active_q.enable)
  `FRC_COVER(ClearAndSetTogether, (irq_clear & irq_set) != '0)
  `FRC_COVER(WriteReadOnly, access && pwrite_i && mapped && read_only)

endmodule
