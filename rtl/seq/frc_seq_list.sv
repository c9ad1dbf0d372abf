// ============================================================================
// frc_seq_list.sv : listed source frames in time order
// ============================================================================

`include "frc_assert.svh"

module frc_seq_list
  import frc_pkg::*;
  import frc_seq_pkg::*;
(
    input  logic                           clk_i,
    // Assertions sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                           append_i,
    input  frc_source_t                    append_src_i,
    input  logic                           trim_i,
    input  logic        [SeqCountBits-1:0] trim_count_i,
    input  logic                           flush_i,
    output logic        [  SeqPosBits-1:0] head_o,
    output logic        [SeqCountBits-1:0] count_o,
    output logic                           full_o,
    output frc_source_t [    SeqSlots-1:0] entries_o,
    output logic                           unlist_valid_o,
    output logic        [  MaxBuffers-1:0] unlist_mask_o
);

  typedef logic [SeqPosBits-1:0] pos_t;
  typedef logic [SeqCountBits-1:0] count_t;

  // Slots form a ring from head_q, so a trim only moves the head.
  frc_source_t [  SeqSlots-1:0] entries_q;
  pos_t                         head_q;
  pos_t                         head_d;
  count_t                       count_q;
  count_t                       count_d;
  logic                         unlist_valid_q;
  logic                         unlist_valid_d;
  logic        [MaxBuffers-1:0] unlist_mask_q;
  logic        [MaxBuffers-1:0] unlist_mask_d;

  // ==========================================================================
  // Removal
  // ==========================================================================
  count_t                       removed_count;
  pos_t                         tail;

  assign removed_count = flush_i ? count_q : (trim_i ? trim_count_i : '0);
  assign tail          = head_q + pos_t'(count_q);

  always_comb begin
    unlist_mask_d = '0;
    for (int slot = 0; slot < SeqSlots; slot++) begin
      pos_t rel;
      rel = pos_t'(slot) - head_q;
      if (count_t'(rel) < removed_count) begin
        unlist_mask_d = unlist_mask_d | (MaxBuffers'(1) << entries_q[slot].buf_idx);
      end
    end
  end

  assign unlist_valid_d = removed_count != '0;

  // ==========================================================================
  // Pointers
  // ==========================================================================
  always_comb begin
    head_d  = head_q + pos_t'(removed_count);
    count_d = count_q - removed_count + count_t'(append_i && !flush_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q         <= '0;
      count_q        <= '0;
      unlist_valid_q <= 1'b0;
      unlist_mask_q  <= '0;
    end else begin
      head_q         <= head_d;
      count_q        <= count_d;
      unlist_valid_q <= unlist_valid_d;
      unlist_mask_q  <= unlist_mask_d;
    end
  end

  // Entries are data only, qualified by head and count.
  always_ff @(posedge clk_i) begin
    if (append_i && !flush_i) begin
      entries_q[tail] <= append_src_i;
    end
  end

  assign head_o         = head_q;
  assign count_o        = count_q;
  assign full_o         = count_q == count_t'(SeqSlots);
  assign entries_o      = entries_q;
  assign unlist_valid_o = unlist_valid_q;
  assign unlist_mask_o  = unlist_mask_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifdef FRC_ASSERT_ON
  frc_time_t     last_stamp;
  frc_frame_no_t last_frame_no;
  assign last_stamp    = entries_q[tail-pos_t'(1)].stamp;
  assign last_frame_no = entries_q[tail-pos_t'(1)].frame_no;
`endif

  `FRC_ASSERT(CountBound, count_q <= count_t'(SeqSlots))
  `FRC_ASSERT(AppendNotFull, append_i |-> !full_o || flush_i)
  `FRC_ASSERT(TrimBound, trim_i |-> trim_count_i < count_q)
  `FRC_ASSERT(TrimNotFlush, trim_i |-> !flush_i)
  `FRC_ASSERT(AppendInTimeOrder, append_i && !flush_i && count_q != '0 |-> $signed
                                 (append_src_i.stamp - last_stamp) > 0)
  `FRC_ASSERT(AppendInFrameOrder, append_i && !flush_i && count_q != '0 |-> $signed
                                  (append_src_i.frame_no - last_frame_no) > 0)
  `FRC_COVER(Full, full_o)
  `FRC_COVER(Wrapped, count_q != '0 && head_q > tail)

endmodule
