/* ============================================================================
 * frc_regs.h : Bingol-FRC register map for software
 * ============================================================================
 */

#ifndef FRC_REGS_H
#define FRC_REGS_H

/* ============================================================================
 * Register offsets
 * ============================================================================
 */

/* control and interrupts */
#define FRC_REG_ID                            0x000u
#define FRC_REG_CTRL                          0x004u
#define FRC_REG_STATUS                        0x008u
#define FRC_REG_IRQ_RAW                       0x010u
#define FRC_REG_IRQ_ENABLE                    0x014u
#define FRC_REG_IRQ_STATUS                    0x018u
#define FRC_REG_STAT_CLEAR                    0x01Cu

/* picture and frame memory, shadowed */
#define FRC_REG_PIC_SIZE                      0x020u
#define FRC_REG_NUM_BUF                       0x024u
#define FRC_REG_FB_BASE                       0x028u
#define FRC_REG_FB_STRIDE                     0x02Cu
#define FRC_REG_QTR_BASE                      0x030u
#define FRC_REG_QTR_STRIDE                    0x034u
#define FRC_REG_FIELD_BASE                    0x038u

/* sequencer, shadowed */
#define FRC_REG_SEQ_LATENCY                   0x040u
#define FRC_REG_SEQ_CTRL                      0x044u
#define FRC_REG_CUT_THRESH                    0x048u

/* output raster, shadowed */
#define FRC_REG_H_TOTAL                       0x050u
#define FRC_REG_H_SYNC                        0x054u
#define FRC_REG_V_TOTAL                       0x058u
#define FRC_REG_V_SYNC                        0x05Cu
#define FRC_REG_SYNC_POL                      0x060u

/* frame lock and variable refresh, shadowed */
#define FRC_REG_SERVO_CTRL                    0x064u
#define FRC_REG_SERVO_GAIN                    0x068u
#define FRC_REG_SERVO_OFFSET                  0x06Cu
#define FRC_REG_LOCK_THRESH                   0x074u
#define FRC_REG_VRR_LIMITS                    0x078u

/* interpolator, shadowed */
#define FRC_REG_RESCUE                        0x070u

/* memory port */
#define FRC_REG_MEM_QOS                       0x080u
#define FRC_REG_MEM_LIMIT                     0x084u

/* motion estimation, occlusion and cadence, shadowed */
#define FRC_REG_SEARCH                        0x088u
#define FRC_REG_COARSE_CTRL                   0x08Cu
#define FRC_REG_COARSE_SEED                   0x090u
#define FRC_REG_REFINE_CTRL                   0x094u
#define FRC_REG_OCC_CTRL                      0x098u
#define FRC_REG_FADE_CTRL                     0x09Cu
#define FRC_REG_CAD_CTRL                      0x0A0u
#define FRC_REG_CAD_THRESH                    0x0A4u
#define FRC_REG_COARSE_PENALTY                0x0A8u

/* estimator, cadence and lock status */
#define FRC_REG_GLOBAL_VEC                    0x0C0u
#define FRC_REG_CAD_STATUS                    0x0C4u
#define FRC_REG_LOCK_STATUS                   0x0C8u
#define FRC_REG_LOCK_ERROR                    0x0CCu
#define FRC_REG_FRAME_UNREL                   0x0D0u
#define FRC_REG_FRAME_PREV                    0x0D4u
#define FRC_REG_FRAME_NEXT                    0x0D8u
#define FRC_REG_FRAME_FADE                    0x0DCu

