// ============================================================================
// frc_vec_window.sv : 3x6 neighbourhood of each group from line steps
// ============================================================================

`include "frc_assert.svh"

module frc_vec_window
  import frc_pkg::*;
  import frc_median_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // one step per cycle at most, never stalled
    input logic          step_valid_i,
    input logic          step_flush_i,
    input frc_vec_step_t step_i,

    output logic      nb_valid_o,
    output frc_nbhd_t nb_o
);

  // A group leaves when the step after it arrives, which brings its right
  // neighbour column. The last group of a line leaves with the first step of
  // the next line, and the last group of a frame with a flush step that
  // carries no data, so line ends cost no cycle.
  localparam int unsigned LastPixel = GroupPixels - 1;

  logic          cur_valid_q;
  frc_vec_step_t cur_q;
  frc_vec_t      left_above_q;
  frc_vec_t      left_centre_q;
  frc_vec_t      left_below_q;
  logic          emit;

  assign emit = step_valid_i && cur_valid_q && !clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      nb_valid_o  <= 1'b0;
    end else if (clear_i) begin
      cur_valid_q <= 1'b0;
      nb_valid_o  <= 1'b0;
    end else begin
      nb_valid_o <= emit;
      if (step_valid_i) begin
        cur_valid_q <= !step_flush_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_valid_i && !step_flush_i) begin
      cur_q         <= step_i;
      left_above_q  <= cur_q.above[LastPixel];
      left_centre_q <= cur_q.centre[LastPixel];
      left_below_q  <= cur_q.below[LastPixel];
    end
  end

  // ==========================================================================
  // Neighbourhood with replicated edges
  // ==========================================================================
  logic first_group;
  logic last_group;

  assign first_group = cur_q.group == '0;
  assign last_group  = cur_q.last;

  always_ff @(posedge clk_i) begin
    if (emit) begin
      nb_o.y    <= cur_q.y;
      nb_o.x    <= frc_coord_t'({cur_q.group, 2'b00});
      nb_o.info <= cur_q.info;
      for (int pixel = 0; pixel < GroupPixels; pixel++) begin
        nb_o.above[pixel+1]  <= cur_q.above[pixel];
        nb_o.centre[pixel+1] <= cur_q.centre[pixel];
        nb_o.below[pixel+1]  <= cur_q.below[pixel];
      end
      nb_o.above[0]         <= first_group ? cur_q.above[0] : left_above_q;
      nb_o.centre[0]        <= first_group ? cur_q.centre[0] : left_centre_q;
      nb_o.below[0]         <= first_group ? cur_q.below[0] : left_below_q;
      nb_o.above[NbCols-1]  <= last_group ? cur_q.above[LastPixel] : step_i.above[0];
      nb_o.centre[NbCols-1] <= last_group ? cur_q.centre[LastPixel] : step_i.centre[0];
      nb_o.below[NbCols-1]  <= last_group ? cur_q.below[LastPixel] : step_i.below[0];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  // A step follows the group before it on the same line, or starts a line
  // after a last group. A flush follows a last group only.
  frc_group_index_t expected_group;

  assign expected_group = last_group ? '0 : cur_q.group + 1'b1;

  `FRC_ASSERT(StepInOrder, emit && !step_flush_i |-> step_i.group == expected_group)
  `FRC_ASSERT(FlushAfterLast, step_valid_i && step_flush_i && cur_valid_q |-> last_group)
  `FRC_ASSERT(FirstStepStartsLine,
              step_valid_i && !step_flush_i && !cur_valid_q |-> step_i.group == '0)

endmodule
