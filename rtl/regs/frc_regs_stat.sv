// ============================================================================
// frc_regs_stat.sv : event counters and last-frame counts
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
    output logic        [         31:0] count_o,
    input  logic                        apply_i,
    output logic        [         31:0] frame_unrel_o,
    output logic        [         31:0] frame_prev_o,
    output logic        [         31:0] frame_next_o,
    output logic        [         31:0] frame_fade_o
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
  // Counts of the last output frame
  // ==========================================================================
  // apply_i comes one cycle ahead of the frame start, so the events of its
  // own cycle close the period and the running count restarts from zero.
  localparam int unsigned NumFrameCounts = 4;

  localparam frc_event_e FrameEvent[NumFrameCounts] = '{
      FRC_EV_COARSE_UNRELIABLE,
      FRC_EV_OCC_PREV,
      FRC_EV_OCC_NEXT,
      FRC_EV_FADE
  };

  count_t [NumFrameCounts-1:0] running_q;
  count_t [NumFrameCounts-1:0] frozen_q;

  for (genvar frame_idx = 0; frame_idx < NumFrameCounts; frame_idx++) begin : gen_frame
    count_t total;

    assign total = running_q[frame_idx] + count_t'(events_i[FrameEvent[frame_idx]]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        running_q[frame_idx] <= '0;
        frozen_q[frame_idx]  <= '0;
      end else if (apply_i) begin
        running_q[frame_idx] <= '0;
        frozen_q[frame_idx]  <= total;
      end else begin
        running_q[frame_idx] <= total;
      end
    end
  end

  assign frame_unrel_o = frozen_q[0];
  assign frame_prev_o  = frozen_q[1];
  assign frame_next_o  = frozen_q[2];
  assign frame_fade_o  = frozen_q[3];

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
  `FRC_ASSERT(FrameCountsHeld, !apply_i |=> $stable(frozen_q))
  `FRC_ASSERT(FrameCountsRestart, apply_i |=> running_q == '0)
  `FRC_COVER(FrameEventAtApply, apply_i && (events_i[FRC_EV_FADE] != '0))

endmodule