/* descriptor of the frame being shown */
#define FRC_REG_DESC_SEQ                      0x100u
#define FRC_REG_DESC_FLAGS                    0x104u
#define FRC_REG_DESC_FRAMES                   0x108u
#define FRC_REG_DESC_S_LO                     0x110u
#define FRC_REG_DESC_S_HI                     0x114u
#define FRC_REG_DESC_E_LO                     0x118u
#define FRC_REG_DESC_E_HI                     0x11Cu
#define FRC_REG_DESC_T_LO                     0x120u
#define FRC_REG_DESC_T_HI                     0x124u
#define FRC_REG_DESC_TA_LO                    0x128u
#define FRC_REG_DESC_TA_HI                    0x12Cu
#define FRC_REG_DESC_TB_LO                    0x130u
#define FRC_REG_DESC_TB_HI                    0x134u
#define FRC_REG_DESC_NUM_LO                   0x138u
#define FRC_REG_DESC_NUM_HI                   0x13Cu
#define FRC_REG_DESC_DEN_LO                   0x140u
#define FRC_REG_DESC_DEN_HI                   0x144u

/* statistics counters */
#define FRC_REG_STAT_BASE                     0x200u
#define FRC_REG_STAT(index)                   (FRC_REG_STAT_BASE + 4u * (unsigned)(index))

/* ============================================================================
 * Fields
 * ============================================================================
 * Every field has a mask in register position and the shift of its lowest
 * bit. A _HI descriptor word holds bits 47:32 of its value.
 */

#define FRC_ID_GAMING_SHIFT                   0u
#define FRC_ID_GAMING_MASK                    0x00000001u
#define FRC_ID_VERSION_SHIFT                  4u
#define FRC_ID_VERSION_MASK                   0x000000F0u
#define FRC_ID_MAGIC_SHIFT                    8u
#define FRC_ID_MAGIC_MASK                     0xFFFFFF00u
#define FRC_ID_MAGIC_VALUE                    0x465243u
#define FRC_ID_VERSION_VALUE                  1u

#define FRC_CTRL_ENABLE_SHIFT                 0u
#define FRC_CTRL_ENABLE_MASK                  0x00000001u
#define FRC_CTRL_STOP_SHIFT                   1u
#define FRC_CTRL_STOP_MASK                    0x00000002u
#define FRC_CTRL_HOLD_SHIFT                   2u
#define FRC_CTRL_HOLD_MASK                    0x00000004u
#define FRC_CTRL_FILM_SHIFT                   3u
#define FRC_CTRL_FILM_MASK                    0x00000008u

#define FRC_STATUS_IDLE_SHIFT                 0u
#define FRC_STATUS_IDLE_MASK                  0x00000001u
#define FRC_STATUS_RUNNING_SHIFT              1u
#define FRC_STATUS_RUNNING_MASK               0x00000002u

#define FRC_STAT_CLEAR_ALL_SHIFT              0u
#define FRC_STAT_CLEAR_ALL_MASK               0x00000001u

#define FRC_PIC_SIZE_WIDTH_SHIFT              0u
#define FRC_PIC_SIZE_WIDTH_MASK               0x00000FFFu
#define FRC_PIC_SIZE_HEIGHT_SHIFT             16u
#define FRC_PIC_SIZE_HEIGHT_MASK              0x0FFF0000u

#define FRC_NUM_BUF_COUNT_SHIFT               0u
#define FRC_NUM_BUF_COUNT_MASK                0x0000001Fu

#define FRC_FB_BASE_PAGE_SHIFT                0u
#define FRC_FB_BASE_PAGE_MASK                 0x0FFFFFFFu
#define FRC_FB_STRIDE_PAGES_SHIFT             0u
#define FRC_FB_STRIDE_PAGES_MASK              0x000FFFFFu
#define FRC_QTR_BASE_PAGE_SHIFT               0u
#define FRC_QTR_BASE_PAGE_MASK                0x0FFFFFFFu
#define FRC_QTR_STRIDE_PAGES_SHIFT            0u
#define FRC_QTR_STRIDE_PAGES_MASK             0x000FFFFFu
#define FRC_FIELD_BASE_PAGE_SHIFT             0u
#define FRC_FIELD_BASE_PAGE_MASK              0x0FFFFFFFu

