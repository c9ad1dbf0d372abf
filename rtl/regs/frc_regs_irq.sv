// ============================================================================
// frc_regs_irq.sv : interrupt raw, enable and output
// ============================================================================

`include "frc_assert.svh"

module frc_regs_irq
  import frc_reg_pkg::*;
(
    input logic clk_i,
    // Assertions sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic                   write_i,
    input logic [RegAddrBits-1:0] addr_i,
    input logic [    NumIrqs-1:0] write_bits_i,

    // Only the events that raise an interrupt are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input frc_events_t events_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        idle_i,
    input logic        stop_i,

    output logic [NumIrqs-1:0] irq_raw_o,
    output logic [NumIrqs-1:0] irq_enable_o,
    output logic               irq_o
);

  typedef logic [NumIrqs-1:0] irq_t;

  // ==========================================================================
  // Raised bits
  // ==========================================================================
  irq_t irq_set;
  logic stopped_idle;
  logic stopped_idle_q;

  assign stopped_idle = idle_i && stop_i;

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

  // ==========================================================================
  // Raw and enable bits
  // ==========================================================================
  // A bit raised in the cycle of its clearing write stays set.
  irq_t irq_raw_q;
  irq_t irq_raw_d;
  irq_t irq_enable_q;
  irq_t irq_enable_d;
  irq_t irq_clear;
  logic irq_q;

  assign irq_clear = (write_i && addr_i == FRC_REG_IRQ_RAW) ? write_bits_i : '0;
  assign irq_raw_d = (irq_raw_q & ~irq_clear) | irq_set;
  assign irq_enable_d = (write_i && addr_i == FRC_REG_IRQ_ENABLE) ? write_bits_i : irq_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_raw_q      <= '0;
      irq_enable_q   <= '0;
      stopped_idle_q <= 1'b0;
      irq_q          <= 1'b0;
    end else begin
      irq_raw_q      <= irq_raw_d;
      irq_enable_q   <= irq_enable_d;
      stopped_idle_q <= stopped_idle;
      irq_q          <= |(irq_raw_d & irq_enable_d);
    end
  end

  assign irq_raw_o    = irq_raw_q;
  assign irq_enable_o = irq_enable_q;
  assign irq_o        = irq_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `FRC_ASSERT(IrqFollowsStatus, irq_o == |(irq_raw_q & irq_enable_q))
  `FRC_COVER(ClearAndSetTogether, (irq_clear & irq_set) != '0)

endmodule
