// ============================================================================
// frc_timing_pkg.sv : output timing widths and fixed-point types
// ============================================================================

package frc_timing_pkg;

  import frc_pkg::*;

  // ==========================================================================
  // Line period
  // ==========================================================================
  // P64 counts core cycles over 64 line starts.
  localparam int unsigned PeriodBits = 24;
  localparam int unsigned WindowShift = 6;

  typedef logic [PeriodBits-1:0] period_t;
  typedef logic [VTimeBits-1:0] vtotal_t;

  // ==========================================================================
  // Lock servo
  // ==========================================================================
  // Corrections, the integrator and the line remainder are in 2^-24 lines
  // per frame. KP is in 2^-20 and KI in 2^-24 lines per frame per cycle.
  localparam int unsigned FracBits = 24;
  localparam int unsigned KpShift = 4;
  localparam int unsigned GainBits = 16;
  localparam int unsigned ClampBits = 24;
  localparam int unsigned AccBits = 56;
  localparam int unsigned TrimBits = 8;
  localparam int unsigned BoostBits = 3;
  localparam int unsigned RatioBits = 4;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned LockCount = 2;
  localparam int unsigned LockInputs = 12;
  localparam int unsigned ScheduleBits = 8;
  localparam int unsigned RestartCount = 4;
  localparam int unsigned LeadBits = 24;
  localparam int unsigned LeadShift = 12;

  typedef logic signed [AccBits-1:0] acc_t;
  typedef logic signed [FracBits-1:0] frac_t;
  typedef logic signed [TrimBits:0] step_t;

  // ==========================================================================
  // Variable refresh
  // ==========================================================================
  localparam int unsigned VrrLossFrames = 8;
  localparam int unsigned VrrQueueDepth = 16;
  localparam int unsigned QuotientBits = 13;

endpackage
