// ============================================================================
// frc_median.sv : 3x3 vector median of the refined field
// ============================================================================

`include "frc_assert.svh"

module frc_median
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
    // The median reads the picture size and the kind of frame.
    input frc_cfg_t  cfg_i,
    input logic      frame_start_i,
    input frc_desc_t desc_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic            in_valid_i,
    output logic            in_ready_o,
    input  frc_refine_out_t in_i,

    output logic           out_valid_o,
    input  logic           out_ready_i,
    output frc_vec_group_t out_o
);

  localparam int unsigned NumSlots = MedianSlots;
  localparam int unsigned WordBits = $bits(frc_rvec_t);
  localparam int unsigned RamDepth = MaxGroups;
  localparam int unsigned QueueCountBits = $clog2(QueueDepth + 1);
  localparam int unsigned FlightBits = QueueCountBits + 1;
  localparam int unsigned LineBits = CoordBits + 1;
  localparam int unsigned ColPhaseBits = $clog2(GroupPixels);
  localparam int unsigned BandReach = RefineLanes + 1;
  localparam int unsigned NumRoles = 3;
  localparam int unsigned RoleAbove = 0;
  localparam int unsigned RoleCentre = 1;
  localparam int unsigned RoleBelow = 2;

  typedef logic [SlotBits-1:0] slot_t;
  typedef logic [FlightBits-1:0] flight_t;
  typedef logic [LineBits-1:0] line_t;

  function automatic slot_t slot_step(slot_t slot, slot_t amount);
    logic [SlotBits:0] sum;
    sum = (SlotBits + 1)'(slot) + (SlotBits + 1)'(amount);
    if (sum >= (SlotBits + 1)'(NumSlots)) begin
      sum = sum - (SlotBits + 1)'(NumSlots);
    end
    return slot_t'(sum);
  endfunction

  // ==========================================================================
  // Frame control
  // ==========================================================================
  // The picture size is taken at the frame start and the descriptor, which
  // is valid one cycle later, in the setup cycle after it.
  logic             setup_q;
  logic             active_q;
  frc_coord_t       height_q;
  frc_coord_t       last_col_q;
  frc_coord_t       last_line_q;
  frc_group_index_t last_group_q;
  logic             interp_frame;

  assign interp_frame = desc_i.has_a && desc_i.has_b && !desc_i.copy && (desc_i.k != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_q      <= 1'b0;
      active_q     <= 1'b0;
      height_q     <= '0;
      last_col_q   <= '0;
      last_line_q  <= '0;
      last_group_q <= '0;
    end else if (frame_start_i) begin
      setup_q      <= 1'b1;
      active_q     <= 1'b0;
      height_q     <= cfg_i.height;
      last_col_q   <= cfg_i.width - frc_coord_t'(1);
      last_line_q  <= cfg_i.height - frc_coord_t'(1);
      last_group_q <= GroupIdxBits'((cfg_i.width >> 2) - frc_coord_t'(1));
    end else if (setup_q) begin
      setup_q  <= 1'b0;
      active_q <= interp_frame;
    end
  end

  // ==========================================================================
  // Writer
  // ==========================================================================
  // Band b (lines 4b to 4b + 3) goes to slots (4b + l) mod NumSlots, which
  // held lines 4b + l - NumSlots. Those are free once the reader has reached
  // line 4b + 5 - NumSlots, because output line 4b + 4 - NumSlots is the last
  // to read them.
  frc_coord_t wr_line_q;
  frc_coord_t wr_cols_q;
  slot_t      wr_base_q [RefineLanes];
  line_t      rd_line_q;
  line_t      rd_reach;
  logic       wr_room;
  logic       accept;
  logic       band_end;

  assign rd_reach   = line_t'(rd_line_q) + line_t'(NumSlots);
  assign wr_room    = rd_reach >= line_t'(wr_line_q) + line_t'(BandReach);
  assign in_ready_o = active_q && (wr_line_q < height_q) && wr_room;
  assign accept = in_valid_i && in_ready_o && !frame_start_i;
  assign band_end = wr_cols_q == last_col_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_line_q <= '0;
      wr_cols_q <= '0;
      for (int lane = 0; lane < RefineLanes; lane++) begin
        wr_base_q[lane] <= slot_t'(lane);
      end
    end else if (frame_start_i) begin
      wr_line_q <= '0;
      wr_cols_q <= '0;
      for (int lane = 0; lane < RefineLanes; lane++) begin
        wr_base_q[lane] <= slot_t'(lane);
      end
    end else if (accept) begin
      if (band_end) begin
        wr_cols_q <= '0;
        wr_line_q <= wr_line_q + frc_coord_t'(RefineLanes);
        for (int lane = 0; lane < RefineLanes; lane++) begin
          wr_base_q[lane] <= slot_step(wr_base_q[lane], slot_t'(RefineLanes));
        end
      end else begin
        wr_cols_q <= wr_cols_q + frc_coord_t'(1);
      end
    end
  end

  // Write stage, one column of four lines
  logic                                wr_valid_q;
  logic                                wr_end_q;
  frc_group_index_t                    wr_group_q;
  logic             [ColPhaseBits-1:0] wr_phase_q;
  slot_t                               wr_slot_q     [RefineLanes];
  frc_rvec_t        [ RefineLanes-1:0] wr_data_q;
  frc_coord_t                          ready_lines_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q    <= 1'b0;
      wr_end_q      <= 1'b0;
      ready_lines_q <= '0;
    end else if (frame_start_i) begin
      wr_valid_q    <= 1'b0;
      wr_end_q      <= 1'b0;
      ready_lines_q <= '0;
    end else begin
      wr_valid_q <= accept;
      wr_end_q   <= accept && band_end;
      if (wr_valid_q && wr_end_q) begin
        ready_lines_q <= ready_lines_q + frc_coord_t'(RefineLanes);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      wr_group_q <= GroupIdxBits'(in_i.x >> 2);
      wr_phase_q <= ColPhaseBits'(in_i.x);
      wr_data_q  <= in_i.pix;
      for (int lane = 0; lane < RefineLanes; lane++) begin
        wr_slot_q[lane] <= wr_base_q[lane];
      end
    end
  end

  // ==========================================================================
  // Reader
  // ==========================================================================
  // Output line y reads lines y - 1 to y + 1, clamped to the picture, once
  // line y + 1 is complete. Every step but the first of a frame releases the
  // group before it, and one flush step after the last line releases the
  // last group. A step issues only with room for its group in the queue.
  frc_group_index_t                      rd_group_q;
  line_t                                 rd_need_q;
  slot_t                                 rd_slot_q     [NumRoles];
  logic                                  rd_first_q;
  logic                                  flush_done_q;
  flight_t                               flight_q;
  logic             [QueueCountBits-1:0] queue_count;
  logic                                  queue_ready;
  logic                                  credit;
  logic                                  rd_lines_left;
  logic                                  issue;
  logic                                  flush_issue;
  logic                                  rd_line_end;
  logic                                  push;

  assign credit = flight_t'(queue_count) + flight_q < flight_t'(QueueDepth);
  assign rd_lines_left = rd_line_q < line_t'(height_q);
  assign issue = active_q && !frame_start_i && rd_lines_left && credit &&
      (line_t'(ready_lines_q) > rd_need_q);
  assign flush_issue = active_q && !frame_start_i && !rd_lines_left && !flush_done_q && credit;
  assign rd_line_end = rd_group_q == last_group_q;

  // Line y + 2 of the next output line is clamped to the last line.
  logic  need_clamped;
  line_t next_need;
  slot_t below_step;

  assign need_clamped = rd_need_q + line_t'(1) > line_t'(last_line_q);
  assign next_need    = need_clamped ? line_t'(last_line_q) : rd_need_q + line_t'(1);
  assign below_step   = need_clamped ? slot_t'(1) : slot_t'(2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_line_q    <= '0;
      rd_group_q   <= '0;
      rd_need_q    <= line_t'(1);
      rd_first_q   <= 1'b1;
      flush_done_q <= 1'b0;
      flight_q     <= '0;
      for (int role = 0; role < NumRoles; role++) begin
        rd_slot_q[role] <= '0;
      end
    end else if (frame_start_i) begin
      rd_line_q             <= '0;
      rd_group_q            <= '0;
      rd_need_q             <= line_t'(1);
      rd_first_q            <= 1'b1;
      flush_done_q          <= 1'b0;
      flight_q              <= '0;
      rd_slot_q[RoleAbove]  <= slot_t'(0);
      rd_slot_q[RoleCentre] <= slot_t'(0);
      rd_slot_q[RoleBelow]  <= slot_t'(1);
    end else begin
      flight_q <= flight_q + flight_t'((issue && !rd_first_q) || flush_issue) - flight_t'(push);
      if (flush_issue) begin
        flush_done_q <= 1'b1;
      end
      if (issue) begin
        rd_first_q <= 1'b0;
        if (rd_line_end) begin
          rd_group_q <= '0;
          rd_line_q <= rd_line_q + line_t'(1);
          rd_need_q <= next_need;
          rd_slot_q[RoleAbove] <= rd_slot_q[RoleCentre];
          rd_slot_q[RoleCentre] <= slot_step(rd_slot_q[RoleCentre], slot_t'(1));
          rd_slot_q[RoleBelow] <= slot_step(rd_slot_q[RoleCentre], below_step);
        end else begin
          rd_group_q <= rd_group_q + GroupIdxBits'(1);
        end
      end
    end
  end

  // ==========================================================================
  // Line ring
  // ==========================================================================
  frc_rvec_t [GroupPixels-1:0] ring_data  [NumSlots];
  logic      [   NumSlots-1:0] slot_read;
  logic      [   NumSlots-1:0] slot_write;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_slot
    logic      [RefineLanes-1:0] lane_hit;
    frc_rvec_t                   lane_data;

    always_comb begin
      lane_data = '0;
      for (int lane = 0; lane < RefineLanes; lane++) begin
        lane_hit[lane] = wr_slot_q[lane] == slot_t'(slot);
        if (lane_hit[lane]) begin
          lane_data = lane_data | wr_data_q[lane];
        end
      end
    end

    assign slot_write[slot] = wr_valid_q && (lane_hit != '0);
    assign slot_read[slot] = issue && ((rd_slot_q[RoleAbove] == slot_t'(slot)) ||
        (rd_slot_q[RoleCentre] == slot_t'(slot)) || (rd_slot_q[RoleBelow] == slot_t'(slot)));

    for (genvar phase = 0; phase < GroupPixels; phase++) begin : gen_phase
      logic                    write;
      logic [GroupIdxBits-1:0] addr;

      assign write = slot_write[slot] && (wr_phase_q == ColPhaseBits'(phase));
      assign addr  = write ? wr_group_q : rd_group_q;

      frc_ram_1p #(
          .Width(WordBits),
          .Depth(RamDepth)
      ) u_ram (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .req_i  (write || slot_read[slot]),
          .we_i   (write),
          .addr_i (addr),
          .wdata_i(lane_data),
          .rdata_o(ring_data[slot][phase])
      );
    end
  end

  // ==========================================================================
  // Read stage and step assembly
  // ==========================================================================
  logic             s1_valid_q;
  logic             s1_flush_q;
  frc_coord_t       s1_y_q;
  frc_group_index_t s1_group_q;
  logic             s1_last_q;
  slot_t            s1_slot_q  [NumRoles];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_flush_q <= 1'b0;
    end else if (frame_start_i) begin
      s1_valid_q <= 1'b0;
      s1_flush_q <= 1'b0;
    end else begin
      s1_valid_q <= issue || flush_issue;
      s1_flush_q <= flush_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      s1_y_q     <= frc_coord_t'(rd_line_q);
      s1_group_q <= rd_group_q;
      s1_last_q  <= rd_line_end;
      for (int role = 0; role < NumRoles; role++) begin
        s1_slot_q[role] <= rd_slot_q[role];
      end
    end
  end

  logic          s2_valid_q;
  logic          s2_flush_q;
  frc_vec_step_t s2_step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_flush_q <= 1'b0;
    end else if (frame_start_i) begin
      s2_valid_q <= 1'b0;
      s2_flush_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_flush_q <= s1_flush_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q && !s1_flush_q) begin
      s2_step_q.y     <= s1_y_q;
      s2_step_q.group <= s1_group_q;
      s2_step_q.last  <= s1_last_q;
      for (int pixel = 0; pixel < GroupPixels; pixel++) begin
        s2_step_q.above[pixel]         <= ring_data[s1_slot_q[RoleAbove]][pixel].vec;
        s2_step_q.centre[pixel]        <= ring_data[s1_slot_q[RoleCentre]][pixel].vec;
        s2_step_q.below[pixel]         <= ring_data[s1_slot_q[RoleBelow]][pixel].vec;
        s2_step_q.info[pixel].bme      <= ring_data[s1_slot_q[RoleCentre]][pixel].bme;
        s2_step_q.info[pixel].reliable <= ring_data[s1_slot_q[RoleCentre]][pixel].reliable;
      end
    end
  end

  // ==========================================================================
  // Window, filter and output queue
  // ==========================================================================
  logic           nb_valid;
  frc_nbhd_t      nb;
  frc_vec_group_t filtered;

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

  frc_median_filter u_filter (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (frame_start_i),
      .nb_valid_i (nb_valid),
      .nb_i       (nb),
      .out_valid_o(push),
      .out_o      (filtered)
  );

  frc_fifo #(
      .Width($bits(frc_vec_group_t)),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (frame_start_i),
      .in_valid_i (push),
      .in_ready_o (queue_ready),
      .in_data_i  (filtered),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_o),
      .count_o    (queue_count)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
  logic out_wait;

  assign out_wait = out_valid_o && !out_ready_i && !frame_start_i;

  `FRC_ASSERT(InBand, accept |-> in_i.y == wr_line_q)
  `FRC_ASSERT(InColumn, accept |-> in_i.x <= last_col_q)
  `FRC_ASSERT(SlotOneSide, (slot_read & slot_write) == '0)
  // Credits reserve room before a group enters the pipeline.
  `FRC_ASSERT(QueueRoom, push |-> queue_ready)
  `FRC_ASSERT(FlightBound, 32'(flight_q) + 32'(queue_count) <= QueueDepth)
  `FRC_ASSERT(ReadyLinesBound, ready_lines_q <= height_q)
  `FRC_ASSERT(OutHeld, out_wait |=> out_valid_o && $stable(out_o))
  `FRC_ASSERT_KNOWN(OutValidKnown, out_valid_o)
  `FRC_ASSERT_KNOWN(InReadyKnown, in_ready_o)
  `FRC_COVER(WriterWaits, in_valid_i && active_q && !wr_room)

endmodule
