// ============================================================================
// frc_outbuf.sv : output line buffer, six tagged line slots
// ============================================================================

`include "frc_assert.svh"

module frc_outbuf
  import frc_pkg::*;
  import frc_interp_pkg::*;
#(
    parameter int unsigned WrDepth   = 12,
    parameter int unsigned HoleDepth = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // frame
    input logic           begin_i,
    input logic           discard_i,
    input frc_group_idx_t line_groups_i,

    // interpolated groups in raster order
    input  logic              in_valid_i,
    input  frc_interp_group_t in_i,
    output logic              in_credit_o,
    output frc_raster_pos_t   write_pos_o,

    // rescue groups and finished rows
    input frc_rescue_wr_t  [BeatGroups-1:0] rescue_wr_i,
    input frc_rescue_row_t                  rescue_row_i,

    // drain
    input  frc_raster_pos_t                drain_pos_i,
    input  frc_slot_t                      drain_slot_i,
    input  logic                           drain_commit_i,
    input  logic                           drain_line_done_i,
    input  logic                           rd_en_i,
    input  frc_buf_addr_t   [NumBanks-1:0] rd_addr_i,
    output frc_buf_entry_t  [NumBanks-1:0] rd_entry_o,
    input  frc_slot_t                      flag_slot_i,
    input  frc_seg_t                       flag_seg_i,
    output logic                           norm_flag_o,
    output logic                           hole_flag_o,
    output frc_bank_wr_t    [NumBanks-1:0] bank_wr_o,
    output frc_flag_set_t                  norm_set_o,
    output frc_flag_set_t                  hole_set_o,

    // segments left with holes
    output logic          hole_valid_o,
    input  logic          hole_ready_i,
    output frc_hole_req_t hole_o,

    output logic late_write_o,
    output logic group_done_o,
    output logic idle_o
);

  // ==========================================================================
  // Write queue
  // ==========================================================================
  logic              head_valid;
  logic              head_pop;
  frc_interp_group_t head;
  logic              queue_ready;

  frc_fifo #(
      .Width($bits(frc_interp_group_t)),
      .Depth(WrDepth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (queue_ready),
      .in_data_i  (in_i),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      /* verilator lint_off PINCONNECTEMPTY */
      // Credits bound the occupancy, so the level is not needed.
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign in_credit_o = head_pop;

  // ==========================================================================
  // Write position
  // ==========================================================================
  frc_line_t      line_q;
  frc_group_idx_t group_q;
  frc_slot_t      slot_q;
  frc_seg_t       seg;
  frc_bank_t      bank;

  assign seg         = frc_seg_t'(group_q >> BankBits);
  assign bank        = group_q[BankBits-1:0];
  assign write_pos_o = '{line: line_q, group: group_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q  <= '0;
      group_q <= '0;
      slot_q  <= '0;
    end else if (begin_i) begin
      line_q  <= '0;
      group_q <= '0;
      slot_q  <= '0;
    end else if (head_pop) begin
      if (group_q == line_groups_i - frc_group_idx_t'(1)) begin
        group_q <= '0;
        line_q  <= line_q + frc_line_t'(1);
        slot_q  <= frc_slot_add(slot_q, SlotBits'(1));
      end else begin
        group_q <= group_q + frc_group_idx_t'(1);
      end
    end
  end

  // ==========================================================================
  // Flags
  // ==========================================================================
  // A set flag of a segment means its rescue row arrived whole. The normal
  // flag covers groups the interpolator had not reached, the hole flag covers
  // the holes it left.
  logic [NumSlots-1:0][MaxSegs-1:0] norm_q;
  logic [NumSlots-1:0][MaxSegs-1:0] hole_q;
  logic                             row_set;

  assign row_set = rescue_row_i.valid && !discard_i && (rescue_row_i.line >= drain_pos_i.line);
  assign norm_set_o = '{
          en: row_set && !rescue_row_i.hole_mode,
          slot: rescue_row_i.slot,
          seg: rescue_row_i.seg
      };
  assign hole_set_o = '{
          en: row_set && rescue_row_i.hole_mode,
          slot: rescue_row_i.slot,
          seg: rescue_row_i.seg
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      norm_q <= '0;
      hole_q <= '0;
    end else if (begin_i) begin
      norm_q <= '0;
      hole_q <= '0;
    end else begin
      if (norm_set_o.en) begin
        norm_q[norm_set_o.slot][norm_set_o.seg] <= 1'b1;
      end
      if (hole_set_o.en) begin
        hole_q[hole_set_o.slot][hole_set_o.seg] <= 1'b1;
      end
      if (drain_line_done_i) begin
        norm_q[drain_slot_i] <= '0;
        hole_q[drain_slot_i] <= '0;
      end
    end
  end

  assign norm_flag_o = norm_q[flag_slot_i][flag_seg_i];
  assign hole_flag_o = hole_q[flag_slot_i][flag_seg_i];

  // ==========================================================================
  // Rescue writes
  // ==========================================================================
  // Rescue data of a normal read goes only to groups the interpolator has
  // not reached yet, and that of a hole read only to the holes it names.
  // Rescue writes take their banks first in a cycle.
  logic [BeatGroups-1:0] rescue_ok;
  logic [  NumBanks-1:0] bank_busy;

  always_comb begin
    frc_raster_pos_t target;
    bank_busy = '0;
    for (int slot = 0; slot < BeatGroups; slot++) begin
      target = '{
          line: rescue_wr_i[slot].line,
          group: frc_group_idx_t'({rescue_wr_i[slot].seg, rescue_wr_i[slot].bank})
      };
      rescue_ok[slot] = rescue_wr_i[slot].valid && !discard_i &&
          (rescue_wr_i[slot].line >= drain_pos_i.line) &&
          (rescue_wr_i[slot].hole_mode ? rescue_wr_i[slot].hole_pick :
                                         !frc_pos_before(target, write_pos_o));
      if (rescue_ok[slot]) begin
        bank_busy[rescue_wr_i[slot].bank] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Interpolator writes
  // ==========================================================================
  // A group of a line the drain has left is dropped, and so is a skipped
  // group. A hole is not written over a segment whose rescue row has already
  // landed.
  logic      late_line;
  logic      write_en;
  logic      skip_hole;

  // The rescue flag of the write segment is looked up a cycle ahead for the
  // segment in use and the one after it. A flag set in that cycle is missed,
  // which only costs a hole read.
  logic      seg_flag_q;
  logic      next_flag_q;
  logic      moved_q;
  logic      seg_flag;
  frc_slot_t next_slot;
  frc_seg_t  next_seg;
  logic      last_seg;

  assign last_seg  = group_q >= line_groups_i - frc_group_idx_t'(SegGroups);
  assign next_slot = last_seg ? frc_slot_add(slot_q, SlotBits'(1)) : slot_q;
  assign next_seg  = last_seg ? '0 : seg + frc_seg_t'(1);
  assign seg_flag  = moved_q ? next_flag_q : seg_flag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_flag_q  <= 1'b0;
      next_flag_q <= 1'b0;
      moved_q     <= 1'b0;
    end else begin
      seg_flag_q  <= norm_q[slot_q][seg];
      next_flag_q <= norm_q[next_slot][next_seg];
      moved_q     <= head_pop && (bank == frc_bank_t'(NumBanks - 1));
    end
  end

  assign late_line = line_q < drain_pos_i.line;
  assign skip_hole = head.hole && seg_flag;
  assign head_pop  = head_valid && (discard_i || late_line || head.skip || !bank_busy[bank]);
  assign write_en  = head_pop && !discard_i && !late_line && !head.skip && !skip_hole;

  // ==========================================================================
  // Banks
  // ==========================================================================
  frc_bank_wr_t [NumBanks-1:0] bank_wr;

  always_comb begin
    for (int target = 0; target < NumBanks; target++) begin
      bank_wr[target] = '0;
      if (write_en && (bank == frc_bank_t'(target))) begin
        bank_wr[target].en    = 1'b1;
        bank_wr[target].addr  = frc_buf_addr(slot_q, seg);
        bank_wr[target].entry = '{kind: head.hole ? FRC_GK_HOLE : FRC_GK_INTERP, pix: head.pix};
      end
      for (int slot = 0; slot < BeatGroups; slot++) begin
        if (rescue_ok[slot] && (rescue_wr_i[slot].bank == frc_bank_t'(target))) begin
          bank_wr[target].en = 1'b1;
          bank_wr[target].addr = frc_buf_addr(rescue_wr_i[slot].slot, rescue_wr_i[slot].seg);
          bank_wr[target].entry = '{
              kind: rescue_wr_i[slot].hole_mode ? FRC_GK_HOLE : FRC_GK_COSITED,
              pix: rescue_wr_i[slot].pix
          };
        end
      end
    end
  end

  assign bank_wr_o = bank_wr;

  for (genvar target = 0; target < NumBanks; target++) begin : gen_bank
    frc_ram_1r1w #(
        .Width($bits(frc_buf_entry_t)),
        .Depth(BufDepth)
    ) u_ram (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .wr_en_i  (bank_wr[target].en),
        .wr_addr_i(bank_wr[target].addr),
        .wr_data_i(bank_wr[target].entry),
        .rd_en_i  (rd_en_i),
        .rd_addr_i(rd_addr_i[target]),
        .rd_data_o(rd_entry_o[target])
    );
  end

  // ==========================================================================
  // Holes
  // ==========================================================================
  // A segment with holes is handed to the rescue reader once the interpolator
  // has passed it. The request is dropped when the queue is full, and its
  // holes then drain as empty groups.
  frc_seg_mask_t hole_mask_q;
  frc_seg_mask_t hole_mask;
  logic          hole_push;
  logic          hole_room;
  frc_hole_req_t hole_req;

  assign hole_req = '{line: line_q, slot: slot_q, seg: seg, mask: hole_mask};

  always_comb begin
    hole_mask = hole_mask_q;
    if (write_en && head.hole) begin
      hole_mask[bank] = 1'b1;
    end
  end

  assign hole_push = head_pop && !discard_i && !late_line && (bank == frc_bank_t'(NumBanks - 1)) &&
      (hole_mask != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hole_mask_q <= '0;
    end else if (begin_i || (head_pop && (bank == frc_bank_t'(NumBanks - 1)))) begin
      hole_mask_q <= '0;
    end else if (head_pop) begin
      hole_mask_q <= hole_mask;
    end
  end

  frc_fifo #(
      .Width($bits(frc_hole_req_t)),
      .Depth(HoleDepth)
  ) u_holes (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (hole_push),
      .in_ready_o (hole_room),
      .in_data_i  (hole_req),
      .out_valid_o(hole_valid_o),
      .out_ready_i(hole_ready_i),
      .out_data_o (hole_o),
      /* verilator lint_off PINCONNECTEMPTY */
      // A full queue drops the request, so the level is not needed.
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ==========================================================================
  // Events
  // ==========================================================================
  // A group that the drain sent before or in the cycle of its write is late.
  // The comparison is made a cycle later from registered copies.
  logic            check_q;
  frc_raster_pos_t check_pos_q;
  frc_raster_pos_t check_drain_q;
  logic            check_commit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q <= 1'b0;
    end else begin
      check_q <= head_pop && !discard_i && !head.skip;
    end
  end

  always_ff @(posedge clk_i) begin
    check_pos_q    <= write_pos_o;
    check_drain_q  <= drain_pos_i;
    check_commit_q <= drain_commit_i;
  end

  assign late_write_o = check_q && (frc_pos_before(
      check_pos_q, check_drain_q
  ) || ((check_pos_q == check_drain_q) && check_commit_q));
  assign group_done_o = head_pop && !discard_i && !head.skip;
  assign idle_o = !head_valid;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  // Each slot carries the line it holds, for the checks below only.
  frc_line_t slot_line_q[NumSlots];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        slot_line_q[slot] <= frc_line_t'(slot);
      end
    end else if (begin_i) begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        slot_line_q[slot] <= frc_line_t'(slot);
      end
    end else if (drain_line_done_i) begin
      slot_line_q[drain_slot_i] <= slot_line_q[drain_slot_i] + frc_line_t'(NumSlots);
    end
  end

  `FRC_ASSERT(QueueRoom, in_valid_i |-> queue_ready)
  `FRC_ASSERT(DrainSlotTag, slot_line_q[drain_slot_i] == drain_pos_i.line)
  `FRC_ASSERT(SkipBehindDrain, head_pop && !discard_i && head.skip |-> frc_pos_before(write_pos_o,
                                                                                      drain_pos_i))
  `FRC_ASSERT(WriteSlotTag, write_en |-> slot_line_q[slot_q] == line_q)
  logic in_lead;

  assign in_lead = (line_q >= drain_pos_i.line) &&
      (line_q < drain_pos_i.line + frc_line_t'(NumSlots));

  `FRC_ASSERT(WriteInLead, write_en |-> in_lead)
  `FRC_COVER(HoleQueueFull, hole_push && !hole_room)

  for (genvar slot = 0; slot < BeatGroups; slot++) begin : gen_rescue_check
    `FRC_ASSERT(RescueSlotTag,
                rescue_ok[slot] |-> slot_line_q[rescue_wr_i[slot].slot] == rescue_wr_i[slot].line)
    `FRC_ASSERT(
        RescueInLead,
        rescue_ok[slot] |-> rescue_wr_i[slot].line < drain_pos_i.line + frc_line_t'(NumSlots))
    for (genvar other = slot + 1; other < BeatGroups; other++) begin : gen_pair
      `FRC_ASSERT(RescueBanksDiffer,
                  rescue_wr_i[slot].valid && rescue_wr_i[other].valid |->
          rescue_wr_i[slot].bank != rescue_wr_i[other].bank)
    end
  end

  `FRC_ASSERT(RowSlotTag, row_set |-> slot_line_q[rescue_row_i.slot] == rescue_row_i.line)
  `FRC_COVER(RescueBlocksWrite, head_valid && !late_line && bank_busy[bank])
  `FRC_COVER(HoleSkipped, head_pop && skip_hole)

endmodule
