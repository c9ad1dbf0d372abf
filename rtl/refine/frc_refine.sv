// ============================================================================
// frc_refine.sv : per-pixel vector refinement around the coarse field
// ============================================================================

`include "frc_assert.svh"

module frc_refine
  import frc_pkg::*;
  import frc_reg_pkg::*;
  import frc_refine_pkg::*;
#(
    parameter int unsigned TouchSteps = 16
) (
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

    // luma tiles through the cache, 0 from A and 1 from B
    output logic          [1:0] tile_req_valid_o,
    input  logic          [1:0] tile_req_ready_i,
    output frc_tile_req_t [1:0] tile_req_o,
    input  logic          [1:0] tile_rsp_valid_i,
    input  frc_tile_rsp_t [1:0] tile_rsp_i,

    // refined vectors, lane l is pixel (x, y + l)
    output logic            out_valid_o,
    input  logic            out_ready_i,
    output frc_refine_out_t out_o,

    output frc_events_t events_o,
    output logic        refine_busy_o
);

  localparam int unsigned OutDepth = 8;
  localparam int unsigned OutBits = 3;
  localparam int unsigned Sides = 2;
  localparam int unsigned OutCountBits = $clog2(OutDepth + 1);
  localparam int unsigned DrainCycles = 2;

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
  logic                                   walk_valid;
  logic                                   walk_ready;
  frc_refine_blk_t                        walk_blk;
  logic                                   blk_valid;
  logic                                   blk_ready;
  frc_refine_blk_t                        blk;
  logic             [1:0]                 touch_valid;
  logic             [1:0]                 touch_ready;
  frc_reach_t       [1:0][RefineSegs-1:0] touch_reach;
  frc_tile_row_t                          touch_rank;
  logic                                   desc_valid;
  logic                                   desc_ready;
  frc_refine_desc_t                       desc;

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
      .blk_valid_o     (walk_valid),
      .blk_ready_i     (walk_ready),
      .blk_o           (walk_blk)
  );

  frc_refine_ahead #(
      .TouchSteps(TouchSteps)
  ) u_ahead (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush),
      .k_i         (k_q),
      .search_x_i  (search_x_q),
      .search_y_i  (search_y_q),
      .blk_valid_i (walk_valid),
      .blk_ready_o (walk_ready),
      .blk_i       (walk_blk),
      .blk_valid_o (blk_valid),
      .blk_ready_i (blk_ready),
      .blk_o       (blk),
      .step_valid_o(touch_valid),
      .step_ready_i(touch_ready),
      .step_reach_o(touch_reach),
      .step_rank_o (touch_rank)
  );

  frc_refine_prep u_prep (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush),
      .k_i            (k_q),
      .search_x_i     (search_x_q),
      .search_y_i     (search_y_q),
      .center_coarse_i(center_q),
      .k_weight_i     (k_weight_q),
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
  // Step n sits in slot n mod 4 from its last block record until its last
  // pixel has read the windows, and uses window bank n mod 2. A slot passes
  // to the fills, then to the band reader, then to pixel issue.
  frc_refine_desc_t [      Steps-1:0][RefineSegs-1:0]                 step_desc_q;
  logic             [      Steps-1:0]                                 full_q;
  logic             [      Sides-1:0][     Steps-1:0]                 handed_q;
  logic             [      Steps-1:0]                                 banded_q;
  frc_step_t                                                          wr_step_q;
  frc_seg_t                                                           wr_seg_q;
  frc_step_t        [      Sides-1:0]                                 fill_step_q;
  frc_step_t                                                          band_step_q;
  frc_step_t                                                          cur_step_q;

  logic             [      Sides-1:0]                                 fill_valid;
  logic             [      Sides-1:0]                                 fill_ready;
  frc_reach_t       [      Sides-1:0][RefineSegs-1:0]                 fill_reach;
  logic             [      Sides-1:0][  WinBanks-1:0][RefineSegs-1:0] filled;
  logic             [      Sides-1:0][  WinBanks-1:0][RefineSegs-1:0] bad;
  logic             [   WinBanks-1:0]                                 release_bank;
  logic             [DrainCycles-1:0]                                 retire_q;
  frc_step_t        [DrainCycles-1:0]                                 retire_step_q;
  logic                                                               step_end;

  logic                                                               band_valid;
  logic                                                               band_taken;
  logic                                                               band_done;
  frc_step_t                                                          band_done_step;
  logic             [ RefineSegs-1:0]                                 band_filled;

  assign desc_ready = !full_q[wr_step_q];

  always_ff @(posedge clk_i) begin
    if (desc_valid && desc_ready) begin
      step_desc_q[wr_step_q][wr_seg_q] <= desc;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q        <= '0;
      handed_q      <= '0;
      banded_q      <= '0;
      wr_step_q     <= '0;
      wr_seg_q      <= '0;
      fill_step_q   <= '0;
      band_step_q   <= '0;
      cur_step_q    <= '0;
      retire_q      <= '0;
      retire_step_q <= '0;
    end else if (flush) begin
      full_q      <= '0;
      handed_q    <= '0;
      banded_q    <= '0;
      wr_step_q   <= '0;
      wr_seg_q    <= '0;
      fill_step_q <= '0;
      band_step_q <= '0;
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
        if (fill_valid[side] && fill_ready[side]) begin
          handed_q[side][fill_step_q[side]] <= 1'b1;
          fill_step_q[side]                 <= fill_step_q[side] + 1'b1;
        end
      end
      if (band_taken) begin
        band_step_q <= band_step_q + 1'b1;
      end
      if (band_done) begin
        banded_q[band_done_step] <= 1'b1;
      end
      if (step_end) begin
        cur_step_q <= cur_step_q + 1'b1;
      end
      retire_q      <= {retire_q[DrainCycles-2:0], step_end};
      retire_step_q <= {retire_step_q[DrainCycles-2:0], cur_step_q};
      if (retire_q[DrainCycles-1]) begin
        full_q[retire_step_q[DrainCycles-1]]   <= 1'b0;
        banded_q[retire_step_q[DrainCycles-1]] <= 1'b0;
        for (int side = 0; side < Sides; side++) begin
          handed_q[side][retire_step_q[DrainCycles-1]] <= 1'b0;
        end
      end
    end
  end

  // The last pixel of a step reads the windows two cycles after its issue,
  // and the bank is released in that cycle.
  always_comb begin
    release_bank = '0;
    if (retire_q[DrainCycles-1]) begin
      release_bank[retire_step_q[DrainCycles-1][0]] = 1'b1;
    end
  end

  // ==========================================================================
  // Window fills
  // ==========================================================================
  frc_window_t               win_a          [RefineSegs][WinBanks];
  frc_window_t               win_b          [RefineSegs][WinBanks];
  logic          [Sides-1:0] fill_req_valid;
  logic          [Sides-1:0] fill_req_ready;
  frc_tile_req_t [Sides-1:0] fill_req;
  logic          [Sides-1:0] fill_rsp_valid;
  frc_tile_rsp_t [Sides-1:0] fill_rsp;

  always_comb begin
    for (int side = 0; side < Sides; side++) begin
      fill_valid[side] = full_q[fill_step_q[side]] && !handed_q[side][fill_step_q[side]];
      for (int seg = 0; seg < RefineSegs; seg++) begin
        fill_reach[side][seg] = step_desc_q[fill_step_q[side]][seg].reach[side];
      end
    end
  end

  frc_refine_fill #(
      .Tags(RefineTakeTags)
  ) u_fill_a (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush),
      .buf_i           (buf_q[0]),
      .width_i         (width_q),
      .height_i        (height_q),
      .step_valid_i    (fill_valid[0]),
      .step_ready_o    (fill_ready[0]),
      .step_reach_i    (fill_reach[0]),
      .filled_o        (filled[0]),
      .bad_o           (bad[0]),
      .release_i       (release_bank),
      .tile_req_valid_o(fill_req_valid[0]),
      .tile_req_ready_i(fill_req_ready[0]),
      .tile_req_o      (fill_req[0]),
      .tile_rsp_valid_i(fill_rsp_valid[0]),
      .tile_rsp_i      (fill_rsp[0]),
      .win_o           (win_a)
  );

  frc_refine_fill #(
      .Tags(RefineTakeTags)
  ) u_fill_b (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush),
      .buf_i           (buf_q[1]),
      .width_i         (width_q),
      .height_i        (height_q),
      .step_valid_i    (fill_valid[1]),
      .step_ready_o    (fill_ready[1]),
      .step_reach_i    (fill_reach[1]),
      .filled_o        (filled[1]),
      .bad_o           (bad[1]),
      .release_i       (release_bank),
      .tile_req_valid_o(fill_req_valid[1]),
      .tile_req_ready_i(fill_req_ready[1]),
      .tile_req_o      (fill_req[1]),
      .tile_rsp_valid_i(fill_rsp_valid[1]),
      .tile_rsp_i      (fill_rsp[1]),
      .win_o           (win_b)
  );

  // ==========================================================================
  // Touches
  // ==========================================================================
  // Each frame's touches run ahead of its fill on the same tile port, and
  // the fill reads every touched tile by its way.
  for (genvar side = 0; side < Sides; side++) begin : gen_touch
    frc_refine_touch u_touch (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .flush_i         (flush),
        .buf_i           (buf_q[side]),
        .width_i         (width_q),
        .height_i        (height_q),
        .step_valid_i    (touch_valid[side]),
        .step_ready_o    (touch_ready[side]),
        .step_reach_i    (touch_reach[side]),
        .step_rank_i     (touch_rank),
        .fill_req_valid_i(fill_req_valid[side]),
        .fill_req_ready_o(fill_req_ready[side]),
        .fill_req_i      (fill_req[side]),
        .fill_rsp_valid_o(fill_rsp_valid[side]),
        .fill_rsp_o      (fill_rsp[side]),
        .tile_req_valid_o(tile_req_valid_o[side]),
        .tile_req_ready_i(tile_req_ready_i[side]),
        .tile_req_o      (tile_req_o[side]),
        .tile_rsp_valid_i(tile_rsp_valid_i[side]),
        .tile_rsp_i      (tile_rsp_i[side])
    );
  end

  // ==========================================================================
  // Bands
  // ==========================================================================
  // The band reader takes a step once both fills hold it, and reads each
  // segment once both of its windows are filled.
  logic                                      fetch_bank;
  frc_seg_t                                  fetch_seg;
  logic     [PixelBits-1:0]                  fetch_pixel;
  frc_bme_t [BandKinds-1:0][RefineLanes-1:0] fetch_bme;

  assign band_valid  = full_q[band_step_q] && handed_q[0][band_step_q] && handed_q[1][band_step_q]
                       && !banded_q[band_step_q];
  assign band_filled = filled[0][band_step_q[0]] & filled[1][band_step_q[0]];

  frc_refine_band u_band (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush),
      .step_valid_i (band_valid),
      .step_slot_i  (band_step_q),
      .desc_i       (step_desc_q[band_step_q]),
      .filled_i     (band_filled),
      .step_taken_o (band_taken),
      .done_o       (band_done),
      .done_slot_o  (band_done_step),
      .win_a_i      (win_a),
      .win_b_i      (win_b),
      .fetch_bank_i (fetch_bank),
      .fetch_seg_i  (fetch_seg),
      .fetch_pixel_i(fetch_pixel),
      .fetch_bme_o  (fetch_bme)
  );

  // ==========================================================================
  // Pixel issue
  // ==========================================================================
  // Segments take turns cycle by cycle, so a segment issues its next pixel
  // no sooner than four cycles after the last, when its left neighbour has
  // left the compare. A gap only delays the rotation.
  logic            [IssueBits-1:0] issue_pos_q;
  logic                            cur_bank;
  frc_seg_t                        issue_seg;
  logic                            step_ready;
  logic                            room;
  logic                            issue;
  logic            [    OutBits:0] credit_q;
  logic                            out_push;
  logic                            out_pop;
  frc_refine_out_t                 loop_out;

  assign cur_bank = cur_step_q[0];
  assign issue_seg = frc_seg_t'(issue_pos_q);
  assign step_ready = full_q[cur_step_q] && banded_q[cur_step_q]
                      && &filled[0][cur_bank] && &filled[1][cur_bank];
  assign room = credit_q < (OutBits + 1)'(OutDepth);
  assign issue = step_ready && room && !flush;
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
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush),
      .issue_i      (issue),
      .issue_slot_i (cur_step_q),
      .issue_seg_i  (issue_seg),
      .issue_pixel_i(issue_pos_q[IssueBits-1:SegBits]),
      .issue_bad_i  (bad[0][cur_bank][issue_seg] || bad[1][cur_bank][issue_seg]),
      .desc_i       (step_desc_q),
      .fetch_bank_o (fetch_bank),
      .fetch_seg_o  (fetch_seg),
      .fetch_pixel_o(fetch_pixel),
      .fetch_bme_i  (fetch_bme),
      .win_a_i      (win_a),
      .win_b_i      (win_b),
      .out_valid_o  (out_push),
      .out_o        (loop_out)
  );

  // ==========================================================================
  // Output queue
  // ==========================================================================
  // Issue takes a credit for every pixel, so the queue never overflows.
  logic                    queue_ready;
  logic                    queue_valid;
  logic [OutCountBits-1:0] queue_count;

  frc_fifo #(
      .Width($bits(frc_refine_out_t)),
      .Depth(OutDepth)
  ) u_out_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush),
      .in_valid_i (out_push),
      .in_ready_o (queue_ready),
      .in_data_i  (loop_out),
      .out_valid_o(queue_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_o),
      .count_o    (queue_count)
  );

  // The output drops in the cycle of a frame start.
  assign out_valid_o = queue_valid && !flush;
  assign out_pop     = out_valid_o && out_ready_i;

  // ==========================================================================
  // Busy
  // ==========================================================================
  // Busy rises at every frame start and falls once the descriptor shows a
  // frame that is not refined, so that a cache waiting for the refinement
  // to leave the frame never starts early. A refined frame ends its busy
  // time with the last step of its last group.
  logic       busy_q;
  logic       last_step;
  frc_coord_t last_x;
  frc_coord_t last_y;

  assign last_x = (width_q >> 2) - frc_coord_t'(BlockSize);
  assign last_y = height_q - frc_coord_t'(RefineLanes);
  assign last_step     = step_desc_q[cur_step_q][0].x == last_x
                         && step_desc_q[cur_step_q][0].y == last_y;
  assign refine_busy_o = busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else if (frame_start_i) begin
      busy_q <= 1'b1;
    end else if (setup_q && !start) begin
      busy_q <= 1'b0;
    end else if (step_end && last_step) begin
      busy_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Events
  // ==========================================================================
  // A step waits when it is complete and has output room but its windows or
  // bands are not ready.
  always_comb begin
    events_o = '0;
    if (out_pop) begin
      for (int lane = 0; lane < RefineLanes; lane++) begin
        events_o[FRC_EV_REFINE_RRESP_ERR] += EventIncBits'(out_o.pix[lane].bme == BmeUnmatched);
      end
    end
    events_o[FRC_EV_REFINE_WAIT] = EventIncBits'(full_q[cur_step_q] && room && !step_ready
                                                 && !flush);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  // A frame start withdraws the output at once.
  `FRC_ASSERT(OutStable, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_o)
                         || frame_start_i)
  `FRC_ASSERT(QueueNoOverflow, out_push |-> queue_ready)
  `FRC_ASSERT(CreditCovers, queue_count <= credit_q)
  `FRC_ASSERT(IssueOnReady, issue |-> step_ready)
  `FRC_ASSERT(BandsInOrder, band_done |-> full_q[band_done_step])
  `FRC_ASSERT(ReleaseOne, $onehot0(release_bank))

endmodule
