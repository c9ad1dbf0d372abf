// ============================================================================
// frc_coarse_search.sv : block scan, candidates and SAD pipeline
// ============================================================================

`include "frc_assert.svh"

module frc_coarse_search
  import frc_pkg::*;
  import frc_coarse_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // field
    input logic                      start_i,
    input logic                      run_i,
    input frc_phase_t                k_i,
    input frc_range_t                range_i,
    input frc_qline_t                qw_i,
    input frc_qline_t                qh_i,
    input frc_block_col_t            bw_i,
    input frc_brow_t                 bh_i,
    input frc_cost_t                 thresh_i,
    input frc_penalty_table_t        penalty_i,
    input logic               [31:0] seed_i,
    input frc_cand_t                 global_i,
    input logic                      has_prev_i,

    // block rows
    output frc_seq_t seq_o,
    output frc_seq_t want_o,
    input  logic     lines_ready_i,
    input  logic     rows_ready_i,

    // temporal and spatial candidates, one cycle after the read
    output logic                             t_rd_o,
    output frc_seq_t                         t_seq_o,
    output frc_block_col_t                   t_col_o,
    input  frc_cvec_t                        t_data_i,
    output logic                             s_rd_o,
    output logic           [RowRingBits-1:0] s_ring_o,
    output frc_block_col_t                   s_col_o,
    input  frc_cvec_t                        s_data_i,

    // search lines
    output logic                           rd_en_o,
    output frc_sgroup_t    [1:0]           rd_group_o,
    output logic           [1:0][1:0]      rd_bank_o,
    output logic           [1:0][7:0]      rd_word_o,
    output logic           [1:0][3:0][1:0] rd_row_o,
    output logic           [1:0][3:0][3:0] rd_byte_o,
    input  frc_qblock_t    [1:0]           block_i,
    input  frc_line_mask_t [1:0]           bad_i,

    // block results
    output logic        result_valid_o,
    output frc_result_t result_o,
    output logic        busy_o,
    output logic        done_o
);

  localparam int unsigned Sides = 2;

  typedef struct packed {
    logic [2:0]     index;
    frc_cand_t      vec;
    frc_seq_t       seq;
    logic           pass2;
    frc_brow_t      row;
    frc_block_col_t col;
  } meta_t;

  // ==========================================================================
  // Block rows
  // ==========================================================================
  // A row starts once the previous one has left the pipeline, so the left
  // neighbour of its first block is never pending.
  logic                 active_q;
  logic                 started_q;
  frc_seq_t             seq_q;
  logic                 pass2_q;
  frc_brow_t            row_q;
  frc_block_col_t       col_q;
  logic           [2:0] phase_q;
  frc_seq_t             want;
  frc_seq_t             rows_total;
  logic                 want_pass2;
  frc_brow_t            want_row;
  logic                 row_start;
  logic                 block_first;
  logic                 block_last;
  logic                 pipe_busy;

  assign rows_total = frc_seq_t'(bh_i) << 1;
  assign want = started_q ? seq_q + 1'b1 : '0;
  assign want_pass2 = want >= frc_seq_t'(bh_i);
  assign want_row = want_pass2 ? frc_brow_t'(rows_total - want - 1'b1) : frc_brow_t'(want);
  assign row_start   = run_i && !start_i && !active_q && !pipe_busy && want < rows_total
      && lines_ready_i && rows_ready_i;
  assign block_first = pass2_q ? col_q == bw_i - 1'b1 : col_q == '0;
  assign block_last = pass2_q ? col_q == '0 : col_q == bw_i - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= 1'b0;
      started_q <= 1'b0;
      seq_q     <= '0;
      pass2_q   <= 1'b0;
      row_q     <= '0;
      col_q     <= '0;
      phase_q   <= '0;
    end else if (start_i) begin
      active_q  <= 1'b0;
      started_q <= 1'b0;
      seq_q     <= '0;
      pass2_q   <= 1'b0;
      row_q     <= '0;
      col_q     <= '0;
      phase_q   <= '0;
    end else if (!run_i) begin
      active_q <= 1'b0;
    end else if (row_start) begin
      active_q  <= 1'b1;
      started_q <= 1'b1;
      seq_q     <= want;
      pass2_q   <= want_pass2;
      row_q     <= want_row;
      col_q     <= want_pass2 ? bw_i - 1'b1 : '0;
      phase_q   <= '0;
    end else if (active_q) begin
      phase_q <= phase_q + 1'b1;
      if (phase_q == 3'd7) begin
        if (block_last) begin
          active_q <= 1'b0;
        end else begin
          col_q <= pass2_q ? col_q - 1'b1 : col_q + 1'b1;
        end
      end
    end
  end

  assign seq_o  = seq_q;
  assign want_o = want;

  // ==========================================================================
  // Random updates
  // ==========================================================================
  logic [31:0] state_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= 32'd1;
    end else if (start_i) begin
      state_q <= seed_i == '0 ? 32'd1 : seed_i;
    end else if (active_q && phase_q == 3'd0) begin
      state_q <= frc_xorshift(state_q);
    end
  end

  logic signed [2:0] d1_x;
  logic signed [2:0] d1_y;
  logic signed [2:0] d2_x;
  logic signed [2:0] d2_y;

  assign d1_x = frc_update(state_q[2:0]);
  assign d1_y = frc_update(state_q[5:3]);
  assign d2_x = frc_update(state_q[8:6]);
  assign d2_y = frc_update(state_q[11:9]);

  // ==========================================================================
  // Neighbour reads
  // ==========================================================================
  // Temporal 1 is read in phase 1, temporal 2 in phase 2 and spatial 2 in
  // phase 3, each used in the phase after.
  frc_block_col_t fore_col;
  logic           fore_in;
  logic           temporal_on;
  logic           t2_in;
  logic           s2_in;

  assign fore_col    = pass2_q ? col_q - 1'b1 : col_q + 1'b1;
  assign fore_in     = pass2_q ? col_q != '0 : col_q != bw_i - 1'b1;
  assign temporal_on = pass2_q || has_prev_i;
  assign t2_in       = temporal_on && fore_in && (pass2_q ? row_q != '0 : row_q != bh_i - 1'b1);
  assign s2_in       = fore_in && (pass2_q ? row_q != bh_i - 1'b1 : row_q != '0);

  assign t_rd_o      = active_q && ((phase_q == 3'd1 && temporal_on) || (phase_q == 3'd2 && t2_in));
  assign t_seq_o     = phase_q == 3'd1 ? seq_q : seq_q + 1'b1;
  assign t_col_o     = phase_q == 3'd1 ? col_q : fore_col;
  assign s_rd_o      = active_q && phase_q == 3'd3 && s2_in;
  assign s_ring_o    = RowRingBits'(seq_q - 1'b1);
  assign s_col_o     = fore_col;

  // ==========================================================================
  // Candidate issue
  // ==========================================================================
  meta_t     cand_q;
  logic      cand_valid_q;
  frc_cand_t spatial_q;
  frc_cand_t winner;
  logic      winner_valid;
  frc_cand_t next_vec;
  frc_cand_t cand5_best;
  frc_cand_t cand5_last;
  logic      last_wins;

  always_comb begin
    unique case (phase_q)
      3'd0: next_vec = '0;
      3'd1: next_vec = global_i;
      3'd2: next_vec = temporal_on ? frc_clamp_cvec(t_data_i, range_i) : '0;
      3'd3: next_vec = t2_in ? frc_clamp_cvec(t_data_i, range_i) : '0;
      3'd4: next_vec = s2_in ? frc_clamp_cvec(s_data_i, range_i) : '0;
      3'd5: begin
        if (block_first) begin
          next_vec = frc_clamp(10'(d1_x), 9'(d1_y), range_i);
        end else begin
          next_vec = last_wins ? cand5_last : cand5_best;
        end
      end
      3'd6: next_vec = frc_clamp(10'(spatial_q.x) + 10'(d2_x), 9'(spatial_q.y) + 9'(d2_y), range_i);
      default: next_vec = spatial_q;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= 1'b0;
    end else begin
      cand_valid_q <= active_q && run_i && !start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (active_q) begin
      cand_q.index <= phase_q;
      cand_q.vec   <= next_vec;
      cand_q.seq   <= seq_q;
      cand_q.pass2 <= pass2_q;
      cand_q.row   <= row_q;
      cand_q.col   <= col_q;
    end
    if (active_q && phase_q == 3'd5) begin
      spatial_q <= block_first ? '0 : winner;
    end
  end

  // ==========================================================================
  // Block positions
  // ==========================================================================
  // A end at p - f(u), B end at p + u - f(u), with f(u) = (k * u) >>> 4
  meta_t                 p1_q;
  logic                  p1_valid_q;
  frc_qpos_t [Sides-1:0] x_q;
  frc_qpos_t [Sides-1:0] y_q;

  frc_qpos_t             fx;
  frc_qpos_t             fy;
  frc_qpos_t             block_x;
  frc_qpos_t             block_y;

  assign fx      = (frc_qpos_t'($signed({1'b0, k_i})) * frc_qpos_t'(cand_q.vec.x)) >>> 4;
  assign fy      = (frc_qpos_t'($signed({1'b0, k_i})) * frc_qpos_t'(cand_q.vec.y)) >>> 4;
  assign block_x = frc_qpos_t'({cand_q.col, 2'b00});
  assign block_y = frc_qpos_t'({cand_q.row, 2'b00});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= cand_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cand_valid_q) begin
      p1_q   <= cand_q;
      x_q[0] <= block_x - fx;
      y_q[0] <= block_y - fy;
      x_q[1] <= block_x + frc_qpos_t'(cand_q.vec.x) - fx;
      y_q[1] <= block_y + frc_qpos_t'(cand_q.vec.y) - fy;
    end
  end

  // ==========================================================================
  // Clamp to the picture
  // ==========================================================================
  function automatic frc_qpos_t clamp_pos(frc_qpos_t pos, frc_qpos_t high);
    if (pos < 0) begin
      return '0;
    end else if (pos > high) begin
      return high;
    end
    return pos;
  endfunction

  meta_t                             p2_q;
  logic                              p2_valid_q;
  frc_sgroup_t [Sides-1:0]           group_q;
  logic        [Sides-1:0][1:0]      bank_q;
  logic        [Sides-1:0][7:0]      word_q;
  logic        [Sides-1:0][3:0][1:0] row_sel_q;
  logic        [Sides-1:0][3:0][3:0] byte_sel_q;
  logic        [Sides-1:0][3:0]      used_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_valid_q <= 1'b0;
    end else begin
      p2_valid_q <= p1_valid_q;
    end
  end

  frc_sgroup_t [Sides-1:0]           group;
  logic        [Sides-1:0][1:0]      bank;
  logic        [Sides-1:0][7:0]      word;
  logic        [Sides-1:0][3:0][1:0] row_sel;
  logic        [Sides-1:0][3:0][3:0] byte_sel;
  logic        [Sides-1:0][3:0]      used;

  // The clamps bound every offset, so only its low bits are kept.
  always_comb begin
    frc_qpos_t x_high;
    frc_qpos_t y_high;
    frc_qpos_t x_base;
    frc_qpos_t y_base;
    frc_qpos_t x_word;
    /* verilator lint_off UNUSEDSIGNAL */
    frc_qpos_t sample;
    frc_qpos_t line;
    /* verilator lint_on UNUSEDSIGNAL */
    x_high = frc_qpos_t'(qw_i) - frc_qpos_t'(1);
    y_high = frc_qpos_t'(qh_i) - frc_qpos_t'(1);
    for (int side = 0; side < Sides; side++) begin
      x_base      = clamp_pos(x_q[side], x_high - frc_qpos_t'(3));
      y_base      = clamp_pos(y_q[side], y_high - frc_qpos_t'(3));
      x_word      = x_base >>> 3;
      group[side] = frc_mod17(9'(y_base >>> 2));
      bank[side]  = y_base[1:0];
      word[side]  = 8'(x_word);
      used[side]  = '0;
      for (int index = 0; index < 4; index++) begin
        sample = clamp_pos(x_q[side] + frc_qpos_t'(index), x_high) - (x_word <<< 3);
        line = clamp_pos(y_q[side] + frc_qpos_t'(index), y_high) - y_base;
        byte_sel[side][index] = 4'(sample);
        row_sel[side][index] = 2'(line);
        used[side][2'(line)] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (p1_valid_q) begin
      p2_q       <= p1_q;
      group_q    <= group;
      bank_q     <= bank;
      word_q     <= word;
      row_sel_q  <= row_sel;
      byte_sel_q <= byte_sel;
      used_q     <= used;
    end
  end

  // ==========================================================================
  // Line reads and unmatched lines
  // ==========================================================================
  meta_t p3_q;
  logic  p3_valid_q;
  logic  unmatched_q;
  logic  unmatched;

  assign rd_en_o    = p2_valid_q;
  assign rd_group_o = group_q;
  assign rd_bank_o  = bank_q;
  assign rd_word_o  = word_q;
  assign rd_row_o   = row_sel_q;
  assign rd_byte_o  = byte_sel_q;

  always_comb begin
    unmatched = 1'b0;
    for (int side = 0; side < Sides; side++) begin
      for (int offset = 0; offset < 4; offset++) begin
        logic [2:0] line_bank;
        logic [StoreGroupBits:0] line_group;
        frc_slot_t slot;
        line_bank  = {1'b0, bank_q[side]} + 3'(offset);
        line_group = {1'b0, group_q[side]} + (StoreGroupBits + 1)'(line_bank[2]);
        if (line_group >= (StoreGroupBits + 1)'(StoreGroups)) begin
          line_group = line_group - (StoreGroupBits + 1)'(StoreGroups);
        end
        slot = {StoreGroupBits'(line_group), line_bank[1:0]};
        if (used_q[side][offset] && bad_i[side][slot]) begin
          unmatched = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p3_valid_q <= 1'b0;
    end else begin
      p3_valid_q <= p2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p2_valid_q) begin
      p3_q <= p2_q;
      unmatched_q <= unmatched;
    end
  end

  // ==========================================================================
  // Sample select, inside the line stores
  // ==========================================================================
  meta_t p4_q;
  logic  p4_valid_q;
  logic  p4_unmatched_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p4_valid_q <= 1'b0;
    end else begin
      p4_valid_q <= p3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p3_valid_q) begin
      p4_q <= p3_q;
      p4_unmatched_q <= unmatched_q;
    end
  end

  // ==========================================================================
  // Absolute differences
  // ==========================================================================
  meta_t            p5_q;
  logic             p5_valid_q;
  logic             p5_unmatched_q;
  logic  [3:0][9:0] partial_q;
  logic  [7:0]      p5_penalty_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p5_valid_q <= 1'b0;
    end else begin
      p5_valid_q <= p4_valid_q;
    end
  end

  logic [3:0][9:0] partial;

  always_comb begin
    for (int row = 0; row < 4; row++) begin
      partial[row] = '0;
      for (int lane = 0; lane < 4; lane++) begin
        logic [7:0] a;
        logic [7:0] b;
        a = block_i[0][row][lane];
        b = block_i[1][row][lane];
        partial[row] = partial[row] + 10'(a > b ? 8'(a - b) : 8'(b - a));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (p4_valid_q) begin
      p5_q           <= p4_q;
      p5_unmatched_q <= p4_unmatched_q;
      partial_q      <= partial;
      p5_penalty_q   <= penalty_i[p4_q.index];
    end
  end

  // ==========================================================================
  // Cost and choice
  // ==========================================================================
  // Of equal costs the earlier candidate stays, so only a strictly lower
  // cost replaces the best. The penalty is looked up a stage earlier, so
  // the candidate loop is no longer than without it.
  frc_cost_t cost;
  frc_cand_t best_vec_q;
  frc_cost_t best_cost_q;
  frc_cost_t winner_cost;

  always_comb begin
    logic [13:0] total;
    total = 14'(partial_q[0]) + 14'(partial_q[1]) + 14'(partial_q[2]) + 14'(partial_q[3]) +
        14'(p5_penalty_q);
    if (p5_unmatched_q || total > 14'(CostMax)) begin
      cost = CostMax;
    end else begin
      cost = frc_cost_t'(total);
    end
  end

  assign last_wins = p5_valid_q && p5_q.index == 3'd7 && cost < best_cost_q;
  assign winner = last_wins ? p5_q.vec : best_vec_q;
  assign winner_cost = last_wins ? cost : best_cost_q;
  assign winner_valid = p5_valid_q && p5_q.index == 3'd7;
  assign cand5_best = frc_clamp(
      10'(best_vec_q.x) + 10'(d1_x), 9'(best_vec_q.y) + 9'(d1_y), range_i
  );
  assign cand5_last = frc_clamp(10'(p5_q.vec.x) + 10'(d1_x), 9'(p5_q.vec.y) + 9'(d1_y), range_i);

  always_ff @(posedge clk_i) begin
    if (p5_valid_q && (p5_q.index == 3'd0 || cost < best_cost_q)) begin
      best_vec_q  <= p5_q.vec;
      best_cost_q <= cost;
    end
  end

  // ==========================================================================
  // Results
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_o <= 1'b0;
    end else begin
      result_valid_o <= winner_valid && run_i && !start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (winner_valid) begin
      result_o.seq          <= p5_q.seq;
      result_o.pass2        <= p5_q.pass2;
      result_o.col          <= p5_q.col;
      result_o.vec.x        <= winner.x;
      result_o.vec.y        <= winner.y;
      result_o.vec.reliable <= winner_cost <= thresh_i;
    end
  end

  assign pipe_busy = cand_valid_q || p1_valid_q || p2_valid_q || p3_valid_q || p4_valid_q
      || p5_valid_q || result_valid_o;
  assign busy_o = active_q || pipe_busy;
  assign done_o = started_q && !busy_o && want >= rows_total;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  // The random updates of a block wait for its left neighbour, which is
  // chosen in the same cycle as candidate 5 is formed.
  `FRC_ASSERT(
      NeighbourInTime,
      active_q && phase_q == 3'd5 && !block_first |-> winner_valid && p5_q.seq == seq_q && p5_q.row == row_q && p5_q.col == (pass2_q ? col_q + 1'b1 : col_q - 1'b1))
  `FRC_ASSERT(RowInPicture, active_q |-> row_q < bh_i && col_q < bw_i)
  `FRC_ASSERT(CandidateInRange, cand_valid_q |-> cand_q.vec.x <= $signed({1'b0, range_i.x})
                                && cand_q.vec.x >= -$signed({1'b0, range_i.x})
                                && cand_q.vec.y <= $signed({1'b0, range_i.y})
                                && cand_q.vec.y >= -$signed({1'b0, range_i.y}))
  `FRC_COVER(UnmatchedCost, p5_valid_q && p5_unmatched_q)
  `FRC_COVER(RandomWins, winner_valid && !last_wins && best_cost_q != CostMax)

endmodule
