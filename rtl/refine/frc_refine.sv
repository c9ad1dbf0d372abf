// ============================================================================
// frc_refine.sv : per-pixel vector refinement around the coarse field
// ============================================================================

`include "frc_assert.svh"

module frc_refine
  import frc_pkg::*;
  import frc_reg_pkg::*;
  import frc_refine_pkg::*;
(
    input logic      clk_i,
    // Assertions sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    /* verilator lint_off UNUSEDSIGNAL */
    // The configuration and the descriptor are shared by every unit. The
    // refinement reads the picture, the search range, the weighting and the
    // pair with its phase.
    input frc_cfg_t  cfg_i,
    input logic      frame_start_i,
    input frc_desc_t desc_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // coarse vectors of the current field
    output logic           cvec_req_valid_o,
    output frc_tile_row_t  cvec_req_row_o,
    output frc_block_col_t cvec_req_col_o,
    input  logic           cvec_rsp_valid_i,
    input  frc_cvec_t      cvec_rsp_i,

    // luma windows through the cache, 0 from A and 1 from B
    output logic         [1:0] win_req_valid_o,
    input  logic         [1:0] win_req_ready_i,
    output frc_win_req_t [1:0] win_req_o,
    input  logic         [1:0] win_rsp_valid_i,
    input  frc_win_rsp_t [1:0] win_rsp_i,

    // refined vectors, lane l is pixel (x, y + l)
    output logic            out_valid_o,
    input  logic            out_ready_i,
    output frc_refine_out_t out_o,

    output frc_events_t events_o
);

  localparam int unsigned OutDepth = 8;
  localparam int unsigned OutBits = 3;
  localparam int unsigned Sides = 2;
  localparam int unsigned DrainCycles = 3;

  // ==========================================================================
  // Frame setup
  // ==========================================================================
  // The descriptor is valid from the cycle after the frame start, so the
  // frame is set up then. A frame start flushes everything of the frame
  // before, and answers still due for it are dropped as they arrive.
  logic                   flush;
  logic                   setup_q;
  logic                   start;
  frc_coord_t             width_q;
  frc_coord_t             height_q;
  frc_phase_t             k_q;
  frc_buf_t   [Sides-1:0] buf_q;
  logic       [      7:0] search_x_q;
  logic       [      6:0] search_y_q;
  logic       [KBits-1:0] k_weight_q;
  logic                   center_q;

  assign flush = frame_start_i;
  assign start = setup_q && desc_i.has_a && desc_i.has_b && !desc_i.copy && desc_i.k != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_q    <= 1'b0;
      width_q    <= '0;
      height_q   <= '0;
      k_q        <= '0;
      buf_q      <= '0;
      search_x_q <= '0;
      search_y_q <= '0;
      k_weight_q <= '0;
      center_q   <= 1'b0;
    end else begin
      setup_q <= frame_start_i;
      if (setup_q) begin
        width_q    <= cfg_i.width;
        height_q   <= cfg_i.height;
        k_q        <= desc_i.k;
        buf_q[0]   <= desc_i.buf_a;
        buf_q[1]   <= desc_i.buf_b;
        search_x_q <= cfg_i.search.x;
        search_y_q <= cfg_i.search.y;
        k_weight_q <= cfg_i.refine.k;
        center_q   <= cfg_i.refine.center_coarse;
      end
    end
  end

  // The walk starts one cycle after setup, when the sizes are registered.
  logic           start_q;
  frc_block_col_t seg_blocks;
  frc_block_col_t blocks_w;
  frc_tile_row_t  blocks_h;
  frc_row_group_t groups;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= 1'b0;
    end else begin
      start_q <= start && !flush;
    end
  end

  assign seg_blocks = frc_block_col_t'(width_q >> 5);
  assign blocks_w   = frc_block_col_t'(width_q >> 3);
  assign blocks_h   = frc_tile_row_t'(height_q >> 3);
  assign groups     = frc_row_group_t'(height_q >> 2);

  // ==========================================================================
  // Coarse vectors and block tables
  // ==========================================================================
  logic             blk_valid;
  logic             blk_ready;
  frc_refine_blk_t  blk;
  logic             desc_valid;
  logic             desc_ready;
  frc_refine_desc_t desc;

  frc_refine_walk u_walk (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush),
      .start_i         (start_q),
      .seg_blocks_i    (seg_blocks),
      .blocks_w_i      (blocks_w),
      .blocks_h_i      (blocks_h),
      .groups_i        (groups),
      .cvec_req_valid_o(cvec_req_valid_o),
      .cvec_req_row_o  (cvec_req_row_o),
      .cvec_req_col_o  (cvec_req_col_o),
      .cvec_rsp_valid_i(cvec_rsp_valid_i),
      .cvec_rsp_i      (cvec_rsp_i),
      .blk_valid_o     (blk_valid),
      .blk_ready_i     (blk_ready),
      .blk_o           (blk)
  );

  frc_refine_prep u_prep (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush),
      .k_i            (k_q),
      .search_x_i     (search_x_q),
      .search_y_i     (search_y_q),
      .center_coarse_i(center_q),
      .blk_valid_i    (blk_valid),
      .blk_ready_o    (blk_ready),
      .blk_i          (blk),
      .desc_valid_o   (desc_valid),
      .desc_ready_i   (desc_ready),
      .desc_o         (desc)
  );

  // ==========================================================================
  // Step ring
  // ==========================================================================
  // An entry holds the four blocks of a step from the last table written
  // until its last pixel has read the windows.
  frc_refine_desc_t [      Steps-1:0][RefineSegs-1:0] step_desc_q;
  logic             [      Steps-1:0]                 full_q;
  logic             [      Sides-1:0][     Steps-1:0] filled_q;
  frc_step_t                                          wr_step_q;
  frc_seg_t                                           wr_seg_q;
  frc_step_t        [      Sides-1:0]                 fill_step_q;
  frc_step_t                                          cur_step_q;

  logic             [      Sides-1:0]                 fill_valid;
  logic             [      Sides-1:0]                 fill_done;
  logic             [      Sides-1:0][     Steps-1:0] pending;
  frc_reach_t       [      Sides-1:0][RefineSegs-1:0] fill_reach;
  frc_reach_t       [      Sides-1:0][RefineSegs-1:0] check_reach;
  logic             [      Sides-1:0][RefineSegs-1:0] side_bad;
  logic             [DrainCycles-1:0]                 retire_q;
  frc_step_t        [DrainCycles-1:0]                 retire_step_q;
  logic                                               step_end;

  assign desc_ready = !full_q[wr_step_q];

  always_ff @(posedge clk_i) begin
    if (desc_valid && desc_ready) begin
      step_desc_q[wr_step_q][wr_seg_q] <= desc;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q        <= '0;
      filled_q      <= '0;
      wr_step_q     <= '0;
      wr_seg_q      <= '0;
      fill_step_q   <= '0;
      cur_step_q    <= '0;
      retire_q      <= '0;
      retire_step_q <= '0;
    end else if (flush) begin
      full_q      <= '0;
      filled_q    <= '0;
      wr_step_q   <= '0;
      wr_seg_q    <= '0;
      fill_step_q <= '0;
      cur_step_q  <= '0;
      retire_q    <= '0;
    end else begin
      if (desc_valid && desc_ready) begin
        wr_seg_q <= wr_seg_q + 1'b1;
        if (wr_seg_q == frc_seg_t'(RefineSegs - 1)) begin
          full_q[wr_step_q] <= 1'b1;
          wr_step_q         <= wr_step_q + 1'b1;
        end
      end
      for (int side = 0; side < Sides; side++) begin
        if (fill_done[side]) begin
          filled_q[side][fill_step_q[side]] <= 1'b1;
          fill_step_q[side]                 <= fill_step_q[side] + 1'b1;
        end
      end
      if (step_end) begin
        cur_step_q <= cur_step_q + 1'b1;
      end
      retire_q      <= {retire_q[DrainCycles-2:0], step_end};
      retire_step_q <= {retire_step_q[DrainCycles-2:0], cur_step_q};
      if (retire_q[DrainCycles-1]) begin
        full_q[retire_step_q[DrainCycles-1]] <= 1'b0;
        for (int side = 0; side < Sides; side++) begin
          filled_q[side][retire_step_q[DrainCycles-1]] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Window fills
  // ==========================================================================
  frc_chunk_data_t ring_a[RefineSegs][RingRows][ChunkSlots];
  frc_chunk_data_t ring_b[RefineSegs][RingRows][ChunkSlots];

  always_comb begin
    for (int side = 0; side < Sides; side++) begin
      fill_valid[side] = full_q[fill_step_q[side]] && !filled_q[side][fill_step_q[side]];
      for (int seg = 0; seg < RefineSegs; seg++) begin
        fill_reach[side][seg]  = step_desc_q[fill_step_q[side]][seg].reach[side];
        check_reach[side][seg] = step_desc_q[cur_step_q][seg].reach[side];
      end
    end
  end

  frc_refine_fill u_fill_a (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush),
      .buf_i          (buf_q[0]),
      .width_i        (width_q),
      .height_i       (height_q),
      .step_valid_i   (fill_valid[0]),
      .step_i         (fill_step_q[0]),
      .step_reach_i   (fill_reach[0]),
      .step_done_o    (fill_done[0]),
      .live_i         (filled_q[0]),
      .pending_o      (pending[0]),
      .check_reach_i  (check_reach[0]),
      .bad_o          (side_bad[0]),
      .win_req_valid_o(win_req_valid_o[0]),
      .win_req_ready_i(win_req_ready_i[0]),
      .win_req_o      (win_req_o[0]),
      .win_rsp_valid_i(win_rsp_valid_i[0]),
      .win_rsp_i      (win_rsp_i[0]),
      .ring_o         (ring_a)
  );

  frc_refine_fill u_fill_b (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush),
      .buf_i          (buf_q[1]),
      .width_i        (width_q),
      .height_i       (height_q),
      .step_valid_i   (fill_valid[1]),
      .step_i         (fill_step_q[1]),
      .step_reach_i   (fill_reach[1]),
      .step_done_o    (fill_done[1]),
      .live_i         (filled_q[1]),
      .pending_o      (pending[1]),
      .check_reach_i  (check_reach[1]),
      .bad_o          (side_bad[1]),
      .win_req_valid_o(win_req_valid_o[1]),
      .win_req_ready_i(win_req_ready_i[1]),
      .win_req_o      (win_req_o[1]),
      .win_rsp_valid_i(win_rsp_valid_i[1]),
      .win_rsp_i      (win_rsp_i[1]),
      .ring_o         (ring_b)
  );

  // ==========================================================================
  // Pixel issue
  // ==========================================================================
  // Segments take turns cycle by cycle, so a segment issues its next pixel
  // no sooner than four cycles after the last, when its left neighbour has
  // left the compare. A gap only delays the rotation.
  logic            [IssueBits-1:0] issue_pos_q;
  logic                            step_ready;
  logic                            issue;
  logic            [    OutBits:0] credit_q;
  logic                            out_push;
  logic                            out_pop;
  frc_refine_out_t                 loop_out;

  assign step_ready = full_q[cur_step_q] && filled_q[0][cur_step_q] && filled_q[1][cur_step_q]
                      && !pending[0][cur_step_q] && !pending[1][cur_step_q];
  assign issue = step_ready && credit_q < (OutBits + 1)'(OutDepth) && !flush;
  assign step_end = issue && issue_pos_q == '1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_pos_q <= '0;
      credit_q    <= '0;
    end else if (flush) begin
      issue_pos_q <= '0;
      credit_q    <= '0;
    end else begin
      issue_pos_q <= issue_pos_q + IssueBits'(issue);
      credit_q    <= credit_q + (OutBits + 1)'(issue) - (OutBits + 1)'(out_pop);
    end
  end

  frc_refine_loop u_loop (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(flush),
      .k_weight_i(k_weight_q),
      .issue_i(issue),
      .issue_step_i(cur_step_q),
      .issue_seg_i(frc_seg_t'(issue_pos_q)),
      .issue_pixel_i(issue_pos_q[IssueBits-1:SegBits]),
      .issue_bad_i(side_bad[0][issue_pos_q[SegBits-1:0]] || side_bad[1][issue_pos_q[SegBits-1:0]]),
      .desc_i(step_desc_q),
      .ring_a_i(ring_a),
      .ring_b_i(ring_b),
      .out_valid_o(out_push),
      .out_o(loop_out)
  );

  // ==========================================================================
  // Output queue
  // ==========================================================================
  // Issue takes a credit for every pixel, so the queue never overflows.
  frc_refine_out_t               queue_q       [OutDepth];
  logic            [OutBits-1:0] queue_wr_q;
  logic            [OutBits-1:0] queue_rd_q;
  logic            [  OutBits:0] queue_count_q;

  assign out_valid_o = queue_count_q != '0 && !flush;
  assign out_o       = queue_q[queue_rd_q];
  assign out_pop     = out_valid_o && out_ready_i;

  always_ff @(posedge clk_i) begin
    if (out_push) begin
      queue_q[queue_wr_q] <= loop_out;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_wr_q    <= '0;
      queue_rd_q    <= '0;
      queue_count_q <= '0;
    end else if (flush) begin
      queue_wr_q    <= '0;
      queue_rd_q    <= '0;
      queue_count_q <= '0;
    end else begin
      queue_wr_q    <= queue_wr_q + OutBits'(out_push);
      queue_rd_q    <= queue_rd_q + OutBits'(out_pop);
      queue_count_q <= queue_count_q + (OutBits + 1)'(out_push) - (OutBits + 1)'(out_pop);
    end
  end

  // ==========================================================================
  // Events
  // ==========================================================================
  always_comb begin
    events_o = '0;
    if (out_pop) begin
      for (int lane = 0; lane < RefineLanes; lane++) begin
        events_o[FRC_EV_REFINE_RRESP_ERR] += EventIncBits'(out_o.pix[lane].bme == BmeUnmatched);
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  // A frame start withdraws the output at once.
  `FRC_ASSERT(OutStable, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_o)
                         || frame_start_i)
  `FRC_ASSERT(QueueBound, queue_count_q <= (OutBits + 1)'(OutDepth))
  `FRC_ASSERT(QueueNoOverflow, out_push |-> queue_count_q < (OutBits + 1)'(OutDepth) || out_pop)
  `FRC_ASSERT(CreditCovers, queue_count_q <= credit_q)
  `FRC_ASSERT(IssueOnReady, issue |-> step_ready)

endmodule
