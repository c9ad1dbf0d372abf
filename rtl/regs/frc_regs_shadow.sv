// ============================================================================
// frc_regs_shadow.sv : shadow and active register copies
// ============================================================================

`include "frc_assert.svh"

module frc_regs_shadow
  import frc_pkg::*;
  import frc_reg_pkg::*;
(
    input logic clk_i,
    // Assertions sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic                   write_i,
    input logic [RegAddrBits-1:0] addr_i,
    input logic [           31:0] write_word_i,
    input logic                   frame_apply_i,

    output frc_reg_shadow_t shadow_o,
    output frc_reg_mem_t    mem_o,
    output logic            stop_o,
    output logic            hold_o,
    output frc_cfg_t        cfg_o
);

  // ==========================================================================
  // Reset values
  // ==========================================================================
  // The raster resets to 3840x2160 at 120 frames per second.
  localparam frc_reg_shadow_t ShadowReset = '{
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
      coarse: '{
          thresh: '1,
          penalty: '0,
          seed: 32'd1,
          spatial_penalty: 8'd4,
          temporal_penalty: 8'd24,
          zero_penalty: 8'd192,
          global_penalty: 8'd0
      },
      refine: '{k: '0, center_coarse: 1'b0},
      occ: '{occ_bme: '1, occ_div: '0, fade_bme: '1, fade_shift: '0, fade_unreliable: '0},
      cadence: '{lock_periods: 4'd4, repeat_thresh: '0},
      servo: '0
  };

  localparam frc_reg_mem_t MemReset = '{
      qos_capture: 4'd15,
      qos_cache: 4'd8,
      qos_rescue: 4'd14,
      qos_coarse_rd: 4'd4,
      qos_coarse_wr: 4'd4,
      limit_cache: 6'd20,
      limit_rescue: 6'd16,
      limit_coarse: 6'd4
  };

  // ==========================================================================
  // Field writes
  // ==========================================================================
  frc_reg_shadow_t        shadow_q;
  frc_reg_shadow_t        shadow_d;
  frc_reg_shadow_t        active_q;
  frc_reg_shadow_t        active_d;
  frc_reg_mem_t           mem_q;
  frc_reg_mem_t           mem_d;
  logic                   stop_q;
  logic                   stop_d;
  logic                   hold_q;
  logic                   hold_d;
  logic            [31:0] word;

  assign word = write_word_i;

  always_comb begin
    shadow_d = shadow_q;
    mem_d    = mem_q;
    stop_d   = stop_q;
    hold_d   = hold_q;
    if (write_i) begin
      unique case (addr_i)
        FRC_REG_CTRL: begin
          shadow_d.enable    = word[0];
          stop_d             = word[1];
          hold_d             = word[2];
          shadow_d.film_mode = word[3];
        end
        FRC_REG_PIC_SIZE: begin
          shadow_d.width  = word[11:0];
          shadow_d.height = word[27:16];
        end
        FRC_REG_NUM_BUF:      shadow_d.num_buffers = word[BufCountBits-1:0];
        FRC_REG_FB_BASE:      shadow_d.fb_base = word[27:0];
        FRC_REG_FB_STRIDE:    shadow_d.fb_stride = word[19:0];
        FRC_REG_QTR_BASE:     shadow_d.qtr_base = word[27:0];
        FRC_REG_QTR_STRIDE:   shadow_d.qtr_stride = word[19:0];
        FRC_REG_FIELD_BASE:   shadow_d.field_base = word[27:0];
        FRC_REG_SEQ_LATENCY:  shadow_d.latency = word;
        FRC_REG_SEQ_CTRL:     shadow_d.phase_step = frc_step_e'(word[1:0]);
        FRC_REG_CUT_THRESH:   shadow_d.cut_threshold = word;
        FRC_REG_H_TOTAL:      shadow_d.h_total = word[HTimeBits-1:0];
        FRC_REG_H_SYNC: begin
          shadow_d.h_sync_start = word[HTimeBits-1:0];
          shadow_d.h_sync_end   = word[16+:HTimeBits];
        end
        FRC_REG_V_TOTAL:      shadow_d.v_total = word[VTimeBits-1:0];
        FRC_REG_V_SYNC: begin
          shadow_d.v_sync_start = word[VTimeBits-1:0];
          shadow_d.v_sync_end   = word[16+:VTimeBits];
        end
        FRC_REG_SYNC_POL: begin
          shadow_d.hsync_high = word[0];
          shadow_d.vsync_high = word[1];
        end
        FRC_REG_SERVO_CTRL: begin
          shadow_d.servo.enable  = word[0];
          shadow_d.servo.vrr     = word[1];
          shadow_d.servo.ratio_n = word[7:4];
          shadow_d.servo.ratio_m = word[11:8];
          shadow_d.servo.boost   = word[14:12];
          shadow_d.servo.trim    = word[23:16];
        end
        FRC_REG_SERVO_GAIN: begin
          shadow_d.servo.kp = word[15:0];
          shadow_d.servo.ki = word[31:16];
        end
        FRC_REG_SERVO_OFFSET: shadow_d.servo.offset = word;
        FRC_REG_LOCK_THRESH: begin
          shadow_d.servo.lock_thresh   = word[15:0];
          shadow_d.servo.unlock_thresh = word[31:16];
        end
        FRC_REG_VRR_LIMITS: begin
          shadow_d.servo.vrr_min = word[VTimeBits-1:0];
          shadow_d.servo.vrr_max = word[16+:VTimeBits];
        end
        FRC_REG_RESCUE:       shadow_d.rescue_mark = word[2:0];
        FRC_REG_MEM_QOS: begin
          mem_d.qos_capture   = word[3:0];
          mem_d.qos_cache     = word[7:4];
          mem_d.qos_rescue    = word[11:8];
          mem_d.qos_coarse_rd = word[15:12];
          mem_d.qos_coarse_wr = word[19:16];
        end
        FRC_REG_MEM_LIMIT: begin
          mem_d.limit_cache  = word[5:0];
          mem_d.limit_rescue = word[13:8];
          mem_d.limit_coarse = word[21:16];
        end
        FRC_REG_SEARCH: begin
          shadow_d.search.x = word[7:0];
          shadow_d.search.y = word[22:16];
        end
        FRC_REG_COARSE_CTRL: begin
          shadow_d.coarse.thresh  = word[SadBits-1:0];
          shadow_d.coarse.penalty = word[23:16];
        end
        FRC_REG_COARSE_SEED:  shadow_d.coarse.seed = word;
        FRC_REG_COARSE_PENALTY: begin
          shadow_d.coarse.spatial_penalty  = word[7:0];
          shadow_d.coarse.temporal_penalty = word[15:8];
          shadow_d.coarse.zero_penalty     = word[23:16];
          shadow_d.coarse.global_penalty   = word[31:24];
        end
        FRC_REG_REFINE_CTRL: begin
          shadow_d.refine.k             = word[6:0];
          shadow_d.refine.center_coarse = word[8];
        end
        FRC_REG_OCC_CTRL: begin
          shadow_d.occ.occ_bme = word[BmeBits-1:0];
          shadow_d.occ.occ_div = word[26:16];
        end
        FRC_REG_FADE_CTRL: begin
          shadow_d.occ.fade_bme        = word[BmeBits-1:0];
          shadow_d.occ.fade_shift      = word[19:16];
          shadow_d.occ.fade_unreliable = word[24+:FadeBits];
        end
        FRC_REG_CAD_CTRL:     shadow_d.cadence.lock_periods = word[3:0];
        FRC_REG_CAD_THRESH:   shadow_d.cadence.repeat_thresh = word;
        default:              ;
      endcase
    end
  end

  // ==========================================================================
  // Frame start copy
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
      shadow_q <= ShadowReset;
      active_q <= ShadowReset;
      mem_q    <= MemReset;
      stop_q   <= 1'b0;
      hold_q   <= 1'b0;
    end else begin
      shadow_q <= shadow_d;
      active_q <= active_d;
      mem_q    <= mem_d;
      stop_q   <= stop_d;
      hold_q   <= hold_d;
    end
  end

  assign shadow_o = shadow_q;
  assign mem_o    = mem_q;
  assign stop_o   = stop_q;
  assign hold_o   = hold_q;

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
  `FRC_ASSERT(ActiveHeldWhileRunning, active_q.enable && !frame_apply_i |=> $stable(active_q))
  `FRC_ASSERT_KNOWN(ConfigKnown, cfg_o)
  `FRC_COVER(ApplyWhileHeld, frame_apply_i && hold_q && active_q.enable)

endmodule
