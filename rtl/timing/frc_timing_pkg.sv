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
  // The owed phase and the line remainder are in 2^-24 lines, the integrator
  // in 2^-24 lines per frame. KP is in 2^-24 lines of phase and KI in 2^-28
  // lines per frame, both per core cycle of error.
  localparam int unsigned FracBits = 24;
  localparam int unsigned KiShift = 4;
  localparam int unsigned GainBits = 16;
  localparam int unsigned ClampBits = 24;
  localparam int unsigned AccBits = 56;
  localparam int unsigned TrimBits = 8;
  localparam int unsigned BoostBits = 3;
  localparam int unsigned RatioBits = 4;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned LockCount = 2;
  localparam int unsigned LockInputs = 14;
  localparam int unsigned ScheduleBits = 8;
  localparam int unsigned RestartCount = 4;
  localparam int unsigned LeadBits = 26;
  localparam int unsigned LeadShift = 12;

  typedef logic signed [AccBits-1:0] acc_t;
  typedef logic signed [FracBits-1:0] frac_t;
  typedef logic signed [TrimBits:0] step_t;
  typedef logic [FracBits-1:0] fraction_t;
  typedef logic [FracBits:0] reciprocal_t;

  // round(2^24 / N), indexed by N
  localparam reciprocal_t Reciprocal[16] = '{
      25'd0,
      25'd16777216,
      25'd8388608,
      25'd5592405,
      25'd4194304,
      25'd3355443,
      25'd2796203,
      25'd2396745,
      25'd2097152,
      25'd1864135,
      25'd1677722,
      25'd1525201,
      25'd1398101,
      25'd1290555,
      25'd1198373,
      25'd1118481
  };

  // ==========================================================================
  // Variable refresh
  // ==========================================================================
  localparam int unsigned VrrLossFrames = 8;
  localparam int unsigned VrrQueueDepth = 16;
  localparam int unsigned QuotientBits = 13;

endpackage