#define FRC_SEQ_LATENCY_CYCLES_SHIFT          0u
#define FRC_SEQ_LATENCY_CYCLES_MASK           0xFFFFFFFFu
#define FRC_SEQ_CTRL_STEP_SHIFT               0u
#define FRC_SEQ_CTRL_STEP_MASK                0x00000003u
#define FRC_CUT_THRESH_VALUE_SHIFT            0u
#define FRC_CUT_THRESH_VALUE_MASK             0xFFFFFFFFu

#define FRC_H_TOTAL_PIXELS_SHIFT              0u
#define FRC_H_TOTAL_PIXELS_MASK               0x00001FFFu
#define FRC_H_SYNC_START_SHIFT                0u
#define FRC_H_SYNC_START_MASK                 0x00001FFFu
#define FRC_H_SYNC_END_SHIFT                  16u
#define FRC_H_SYNC_END_MASK                   0x1FFF0000u
#define FRC_V_TOTAL_LINES_SHIFT               0u
#define FRC_V_TOTAL_LINES_MASK                0x00000FFFu
#define FRC_V_SYNC_START_SHIFT                0u
#define FRC_V_SYNC_START_MASK                 0x00000FFFu
#define FRC_V_SYNC_END_SHIFT                  16u
#define FRC_V_SYNC_END_MASK                   0x0FFF0000u
#define FRC_SYNC_POL_HSYNC_HIGH_SHIFT         0u
#define FRC_SYNC_POL_HSYNC_HIGH_MASK          0x00000001u
#define FRC_SYNC_POL_VSYNC_HIGH_SHIFT         1u
#define FRC_SYNC_POL_VSYNC_HIGH_MASK          0x00000002u

#define FRC_SERVO_CTRL_ENABLE_SHIFT           0u
#define FRC_SERVO_CTRL_ENABLE_MASK            0x00000001u
#define FRC_SERVO_CTRL_VRR_SHIFT              1u
#define FRC_SERVO_CTRL_VRR_MASK               0x00000002u
#define FRC_SERVO_CTRL_N_SHIFT                4u
#define FRC_SERVO_CTRL_N_MASK                 0x000000F0u
#define FRC_SERVO_CTRL_M_SHIFT                8u
#define FRC_SERVO_CTRL_M_MASK                 0x00000F00u
#define FRC_SERVO_CTRL_BOOST_SHIFT            12u
#define FRC_SERVO_CTRL_BOOST_MASK             0x00007000u
#define FRC_SERVO_CTRL_TRIM_SHIFT             16u
#define FRC_SERVO_CTRL_TRIM_MASK              0x00FF0000u
#define FRC_SERVO_GAIN_KP_SHIFT               0u
#define FRC_SERVO_GAIN_KP_MASK                0x0000FFFFu
#define FRC_SERVO_GAIN_KI_SHIFT               16u
#define FRC_SERVO_GAIN_KI_MASK                0xFFFF0000u
#define FRC_SERVO_OFFSET_CYCLES_SHIFT         0u
#define FRC_SERVO_OFFSET_CYCLES_MASK          0xFFFFFFFFu
#define FRC_LOCK_THRESH_LOCK_SHIFT            0u
#define FRC_LOCK_THRESH_LOCK_MASK             0x0000FFFFu
#define FRC_LOCK_THRESH_UNLOCK_SHIFT          16u
#define FRC_LOCK_THRESH_UNLOCK_MASK           0xFFFF0000u
#define FRC_VRR_LIMITS_V_MIN_SHIFT            0u
#define FRC_VRR_LIMITS_V_MIN_MASK             0x00000FFFu
#define FRC_VRR_LIMITS_V_MAX_SHIFT            16u
#define FRC_VRR_LIMITS_V_MAX_MASK             0x0FFF0000u

#define FRC_RESCUE_MARK_SHIFT                 0u
#define FRC_RESCUE_MARK_MASK                  0x00000007u

