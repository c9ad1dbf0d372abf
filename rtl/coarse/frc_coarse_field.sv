// ============================================================================
// frc_coarse_field.sv : vector field rows to and from memory
// ============================================================================

`include "frc_assert.svh"

module frc_coarse_field
  import frc_pkg::*;
  import frc_mem_pkg::*;
  import frc_coarse_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // field
    input logic                           start_i,
    input logic                           run_i,
    input logic                           hold_i,
    input frc_block_col_t                 bw_i,
    input frc_brow_t                      bh_i,
    input logic           [RowWordBits:0] words_i,
    input logic           [PageBits+17:0] pass1_page_i,
    input logic           [PageBits+17:0] final_page_i,
    input logic           [PageBits+17:0] prev_page_i,
    input logic                           has_prev_i,

    // block rows of the search
    input  frc_seq_t seq_i,
    input  frc_seq_t want_i,
    output logic     ready_o,

    // neighbour reads of the search
    input  logic                             t_rd_i,
    input  frc_seq_t                         t_seq_i,
    input  frc_block_col_t                   t_col_i,
    output frc_cvec_t                        t_data_o,
    input  logic                             s_rd_i,
    input  logic           [RowRingBits-1:0] s_ring_i,
    input  frc_block_col_t                   s_col_i,
    output frc_cvec_t                        s_data_o,

    // block results
    input logic        result_valid_i,
    input frc_result_t result_i,

    // memory reads, tags RowTagFirst and RowTagFirst + 1
    output logic         rd_valid_o,
    input  logic         rd_take_i,
    output frc_mem_req_t rd_o,
    input  logic         rsp_valid_i,
    input  frc_rd_rsp_t  rsp_i,

    // memory writes
    output logic         wr_req_valid_o,
    input  logic         wr_req_ready_i,
    output frc_mem_req_t wr_req_o,
    output logic         wr_data_valid_o,
    input  logic         wr_data_ready_i,
    output frc_wr_data_t wr_data_o,
    input  logic         wr_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Responses are counted, not matched, so the tag is not needed.
    input  frc_wr_rsp_t  wr_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic done_o,
    output logic idle_o,
    output logic err_o,
    output logic wresp_err_o,
    output logic rresp_err_o
);

  localparam int unsigned FifoDepth = 4;

  typedef logic [PageBits+17:0] page_t;

  function automatic frc_addr_t row_addr(page_t page, frc_brow_t row);
    page_t row_page;
    row_page = page + page_t'(row[BlockRowBits-1:2]);
    return frc_addr_t'({row_page, row[1:0], 10'd0});
  endfunction

  frc_seq_t rows_total;

  assign rows_total = frc_seq_t'(bh_i) << 1;

  // ==========================================================================
  // Result rows
  // ==========================================================================
  // Results collect into one word of 16 blocks, which is written when its
  // last block in scan order arrives. Entries never written stay zero.
  frc_row_data_t assembly_q;
  frc_row_data_t assembly;
  frc_seq_t      committed_q;
  logic          flush;
  logic          last_col;
  frc_row_addr_t out_wr_addr;

  always_comb begin
    assembly = assembly_q;
    assembly[result_i.col[3:0]] = result_i.vec;
  end

  assign last_col = result_i.col == bw_i - 1'b1;
  assign flush = result_valid_i && run_i
      && (result_i.pass2 ? result_i.col[3:0] == 4'd0 : result_i.col[3:0] == 4'd15 || last_col);
  assign out_wr_addr = {result_i.seq[1:0], result_i.col[8:4]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      assembly_q  <= '0;
      committed_q <= '0;
    end else if (start_i) begin
      assembly_q  <= '0;
      committed_q <= '0;
    end else if (result_valid_i && run_i) begin
      assembly_q <= flush ? '0 : assembly;
      if (flush && (result_i.pass2 ? result_i.col == '0 : last_col)) begin
        committed_q <= committed_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Output row ring
  // ==========================================================================
  frc_row_addr_t out_rd_addr;
  logic          out_rd;
  frc_row_data_t out_rd_data;
  logic          writer_read;
  frc_row_word_t writer_word_q;
  frc_seq_t      wseq_q;

  assign out_rd      = s_rd_i || writer_read;
  assign out_rd_addr = s_rd_i ? {s_ring_i, s_col_i[8:4]} : {wseq_q[1:0], writer_word_q};

  frc_ram_1r1w #(
      .Width($bits(frc_row_data_t)),
      .Depth(RowDepth)
  ) u_out_rows (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (flush),
      .wr_addr_i(out_wr_addr),
      .wr_data_i(assembly),
      .rd_en_i  (out_rd),
      .rd_addr_i(out_rd_addr),
      .rd_data_o(out_rd_data)
  );

  logic [3:0] s_entry_q;

  always_ff @(posedge clk_i) begin
    if (s_rd_i) begin
      s_entry_q <= s_col_i[3:0];
    end
  end

  assign s_data_o = out_rd_data[s_entry_q];

  // ==========================================================================
  // Row writer
  // ==========================================================================
  // Each row is one burst. The request and the data go out independently,
  // and a burst that has begun is finished even when the field is
  // abandoned.
  logic                burst_q;
  logic                req_pending_q;
  frc_row_word_t       sent_q;
  logic                read_pending_q;
  logic          [3:0] wtag_q;
  frc_seq_t            freed_q;
  frc_seq_t            requested_q;
  logic          [8:0] outstanding_q;
  logic                fifo_in_ready;
  logic          [2:0] fifo_count;
  logic                burst_begin;
  logic                burst_end;
  logic                data_take;
  logic                all_read;
  frc_brow_t           wrow;
  page_t               wpage;

  assign wrow        = wseq_q < frc_seq_t'(bh_i) ? frc_brow_t'(wseq_q)
                                                 : frc_brow_t'(rows_total - wseq_q - 1'b1);
  assign wpage = wseq_q < frc_seq_t'(bh_i) ? pass1_page_i : final_page_i;
  // No burst begins while the memory port is stopped, so a stopped block
  // stays idle until software clears the stop.
  assign burst_begin = !burst_q && run_i && !hold_i && !start_i && wseq_q < committed_q;
  assign all_read = {1'b0, writer_word_q} == words_i;
  assign writer_read = burst_q && !all_read && !s_rd_i
      && 32'(fifo_count) + 32'(read_pending_q) < FifoDepth;
  assign data_take = wr_data_valid_o && wr_data_ready_i;
  assign burst_end   = burst_q && !req_pending_q && !(wr_req_valid_o && wr_req_ready_i) && all_read
      && !read_pending_q && fifo_count == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_q        <= 1'b0;
      req_pending_q  <= 1'b0;
      writer_word_q  <= '0;
      sent_q         <= '0;
      read_pending_q <= 1'b0;
      wtag_q         <= '0;
      wseq_q         <= '0;
      freed_q        <= '0;
      requested_q    <= '0;
    end else begin
      read_pending_q <= writer_read;
      if (start_i) begin
        wseq_q      <= '0;
        freed_q     <= '0;
        requested_q <= '0;
      end
      if (burst_begin) begin
        burst_q       <= 1'b1;
        req_pending_q <= 1'b1;
        writer_word_q <= '0;
        sent_q        <= '0;
      end else begin
        if (wr_req_valid_o && wr_req_ready_i) begin
          req_pending_q <= 1'b0;
          wtag_q        <= wtag_q + 1'b1;
          requested_q   <= requested_q + 1'b1;
        end
        if (writer_read) begin
          writer_word_q <= writer_word_q + 1'b1;
          if ({1'b0, writer_word_q} == words_i - 1'b1) begin
            freed_q <= freed_q + 1'b1;
          end
        end
        if (data_take) begin
          sent_q <= sent_q + 1'b1;
        end
        if (burst_end) begin
          burst_q <= 1'b0;
          wseq_q  <= wseq_q + 1'b1;
        end
      end
    end
  end

  assign wr_req_valid_o = req_pending_q;
  assign wr_req_o.addr  = row_addr(wpage, wrow);
  assign wr_req_o.len   = AxiLenBits'(words_i - 1'b1);
  assign wr_req_o.tag   = frc_tag_t'(wtag_q);

  frc_row_data_t fifo_data;
  logic          fifo_valid;

  frc_fifo #(
      .Width($bits(frc_row_data_t)),
      .Depth(FifoDepth)
  ) u_data (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (read_pending_q),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (out_rd_data),
      .out_valid_o(fifo_valid),
      .out_ready_i(wr_data_ready_i),
      .out_data_o (fifo_data),
      .count_o    (fifo_count)
  );

  assign wr_data_valid_o = fifo_valid;
  assign wr_data_o.data  = fifo_data;
  assign wr_data_o.strb  = '1;
  assign wr_data_o.last  = {1'b0, sent_q} == words_i - 1'b1;

  // ==========================================================================
  // Write responses
  // ==========================================================================
  logic wresp_err;
  logic wr_err_q;

  assign wresp_err = wr_rsp_valid_i
      && (wr_rsp_i.resp == FRC_RESP_SLVERR || wr_rsp_i.resp == FRC_RESP_DECERR);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      wr_err_q      <= 1'b0;
      wresp_err_o   <= 1'b0;
    end else begin
      outstanding_q <= outstanding_q + 9'(wr_req_valid_o && wr_req_ready_i) - 9'(wr_rsp_valid_i);
      wresp_err_o   <= wresp_err && !wr_err_q;
      if (start_i) begin
        wr_err_q <= 1'b0;
      end else if (wresp_err) begin
        wr_err_q <= 1'b1;
      end
    end
  end

  // Done in the cycle of the last write response, so field_ready can rise
  // in the cycle after it.
  assign done_o = wseq_q == rows_total && !burst_q
      && (outstanding_q == '0 || (outstanding_q == 9'd1 && wr_rsp_valid_i));
  assign err_o = wr_err_q || wresp_err;

  // ==========================================================================
  // Temporal rows
  // ==========================================================================
  // Pass 1 reads the previous final field and pass 2 the rows of pass 1.
  // A pass 1 row is read back only after its write request was accepted in
  // an earlier cycle, which the memory port orders behind the write.
  logic          [RowRing-1:0]                  ring_valid_q;
  logic          [RowRing-1:0]                  ring_bad_q;
  frc_seq_t      [RowRing-1:0]                  ring_seq_q;
  logic          [RowTags-1:0]                  tag_busy_q;
  logic          [RowTags-1:0]                  tag_err_q;
  logic          [RowTags-1:0][RowRingBits-1:0] tag_slot_q;
  frc_row_word_t [RowTags-1:0]                  tag_beat_q;
  frc_seq_t                                     tseq_q;
  logic                                         fetch_ok;
  logic                                         out_of_rows;
  logic                                         free_tag;
  frc_brow_t                                    trow;
  page_t                                        tpage;

  assign free_tag = tag_busy_q[0];
  assign out_of_rows = tseq_q >= rows_total;
  assign fetch_ok = run_i && !start_i && !out_of_rows && tag_busy_q != '1
      && tseq_q <= seq_i + frc_seq_t'(RowRing - 1)
      && (tseq_q < frc_seq_t'(bh_i) || requested_q >= frc_seq_t'(bh_i));
  assign trow  = tseq_q < frc_seq_t'(bh_i) ? frc_brow_t'(tseq_q)
                                           : frc_brow_t'(rows_total - tseq_q - 1'b1);
  assign tpage = tseq_q < frc_seq_t'(bh_i) ? prev_page_i : pass1_page_i;

  assign rd_valid_o = fetch_ok;
  assign rd_o.addr = row_addr(tpage, trow);
  assign rd_o.len = AxiLenBits'(words_i - 1'b1);
  assign rd_o.tag = frc_tag_t'(RowTagFirst + 32'(free_tag));

  logic       rsp_tag;
  logic       rsp_err;
  logic [1:0] rsp_slot;

  assign rsp_tag  = rsp_i.tag[0];
  assign rsp_slot = tag_slot_q[rsp_tag];
  assign rsp_err  = rsp_i.resp == FRC_RESP_SLVERR || rsp_i.resp == FRC_RESP_DECERR;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_valid_q <= '0;
      ring_bad_q   <= '0;
      ring_seq_q   <= '0;
      tag_busy_q   <= '0;
      tag_err_q    <= '0;
      tag_slot_q   <= '0;
      tag_beat_q   <= '0;
      tseq_q       <= '0;
      rresp_err_o  <= 1'b0;
    end else begin
      rresp_err_o <= rsp_valid_i && rsp_i.last && (tag_err_q[rsp_tag] || rsp_err);
      if (start_i) begin
        ring_valid_q <= '0;
        tseq_q       <= has_prev_i ? '0 : frc_seq_t'(bh_i);
      end else if (rd_take_i) begin
        tseq_q <= tseq_q + 1'b1;
      end
      if (rsp_valid_i) begin
        tag_beat_q[rsp_tag] <= tag_beat_q[rsp_tag] + 1'b1;
        tag_err_q[rsp_tag]  <= tag_err_q[rsp_tag] || rsp_err;
        if (rsp_i.last) begin
          tag_busy_q[rsp_tag] <= 1'b0;
          ring_valid_q[rsp_slot] <= 1'b1;
          ring_bad_q[rsp_slot] <= tag_err_q[rsp_tag] || rsp_err;
        end
      end
      if (rd_take_i && !start_i) begin
        tag_busy_q[free_tag]      <= 1'b1;
        tag_err_q[free_tag]       <= 1'b0;
        tag_slot_q[free_tag]      <= tseq_q[1:0];
        tag_beat_q[free_tag]      <= '0;
        ring_valid_q[tseq_q[1:0]] <= 1'b0;
        ring_seq_q[tseq_q[1:0]]   <= tseq_q;
      end
    end
  end

  frc_row_data_t       temporal_data;
  logic          [3:0] t_entry_q;
  logic                t_bad_q;

  frc_ram_1r1w #(
      .Width($bits(frc_row_data_t)),
      .Depth(RowDepth)
  ) u_temporal_rows (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (rsp_valid_i),
      .wr_addr_i({rsp_slot, tag_beat_q[rsp_tag]}),
      .wr_data_i(rsp_i.data),
      .rd_en_i  (t_rd_i),
      .rd_addr_i({t_seq_i[1:0], t_col_i[8:4]}),
      .rd_data_o(temporal_data)
  );

  always_ff @(posedge clk_i) begin
    if (t_rd_i) begin
      t_entry_q <= t_col_i[3:0];
      t_bad_q   <= ring_bad_q[t_seq_i[1:0]];
    end
  end

  // A row read with an error gives zero vectors.
  assign t_data_o = t_bad_q ? '0 : temporal_data[t_entry_q];

  // ==========================================================================
  // Row readiness
  // ==========================================================================
  function automatic logic ring_has(logic [RowRing-1:0] valid, frc_seq_t [RowRing-1:0] seqs,
                                    frc_seq_t seq);
    return valid[seq[1:0]] && seqs[seq[1:0]] == seq;
  endfunction

  logic     want_temporal;
  logic     want_next;
  frc_seq_t want_after;

  assign want_after = want_i + 1'b1;
  assign want_temporal = want_i >= frc_seq_t'(bh_i) || has_prev_i;
  assign want_next = want_after != frc_seq_t'(bh_i) && want_after != rows_total;
  assign ready_o = committed_q == want_i && want_i < freed_q + frc_seq_t'(RowRing)
      && (!want_temporal || (ring_has(
      ring_valid_q, ring_seq_q, want_i
  ) && (!want_next || ring_has(
      ring_valid_q, ring_seq_q, want_after
  ))));

  assign idle_o = !burst_q && outstanding_q == '0 && tag_busy_q == '0;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `FRC_ASSERT(ResultInOrder, result_valid_i && run_i |-> result_i.seq == committed_q)
  `FRC_ASSERT(RingSlotFree, flush |-> result_i.seq < freed_q + frc_seq_t'(RowRing))
  `FRC_ASSERT(FifoRoom, read_pending_q |-> fifo_in_ready)
  `FRC_ASSERT(NoExtraData, wr_data_valid_o |-> burst_q)
  `FRC_ASSERT(RowTagBusy, rsp_valid_i |-> tag_busy_q[rsp_tag])
  `FRC_ASSERT(RowTagKnown, rsp_valid_i |-> 32'(rsp_i.tag) >> 1 == RowTagFirst >> 1)
  `FRC_ASSERT(TemporalInRing, t_rd_i |-> ring_has(ring_valid_q, ring_seq_q, t_seq_i))
  `FRC_ASSERT(ResponseExpected, wr_rsp_valid_i |-> outstanding_q != '0)
  `FRC_ASSERT_STABLE(WriteRequestHeld, wr_req_valid_o, wr_req_ready_i, wr_req_o)
  `FRC_ASSERT_STABLE(WriteDataHeld, wr_data_valid_o, wr_data_ready_i, wr_data_o)
  `FRC_COVER(WriteAbandoned, burst_q && !run_i)

endmodule
