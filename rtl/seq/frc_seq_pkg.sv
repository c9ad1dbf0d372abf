// ============================================================================
// frc_seq_pkg.sv : sequencer internal types and sizes
// ============================================================================

package frc_seq_pkg;

  import frc_pkg::*;

  // Not every sequencer module uses every size.
  /* verilator lint_off UNUSEDPARAM */

  // ==========================================================================
  // Sizes
  // ==========================================================================
  // One list slot per buffer, since every listed frame owns its buffer.
  localparam int unsigned SeqSlots = MaxBuffers;
  localparam int unsigned SeqPosBits = $clog2(SeqSlots);
  localparam int unsigned SeqCountBits = SeqPosBits + 1;

  // Numbers of started and retired frames. At this width no hold of the
  // retires can wrap them.
  localparam int unsigned SeqFrameBits = 64;

  // Rounded quotient q in 0..16 and the divider's raw quotient m in 0..31
  localparam int unsigned SeqQuotBits = 5;

  // ==========================================================================
  // Buffer table
  // ==========================================================================
  // UNLISTED is the wait between leaving the list and returning to FREE:
  // references are still held or the cache invalidation is still pending.
  typedef enum logic [1:0] {
    FRC_BUF_FREE     = 2'd0,
    FRC_BUF_WRITING  = 2'd1,
    FRC_BUF_LISTED   = 2'd2,
    FRC_BUF_UNLISTED = 2'd3
  } frc_buf_state_e;

  // Number of a started frame
  typedef logic [SeqFrameBits-1:0] frc_seq_frame_no_t;

  // References held by one output frame
  typedef struct packed {
    logic     has_a;
    frc_buf_t buf_a;
    logic     has_b;
    frc_buf_t buf_b;
  } frc_seq_refs_t;

  // A listed frame without its difference sum
  typedef struct packed {
    frc_buf_t      buf_idx;
    frc_frame_no_t frame_no;
    frc_time_t     stamp;
  } frc_seq_frame_t;

  // ==========================================================================
  // Last frame shown with a source
  // ==========================================================================
  typedef struct packed {
    logic          valid;
    logic          has_b;
    frc_phase_t    k;
    frc_buf_t      buf_a;
    frc_buf_t      buf_b;
    frc_frame_no_t frame_a;
    frc_frame_no_t frame_b;
    frc_time_t     t_a;
    frc_time_t     t_b;
  } frc_seq_shown_t;

  // ==========================================================================
  // Controller states
  // ==========================================================================
  typedef enum logic [3:0] {
    FRC_SCHED_IDLE      = 4'd0,
    FRC_SCHED_SUM       = 4'd1,
    FRC_SCHED_TIME      = 4'd2,
    FRC_SCHED_COMPARE   = 4'd3,
    FRC_SCHED_FIND      = 4'd4,
    FRC_SCHED_PICK      = 4'd5,
    FRC_SCHED_SELECT    = 4'd6,
    FRC_SCHED_SPAN      = 4'd7,
    FRC_SCHED_SPAN_HIGH = 4'd8,
    FRC_SCHED_LAUNCH    = 4'd9,
    FRC_SCHED_DIVIDE    = 4'd10,
    FRC_SCHED_RULES     = 4'd11,
    FRC_SCHED_CLAMP     = 4'd12,
    FRC_SCHED_COMMIT    = 4'd13
  } frc_sched_state_e;

  typedef enum logic [1:0] {
    FRC_DIV_IDLE   = 2'd0,
    FRC_DIV_LOW    = 2'd1,
    FRC_DIV_HIGH   = 2'd2,
    FRC_DIV_FINISH = 2'd3
  } frc_div_state_e;

  /* verilator lint_on UNUSEDPARAM */

endpackage