#define FRC_MEM_QOS_CAPTURE_SHIFT             0u
#define FRC_MEM_QOS_CAPTURE_MASK              0x0000000Fu
#define FRC_MEM_QOS_CACHE_SHIFT               4u
#define FRC_MEM_QOS_CACHE_MASK                0x000000F0u
#define FRC_MEM_QOS_RESCUE_SHIFT              8u
#define FRC_MEM_QOS_RESCUE_MASK               0x00000F00u
#define FRC_MEM_QOS_COARSE_RD_SHIFT           12u
#define FRC_MEM_QOS_COARSE_RD_MASK            0x0000F000u
#define FRC_MEM_QOS_COARSE_WR_SHIFT           16u
#define FRC_MEM_QOS_COARSE_WR_MASK            0x000F0000u

#define FRC_MEM_LIMIT_CACHE_SHIFT             0u
#define FRC_MEM_LIMIT_CACHE_MASK              0x0000003Fu
#define FRC_MEM_LIMIT_RESCUE_SHIFT            8u
#define FRC_MEM_LIMIT_RESCUE_MASK             0x00003F00u
#define FRC_MEM_LIMIT_COARSE_SHIFT            16u
#define FRC_MEM_LIMIT_COARSE_MASK             0x003F0000u

#define FRC_SEARCH_X_SHIFT                    0u
#define FRC_SEARCH_X_MASK                     0x000000FFu
#define FRC_SEARCH_Y_SHIFT                    16u
#define FRC_SEARCH_Y_MASK                     0x007F0000u
#define FRC_COARSE_CTRL_THRESH_SHIFT          0u
#define FRC_COARSE_CTRL_THRESH_MASK           0x00000FFFu
#define FRC_COARSE_CTRL_PENALTY_SHIFT         16u
#define FRC_COARSE_CTRL_PENALTY_MASK          0x00FF0000u
#define FRC_COARSE_SEED_VALUE_SHIFT           0u
#define FRC_COARSE_SEED_VALUE_MASK            0xFFFFFFFFu
#define FRC_REFINE_CTRL_K_SHIFT               0u
#define FRC_REFINE_CTRL_K_MASK                0x0000007Fu
#define FRC_REFINE_CTRL_CENTER_SHIFT          8u
#define FRC_REFINE_CTRL_CENTER_MASK           0x00000100u
#define FRC_OCC_CTRL_BME_SHIFT                0u
#define FRC_OCC_CTRL_BME_MASK                 0x00001FFFu
#define FRC_OCC_CTRL_DIV_SHIFT                16u
#define FRC_OCC_CTRL_DIV_MASK                 0x07FF0000u
#define FRC_FADE_CTRL_BME_SHIFT               0u
#define FRC_FADE_CTRL_BME_MASK                0x00001FFFu
#define FRC_FADE_CTRL_SHIFT_SHIFT             16u
#define FRC_FADE_CTRL_SHIFT_MASK              0x000F0000u
#define FRC_FADE_CTRL_UNRELIABLE_SHIFT        24u
#define FRC_FADE_CTRL_UNRELIABLE_MASK         0x1F000000u
#define FRC_CAD_CTRL_LOCK_PERIODS_SHIFT       0u
#define FRC_CAD_CTRL_LOCK_PERIODS_MASK        0x0000000Fu
#define FRC_CAD_THRESH_VALUE_SHIFT            0u
#define FRC_CAD_THRESH_VALUE_MASK             0xFFFFFFFFu
#define FRC_COARSE_PENALTY_SPATIAL_SHIFT      0u
#define FRC_COARSE_PENALTY_SPATIAL_MASK       0x000000FFu
#define FRC_COARSE_PENALTY_TEMPORAL_SHIFT     8u
#define FRC_COARSE_PENALTY_TEMPORAL_MASK      0x0000FF00u
#define FRC_COARSE_PENALTY_ZERO_SHIFT         16u
#define FRC_COARSE_PENALTY_ZERO_MASK          0x00FF0000u
#define FRC_COARSE_PENALTY_GLOBAL_SHIFT       24u
#define FRC_COARSE_PENALTY_GLOBAL_MASK        0xFF000000u

