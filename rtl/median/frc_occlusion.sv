// ============================================================================
// frc_occlusion.sv : fetch mode and fade from the filtered field
// ============================================================================

`include "frc_assert.svh"

module frc_occlusion
  import frc_pkg::*;
  import frc_reg_pkg::*;
  import frc_median_pkg::*;
(
    input logic clk_i,
    // Assertions sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    /* verilator lint_off UNUSEDSIGNAL */
    // The unit reads the picture size, the occlusion and fade settings and
    // the kind of frame.
    input frc_cfg_t  cfg_i,
    input logic      frame_start_i,
    input frc_desc_t desc_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic           in_valid_i,
    output logic           in_ready_o,
    input  frc_vec_group_t in_i,

    output logic              motion_valid_o,
    input  logic              motion_ready_i,
    output frc_group_motion_t motion_o,

    output frc_events_t events_o
);

  localparam int unsigned RamDepth = MaxGroups;
  localparam int unsigned QueueCountBits = $clog2(QueueDepth + 1);
  localparam int unsigned FlightBits = QueueCountBits + 1;
  localparam int unsigned LineBits = CoordBits + 1;

  typedef logic [FlightBits-1:0] flight_t;
  typedef logic [LineBits-1:0] line_t;
  typedef frc_rvec_t [GroupPixels-1:0] centre_word_t;
  typedef frc_vec_t [GroupPixels-1:0] above_word_t;

  typedef struct packed {
    above_word_t  above;
    centre_word_t centre;
  } line_word_t;

  // ==========================================================================
  // Frame control
  // ==========================================================================
  logic             setup_q;
  logic             active_q;
  line_t            height_q;
  frc_group_index_t last_group_q;
  frc_occ_cfg_t     occ_q;
  logic             interp_frame;

  assign interp_frame = desc_i.has_a && desc_i.has_b && !desc_i.copy && (desc_i.k != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_q      <= 1'b0;
      active_q     <= 1'b0;
      height_q     <= '0;
      last_group_q <= '0;
      occ_q        <= '0;
    end else if (frame_start_i) begin
      setup_q      <= 1'b1;
      active_q     <= 1'b0;
      height_q     <= line_t'(cfg_i.height);
      last_group_q <= GroupIdxBits'((cfg_i.width >> 2) - frc_coord_t'(1));
      occ_q        <= cfg_i.occ;
    end else if (setup_q) begin
      setup_q  <= 1'b0;
      active_q <= interp_frame;
    end
  end

  // ==========================================================================
  // Line sequence
  // ==========================================================================
  // Input line r completes output line r - 1. After the last input line,
  // one line of steps without input completes the last output line, and a
  // flush step releases its last group. Input line 0 is only stored.
  line_t                                 line_q;
  frc_group_index_t                      group_q;
  logic                                  first_q;
  flight_t                               flight_q;
  logic             [QueueCountBits-1:0] queue_count;
  logic                                  queue_ready;
  logic                                  credit;
  logic                                  input_phase;
  logic                                  fill_phase;
  logic                                  flush_phase;
  logic                                  accept;
  logic                                  fill;
  logic                                  flush;
  logic                                  step;
  logic                                  line_end;
  logic                                  push;

  assign credit      = flight_t'(queue_count) + flight_q < flight_t'(QueueDepth);
  assign input_phase = line_q < height_q;
  assign fill_phase  = line_q == height_q;
  assign flush_phase = line_q == height_q + line_t'(1);
  assign in_ready_o  = active_q && input_phase && credit;
  assign accept      = in_valid_i && in_ready_o && !frame_start_i;
  assign fill        = active_q && !frame_start_i && fill_phase && credit;
  assign flush       = active_q && !frame_start_i && flush_phase && credit;
  assign step        = (accept && (line_q != '0)) || fill || flush;
  assign line_end    = group_q == last_group_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q   <= '0;
      group_q  <= '0;
      first_q  <= 1'b1;
      flight_q <= '0;
    end else if (frame_start_i) begin
      line_q   <= '0;
      group_q  <= '0;
      first_q  <= 1'b1;
      flight_q <= '0;
    end else begin
      flight_q <= flight_q + flight_t'(step && !first_q) - flight_t'(push);
      if (step) begin
        first_q <= 1'b0;
      end
      if (flush) begin
        line_q <= line_q + line_t'(1);
      end else if (accept || fill) begin
        if (line_end) begin
          group_q <= '0;
          line_q  <= line_q + line_t'(1);
        end else begin
          group_q <= group_q + GroupIdxBits'(1);
        end
      end
    end
  end

  // ==========================================================================
  // Line buffers
  // ==========================================================================
  // The centre buffer holds line r - 1 with residuals and the above buffer
  // the vectors of line r - 2. Each group is read when line r reaches it and
  // rewritten two cycles later, long before the next line reads it again.
  // Both share one word so that they fill whole macro columns. The above
  // half is also written on line 0, because line 1 reads the centre in its
  // place and rewrites it before line 2 reads it.
  line_word_t       line_wr;
  line_word_t       line_rd;
  centre_word_t     centre_rd;
  above_word_t      above_rd;
  logic             wr_valid_q;
  frc_group_index_t wr_group_q;
  centre_word_t     wr_centre_q;
  above_word_t      wr_above_data_q;

  frc_ram_1r1w #(
      .Width($bits(line_word_t)),
      .Depth(RamDepth)
  ) u_line_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (wr_valid_q),
      .wr_addr_i(wr_group_q),
      .wr_data_i(line_wr),
      .rd_en_i  (accept || fill),
      .rd_addr_i(group_q),
      .rd_data_o(line_rd)
  );

  assign line_wr   = '{above: wr_above_data_q, centre: wr_centre_q};
  assign centre_rd = line_rd.centre;
  assign above_rd  = line_rd.above;

  // ==========================================================================
  // Read stage and step assembly
  // ==========================================================================
  logic             s1_step_q;
  logic             s1_write_q;
  logic             s1_fill_q;
  logic             s1_flush_q;
  logic             s1_top_q;
  frc_coord_t       s1_y_q;
  frc_group_index_t s1_group_q;
  logic             s1_last_q;
  centre_word_t     s1_in_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_step_q  <= 1'b0;
      s1_write_q <= 1'b0;
      s1_fill_q  <= 1'b0;
      s1_flush_q <= 1'b0;
    end else if (frame_start_i) begin
      s1_step_q  <= 1'b0;
      s1_write_q <= 1'b0;
      s1_fill_q  <= 1'b0;
      s1_flush_q <= 1'b0;
    end else begin
      s1_step_q  <= step;
      s1_write_q <= accept;
      s1_fill_q  <= fill;
      s1_flush_q <= flush;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept || fill) begin
      s1_top_q   <= line_q == line_t'(1);
      s1_y_q     <= frc_coord_t'(line_q - line_t'(1));
      s1_group_q <= group_q;
      s1_last_q  <= line_end;
      s1_in_q    <= in_i.pix;
    end
  end

  logic          s2_valid_q;
  logic          s2_flush_q;
  frc_vec_step_t s2_step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_flush_q <= 1'b0;
      wr_valid_q <= 1'b0;
    end else if (frame_start_i) begin
      s2_valid_q <= 1'b0;
      s2_flush_q <= 1'b0;
      wr_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_step_q;
      s2_flush_q <= s1_flush_q;
      wr_valid_q <= s1_write_q;
    end
  end

  // Line -1 and line HEIGHT repeat the edge lines.
  always_ff @(posedge clk_i) begin
    if (s1_step_q && !s1_flush_q) begin
      s2_step_q.y     <= s1_y_q;
      s2_step_q.group <= s1_group_q;
      s2_step_q.last  <= s1_last_q;
      for (int pixel = 0; pixel < GroupPixels; pixel++) begin
        s2_step_q.above[pixel]         <= s1_top_q ? centre_rd[pixel].vec : above_rd[pixel];
        s2_step_q.centre[pixel]        <= centre_rd[pixel].vec;
        s2_step_q.below[pixel]         <= s1_fill_q ? centre_rd[pixel].vec : s1_in_q[pixel].vec;
        s2_step_q.info[pixel].bme      <= centre_rd[pixel].bme;
        s2_step_q.info[pixel].reliable <= centre_rd[pixel].reliable;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_write_q) begin
      wr_group_q  <= s1_group_q;
      wr_centre_q <= s1_in_q;
      for (int pixel = 0; pixel < GroupPixels; pixel++) begin
        wr_above_data_q[pixel] <= centre_rd[pixel].vec;
      end
    end
  end

  // ==========================================================================
  // Window, decision and output queue
  // ==========================================================================
  logic              nb_valid;
  frc_nbhd_t         nb;
  frc_group_motion_t decided;

  frc_vec_window u_window (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (frame_start_i),
      .step_valid_i(s2_valid_q),
      .step_flush_i(s2_flush_q),
      .step_i      (s2_step_q),
      .nb_valid_o  (nb_valid),
      .nb_o        (nb)
  );

  frc_occ_decide u_decide (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (frame_start_i),
      .occ_i      (occ_q),
      .nb_valid_i (nb_valid),
      .nb_i       (nb),
      .out_valid_o(push),
      .out_o      (decided)
  );

  frc_fifo #(
      .Width($bits(frc_group_motion_t)),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (frame_start_i),
      .in_valid_i (push),
      .in_ready_o (queue_ready),
      .in_data_i  (decided),
      .out_valid_o(motion_valid_o),
      .out_ready_i(motion_ready_i),
      .out_data_o (motion_o),
      .count_o    (queue_count)
  );

  // ==========================================================================
  // Events
  // ==========================================================================
  // Pixels are counted as the interpolator takes them.
  logic        [EventIncBits-1:0] prev_count;
  logic        [EventIncBits-1:0] next_count;
  logic        [EventIncBits-1:0] fade_count;
  logic                           taken;
  frc_events_t                    events_q;

  assign taken = motion_valid_o && motion_ready_i;

  always_comb begin
    prev_count = '0;
    next_count = '0;
    fade_count = '0;
    for (int pixel = 0; pixel < GroupPixels; pixel++) begin
      prev_count += EventIncBits'(motion_o[pixel].fetch == FRC_FETCH_PREV);
      next_count += EventIncBits'(motion_o[pixel].fetch == FRC_FETCH_NEXT);
      fade_count += EventIncBits'(motion_o[pixel].fade != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
    end else begin
      events_q                  <= '0;
      events_q[FRC_EV_OCC_PREV] <= taken ? prev_count : '0;
      events_q[FRC_EV_OCC_NEXT] <= taken ? next_count : '0;
      events_q[FRC_EV_FADE]     <= taken ? fade_count : '0;
    end
  end

  assign events_o = events_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  logic motion_wait;

  assign motion_wait = motion_valid_o && !motion_ready_i && !frame_start_i;

  `FRC_ASSERT(InLine, accept |-> line_t'(in_i.y) == line_q)
  `FRC_ASSERT(InGroup, accept |-> in_i.x == frc_coord_t'({group_q, 2'b00}))
  // Credits reserve room before a group enters the pipeline.
  `FRC_ASSERT(QueueRoom, push |-> queue_ready)
  `FRC_ASSERT(FlightBound, 32'(flight_q) + 32'(queue_count) <= QueueDepth)
  `FRC_ASSERT(WriteAhead, wr_valid_q && (accept || fill) |-> wr_group_q != group_q)
  `FRC_ASSERT(MotionHeld, motion_wait |=> motion_valid_o && $stable(motion_o))
  `FRC_ASSERT_KNOWN(MotionValidKnown, motion_valid_o)
  `FRC_ASSERT_KNOWN(InReadyKnown, in_ready_o)
  `FRC_ASSERT(LineBound, line_q <= height_q + line_t'(2))

endmodule
