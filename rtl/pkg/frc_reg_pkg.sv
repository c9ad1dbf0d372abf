// ============================================================================
// frc_reg_pkg.sv : register map, configuration and event types
// ============================================================================

package frc_reg_pkg;

  // Package constants serve every unit, both builds and the testbench, so a
  // given build leaves some of them unused.
  /* verilator lint_off UNUSEDPARAM */

  import frc_pkg::*;

  // ==========================================================================
  // Register offsets
  // ==========================================================================
  localparam int unsigned RegAddrBits   = 12;

  typedef enum logic [RegAddrBits-1:0] {
    // control and interrupts, not shadowed
    FRC_REG_ID          = 12'h000,
    FRC_REG_CTRL        = 12'h004,
    FRC_REG_STATUS      = 12'h008,
    FRC_REG_IRQ_RAW     = 12'h010,
    FRC_REG_IRQ_ENABLE  = 12'h014,
    FRC_REG_IRQ_STATUS  = 12'h018,
    FRC_REG_STAT_CLEAR  = 12'h01C,

    // picture and frame memory, shadowed
    FRC_REG_PIC_SIZE    = 12'h020,
    FRC_REG_NUM_BUF     = 12'h024,
    FRC_REG_FB_BASE     = 12'h028,
    FRC_REG_FB_STRIDE   = 12'h02C,
    FRC_REG_QTR_BASE    = 12'h030,
    FRC_REG_QTR_STRIDE  = 12'h034,
    FRC_REG_FIELD_BASE  = 12'h038,

    // sequencer, shadowed
    FRC_REG_SEQ_LATENCY = 12'h040,
    FRC_REG_SEQ_CTRL    = 12'h044,
    FRC_REG_CUT_THRESH  = 12'h048,

    // output raster, shadowed
    FRC_REG_H_TOTAL     = 12'h050,
    FRC_REG_H_SYNC      = 12'h054,
    FRC_REG_V_TOTAL     = 12'h058,
    FRC_REG_V_SYNC      = 12'h05C,
    FRC_REG_SYNC_POL    = 12'h060,

    // frame lock and variable refresh, shadowed
    FRC_REG_SERVO_CTRL  = 12'h064,
    FRC_REG_SERVO_GAIN  = 12'h068,
    FRC_REG_SERVO_OFFSET = 12'h06C,
    FRC_REG_LOCK_THRESH = 12'h074,
    FRC_REG_VRR_LIMITS  = 12'h078,

    // interpolator, shadowed
    FRC_REG_RESCUE      = 12'h070,

    // memory port, not shadowed
    FRC_REG_MEM_QOS     = 12'h080,
    FRC_REG_MEM_LIMIT   = 12'h084,

    // motion estimation, occlusion and cadence, shadowed
    FRC_REG_SEARCH      = 12'h088,
    FRC_REG_COARSE_CTRL = 12'h08C,
    FRC_REG_COARSE_SEED = 12'h090,
    FRC_REG_REFINE_CTRL = 12'h094,
    FRC_REG_OCC_CTRL    = 12'h098,
    FRC_REG_FADE_CTRL   = 12'h09C,
    FRC_REG_CAD_CTRL    = 12'h0A0,
    FRC_REG_CAD_THRESH  = 12'h0A4,
    FRC_REG_COARSE_PENALTY = 12'h0A8,

    // status of the estimators, cadence and lock, read only
    FRC_REG_GLOBAL_VEC  = 12'h0C0,
    FRC_REG_CAD_STATUS  = 12'h0C4,
    FRC_REG_LOCK_STATUS = 12'h0C8,
    FRC_REG_LOCK_ERROR  = 12'h0CC,
    FRC_REG_FRAME_UNREL = 12'h0D0,
    FRC_REG_FRAME_PREV  = 12'h0D4,
    FRC_REG_FRAME_NEXT  = 12'h0D8,
    FRC_REG_FRAME_FADE  = 12'h0DC,

    // descriptor of the frame being shown, read only
    FRC_REG_DESC_SEQ    = 12'h100,
    FRC_REG_DESC_FLAGS  = 12'h104,
    FRC_REG_DESC_FRAMES = 12'h108,
    FRC_REG_DESC_S_LO   = 12'h110,
    FRC_REG_DESC_S_HI   = 12'h114,
    FRC_REG_DESC_E_LO   = 12'h118,
    FRC_REG_DESC_E_HI   = 12'h11C,
    FRC_REG_DESC_T_LO   = 12'h120,
    FRC_REG_DESC_T_HI   = 12'h124,
    FRC_REG_DESC_TA_LO  = 12'h128,
    FRC_REG_DESC_TA_HI  = 12'h12C,
    FRC_REG_DESC_TB_LO  = 12'h130,
    FRC_REG_DESC_TB_HI  = 12'h134,
    FRC_REG_DESC_NUM_LO = 12'h138,
    FRC_REG_DESC_NUM_HI = 12'h13C,
    FRC_REG_DESC_DEN_LO = 12'h140,
    FRC_REG_DESC_DEN_HI = 12'h144,

    // statistics counters, read only, 4 bytes per event
    FRC_REG_STAT_BASE   = 12'h200
  } frc_reg_e;

  localparam logic [23:0] IdMagic       = 24'h465243;
  localparam logic [3:0]  IdVersion     = 4'd1;

  // ==========================================================================
  // Events
  // ==========================================================================
  // Each event is a per-cycle increment of 0 to 7 into its counter at
  // FRC_REG_STAT_BASE + 4 * index.
  typedef enum int unsigned {
    FRC_EV_IN_FRAME         = 0,
    FRC_EV_IN_DROP_FORMAT   = 1,
    FRC_EV_IN_DROP_NOBUF    = 2,
    FRC_EV_IN_DROP_OVERFLOW = 3,
    FRC_EV_IN_DROP_WRESP    = 4,
    FRC_EV_OUT_FRAME        = 5,
    FRC_EV_SOURCE_LATE      = 6,
    FRC_EV_ESTIMATOR_LATE   = 7,
    FRC_EV_SCENE_CUT        = 8,
    FRC_EV_UNDERFLOW        = 9,
    FRC_EV_HARD_UNDERFLOW   = 10,
    FRC_EV_LATE_WRITE       = 11,
    FRC_EV_CACHE_HIT        = 12,
    FRC_EV_CACHE_MISS       = 13,
    FRC_EV_CACHE_FILL       = 14,
    FRC_EV_CACHE_RRESP_ERR  = 15,
    FRC_EV_CACHE_STALL      = 16,
    FRC_EV_CACHE_PREFETCH   = 17,
    FRC_EV_RESCUE_READ      = 18,
    FRC_EV_RESCUE_RRESP_ERR = 19,
    FRC_EV_RD_BEATS_CACHE   = 20,
    FRC_EV_RD_BEATS_RESCUE  = 21,
    FRC_EV_RD_BEATS_COARSE  = 22,
    FRC_EV_WR_BEATS_CAPTURE = 23,
    FRC_EV_WR_BEATS_COARSE  = 24,
    FRC_EV_INTERP_CYCLES    = 25,
    FRC_EV_INTERP_GROUPS    = 26,
    FRC_EV_CACHE_REFETCH    = 27,
    FRC_EV_IN_EXTRA_LINES   = 28,
    FRC_EV_COARSE_RRESP_ERR = 29,
    FRC_EV_COARSE_WRESP_ERR = 30,
    FRC_EV_COARSE_FIELD     = 31,
    FRC_EV_COARSE_UNRELIABLE = 32,
    FRC_EV_REFINE_RRESP_ERR = 33,
    FRC_EV_OCC_PREV         = 34,
    FRC_EV_OCC_NEXT         = 35,
    FRC_EV_FADE             = 36,
    FRC_EV_CADENCE_LOCK     = 37,
    FRC_EV_CADENCE_RELEASE  = 38,
    FRC_EV_CADENCE_REPEAT   = 39,
    FRC_EV_SERVO_LOCK       = 40,
    FRC_EV_SERVO_UNLOCK     = 41,
    FRC_EV_INPUT_LOSS       = 42,
    FRC_EV_VRR_INSERT       = 43,
    FRC_EV_TILE_HIT         = 44,
    FRC_EV_TILE_MISS        = 45,
    FRC_EV_REFINE_WAIT      = 46
  } frc_event_e;

  localparam int unsigned NumEvents     = 47;
  localparam int unsigned MaxEvents     = 64;
  localparam int unsigned EventIncBits  = 3;

  typedef logic [NumEvents-1:0][EventIncBits-1:0] frc_events_t;

  // ==========================================================================
  // Interrupts
  // ==========================================================================
  typedef enum int unsigned {
    FRC_IRQ_IN_FRAME       = 0,
    FRC_IRQ_OUT_FRAME      = 1,
    FRC_IRQ_FORMAT_ERR     = 2,
    FRC_IRQ_DROP           = 3,
    FRC_IRQ_WRESP_ERR      = 4,
    FRC_IRQ_RRESP_ERR      = 5,
    FRC_IRQ_UNDERFLOW      = 6,
    FRC_IRQ_HARD_UNDERFLOW = 7,
    FRC_IRQ_SOURCE_LATE    = 8,
    FRC_IRQ_ESTIMATOR_LATE = 9,
    FRC_IRQ_IDLE           = 10,
    FRC_IRQ_CADENCE        = 11,
    FRC_IRQ_LOCK           = 12
  } frc_irq_e;

  localparam int unsigned NumIrqs       = 13;

  // ==========================================================================
  // Unit configuration groups
  // ==========================================================================
  // Coarse estimator: a block whose best cost is above thresh is unreliable.
  // penalty goes to the two random updates, the others to their own kind.
  typedef struct packed {
    logic [SadBits-1:0] thresh;
    logic [7:0]         penalty;
    logic [31:0]        seed;
    logic [7:0]         spatial_penalty;
    logic [7:0]         temporal_penalty;
    logic [7:0]         zero_penalty;
    logic [7:0]         global_penalty;
  } frc_coarse_cfg_t;

  // Refinement: K in 1/256 from 0 to 64, penalty centre zero or coarse
  typedef struct packed {
    logic [6:0] k;
    logic       center_coarse;
  } frc_refine_cfg_t;

  // Occlusion and fade
  typedef struct packed {
    logic [BmeBits-1:0]  occ_bme;
    logic [10:0]         occ_div;
    logic [BmeBits-1:0]  fade_bme;
    logic [3:0]          fade_shift;
    logic [FadeBits-1:0] fade_unreliable;
  } frc_occ_cfg_t;

  // Cadence detector
  typedef struct packed {
    logic [3:0]  lock_periods;
    logic [31:0] repeat_thresh;
  } frc_cadence_cfg_t;

  // Frame lock servo (television) and variable refresh (gaming)
  typedef struct packed {
    logic                 enable;
    logic                 vrr;
    logic [3:0]           ratio_n;
    logic [3:0]           ratio_m;
    logic [2:0]           boost;
    logic [7:0]           trim;
    logic [15:0]          kp;
    logic [15:0]          ki;
    logic [31:0]          offset;
    logic [15:0]          lock_thresh;
    logic [15:0]          unlock_thresh;
    logic [VTimeBits-1:0] vrr_min;
    logic [VTimeBits-1:0] vrr_max;
  } frc_servo_cfg_t;

  // ==========================================================================
  // Active configuration
  // ==========================================================================
  // Shadowed fields change only at an output frame start, or at once while
  // the active enable is low. stop and the memory port fields are never
  // shadowed.
  typedef struct packed {
    logic        enable;
    logic        stop;
    logic        film_mode;

    frc_coord_t  width;
    frc_coord_t  height;
    logic [BufCountBits-1:0] num_buffers;
    logic [27:0] fb_base;
    logic [19:0] fb_stride;
    logic [27:0] qtr_base;
    logic [19:0] qtr_stride;
    logic [27:0] field_base;

    logic [31:0] latency;
    frc_step_e   phase_step;
    logic [31:0] cut_threshold;

    frc_raster_t raster;

    logic [2:0]  rescue_mark;

    frc_search_t      search;
    frc_coarse_cfg_t  coarse;
    frc_refine_cfg_t  refine;
    frc_occ_cfg_t     occ;
    frc_cadence_cfg_t cadence;
    frc_servo_cfg_t   servo;

    logic [3:0]  qos_capture;
    logic [3:0]  qos_cache;
    logic [3:0]  qos_rescue;
    logic [3:0]  qos_coarse_rd;
    logic [3:0]  qos_coarse_wr;
    logic [5:0]  limit_cache;
    logic [5:0]  limit_rescue;
    logic [5:0]  limit_coarse;
  } frc_cfg_t;

  // ==========================================================================
  // Register file contents
  // ==========================================================================
  // Shadowed fields as software writes them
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
  } frc_reg_shadow_t;

  // Memory port fields, never shadowed
  typedef struct packed {
    logic [3:0] qos_capture;
    logic [3:0] qos_cache;
    logic [3:0] qos_rescue;
    logic [3:0] qos_coarse_rd;
    logic [3:0] qos_coarse_wr;
    logic [5:0] limit_cache;
    logic [5:0] limit_rescue;
    logic [5:0] limit_coarse;
  } frc_reg_mem_t;

  // Cadence state as the detector reports it
  typedef enum logic [1:0] {
    FRC_CADENCE_VIDEO = 2'd0,
    FRC_CADENCE_32    = 2'd1,
    FRC_CADENCE_22    = 2'd2
  } frc_cadence_e;

  typedef struct packed {
    frc_cadence_e cadence;
    logic         locked;
    logic [3:0]   position;
  } frc_cadence_status_t;

  // Servo lock and the last measured error in core cycles, signed
  typedef struct packed {
    logic        locked;
    logic [31:0] error;
  } frc_lock_status_t;

  // Status read from the units
  typedef struct packed {
    logic                mem_idle;
    logic                running;
    frc_vec_t            global_vec;
    frc_cadence_status_t cadence;
    frc_lock_status_t    lock;
  } frc_status_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