#define FRC_GLOBAL_VEC_X_SHIFT                0u
#define FRC_GLOBAL_VEC_X_MASK                 0x000001FFu
#define FRC_GLOBAL_VEC_Y_SHIFT                16u
#define FRC_GLOBAL_VEC_Y_MASK                 0x00FF0000u
#define FRC_CAD_STATUS_CADENCE_SHIFT          0u
#define FRC_CAD_STATUS_CADENCE_MASK           0x00000003u
#define FRC_CAD_STATUS_LOCKED_SHIFT           4u
#define FRC_CAD_STATUS_LOCKED_MASK            0x00000010u
#define FRC_CAD_STATUS_POSITION_SHIFT         8u
#define FRC_CAD_STATUS_POSITION_MASK          0x00000F00u
#define FRC_LOCK_STATUS_LOCKED_SHIFT          0u
#define FRC_LOCK_STATUS_LOCKED_MASK           0x00000001u
#define FRC_LOCK_ERROR_CYCLES_SHIFT           0u
#define FRC_LOCK_ERROR_CYCLES_MASK            0xFFFFFFFFu
#define FRC_FRAME_UNREL_COUNT_SHIFT           0u
#define FRC_FRAME_UNREL_COUNT_MASK            0xFFFFFFFFu
#define FRC_FRAME_PREV_COUNT_SHIFT            0u
#define FRC_FRAME_PREV_COUNT_MASK             0xFFFFFFFFu
#define FRC_FRAME_NEXT_COUNT_SHIFT            0u
#define FRC_FRAME_NEXT_COUNT_MASK             0xFFFFFFFFu
#define FRC_FRAME_FADE_COUNT_SHIFT            0u
#define FRC_FRAME_FADE_COUNT_MASK             0xFFFFFFFFu

#define FRC_DESC_SEQ_NUMBER_SHIFT             0u
#define FRC_DESC_SEQ_NUMBER_MASK              0xFFFFFFFFu
#define FRC_DESC_FLAGS_HAS_A_SHIFT            0u
#define FRC_DESC_FLAGS_HAS_A_MASK             0x00000001u
#define FRC_DESC_FLAGS_HAS_B_SHIFT            1u
#define FRC_DESC_FLAGS_HAS_B_MASK             0x00000002u
#define FRC_DESC_FLAGS_COPY_SHIFT             2u
#define FRC_DESC_FLAGS_COPY_MASK              0x00000004u
#define FRC_DESC_FLAGS_SOURCE_LATE_SHIFT      3u
#define FRC_DESC_FLAGS_SOURCE_LATE_MASK       0x00000008u
#define FRC_DESC_FLAGS_ESTIMATOR_LATE_SHIFT   4u
#define FRC_DESC_FLAGS_ESTIMATOR_LATE_MASK    0x00000010u
#define FRC_DESC_FLAGS_SCENE_CUT_SHIFT        5u
#define FRC_DESC_FLAGS_SCENE_CUT_MASK         0x00000020u
#define FRC_DESC_FLAGS_K_SHIFT                8u
#define FRC_DESC_FLAGS_K_MASK                 0x00000F00u
#define FRC_DESC_FLAGS_BUF_A_SHIFT            16u
#define FRC_DESC_FLAGS_BUF_A_MASK             0x000F0000u
#define FRC_DESC_FLAGS_BUF_B_SHIFT            20u
#define FRC_DESC_FLAGS_BUF_B_MASK             0x00F00000u

#define FRC_DESC_FRAMES_FRAME_A_SHIFT         0u
#define FRC_DESC_FRAMES_FRAME_A_MASK          0x0000FFFFu
#define FRC_DESC_FRAMES_FRAME_B_SHIFT         16u
#define FRC_DESC_FRAMES_FRAME_B_MASK          0xFFFF0000u

#define FRC_DESC_HI_MASK                      0x0000FFFFu

