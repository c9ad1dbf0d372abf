// ============================================================================
// frc_regs_stat.sv : wrapping event counters of the register block
// ============================================================================

`include "frc_assert.svh"

module frc_regs_stat
  import frc_reg_pkg::*;
#(
    localparam int unsigned IndexBits = $clog2(NumEvents)
) (
    input  logic                        clk_i,
    // Assertions sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  frc_events_t                 events_i,
    input  logic                        clear_i,
    input  logic        [IndexBits-1:0] index_i,
    output logic        [         31:0] count_o
);

  typedef logic [31:0] count_t;

  // ==========================================================================
  // Counters
  // ==========================================================================
  // A clear restarts every counter from the events of its own cycle, so no
  // event is lost around a clear.
  logic [NumEvents-1:0][31:0] count_q;

  for (genvar event_idx = 0; event_idx < NumEvents; event_idx++) begin : gen_count
    count_t base;

    assign base = clear_i ? '0 : count_q[event_idx];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[event_idx] <= '0;
      end else begin
        count_q[event_idx] <= base + count_t'(events_i[event_idx]);
      end
    end
  end

  // ==========================================================================
  // Read port
  // ==========================================================================
  assign count_o = (32'(index_i) < NumEvents) ? count_q[index_i] : '0;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  count_t first_count;
  count_t first_next;

  assign first_count = count_q[0];
  assign first_next  = gen_count[0].base + count_t'(events_i[0]);

  `FRC_ASSERT(ClearRestarts, clear_i |=> first_count == $past(count_t'(events_i[0])))
  `FRC_ASSERT(CountAdds, !clear_i |=> first_count == $past(first_next))
  `FRC_COVER(CounterWraps, (first_count == '1) && (events_i[0] != '0))

endmodule
