// ============================================================================
// frc_coarse_fill.sv : search line reads ahead of the block rows
// ============================================================================

`include "frc_assert.svh"

module frc_coarse_fill
  import frc_pkg::*;
  import frc_mem_pkg::*;
  import frc_coarse_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // field
    input logic                        start_i,
    input logic                        run_i,
    input frc_qline_t                  qh_i,
    input frc_brow_t                   bh_i,
    input logic       [AxiLenBits-1:0] len_i,
    input logic       [ PageBits+17:0] page_a_i,
    input logic       [ PageBits+17:0] page_b_i,

    // block rows of the search, the one in use and the one wanted next
    input  frc_seq_t seq_i,
    input  frc_seq_t want_i,
    output logic     ready_o,

    // memory reads, tags 0 to LineTags - 1
    output logic         req_valid_o,
    input  logic         req_take_i,
    output frc_mem_req_t req_o,
    input  logic         rsp_valid_i,
    input  frc_rd_rsp_t  rsp_i,

    // line beats to the stores
    output logic      wr_a_o,
    output logic      wr_b_o,
    output frc_slot_t wr_slot_o,
    output frc_beat_t wr_beat_o,
    output frc_data_t wr_data_o,

    output frc_line_mask_t bad_a_o,
    output frc_line_mask_t bad_b_o,
    output logic           idle_o,
    output logic           rresp_err_o
);

  localparam int unsigned TagIdxBits = $clog2(LineTags);

  typedef logic [TagIdxBits-1:0] tag_idx_t;

  function automatic frc_slot_t line_slot(frc_qpos_t line);
    logic [8:0] group;
    group = 9'(line >>> 2);
    return {frc_mod17(group), line[1:0]};
  endfunction

  // ==========================================================================
  // Block row of the search
  // ==========================================================================
  function automatic frc_brow_t seq_row(frc_seq_t seq, frc_brow_t rows);
    if (seq >= frc_seq_t'(rows)) begin
      return frc_brow_t'((frc_seq_t'(rows) << 1) - seq - 1'b1);
    end
    return frc_brow_t'(seq);
  endfunction

  // Lines from row_top to row_low serve a block row.
  logic      pass2;
  frc_brow_t row;
  frc_brow_t want_row;
  frc_qpos_t row_top;
  frc_qpos_t row_low;
  frc_qpos_t want_top;
  frc_qpos_t want_low;
  frc_qpos_t last_line;

  assign pass2     = want_i >= frc_seq_t'(bh_i);
  assign row       = seq_row(seq_i, bh_i);
  assign want_row  = seq_row(want_i, bh_i);
  assign row_top   = frc_qpos_t'({row, 2'b00}) - frc_qpos_t'(ReachUp);
  assign row_low   = frc_qpos_t'({row, 2'b00}) + frc_qpos_t'(ReachDown);
  assign want_top  = frc_qpos_t'({want_row, 2'b00}) - frc_qpos_t'(ReachUp);
  assign want_low  = frc_qpos_t'({want_row, 2'b00}) + frc_qpos_t'(ReachDown);
  assign last_line = frc_qpos_t'(qh_i) - frc_qpos_t'(1);

  // ==========================================================================
  // Request order
  // ==========================================================================
  // Pass 1 reads lines downwards from 0, A before B. Pass 2 finds the last
  // 68 lines in place and reads upwards from the line above them.
  logic      down_q;
  frc_qpos_t line_q;
  logic      side_q;
  frc_qpos_t arrived_q;
  logic      allowed;
  logic      pass1_done;
  logic      turn;

  assign pass1_done = down_q && line_q > last_line && arrived_q > last_line;
  assign turn       = pass1_done && pass2;

  always_comb begin
    if (down_q) begin
      allowed = line_q <= last_line && !pass2
          && line_q <= (row_top < 0 ? frc_qpos_t'(0) : row_top) + frc_qpos_t'(StoreLines - 1);
    end else begin
      allowed = line_q >= 0
          && line_q >= (row_low > last_line ? last_line : row_low) - frc_qpos_t'(StoreLines - 1);
    end
  end

  // ==========================================================================
  // Tags
  // ==========================================================================
  logic      [LineTags-1:0] busy_q;
  logic      [LineTags-1:0] side_tag_q;
  logic      [LineTags-1:0] err_q;
  frc_slot_t [LineTags-1:0] slot_q;
  frc_beat_t [LineTags-1:0] beat_q;
  logic                     free;
  tag_idx_t                 free_tag;

  always_comb begin
    free     = 1'b0;
    free_tag = '0;
    for (int tag = LineTags - 1; tag >= 0; tag--) begin
      if (!busy_q[tag]) begin
        free     = 1'b1;
        free_tag = tag_idx_t'(tag);
      end
    end
  end

  // ==========================================================================
  // Request
  // ==========================================================================
  frc_slot_t                 req_slot;
  logic      [PageBits+17:0] req_page;

  assign req_slot    = line_slot(line_q);
  assign req_page    = (side_q ? page_b_i : page_a_i) + (PageBits + 18)'(line_q[QtrBits-1:1]);
  assign req_valid_o = run_i && !start_i && free && allowed;
  assign req_o.addr  = frc_addr_t'({req_page, line_q[0], 11'd0});
  assign req_o.len   = len_i;
  assign req_o.tag   = frc_tag_t'(free_tag);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      down_q <= 1'b1;
      line_q <= '0;
      side_q <= 1'b0;
    end else if (start_i) begin
      down_q <= 1'b1;
      line_q <= '0;
      side_q <= 1'b0;
    end else if (turn) begin
      down_q <= 1'b0;
      line_q <= last_line - frc_qpos_t'(StoreLines);
      side_q <= 1'b0;
    end else if (req_take_i) begin
      side_q <= !side_q;
      if (side_q) begin
        line_q <= down_q ? line_q + frc_qpos_t'(1) : line_q - frc_qpos_t'(1);
      end
    end
  end

  // ==========================================================================
  // Responses
  // ==========================================================================
  tag_idx_t rsp_tag;
  logic     rsp_err;
  logic     rsp_last;

  assign rsp_tag  = tag_idx_t'(rsp_i.tag);
  assign rsp_err  = rsp_i.resp == FRC_RESP_SLVERR || rsp_i.resp == FRC_RESP_DECERR;
  assign rsp_last = rsp_valid_i && rsp_i.last;

  assign wr_a_o    = rsp_valid_i && !side_tag_q[rsp_tag];
  assign wr_b_o    = rsp_valid_i && side_tag_q[rsp_tag];
  assign wr_slot_o = slot_q[rsp_tag];
  assign wr_beat_o = beat_q[rsp_tag];
  assign wr_data_o = rsp_i.data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= '0;
      side_tag_q  <= '0;
      err_q       <= '0;
      slot_q      <= '0;
      beat_q      <= '0;
      rresp_err_o <= 1'b0;
    end else begin
      rresp_err_o <= rsp_last && (err_q[rsp_tag] || rsp_err);
      if (rsp_valid_i) begin
        beat_q[rsp_tag] <= beat_q[rsp_tag] + 1'b1;
        err_q[rsp_tag]  <= err_q[rsp_tag] || rsp_err;
        if (rsp_i.last) begin
          busy_q[rsp_tag] <= 1'b0;
        end
      end
      if (req_take_i) begin
        busy_q[free_tag]     <= 1'b1;
        side_tag_q[free_tag] <= side_q;
        err_q[free_tag]      <= 1'b0;
        slot_q[free_tag]     <= req_slot;
        beat_q[free_tag]     <= '0;
      end
    end
  end

  // ==========================================================================
  // Line flags
  // ==========================================================================
  // A slot is ready once the last beat of its line has arrived, and bad
  // when any beat of that read had an error response.
  frc_line_mask_t ok_a_q;
  frc_line_mask_t ok_b_q;
  frc_line_mask_t bad_a_q;
  frc_line_mask_t bad_b_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ok_a_q  <= '0;
      ok_b_q  <= '0;
      bad_a_q <= '0;
      bad_b_q <= '0;
    end else if (start_i) begin
      ok_a_q  <= '0;
      ok_b_q  <= '0;
      bad_a_q <= '0;
      bad_b_q <= '0;
    end else begin
      if (rsp_last) begin
        if (side_tag_q[rsp_tag]) begin
          ok_b_q[slot_q[rsp_tag]]  <= 1'b1;
          bad_b_q[slot_q[rsp_tag]] <= err_q[rsp_tag] || rsp_err;
        end else begin
          ok_a_q[slot_q[rsp_tag]]  <= 1'b1;
          bad_a_q[slot_q[rsp_tag]] <= err_q[rsp_tag] || rsp_err;
        end
      end
      if (req_take_i) begin
        if (side_q) begin
          ok_b_q[req_slot]  <= 1'b0;
          bad_b_q[req_slot] <= 1'b0;
        end else begin
          ok_a_q[req_slot]  <= 1'b0;
          bad_a_q[req_slot] <= 1'b0;
        end
      end
    end
  end

  assign bad_a_o = bad_a_q;
  assign bad_b_o = bad_b_q;

  // ==========================================================================
  // Arrival
  // ==========================================================================
  // Pass 1 counts the lines from 0 that are in place, pass 2 keeps the
  // highest line below which every line is in place.
  frc_qpos_t next_line;
  frc_slot_t next_slot;
  logic      advance;

  assign next_line = down_q ? arrived_q : arrived_q - frc_qpos_t'(1);
  assign next_slot = line_slot(next_line);
  assign advance   = (down_q ? next_line < line_q : next_line > line_q && next_line >= 0)
      && ok_a_q[next_slot] && ok_b_q[next_slot];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrived_q <= '0;
    end else if (start_i) begin
      arrived_q <= '0;
    end else if (turn) begin
      arrived_q <= last_line + frc_qpos_t'(1) - frc_qpos_t'(StoreLines);
      if (last_line < frc_qpos_t'(StoreLines)) begin
        arrived_q <= '0;
      end
    end else if (advance) begin
      arrived_q <= down_q ? arrived_q + frc_qpos_t'(1) : arrived_q - frc_qpos_t'(1);
    end
  end

  always_comb begin
    if (!pass2) begin
      ready_o = down_q && (arrived_q > last_line || arrived_q > want_low);
    end else begin
      ready_o = !down_q && (arrived_q <= 0 || arrived_q <= want_top);
    end
  end

  assign idle_o = busy_q == '0;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `FRC_ASSERT(TakeOnlyOffered, req_take_i |-> req_valid_o)
  `FRC_ASSERT(ResponseBusy, rsp_valid_i |-> busy_q[rsp_tag])
  `FRC_ASSERT(ResponseTag, rsp_valid_i |-> 32'(rsp_i.tag) < LineTags)
  `FRC_ASSERT(BeatInLine, rsp_valid_i |-> beat_q[rsp_tag] <= frc_beat_t'(len_i))
  `FRC_ASSERT(LastBeat, rsp_valid_i |-> rsp_i.last == (beat_q[rsp_tag] == frc_beat_t'(len_i)))
  `FRC_ASSERT(NoRequestAfterLast, req_valid_o |-> line_q >= 0 && line_q <= last_line)
  `FRC_COVER(TurnAround, turn)
  `FRC_COVER(BadLine, rsp_last && rsp_err)

endmodule
