// ============================================================================
// frc_regs_bus.sv : register address decode and word packing
// ============================================================================

`include "frc_assert.svh"

module frc_regs_bus
  import frc_pkg::*;
  import frc_reg_pkg::*;
(
    input logic clk_i,
    // Assertions sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic [RegAddrBits-1:0] addr_i,
    input logic [           31:0] wdata_i,
    input logic [            3:0] strb_i,

    // register contents
    input frc_reg_shadow_t               shadow_i,
    input frc_reg_mem_t                  mem_i,
    input logic                          stop_i,
    input logic                          hold_i,
    input logic            [NumIrqs-1:0] irq_raw_i,
    input logic            [NumIrqs-1:0] irq_enable_i,
    input frc_desc_t                     desc_i,
    input frc_status_t                   status_i,
    input logic            [       31:0] stat_count_i,
    input logic            [       31:0] frame_unrel_i,
    input logic            [       31:0] frame_prev_i,
    input logic            [       31:0] frame_next_i,
    input logic            [       31:0] frame_fade_i,

    output logic [31:0] read_word_o,
    output logic        mapped_o,
    output logic        read_only_o,
    output logic [31:0] write_word_o
);

  typedef logic [31:0] word_t;

  localparam logic [2:0] StatPage = 3'b001;

  // ==========================================================================
  // Control and memory port words
  // ==========================================================================
  word_t ctrl_word;
  word_t pic_size_word;
  word_t h_sync_word;
  word_t v_sync_word;
  word_t sync_pol_word;
  word_t mem_qos_word;
  word_t mem_limit_word;

  assign ctrl_word = {28'd0, shadow_i.film_mode, hold_i, stop_i, shadow_i.enable};
  assign pic_size_word = {4'd0, shadow_i.height, 4'd0, shadow_i.width};
  assign h_sync_word = {3'd0, shadow_i.h_sync_end, 3'd0, shadow_i.h_sync_start};
  assign v_sync_word = {4'd0, shadow_i.v_sync_end, 4'd0, shadow_i.v_sync_start};
  assign sync_pol_word = {30'd0, shadow_i.vsync_high, shadow_i.hsync_high};
  assign mem_qos_word = {
    12'd0,
    mem_i.qos_coarse_wr,
    mem_i.qos_coarse_rd,
    mem_i.qos_rescue,
    mem_i.qos_cache,
    mem_i.qos_capture
  };
  assign mem_limit_word = {
    10'd0, mem_i.limit_coarse, 2'd0, mem_i.limit_rescue, 2'd0, mem_i.limit_cache
  };

  // ==========================================================================
  // Frame lock and variable refresh words
  // ==========================================================================
  word_t servo_ctrl_word;
  word_t servo_gain_word;
  word_t lock_thresh_word;
  word_t vrr_limits_word;

  assign servo_ctrl_word = {
    8'd0,
    shadow_i.servo.trim,
    1'd0,
    shadow_i.servo.boost,
    shadow_i.servo.ratio_m,
    shadow_i.servo.ratio_n,
    2'd0,
    shadow_i.servo.vrr,
    shadow_i.servo.enable
  };
  assign servo_gain_word = {shadow_i.servo.ki, shadow_i.servo.kp};
  assign lock_thresh_word = {shadow_i.servo.unlock_thresh, shadow_i.servo.lock_thresh};
  assign vrr_limits_word = {4'd0, shadow_i.servo.vrr_max, 4'd0, shadow_i.servo.vrr_min};

  // ==========================================================================
  // Motion estimation, occlusion and cadence words
  // ==========================================================================
  word_t search_word;
  word_t coarse_ctrl_word;
  word_t coarse_penalty_word;
  word_t refine_ctrl_word;
  word_t occ_ctrl_word;
  word_t fade_ctrl_word;
  word_t cad_ctrl_word;

  assign search_word = {9'd0, shadow_i.search.y, 8'd0, shadow_i.search.x};
  assign coarse_ctrl_word = {8'd0, shadow_i.coarse.penalty, 4'd0, shadow_i.coarse.thresh};
  assign coarse_penalty_word = {
    shadow_i.coarse.global_penalty,
    shadow_i.coarse.zero_penalty,
    shadow_i.coarse.temporal_penalty,
    shadow_i.coarse.spatial_penalty
  };
  assign refine_ctrl_word = {23'd0, shadow_i.refine.center_coarse, 1'd0, shadow_i.refine.k};
  assign occ_ctrl_word = {5'd0, shadow_i.occ.occ_div, 3'd0, shadow_i.occ.occ_bme};
  assign fade_ctrl_word = {
    3'd0, shadow_i.occ.fade_unreliable, 4'd0, shadow_i.occ.fade_shift, 3'd0, shadow_i.occ.fade_bme
  };
  assign cad_ctrl_word = {28'd0, shadow_i.cadence.lock_periods};

  // ==========================================================================
  // Unit status words
  // ==========================================================================
  word_t global_vec_word;
  word_t cad_status_word;
  word_t desc_flags_word;

  assign global_vec_word = {8'd0, status_i.global_vec.y, 7'd0, status_i.global_vec.x};
  assign cad_status_word = {
    20'd0, status_i.cadence.position, 3'd0, status_i.cadence.locked, 2'd0, status_i.cadence.cadence
  };
  assign desc_flags_word = {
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

  // ==========================================================================
  // Read decode
  // ==========================================================================
  logic stat_hit;

  assign stat_hit = (addr_i[RegAddrBits-1-:3] == StatPage) && (addr_i[1:0] == 2'd0) &&
      (32'(addr_i[8:2]) < NumEvents);

  always_comb begin
    read_word_o = '0;
    mapped_o    = 1'b1;
    read_only_o = 1'b0;
    unique case (addr_i)
      FRC_REG_ID: begin
        read_word_o = {IdMagic, IdVersion, 3'd0, IsGaming};
        read_only_o = 1'b1;
      end
      FRC_REG_CTRL:           read_word_o = ctrl_word;
      FRC_REG_STATUS: begin
        read_word_o = {30'd0, status_i.running, status_i.mem_idle};
        read_only_o = 1'b1;
      end
      FRC_REG_IRQ_RAW:        read_word_o = 32'(irq_raw_i);
      FRC_REG_IRQ_ENABLE:     read_word_o = 32'(irq_enable_i);
      FRC_REG_IRQ_STATUS: begin
        read_word_o = 32'(irq_raw_i & irq_enable_i);
        read_only_o = 1'b1;
      end
      FRC_REG_STAT_CLEAR:     read_word_o = '0;
      FRC_REG_PIC_SIZE:       read_word_o = pic_size_word;
      FRC_REG_NUM_BUF:        read_word_o = 32'(shadow_i.num_buffers);
      FRC_REG_FB_BASE:        read_word_o = 32'(shadow_i.fb_base);
      FRC_REG_FB_STRIDE:      read_word_o = 32'(shadow_i.fb_stride);
      FRC_REG_QTR_BASE:       read_word_o = 32'(shadow_i.qtr_base);
      FRC_REG_QTR_STRIDE:     read_word_o = 32'(shadow_i.qtr_stride);
      FRC_REG_FIELD_BASE:     read_word_o = 32'(shadow_i.field_base);
      FRC_REG_SEQ_LATENCY:    read_word_o = shadow_i.latency;
      FRC_REG_SEQ_CTRL:       read_word_o = 32'(shadow_i.phase_step);
      FRC_REG_CUT_THRESH:     read_word_o = shadow_i.cut_threshold;
      FRC_REG_H_TOTAL:        read_word_o = 32'(shadow_i.h_total);
      FRC_REG_H_SYNC:         read_word_o = h_sync_word;
      FRC_REG_V_TOTAL:        read_word_o = 32'(shadow_i.v_total);
      FRC_REG_V_SYNC:         read_word_o = v_sync_word;
      FRC_REG_SYNC_POL:       read_word_o = sync_pol_word;
      FRC_REG_SERVO_CTRL:     read_word_o = servo_ctrl_word;
      FRC_REG_SERVO_GAIN:     read_word_o = servo_gain_word;
      FRC_REG_SERVO_OFFSET:   read_word_o = shadow_i.servo.offset;
      FRC_REG_LOCK_THRESH:    read_word_o = lock_thresh_word;
      FRC_REG_VRR_LIMITS:     read_word_o = vrr_limits_word;
      FRC_REG_RESCUE:         read_word_o = 32'(shadow_i.rescue_mark);
      FRC_REG_MEM_QOS:        read_word_o = mem_qos_word;
      FRC_REG_MEM_LIMIT:      read_word_o = mem_limit_word;
      FRC_REG_SEARCH:         read_word_o = search_word;
      FRC_REG_COARSE_CTRL:    read_word_o = coarse_ctrl_word;
      FRC_REG_COARSE_SEED:    read_word_o = shadow_i.coarse.seed;
      FRC_REG_REFINE_CTRL:    read_word_o = refine_ctrl_word;
      FRC_REG_OCC_CTRL:       read_word_o = occ_ctrl_word;
      FRC_REG_FADE_CTRL:      read_word_o = fade_ctrl_word;
      FRC_REG_CAD_CTRL:       read_word_o = cad_ctrl_word;
      FRC_REG_CAD_THRESH:     read_word_o = shadow_i.cadence.repeat_thresh;
      FRC_REG_COARSE_PENALTY: read_word_o = coarse_penalty_word;
      default: begin
        read_only_o = 1'b1;
        unique case (addr_i)
          FRC_REG_GLOBAL_VEC:  read_word_o = global_vec_word;
          FRC_REG_CAD_STATUS:  read_word_o = cad_status_word;
          FRC_REG_LOCK_STATUS: read_word_o = 32'(status_i.lock.locked);
          FRC_REG_LOCK_ERROR:  read_word_o = status_i.lock.error;
          FRC_REG_FRAME_UNREL: read_word_o = frame_unrel_i;
          FRC_REG_FRAME_PREV:  read_word_o = frame_prev_i;
          FRC_REG_FRAME_NEXT:  read_word_o = frame_next_i;
          FRC_REG_FRAME_FADE:  read_word_o = frame_fade_i;
          FRC_REG_DESC_SEQ:    read_word_o = desc_i.seq;
          FRC_REG_DESC_FLAGS:  read_word_o = desc_flags_word;
          FRC_REG_DESC_FRAMES: read_word_o = {desc_i.frame_b, desc_i.frame_a};
          FRC_REG_DESC_S_LO:   read_word_o = desc_i.start[31:0];
          FRC_REG_DESC_S_HI:   read_word_o = 32'(desc_i.start[TimeBits-1:32]);
          FRC_REG_DESC_E_LO:   read_word_o = desc_i.length[31:0];
          FRC_REG_DESC_E_HI:   read_word_o = 32'(desc_i.length[TimeBits-1:32]);
          FRC_REG_DESC_T_LO:   read_word_o = desc_i.t[31:0];
          FRC_REG_DESC_T_HI:   read_word_o = 32'(desc_i.t[TimeBits-1:32]);
          FRC_REG_DESC_TA_LO:  read_word_o = desc_i.t_a[31:0];
          FRC_REG_DESC_TA_HI:  read_word_o = 32'(desc_i.t_a[TimeBits-1:32]);
          FRC_REG_DESC_TB_LO:  read_word_o = desc_i.t_b[31:0];
          FRC_REG_DESC_TB_HI:  read_word_o = 32'(desc_i.t_b[TimeBits-1:32]);
          FRC_REG_DESC_NUM_LO: read_word_o = desc_i.num[31:0];
          FRC_REG_DESC_NUM_HI: read_word_o = 32'(desc_i.num[TimeBits-1:32]);
          FRC_REG_DESC_DEN_LO: read_word_o = desc_i.den[31:0];
          FRC_REG_DESC_DEN_HI: read_word_o = 32'(desc_i.den[TimeBits-1:32]);
          default: begin
            read_word_o = stat_hit ? stat_count_i : '0;
            mapped_o    = stat_hit;
          end
        endcase
      end
    endcase
  end

  // ==========================================================================
  // Write merge
  // ==========================================================================
  // Writable words only, so the counters and descriptor stay off this path.
  // IRQ_RAW takes zero here, so its word is the strobed write data.
  word_t write_base;
  word_t strobe_mask;

  always_comb begin
    unique case (addr_i)
      FRC_REG_CTRL:           write_base = ctrl_word;
      FRC_REG_IRQ_ENABLE:     write_base = 32'(irq_enable_i);
      FRC_REG_PIC_SIZE:       write_base = pic_size_word;
      FRC_REG_NUM_BUF:        write_base = 32'(shadow_i.num_buffers);
      FRC_REG_FB_BASE:        write_base = 32'(shadow_i.fb_base);
      FRC_REG_FB_STRIDE:      write_base = 32'(shadow_i.fb_stride);
      FRC_REG_QTR_BASE:       write_base = 32'(shadow_i.qtr_base);
      FRC_REG_QTR_STRIDE:     write_base = 32'(shadow_i.qtr_stride);
      FRC_REG_FIELD_BASE:     write_base = 32'(shadow_i.field_base);
      FRC_REG_SEQ_LATENCY:    write_base = shadow_i.latency;
      FRC_REG_SEQ_CTRL:       write_base = 32'(shadow_i.phase_step);
      FRC_REG_CUT_THRESH:     write_base = shadow_i.cut_threshold;
      FRC_REG_H_TOTAL:        write_base = 32'(shadow_i.h_total);
      FRC_REG_H_SYNC:         write_base = h_sync_word;
      FRC_REG_V_TOTAL:        write_base = 32'(shadow_i.v_total);
      FRC_REG_V_SYNC:         write_base = v_sync_word;
      FRC_REG_SYNC_POL:       write_base = sync_pol_word;
      FRC_REG_SERVO_CTRL:     write_base = servo_ctrl_word;
      FRC_REG_SERVO_GAIN:     write_base = servo_gain_word;
      FRC_REG_SERVO_OFFSET:   write_base = shadow_i.servo.offset;
      FRC_REG_LOCK_THRESH:    write_base = lock_thresh_word;
      FRC_REG_VRR_LIMITS:     write_base = vrr_limits_word;
      FRC_REG_RESCUE:         write_base = 32'(shadow_i.rescue_mark);
      FRC_REG_MEM_QOS:        write_base = mem_qos_word;
      FRC_REG_MEM_LIMIT:      write_base = mem_limit_word;
      FRC_REG_SEARCH:         write_base = search_word;
      FRC_REG_COARSE_CTRL:    write_base = coarse_ctrl_word;
      FRC_REG_COARSE_SEED:    write_base = shadow_i.coarse.seed;
      FRC_REG_REFINE_CTRL:    write_base = refine_ctrl_word;
      FRC_REG_OCC_CTRL:       write_base = occ_ctrl_word;
      FRC_REG_FADE_CTRL:      write_base = fade_ctrl_word;
      FRC_REG_CAD_CTRL:       write_base = cad_ctrl_word;
      FRC_REG_CAD_THRESH:     write_base = shadow_i.cadence.repeat_thresh;
      FRC_REG_COARSE_PENALTY: write_base = coarse_penalty_word;
      default:                write_base = '0;
    endcase
  end

  for (genvar byte_idx = 0; byte_idx < 4; byte_idx++) begin : gen_strobe
    assign strobe_mask[8*byte_idx+:8] = {8{strb_i[byte_idx]}};
  end

  assign write_word_o = (write_base & ~strobe_mask) | (wdata_i & strobe_mask);

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `FRC_ASSERT(StatOnlyReadOnly, stat_hit |-> read_only_o)

endmodule