/* Phase step codes of SEQ_CTRL.STEP */
#define FRC_STEP_HALF                         0u
#define FRC_STEP_QUARTER                      1u
#define FRC_STEP_EIGHTH                       2u
#define FRC_STEP_SIXTEENTH                    3u

/* Cadence codes of CAD_STATUS.CADENCE */
#define FRC_CADENCE_VIDEO                     0u
#define FRC_CADENCE_32                        1u
#define FRC_CADENCE_22                        2u

/* ============================================================================
 * Reset values of the television build
 * ============================================================================
 */
#define FRC_ID_RESET                          0x46524310u
#define FRC_CTRL_RESET                        0x00000000u
#define FRC_STATUS_RESET                      0x00000001u
#define FRC_IRQ_RAW_RESET                     0x00000000u
#define FRC_IRQ_ENABLE_RESET                  0x00000000u
#define FRC_IRQ_STATUS_RESET                  0x00000000u
#define FRC_STAT_CLEAR_RESET                  0x00000000u
#define FRC_PIC_SIZE_RESET                    0x08700F00u
#define FRC_NUM_BUF_RESET                     0x00000004u
#define FRC_FB_BASE_RESET                     0x00000000u
#define FRC_FB_STRIDE_RESET                   0x00000000u
#define FRC_QTR_BASE_RESET                    0x00000000u
#define FRC_QTR_STRIDE_RESET                  0x00000000u
#define FRC_FIELD_BASE_RESET                  0x00000000u
#define FRC_SEQ_LATENCY_RESET                 0x00000000u
#define FRC_SEQ_CTRL_RESET                    0x00000003u
#define FRC_CUT_THRESH_RESET                  0xFFFFFFFFu
#define FRC_H_TOTAL_RESET                     0x00001130u
#define FRC_H_SYNC_RESET                      0x10080FB0u
#define FRC_V_TOTAL_RESET                     0x000008CAu
#define FRC_V_SYNC_RESET                      0x00120008u
#define FRC_SYNC_POL_RESET                    0x00000003u
#define FRC_SERVO_CTRL_RESET                  0x00000000u
#define FRC_SERVO_GAIN_RESET                  0x00000000u
#define FRC_SERVO_OFFSET_RESET                0x00000000u
#define FRC_LOCK_THRESH_RESET                 0x00000000u
#define FRC_VRR_LIMITS_RESET                  0x00000000u
#define FRC_RESCUE_RESET                      0x00000002u
#define FRC_MEM_QOS_RESET                     0x00044E8Fu
#define FRC_MEM_LIMIT_RESET                   0x00041014u
#define FRC_SEARCH_RESET                      0x00400080u
#define FRC_COARSE_CTRL_RESET                 0x00000FFFu
#define FRC_COARSE_SEED_RESET                 0x00000001u
#define FRC_REFINE_CTRL_RESET                 0x00000000u
#define FRC_OCC_CTRL_RESET                    0x00001FFFu
#define FRC_FADE_CTRL_RESET                   0x00001FFFu
#define FRC_CAD_CTRL_RESET                    0x00000004u
#define FRC_CAD_THRESH_RESET                  0x00000000u
#define FRC_COARSE_PENALTY_RESET              0x00C01804u
#define FRC_GLOBAL_VEC_RESET                  0x00000000u
#define FRC_CAD_STATUS_RESET                  0x00000000u
#define FRC_LOCK_STATUS_RESET                 0x00000000u
#define FRC_LOCK_ERROR_RESET                  0x00000000u
#define FRC_FRAME_UNREL_RESET                 0x00000000u
#define FRC_FRAME_PREV_RESET                  0x00000000u
#define FRC_FRAME_NEXT_RESET                  0x00000000u
#define FRC_FRAME_FADE_RESET                  0x00000000u

/* ============================================================================
 * Interrupts
 * ============================================================================
 * Bit numbers in IRQ_RAW, IRQ_ENABLE and IRQ_STATUS
 */
