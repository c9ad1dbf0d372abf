// ============================================================================
// frc_coarse.sv : coarse motion estimator
// ============================================================================

`include "frc_assert.svh"

module frc_coarse
  import frc_pkg::*;
  import frc_mem_pkg::*;
  import frc_reg_pkg::*;
  import frc_coarse_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // The configuration is shared by every unit. The estimator reads the
    // picture, the field base, the search settings and the enable.
    input  frc_cfg_t                        cfg_i,
    input  logic                            frame_start_i,
    input  frc_desc_t                       next_desc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            next_desc_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the quarter pages are read.
    input  frc_buf_pages_t [MaxBuffers-1:0] buf_pages_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                            field_ready_o,
    output frc_vec_t                        global_vec_o,

    // prefetcher's coarse vectors
    input  logic           pf_req_valid_i,
    input  logic           pf_req_next_i,
    input  frc_tile_row_t  pf_req_row_i,
    input  frc_block_col_t pf_req_col_i,
    output logic           pf_rsp_valid_o,
    output frc_cvec_t      pf_rsp_o,

    // refinement's coarse vectors
    input  logic           rf_req_valid_i,
    input  frc_tile_row_t  rf_req_row_i,
    input  frc_block_col_t rf_req_col_i,
    output logic           rf_rsp_valid_o,
    output frc_cvec_t      rf_rsp_o,

    // memory read client
    output logic         rd_req_valid_o,
    input  logic         rd_req_ready_i,
    output frc_mem_req_t rd_req_o,
    input  logic         rd_rsp_valid_i,
    input  frc_rd_rsp_t  rd_rsp_i,

    // memory write client
    output logic         wr_req_valid_o,
    input  logic         wr_req_ready_i,
    output frc_mem_req_t wr_req_o,
    output logic         wr_data_valid_o,
    input  logic         wr_data_ready_i,
    output frc_wr_data_t wr_data_o,
    input  logic         wr_rsp_valid_i,
    input  frc_wr_rsp_t  wr_rsp_i,

    output frc_events_t events_o
);

  localparam int unsigned BufSelBits = $clog2(MaxBuffers);

  typedef logic [PageBits+17:0] page_t;

  // ==========================================================================
  // Field parameters
  // ==========================================================================
  // Sampled when a field begins. The picture, bases and search settings
  // change only at frame starts, which end the field anyway.
  frc_phase_t                          k_q;
  frc_range_t                          range_q;
  frc_qline_t                          qw_q;
  frc_qline_t                          qh_q;
  frc_block_col_t                      bw_q;
  frc_brow_t                           bh_q;
  frc_cost_t                           thresh_q;
  frc_penalty_table_t                  penalty_q;
  logic               [          31:0] seed_q;
  logic               [AxiLenBits-1:0] len_q;
  logic               [ RowWordBits:0] words_q;
  page_t                               page_a_q;
  page_t                               page_b_q;
  page_t                               pass1_page_q;
  page_t                               final_page_q;
  page_t                               prev_page_q;
  frc_fslot_t                          final_slot_q;
  logic                                has_prev_q;
  frc_cand_t                           global_q;
  logic               [  HistBits-1:0] rank_q;

  // ==========================================================================
  // Field control
  // ==========================================================================
  // A schedule of an interpolated frame is taken when next_desc_valid
  // rises. The field begins once every read and write of an abandoned field
  // has been answered and the median unit is idle.
  logic                                desc_valid_q;
  logic                                pending_q;
  frc_phase_t                          desc_k_q;
  logic               [BufSelBits-1:0] desc_a_q;
  logic               [BufSelBits-1:0] desc_b_q;
  logic                                setup_q;
  logic                                start_q;
  logic                                run_q;
  logic                                ready_q;
  frc_cand_t                           median_q;
  logic                                median_late_q;
  logic                                cur_valid_q;
  frc_fslot_t                          cur_slot_q;
  page_t                               cur_page_q;
  logic                                estimated;
  logic                                quiet;
  logic                                fill_idle;
  logic                                field_idle;
  logic                                search_busy;
  logic                                search_done;
  logic                                median_busy;
  frc_cand_t                           median;
  logic                                field_done;
  logic                                field_err;
  logic                                success;
  logic                                abandon;
  logic                                commit;
  logic                                median_take;

  assign estimated = next_desc_i.has_a && next_desc_i.has_b && !next_desc_i.copy
      && next_desc_i.k != '0;
  assign quiet     = fill_idle && field_idle && !search_busy && !median_busy && !median_late_q
      && !setup_q && !start_q;
  // A schedule withdrawn without a frame start, as after an output reset,
  // abandons its field like a frame start does.
  assign abandon = frame_start_i || !cfg_i.enable || (desc_valid_q && !next_desc_valid_i);
  assign success = run_q && !abandon && search_done && field_done && !field_err;
  assign commit = frame_start_i && ready_q;

  // The median unit holds its result until the next field scans, and no
  // field starts before the take. A field shown while its scan runs takes
  // the median when the scan ends.
  assign median_take = (commit || median_late_q) && !median_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_valid_q  <= 1'b0;
      pending_q     <= 1'b0;
      desc_k_q      <= '0;
      desc_a_q      <= '0;
      desc_b_q      <= '0;
      setup_q       <= 1'b0;
      start_q       <= 1'b0;
      run_q         <= 1'b0;
      ready_q       <= 1'b0;
      median_q      <= '0;
      median_late_q <= 1'b0;
      cur_valid_q   <= 1'b0;
      cur_slot_q    <= '0;
      cur_page_q    <= '0;
    end else begin
      desc_valid_q <= next_desc_valid_i;
      setup_q      <= 1'b0;
      start_q      <= setup_q && !abandon;

      if (abandon) begin
        pending_q <= 1'b0;
        run_q     <= 1'b0;
        ready_q   <= 1'b0;
      end else if (next_desc_valid_i && !desc_valid_q && estimated) begin
        pending_q <= 1'b1;
        desc_k_q  <= next_desc_i.k;
        desc_a_q  <= BufSelBits'(next_desc_i.buf_a);
        desc_b_q  <= BufSelBits'(next_desc_i.buf_b);
      end else if (pending_q && quiet) begin
        pending_q <= 1'b0;
        setup_q   <= 1'b1;
      end else if (start_q) begin
        run_q <= 1'b1;
      end else if (success) begin
        run_q   <= 1'b0;
        ready_q <= 1'b1;
      end

      // current field and its median
      // The current field is also the previous final field of the next
      // estimate. A complete field whose schedule is withdrawn becomes
      // neither, so the next field goes to its slot and not to the one the
      // ports read. Fields are read from the page they were written to, so a
      // newly active FIELD_BASE does not move them.
      if (!cfg_i.enable) begin
        cur_valid_q   <= 1'b0;
        median_late_q <= 1'b0;
      end else if (commit) begin
        cur_valid_q   <= 1'b1;
        cur_slot_q    <= final_slot_q;
        cur_page_q    <= final_page_q;
        median_late_q <= median_busy;
      end else if (median_take) begin
        median_late_q <= 1'b0;
      end

      if (median_take) begin
        median_q <= median;
      end
    end
  end

  assign field_ready_o = ready_q;

  // ==========================================================================
  // Setup
  // ==========================================================================
  logic  [7:0] search_x;
  logic  [6:0] search_y;
  page_t       qtr_page_a_q;
  page_t       qtr_page_b_q;

  assign search_x = cfg_i.search.x > 8'd128 ? 8'd128 : cfg_i.search.x;
  assign search_y = cfg_i.search.y > 7'd64 ? 7'd64 : cfg_i.search.y;

  // The quarter pages of A and B are looked up a cycle ahead of setup, while
  // the field is pending, and come from the layout each was captured with.
  always_ff @(posedge clk_i) begin
    qtr_page_a_q <= page_t'(buf_pages_i[desc_a_q].qtr_page);
    qtr_page_b_q <= page_t'(buf_pages_i[desc_b_q].qtr_page);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      k_q          <= '0;
      range_q      <= '0;
      qw_q         <= '0;
      qh_q         <= '0;
      bw_q         <= '0;
      bh_q         <= '0;
      thresh_q     <= '0;
      penalty_q    <= '0;
      seed_q       <= '0;
      len_q        <= '0;
      words_q      <= '0;
      page_a_q     <= '0;
      page_b_q     <= '0;
      pass1_page_q <= '0;
      final_page_q <= '0;
      prev_page_q  <= '0;
      final_slot_q <= '0;
      has_prev_q   <= 1'b0;
      global_q     <= '0;
      global_vec_o <= '0;
      rank_q       <= '0;
    end else if (setup_q) begin
      k_q <= desc_k_q;
      range_q.x <= 7'(search_x >> 1);
      range_q.y <= 6'(search_y >> 1);
      qw_q <= frc_qline_t'(cfg_i.width >> 1);
      qh_q <= frc_qline_t'(cfg_i.height >> 1);
      bw_q <= frc_block_col_t'(cfg_i.width >> 3);
      bh_q <= frc_brow_t'(cfg_i.height >> 3);
      thresh_q <= cfg_i.coarse.thresh;
      penalty_q <= {
        cfg_i.coarse.spatial_penalty,
        cfg_i.coarse.penalty,
        cfg_i.coarse.penalty,
        cfg_i.coarse.spatial_penalty,
        cfg_i.coarse.temporal_penalty,
        cfg_i.coarse.temporal_penalty,
        cfg_i.coarse.global_penalty,
        cfg_i.coarse.zero_penalty
      };
      seed_q <= cfg_i.coarse.seed;
      len_q <= AxiLenBits'((cfg_i.width >> 6) - 1'b1);
      words_q <= (RowWordBits + 1)'((cfg_i.width + 12'd127) >> 7);
      page_a_q <= qtr_page_a_q;
      page_b_q <= qtr_page_b_q;
      pass1_page_q <= page_t'(cfg_i.field_base);
      final_page_q <= page_t'(cfg_i.field_base)
          + page_t'(cur_valid_q && cur_slot_q == 2'd1 ? 2 * FieldSlotPages : FieldSlotPages);
      prev_page_q <= cur_page_q;
      final_slot_q <= cur_valid_q && cur_slot_q == 2'd1 ? 2'd2 : 2'd1;
      has_prev_q <= cur_valid_q;
      global_q <= '0;
      global_vec_o <= '0;
      if (cur_valid_q) begin
        global_q <= frc_clamp_cvec(
            '{reliable: 1'b0, y: median_q.y, x: median_q.x},
            '{x: 7'(search_x >> 1), y: 6'(search_y >> 1)}
        );
        global_vec_o.x <= VecXBits'(median_q.x) <<< 1;
        global_vec_o.y <= VecYBits'(median_q.y) <<< 1;
      end
      rank_q <= (HistBits'(cfg_i.width >> 3) * HistBits'(cfg_i.height >> 3) - 1'b1) >> 1;
    end
  end

  // ==========================================================================
  // Read requests
  // ==========================================================================
  // One request register, loaded by priority: refinement, prefetcher, field
  // rows, search lines. A loaded request holds until the port takes it.
  logic         fill_rd_valid;
  frc_mem_req_t fill_rd;
  logic         row_rd_valid;
  frc_mem_req_t row_rd;
  logic         pf_rd_valid;
  frc_mem_req_t pf_rd;
  logic         rf_rd_valid;
  frc_mem_req_t rf_rd;
  logic         load;
  logic         fill_take;
  logic         row_take;
  logic         pf_take;
  logic         rf_take;

  // Own reads
  //
  // The estimator's own reads, quarter lines and temporal rows, leave one
  // read of the coarse limit to the ports, so that a row read for the frame
  // shown never waits for own reads that the memory stalls.
  localparam int unsigned OwnBits = 6;

  typedef logic [OwnBits-1:0] own_t;

  own_t own_q;
  own_t own_cap_q;
  logic own_room;
  logic own_turn;

  assign own_room  = own_q < own_cap_q;

  assign load      = !rd_req_valid_o || rd_req_ready_i;
  assign rf_take   = load && rf_rd_valid;
  assign pf_take   = load && !rf_rd_valid && pf_rd_valid;
  assign own_turn  = load && !rf_rd_valid && !pf_rd_valid && own_room;
  assign row_take  = own_turn && row_rd_valid;
  assign fill_take = own_turn && !row_rd_valid && fill_rd_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_req_valid_o <= 1'b0;
      rd_req_o       <= '0;
    end else if (load) begin
      rd_req_valid_o <= rf_rd_valid || pf_rd_valid || row_take || fill_take;
      if (rf_rd_valid) begin
        rd_req_o <= rf_rd;
      end else if (pf_rd_valid) begin
        rd_req_o <= pf_rd;
      end else if (row_take) begin
        rd_req_o <= row_rd;
      end else if (fill_take) begin
        rd_req_o <= fill_rd;
      end
    end
  end

  // ==========================================================================
  // Read responses
  // ==========================================================================
  // Responses are registered on entry because their tag and data fan out to
  // every line tag, store and port of the estimator.
  logic        rsp_valid_q;
  frc_rd_rsp_t rsp_q;
  logic        fill_rsp;
  logic        row_rsp;
  logic        pf_rsp;
  logic        rf_rsp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= rd_rsp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_rsp_valid_i) begin
      rsp_q <= rd_rsp_i;
    end
  end

  // Own reads in flight, counted from their load into the request register
  logic own_done;

  assign own_done = rsp_valid_q && rsp_q.last && 32'(rsp_q.tag) < PfTag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_q     <= '0;
      own_cap_q <= own_t'(1);
    end else begin
      own_q     <= own_q + own_t'(row_take || fill_take) - own_t'(own_done);
      own_cap_q <= (cfg_i.limit_coarse > 6'd1) ? own_t'(cfg_i.limit_coarse - 6'd1) : own_t'(1);
    end
  end

  assign fill_rsp = rsp_valid_q && 32'(rsp_q.tag) < LineTags;
  assign row_rsp  = rsp_valid_q && 32'(rsp_q.tag) >> 1 == RowTagFirst >> 1;
  assign pf_rsp   = rsp_valid_q && 32'(rsp_q.tag) == PfTag;
  assign rf_rsp   = rsp_valid_q && 32'(rsp_q.tag) == RfTag;

  // ==========================================================================
  // Search lines
  // ==========================================================================
  logic                 run;
  frc_seq_t             seq;
  frc_seq_t             want;
  logic                 lines_ready;
  logic                 rows_ready;
  logic                 line_wr_a;
  logic                 line_wr_b;
  frc_slot_t            line_slot;
  frc_beat_t            line_beat;
  frc_data_t            line_data;
  frc_line_mask_t [1:0] bad;
  logic                 fill_err;

  assign run = run_q && !abandon;

  frc_coarse_fill u_fill (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (start_q),
      .run_i      (run),
      .qh_i       (qh_q),
      .bh_i       (bh_q),
      .len_i      (len_q),
      .page_a_i   (page_a_q),
      .page_b_i   (page_b_q),
      .seq_i      (seq),
      .want_i     (want),
      .ready_o    (lines_ready),
      .req_valid_o(fill_rd_valid),
      .req_take_i (fill_take),
      .req_o      (fill_rd),
      .rsp_valid_i(fill_rsp),
      .rsp_i      (rsp_q),
      .wr_a_o     (line_wr_a),
      .wr_b_o     (line_wr_b),
      .wr_slot_o  (line_slot),
      .wr_beat_o  (line_beat),
      .wr_data_o  (line_data),
      .bad_a_o    (bad[0]),
      .bad_b_o    (bad[1]),
      .idle_o     (fill_idle),
      .rresp_err_o(fill_err)
  );

  logic                        line_rd;
  frc_sgroup_t [1:0]           line_group;
  logic        [1:0][1:0]      line_bank;
  logic        [1:0][7:0]      line_word;
  logic        [1:0][3:0][1:0] line_row;
  logic        [1:0][3:0][3:0] line_byte;
  frc_qblock_t [1:0]           line_block;

  frc_coarse_lines u_lines_a (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_en_i   (line_wr_a),
      .wr_slot_i (line_slot),
      .wr_beat_i (line_beat),
      .wr_data_i (line_data),
      .rd_en_i   (line_rd),
      .rd_group_i(line_group[0]),
      .rd_bank_i (line_bank[0]),
      .rd_word_i (line_word[0]),
      .rd_row_i  (line_row[0]),
      .rd_byte_i (line_byte[0]),
      .rd_block_o(line_block[0])
  );

  frc_coarse_lines u_lines_b (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_en_i   (line_wr_b),
      .wr_slot_i (line_slot),
      .wr_beat_i (line_beat),
      .wr_data_i (line_data),
      .rd_en_i   (line_rd),
      .rd_group_i(line_group[1]),
      .rd_bank_i (line_bank[1]),
      .rd_word_i (line_word[1]),
      .rd_row_i  (line_row[1]),
      .rd_byte_i (line_byte[1]),
      .rd_block_o(line_block[1])
  );

  // ==========================================================================
  // Search
  // ==========================================================================
  logic                             t_rd;
  frc_seq_t                         t_seq;
  frc_block_col_t                   t_col;
  frc_cvec_t                        t_data;
  logic                             s_rd;
  logic           [RowRingBits-1:0] s_ring;
  frc_block_col_t                   s_col;
  frc_cvec_t                        s_data;
  logic                             result_valid;
  frc_result_t                      result;

  frc_coarse_search u_search (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_q),
      .run_i         (run),
      .k_i           (k_q),
      .range_i       (range_q),
      .qw_i          (qw_q),
      .qh_i          (qh_q),
      .bw_i          (bw_q),
      .bh_i          (bh_q),
      .thresh_i      (thresh_q),
      .penalty_i     (penalty_q),
      .seed_i        (seed_q),
      .global_i      (global_q),
      .has_prev_i    (has_prev_q),
      .seq_o         (seq),
      .want_o        (want),
      .lines_ready_i (lines_ready),
      .rows_ready_i  (rows_ready),
      .t_rd_o        (t_rd),
      .t_seq_o       (t_seq),
      .t_col_o       (t_col),
      .t_data_i      (t_data),
      .s_rd_o        (s_rd),
      .s_ring_o      (s_ring),
      .s_col_o       (s_col),
      .s_data_i      (s_data),
      .rd_en_o       (line_rd),
      .rd_group_o    (line_group),
      .rd_bank_o     (line_bank),
      .rd_word_o     (line_word),
      .rd_row_o      (line_row),
      .rd_byte_o     (line_byte),
      .block_i       (line_block),
      .bad_i         (bad),
      .result_valid_o(result_valid),
      .result_o      (result),
      .busy_o        (search_busy),
      .done_o        (search_done)
  );

  // ==========================================================================
  // Field rows
  // ==========================================================================
  logic row_err;
  logic wresp_err;

  frc_coarse_field u_field (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_q),
      .run_i          (run),
      .hold_i         (cfg_i.stop),
      .bw_i           (bw_q),
      .bh_i           (bh_q),
      .words_i        (words_q),
      .pass1_page_i   (pass1_page_q),
      .final_page_i   (final_page_q),
      .prev_page_i    (prev_page_q),
      .has_prev_i     (has_prev_q),
      .seq_i          (seq),
      .want_i         (want),
      .ready_o        (rows_ready),
      .t_rd_i         (t_rd),
      .t_seq_i        (t_seq),
      .t_col_i        (t_col),
      .t_data_o       (t_data),
      .s_rd_i         (s_rd),
      .s_ring_i       (s_ring),
      .s_col_i        (s_col),
      .s_data_o       (s_data),
      .result_valid_i (result_valid),
      .result_i       (result),
      .rd_valid_o     (row_rd_valid),
      .rd_take_i      (row_take),
      .rd_o           (row_rd),
      .rsp_valid_i    (row_rsp),
      .rsp_i          (rsp_q),
      .wr_req_valid_o (wr_req_valid_o),
      .wr_req_ready_i (wr_req_ready_i),
      .wr_req_o       (wr_req_o),
      .wr_data_valid_o(wr_data_valid_o),
      .wr_data_ready_i(wr_data_ready_i),
      .wr_data_o      (wr_data_o),
      .wr_rsp_valid_i (wr_rsp_valid_i),
      .wr_rsp_i       (wr_rsp_i),
      .done_o         (field_done),
      .idle_o         (field_idle),
      .err_o          (field_err),
      .wresp_err_o    (wresp_err),
      .rresp_err_o    (row_err)
  );

  // ==========================================================================
  // Median of the final field
  // ==========================================================================
  logic final_add;
  logic scanned_q;

  assign final_add = result_valid && run && result.pass2;

  frc_coarse_median u_median (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (start_q),
      .add_i   (final_add),
      .vec_i   ('{y: result.vec.y, x: result.vec.x}),
      .scan_i  (run && search_done && !median_busy && !scanned_q),
      .rank_i  (rank_q),
      .busy_o  (median_busy),
      .median_o(median)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scanned_q <= 1'b0;
    end else if (start_q) begin
      scanned_q <= 1'b0;
    end else if (run && search_done && !median_busy) begin
      scanned_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Coarse-vector ports
  // ==========================================================================
  logic pf_err;
  logic rf_err;

  frc_coarse_vport #(
      .Tag(PfTag)
  ) u_pf (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .frame_start_i(frame_start_i),
      .req_valid_i  (pf_req_valid_i),
      .req_next_i   (pf_req_next_i),
      .req_row_i    (pf_req_row_i),
      .req_col_i    (pf_req_col_i),
      .rsp_valid_o  (pf_rsp_valid_o),
      .rsp_o        (pf_rsp_o),
      .cur_valid_i  (cur_valid_q),
      .cur_slot_i   (cur_slot_q),
      .next_ready_i (ready_q),
      .next_slot_i  (final_slot_q),
      .cur_page_i   (cur_page_q),
      .next_page_i  (final_page_q),
      .words_i      ((RowWordBits + 1)'((cfg_i.width + 12'd127) >> 7)),
      .inval_i      (start_q),
      .inval_slot_i (final_slot_q),
      .rd_valid_o   (pf_rd_valid),
      .rd_take_i    (pf_take),
      .rd_o         (pf_rd),
      .rsp_valid_i  (pf_rsp),
      .rsp_i        (rsp_q),
      .rresp_err_o  (pf_err)
  );

  frc_coarse_vport #(
      .Tag(RfTag)
  ) u_rf (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .frame_start_i(frame_start_i),
      .req_valid_i  (rf_req_valid_i),
      .req_next_i   (1'b0),
      .req_row_i    (rf_req_row_i),
      .req_col_i    (rf_req_col_i),
      .rsp_valid_o  (rf_rsp_valid_o),
      .rsp_o        (rf_rsp_o),
      .cur_valid_i  (cur_valid_q),
      .cur_slot_i   (cur_slot_q),
      .next_ready_i (ready_q),
      .next_slot_i  (final_slot_q),
      .cur_page_i   (cur_page_q),
      .next_page_i  (final_page_q),
      .words_i      ((RowWordBits + 1)'((cfg_i.width + 12'd127) >> 7)),
      .inval_i      (start_q),
      .inval_slot_i (final_slot_q),
      .rd_valid_o   (rf_rd_valid),
      .rd_take_i    (rf_take),
      .rd_o         (rf_rd),
      .rsp_valid_i  (rf_rsp),
      .rsp_i        (rsp_q),
      .rresp_err_o  (rf_err)
  );

  // ==========================================================================
  // Events
  // ==========================================================================
  logic field_event_q;
  logic unreliable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      field_event_q <= 1'b0;
      unreliable_q  <= 1'b0;
    end else begin
      field_event_q <= success;
      unreliable_q  <= final_add && !result.vec.reliable;
    end
  end

  always_comb begin
    events_o = '0;
    events_o[FRC_EV_COARSE_RRESP_ERR] = EventIncBits'(fill_err) + EventIncBits'(row_err)
        + EventIncBits'(pf_err) + EventIncBits'(rf_err);
    events_o[FRC_EV_COARSE_WRESP_ERR] = EventIncBits'(wresp_err);
    events_o[FRC_EV_COARSE_FIELD] = EventIncBits'(field_event_q);
    events_o[FRC_EV_COARSE_UNRELIABLE] = EventIncBits'(unreliable_q);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `FRC_ASSERT_STABLE(ReadRequestHeld, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `FRC_ASSERT(ReadAligned, rd_req_valid_o |-> rd_req_o.addr[4:0] == '0)
  `FRC_ASSERT(
      ReadInPage,
      rd_req_valid_o |-> 32'(rd_req_o.addr[PageBits-1:0]) + 32 * (32'(rd_req_o.len) + 1) <= PageBytes)
  `FRC_ASSERT(
      WriteInPage,
      wr_req_valid_o |-> 32'(wr_req_o.addr[PageBits-1:0]) + 32 * (32'(wr_req_o.len) + 1) <= PageBytes)
  `FRC_ASSERT(ReadTag, rd_req_valid_o |-> rd_req_o.tag < frc_tag_t'(OtherTags))
  `FRC_ASSERT(OwnCounted, own_done |-> own_q != '0)
  `FRC_ASSERT(WriteTag, wr_req_valid_o |-> wr_req_o.tag < frc_tag_t'(OtherTags))
  `FRC_ASSERT(WriteBurstFits, wr_req_valid_o |-> 32'(wr_req_o.len) < 64)
  `FRC_ASSERT(ReadyOnlyWhenQuiet, ready_q |-> !run_q && !pending_q)
  `FRC_ASSERT(ReadyFallsAtStart, frame_start_i |=> !field_ready_o)
  `FRC_ASSERT(OneSchedulePending, pending_q |-> !run_q)
  `FRC_ASSERT(FieldBesideCurrent, start_q && cur_valid_q |-> final_slot_q != cur_slot_q)
  `FRC_COVER(FieldAbandoned, run_q && frame_start_i)
  `FRC_COVER(FieldReady, success)
  `FRC_COVER(ReadyWithdrawn, ready_q && abandon && !frame_start_i && cfg_i.enable)
  `FRC_COVER(MedianLate, commit && median_busy)

endmodule
