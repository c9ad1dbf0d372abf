// ============================================================================
// frc_coarse_vport.sv : coarse-vector port with a small row cache
// ============================================================================

`include "frc_assert.svh"

module frc_coarse_vport
  import frc_pkg::*;
  import frc_mem_pkg::*;
  import frc_coarse_pkg::*;
#(
    parameter int unsigned Tag = PfTag
) (
    input logic clk_i,
    input logic rst_ni,
    input logic frame_start_i,

    // requests, answered in order
    input  logic           req_valid_i,
    input  logic           req_next_i,
    input  frc_tile_row_t  req_row_i,
    input  frc_block_col_t req_col_i,
    output logic           rsp_valid_o,
    output frc_cvec_t      rsp_o,

    // fields
    input logic                       cur_valid_i,
    input frc_fslot_t                 cur_slot_i,
    input logic                       next_ready_i,
    input frc_fslot_t                 next_slot_i,
    input logic       [PageBits+17:0] cur_page_i,
    input logic       [PageBits+17:0] next_page_i,
    input logic       [RowWordBits:0] words_i,
    input logic                       inval_i,
    input frc_fslot_t                 inval_slot_i,

    // memory reads with one tag
    output logic         rd_valid_o,
    input  logic         rd_take_i,
    output frc_mem_req_t rd_o,
    input  logic         rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // One fetch is outstanding at a time, so the tag is known.
    input  frc_rd_rsp_t  rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic rresp_err_o
);

  localparam int unsigned Entries = 4;
  localparam int unsigned EntryBits = 2;
  localparam int unsigned Requests = 8;

  typedef logic [PageBits+17:0] page_t;

  typedef struct packed {
    logic           next;
    frc_tile_row_t  row;
    frc_block_col_t col;
  } request_t;

  typedef struct packed {
    logic          valid;
    logic          bad;
    frc_fslot_t    slot;
    frc_tile_row_t row;
  } entry_t;

  // ==========================================================================
  // Request queue
  // ==========================================================================
  localparam int unsigned CountBits = $clog2(Requests + 1);

  request_t                 head;
  logic                     head_valid;
  logic                     head_stale;
  logic                     pop;
  logic     [CountBits-1:0] queued;
  logic     [CountBits-1:0] old_count_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The requester keeps at most eight unanswered, which the assertion checks.
  logic                     queue_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  frc_fifo #(
      .Width($bits(request_t)),
      .Depth(Requests)
  ) u_requests (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (req_valid_i),
      .in_ready_o (queue_ready),
      .in_data_i  ({req_next_i, req_row_i, req_col_i}),
      .out_valid_o(head_valid),
      .out_ready_i(pop),
      .out_data_o (head),
      .count_o    (queued)
  );

  // Requests still queued at a frame start belong to the frame that ended,
  // whose answers both requesters drop. They are answered with the zero
  // vector and read no row, so they cannot hold up the new frame's requests.
  assign head_stale = old_count_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      old_count_q <= '0;
    end else if (frame_start_i) begin
      old_count_q <= queued - CountBits'(pop);
    end else if (pop && head_stale) begin
      old_count_q <= old_count_q - 1'b1;
    end
  end

  // ==========================================================================
  // Lookup
  // ==========================================================================
  // The field of an answer is the one in force in the cycle of its lookup,
  // two cycles before the answer.
  entry_t     [  Entries-1:0] entry_q;
  logic                       use_field;
  frc_fslot_t                 field_slot;
  page_t                      field_page;
  logic                       hit;
  logic       [EntryBits-1:0] hit_entry;
  logic                       fetching_q;

  always_comb begin
    if (head.next) begin
      use_field  = next_ready_i;
      field_slot = next_slot_i;
      field_page = next_page_i;
    end else begin
      use_field  = cur_valid_i;
      field_slot = cur_slot_i;
      field_page = cur_page_i;
    end
    hit       = 1'b0;
    hit_entry = '0;
    for (int index = Entries - 1; index >= 0; index--) begin
      if (entry_q[index].valid && entry_q[index].slot == field_slot
          && entry_q[index].row == head.row) begin
        hit       = 1'b1;
        hit_entry = EntryBits'(index);
      end
    end
  end

  assign pop = head_valid && (head_stale || !use_field || hit);

  // ==========================================================================
  // Row fetch
  // ==========================================================================
  logic                          fetch_begin;
  logic                          request_q;
  logic          [EntryBits-1:0] victim_q;
  logic                          stale_q;
  logic                          err_q;
  frc_row_word_t                 beat_q;
  frc_fslot_t                    fetch_slot_q;
  page_t                         fetch_page_q;
  frc_tile_row_t                 fetch_row_q;
  logic                          rsp_err;
  page_t                         slot_page;

  assign fetch_begin = head_valid && !head_stale && use_field && !hit && !fetching_q;
  assign rsp_err = rsp_i.resp == FRC_RESP_SLVERR || rsp_i.resp == FRC_RESP_DECERR;
  assign slot_page = fetch_page_q + page_t'(fetch_row_q[TileRowBits-1:2]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q      <= '0;
      fetching_q   <= 1'b0;
      request_q    <= 1'b0;
      victim_q     <= '0;
      stale_q      <= 1'b0;
      err_q        <= 1'b0;
      beat_q       <= '0;
      fetch_slot_q <= '0;
      fetch_page_q <= '0;
      fetch_row_q  <= '0;
      rresp_err_o  <= 1'b0;
    end else begin
      rresp_err_o <= rsp_valid_i && rsp_i.last && (err_q || rsp_err);
      if (fetch_begin) begin
        fetching_q              <= 1'b1;
        request_q               <= 1'b1;
        stale_q                 <= 1'b0;
        err_q                   <= 1'b0;
        beat_q                  <= '0;
        fetch_slot_q            <= field_slot;
        fetch_page_q            <= field_page;
        fetch_row_q             <= head.row;
        entry_q[victim_q].valid <= 1'b0;
      end
      if (rd_take_i) begin
        request_q <= 1'b0;
      end
      if (rsp_valid_i) begin
        beat_q <= beat_q + 1'b1;
        err_q  <= err_q || rsp_err;
        if (rsp_i.last) begin
          fetching_q <= 1'b0;
          victim_q <= victim_q + 1'b1;
          entry_q[victim_q] <= '{
              valid: !stale_q && !(inval_i && inval_slot_i == fetch_slot_q),
              bad: err_q || rsp_err,
              slot: fetch_slot_q,
              row: fetch_row_q
          };
        end
      end
      if (inval_i) begin
        for (int index = 0; index < Entries; index++) begin
          if (entry_q[index].slot == inval_slot_i) begin
            entry_q[index].valid <= 1'b0;
          end
        end
        if (fetching_q && fetch_slot_q == inval_slot_i) begin
          stale_q <= 1'b1;
        end
      end
    end
  end

  assign rd_valid_o = request_q;
  assign rd_o.addr  = frc_addr_t'({slot_page, fetch_row_q[1:0], 10'd0});
  assign rd_o.len   = AxiLenBits'(words_i - 1'b1);
  assign rd_o.tag   = frc_tag_t'(Tag);

  // ==========================================================================
  // Row store
  // ==========================================================================
  frc_row_data_t row_data;

  frc_ram_1r1w #(
      .Width($bits(frc_row_data_t)),
      .Depth(Entries << RowWordBits)
  ) u_rows (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (rsp_valid_i),
      .wr_addr_i({victim_q, beat_q}),
      .wr_data_i(rsp_i.data),
      .rd_en_i  (pop && use_field && !head_stale),
      .rd_addr_i({hit_entry, head.col[8:4]}),
      .rd_data_o(row_data)
  );

  // ==========================================================================
  // Answers
  // ==========================================================================
  // A row read with an error answers the zero vector, not reliable.
  logic       answer_q;
  logic       answer_zero_q;
  logic       answer_bad_q;
  logic [3:0] answer_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_q    <= 1'b0;
      rsp_valid_o <= 1'b0;
    end else begin
      answer_q    <= pop;
      rsp_valid_o <= answer_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      answer_zero_q  <= !use_field || head_stale;
      answer_bad_q   <= entry_q[hit_entry].bad;
      answer_entry_q <= head.col[3:0];
    end
    if (answer_q) begin
      if (answer_zero_q) begin
        rsp_o <= '{reliable: 1'b1, y: '0, x: '0};
      end else if (answer_bad_q) begin
        rsp_o <= '0;
      end else begin
        rsp_o <= row_data[answer_entry_q];
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `FRC_ASSERT(QueueRoom, req_valid_i |-> queue_ready)
  `FRC_ASSERT(OldQueued, old_count_q <= queued)
  `FRC_ASSERT(BeatsInRow, rsp_valid_i |-> fetching_q && {1'b0, beat_q} < words_i)
  `FRC_ASSERT(LastBeat, rsp_valid_i |-> rsp_i.last == ({1'b0, beat_q} == words_i - 1'b1))
  `FRC_ASSERT(RequestOnlyFetching, rd_valid_o |-> fetching_q)
  `FRC_ASSERT_STABLE(RequestHeld, rd_valid_o, rd_take_i, rd_o)
  `FRC_COVER(Miss, fetch_begin)
  `FRC_COVER(StaleFetch, rsp_valid_i && rsp_i.last && stale_q)

endmodule