#define FRC_IRQ_IN_FRAME                      0u
#define FRC_IRQ_OUT_FRAME                     1u
#define FRC_IRQ_FORMAT_ERR                    2u
#define FRC_IRQ_DROP                          3u
#define FRC_IRQ_WRESP_ERR                     4u
#define FRC_IRQ_RRESP_ERR                     5u
#define FRC_IRQ_UNDERFLOW                     6u
#define FRC_IRQ_HARD_UNDERFLOW                7u
#define FRC_IRQ_SOURCE_LATE                   8u
#define FRC_IRQ_ESTIMATOR_LATE                9u
#define FRC_IRQ_IDLE                          10u
#define FRC_IRQ_CADENCE                       11u
#define FRC_IRQ_LOCK                          12u

#define FRC_NUM_IRQS                          13u
#define FRC_IRQ_ALL_MASK                      0x00001FFFu
#define FRC_IRQ_BIT(irq)                      (1u << (irq))

/* ============================================================================
 * Statistics counters
 * ============================================================================
 * Index i is read at FRC_REG_STAT(i).
 */
#define FRC_EV_IN_FRAME                       0u
#define FRC_EV_IN_DROP_FORMAT                 1u
#define FRC_EV_IN_DROP_NOBUF                  2u
#define FRC_EV_IN_DROP_OVERFLOW               3u
#define FRC_EV_IN_DROP_WRESP                  4u
#define FRC_EV_OUT_FRAME                      5u
#define FRC_EV_SOURCE_LATE                    6u
#define FRC_EV_ESTIMATOR_LATE                 7u
#define FRC_EV_SCENE_CUT                      8u
#define FRC_EV_UNDERFLOW                      9u
#define FRC_EV_HARD_UNDERFLOW                 10u
#define FRC_EV_LATE_WRITE                     11u
#define FRC_EV_CACHE_HIT                      12u
#define FRC_EV_CACHE_MISS                     13u
#define FRC_EV_CACHE_FILL                     14u
#define FRC_EV_CACHE_RRESP_ERR                15u
#define FRC_EV_CACHE_STALL                    16u
#define FRC_EV_CACHE_PREFETCH                 17u
#define FRC_EV_RESCUE_READ                    18u
#define FRC_EV_RESCUE_RRESP_ERR               19u
#define FRC_EV_RD_BEATS_CACHE                 20u
#define FRC_EV_RD_BEATS_RESCUE                21u
#define FRC_EV_RD_BEATS_COARSE                22u
#define FRC_EV_WR_BEATS_CAPTURE               23u
#define FRC_EV_WR_BEATS_COARSE                24u
#define FRC_EV_INTERP_CYCLES                  25u
#define FRC_EV_INTERP_GROUPS                  26u
#define FRC_EV_CACHE_REFETCH                  27u
#define FRC_EV_IN_EXTRA_LINES                 28u
#define FRC_EV_COARSE_RRESP_ERR               29u
#define FRC_EV_COARSE_WRESP_ERR               30u
#define FRC_EV_COARSE_FIELD                   31u
#define FRC_EV_COARSE_UNRELIABLE              32u
#define FRC_EV_REFINE_RRESP_ERR               33u
#define FRC_EV_OCC_PREV                       34u
#define FRC_EV_OCC_NEXT                       35u
#define FRC_EV_FADE                           36u
#define FRC_EV_CADENCE_LOCK                   37u
#define FRC_EV_CADENCE_RELEASE                38u
#define FRC_EV_CADENCE_REPEAT                 39u
#define FRC_EV_SERVO_LOCK                     40u
#define FRC_EV_SERVO_UNLOCK                   41u
#define FRC_EV_INPUT_LOSS                     42u
#define FRC_EV_VRR_INSERT                     43u
#define FRC_EV_TILE_HIT                       44u
#define FRC_EV_TILE_MISS                      45u
#define FRC_EV_REFINE_WAIT                    46u

#define FRC_NUM_EVENTS                        47u

#endif /* FRC_REGS_H */
