// ============================================================================
// frc_cache_prefetch.sv : coarse-vector prefetch one block row ahead
// ============================================================================

`include "frc_assert.svh"

module frc_cache_prefetch
  import frc_pkg::*;
  import frc_cache_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input frc_coord_t                     width_i,
    input frc_coord_t                     height_i,
    input logic                           frame_start_i,
    input logic                           has_a_i,
    input logic                           has_b_i,
    input logic                           copy_i,
    input frc_phase_t                     k_i,
    input frc_buf_t                       buf_a_i,
    input frc_buf_t                       buf_b_i,
    input logic          [MaxBuffers-1:0] buf_bank_i,
    input frc_tile_row_t                  cur_row_i,
    input logic                           refine_busy_i,

    // frame scheduled next
    input  logic       next_valid_i,
    input  logic       next_has_a_i,
    input  logic       next_has_b_i,
    input  logic       next_copy_i,
    input  frc_phase_t next_k_i,
    input  frc_buf_t   next_buf_a_i,
    input  frc_buf_t   next_buf_b_i,
    output logic       ahead_o,

    // coarse vectors
    output logic           cvec_req_valid_o,
    output logic           cvec_req_next_o,
    output frc_tile_row_t  cvec_req_row_o,
    output frc_block_col_t cvec_req_col_o,
    input  logic           cvec_rsp_valid_i,
    input  frc_cvec_t      cvec_rsp_i,

    // tiles to the allocator
    output logic              pf_valid_o,
    input  logic              pf_ready_i,
    output frc_cache_lookup_t pf_o,
    output frc_tile_row_t     pf_row_o,
    output logic              pf_ahead_o,
    output logic              pf_wait_o,
    output logic              wait_drop_o
);

  localparam int unsigned Credits = 8;
  localparam int unsigned AheadRows = 2;

  typedef struct packed {
    frc_tile_row_t    row;
    frc_block_col_t   col;
    logic             ahead;
    logic             gen;
    frc_cache_epoch_t epoch;
  } block_t;

  // ==========================================================================
  // Frame
  // ==========================================================================
  // The descriptor is valid from the cycle after the frame start.
  logic             start_q;
  logic             enabled_q;
  logic             use_a_q;
  logic             use_b_q;
  frc_phase_t       k_q;
  frc_buf_t         buf_a_q;
  frc_buf_t         buf_b_q;
  frc_cache_epoch_t epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q   <= 1'b0;
      enabled_q <= 1'b0;
      use_a_q   <= 1'b0;
      use_b_q   <= 1'b0;
      k_q       <= '0;
      buf_a_q   <= '0;
      buf_b_q   <= '0;
      epoch_q   <= '0;
    end else begin
      start_q <= frame_start_i;
      if (frame_start_i) begin
        enabled_q <= 1'b0;
        epoch_q   <= epoch_q + 1'b1;
      end else if (start_q) begin
        enabled_q <= 1'b1;
        use_a_q   <= has_a_i;
        use_b_q   <= has_a_i && has_b_i && !copy_i && k_i != '0;
        k_q       <= k_i;
        buf_a_q   <= buf_a_i;
        buf_b_q   <= buf_b_i;
      end
    end
  end

  // ==========================================================================
  // Next frame
  // ==========================================================================
  // Sampled once, when the walk moves on to the frame scheduled next. Its
  // buffers are referenced from then until they are retired.
  logic       next_use_a_q;
  logic       next_use_b_q;
  frc_phase_t next_k_q;
  frc_buf_t   next_buf_a_q;
  frc_buf_t   next_buf_b_q;
  logic       ahead_begin;

  // The walk of the next frame goes on in the frame that starts when that
  // frame's descriptor is the one it sampled, which is known one cycle after
  // the frame start. A schedule withdrawn before its frame start takes the
  // walk with it, and gen tells its leftovers from a later walk.
  logic       ahead_q;
  logic       carry_q;
  logic       carry_match;
  logic       carry_fail;
  logic       withdraw;
  logic       gen_q;
  logic       flush_ahead;
  logic       new_use_b;

  assign new_use_b = has_a_i && has_b_i && !copy_i && k_i != '0;
  assign carry_match = has_a_i == next_use_a_q && new_use_b == next_use_b_q && k_i == next_k_q
                       && buf_a_i == next_buf_a_q && (!new_use_b || buf_b_i == next_buf_b_q);
  assign carry_fail = start_q && carry_q && !carry_match;
  assign withdraw = ahead_q && !next_valid_i && !frame_start_i;
  assign flush_ahead = carry_fail || withdraw;
  assign wait_drop_o = (frame_start_i && !ahead_q) || flush_ahead;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_q <= 1'b0;
      gen_q   <= 1'b0;
    end else begin
      if (frame_start_i) begin
        carry_q <= ahead_q;
      end else if (carry_fail) begin
        carry_q <= 1'b0;
      end
      if (withdraw) begin
        gen_q <= !gen_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_use_a_q <= 1'b0;
      next_use_b_q <= 1'b0;
      next_k_q     <= '0;
      next_buf_a_q <= '0;
      next_buf_b_q <= '0;
    end else if (ahead_begin) begin
      next_use_a_q <= next_has_a_i;
      next_use_b_q <= next_has_a_i && next_has_b_i && !next_copy_i && next_k_i != '0;
      next_k_q     <= next_k_i;
      next_buf_a_q <= next_buf_a_i;
      next_buf_b_q <= next_buf_b_i;
    end
  end

  // ==========================================================================
  // Row walk
  // ==========================================================================
  // Rows 0 and 1 are walked at the frame start, then row r + 1 while the
  // interpolator works on row r. After the last row, rows 0 and 1 of the
  // frame scheduled next are walked, because the vertical blanking alone is
  // shorter than a fill on small rasters. A black frame walks nothing, so it
  // goes on to the next frame at once.
  logic           side_valid;
  block_t         side_head;
  frc_tile_row_t  paired_row_q;
  frc_block_col_t paired_col_q;
  logic           walking_q;
  frc_tile_row_t  walk_row_q;
  frc_block_col_t walk_col_q;
  frc_tile_row_t  rows;
  frc_block_col_t last_col;
  logic           side_ready;
  logic           walk_start;
  logic           walk_behind;
  logic           walk_issue;
  logic           walk_allowed;
  logic           current_done;

  assign rows = frc_tile_row_t'(height_i >> TileSubRowBits);
  assign last_col = frc_block_col_t'((width_i >> 3) - 1'b1);
  assign current_done = !use_a_q || walk_row_q == rows;
  assign ahead_begin = enabled_q && !ahead_q && !walking_q && current_done && next_valid_i
                       && !refine_busy_i;

  always_comb begin
    if (ahead_q) begin
      walk_allowed = next_use_a_q && 32'(walk_row_q) < AheadRows;
    end else begin
      walk_allowed = use_a_q && 32'(walk_row_q) <= 32'(cur_row_i) + 1;
    end
  end

  // A walk that has fallen behind the interpolator goes on from its row,
  // because the tiles of rows it has passed would be consumed on arrival.
  assign walk_behind = enabled_q && !walking_q && !ahead_q && use_a_q && walk_row_q < cur_row_i;
  assign walk_start  = enabled_q && !walking_q && walk_row_q < rows && walk_allowed;
  assign walk_issue  = enabled_q && walking_q && side_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walking_q  <= 1'b0;
      ahead_q    <= 1'b0;
      walk_row_q <= '0;
      walk_col_q <= '0;
    end else if (frame_start_i && ahead_q) begin
      // Blocks asked for but not yet paired are asked for again from the
      // field that becomes current.
      ahead_q <= 1'b0;
      if (paired_row_q != walk_row_q || paired_col_q != walk_col_q) begin
        walking_q  <= 1'b1;
        walk_row_q <= paired_row_q;
        walk_col_q <= paired_col_q;
      end
    end else if (frame_start_i || carry_fail) begin
      walking_q  <= 1'b0;
      ahead_q    <= 1'b0;
      walk_row_q <= '0;
      walk_col_q <= '0;
    end else if (withdraw) begin
      walking_q  <= 1'b0;
      ahead_q    <= 1'b0;
      walk_row_q <= rows;
      walk_col_q <= '0;
    end else if (walk_issue) begin
      if (walk_col_q == last_col) begin
        walking_q  <= 1'b0;
        walk_row_q <= walk_row_q + 1'b1;
        walk_col_q <= '0;
      end else begin
        walk_col_q <= walk_col_q + 1'b1;
      end
    end else if (ahead_begin) begin
      ahead_q    <= 1'b1;
      walk_row_q <= '0;
    end else if (walk_behind) begin
      walk_row_q <= cur_row_i;
    end else if (walk_start) begin
      walking_q <= 1'b1;
    end
  end

  assign ahead_o = ahead_q;

  assign cvec_req_valid_o = walk_issue;
  assign cvec_req_next_o = ahead_q;
  assign cvec_req_row_o = walk_row_q;
  assign cvec_req_col_o = walk_col_q;

  // ==========================================================================
  // Vector responses
  // ==========================================================================
  // A request is sent only with room for its answer, and answers that
  // belong to an earlier frame are dropped.
  logic      vector_valid;
  frc_cvec_t vector_head;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the assertions read it, the request credit bounds the queue.
  logic      vector_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      pair_valid;
  logic      pair_pop;
  logic      pair_stale;
  logic      f1_ready;
  block_t    block_new;

  assign block_new = '{
          row: walk_row_q,
          col: walk_col_q,
          ahead: ahead_q,
          gen: gen_q,
          epoch: epoch_q
      };

  frc_fifo #(
      .Width($bits(block_t)),
      .Depth(Credits)
  ) u_blocks (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (walk_issue),
      .in_ready_o (side_ready),
      .in_data_i  (block_new),
      .out_valid_o(side_valid),
      .out_ready_i(pair_pop),
      .out_data_o (side_head),
      /* verilator lint_off PINCONNECTEMPTY */
      // Ready alone limits the requests in flight.
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  frc_fifo #(
      .Width($bits(frc_cvec_t)),
      .Depth(Credits)
  ) u_vectors (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cvec_rsp_valid_i),
      .in_ready_o (vector_ready),
      .in_data_i  (cvec_rsp_i),
      .out_valid_o(vector_valid),
      .out_ready_i(pair_pop),
      .out_data_o (vector_head),
      /* verilator lint_off PINCONNECTEMPTY */
      // Never fuller than the block queue.
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign pair_valid = side_valid && vector_valid;
  assign pair_stale = side_head.epoch != epoch_q || (side_head.ahead && side_head.gen != gen_q)
                      || withdraw;
  assign pair_pop = pair_valid && (pair_stale || (f1_ready && !frame_start_i));

  // The block after the last one of the next frame's walk that was paired
  // with its vector, where that walk goes on after the frame start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      paired_row_q <= '0;
      paired_col_q <= '0;
    end else if (ahead_begin) begin
      paired_row_q <= '0;
      paired_col_q <= '0;
    end else if (pair_pop && !pair_stale && side_head.ahead) begin
      if (side_head.col == last_col) begin
        paired_row_q <= side_head.row + 1'b1;
        paired_col_q <= '0;
      end else begin
        paired_row_q <= side_head.row;
        paired_col_q <= side_head.col + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Footprints and tiles
  // ==========================================================================
  frc_cache_footprint u_footprint (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .width_i      (width_i),
      .height_i     (height_i),
      .frame_start_i(frame_start_i),
      .buf_bank_i   (buf_bank_i),
      .enabled_i    (enabled_q),
      .use_a_i      (use_a_q),
      .use_b_i      (use_b_q),
      .k_i          (k_q),
      .buf_a_i      (buf_a_q),
      .buf_b_i      (buf_b_q),
      .next_use_a_i (next_use_a_q),
      .next_use_b_i (next_use_b_q),
      .next_k_i     (next_k_q),
      .next_buf_a_i (next_buf_a_q),
      .next_buf_b_i (next_buf_b_q),
      .ahead_i      (ahead_q),
      .carry_i      (carry_q),
      .flush_ahead_i(flush_ahead),
      .gen_i        (gen_q),
      .epoch_i      (epoch_q),
      .in_valid_i   (pair_valid),
      .in_stale_i   (pair_stale),
      .in_ready_o   (f1_ready),
      .in_ahead_i   (side_head.ahead),
      .in_row_i     (side_head.row),
      .in_col_i     (side_head.col),
      .in_vector_i  (vector_head),
      .pf_valid_o   (pf_valid_o),
      .pf_ready_i   (pf_ready_i),
      .pf_o         (pf_o),
      .pf_row_o     (pf_row_o),
      .pf_ahead_o   (pf_ahead_o),
      .pf_wait_o    (pf_wait_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `FRC_ASSERT(VectorRoom, cvec_rsp_valid_i |-> vector_ready)
  `FRC_ASSERT(NoAnswerUnasked, vector_valid |-> side_valid)
  `FRC_ASSERT(WalkInPicture,
              cvec_req_valid_o |-> cvec_req_row_o < rows && cvec_req_col_o <= last_col)
  `FRC_ASSERT(AheadRowsOnly, cvec_req_valid_o && ahead_q |-> 32'(cvec_req_row_o) < AheadRows)
  `FRC_COVER(WalkCarried, start_q && carry_q && carry_match)
  `FRC_COVER(WalkWithdrawn, withdraw)
  `FRC_COVER(StaleAnswer, pair_pop && pair_stale)

endmodule
