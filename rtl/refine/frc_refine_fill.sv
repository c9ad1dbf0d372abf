// ============================================================================
// frc_refine_fill.sv : segment window tags, fills and storage of one frame
// ============================================================================

`include "frc_assert.svh"

module frc_refine_fill
  import frc_pkg::*;
  import frc_refine_pkg::*;
(
    input logic       clk_i,
    // Assertions sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic       flush_i,
    input frc_buf_t   buf_i,
    input frc_coord_t width_i,
    input frc_coord_t height_i,

    // step to fill
    input  logic                        step_valid_i,
    input  frc_step_t                   step_i,
    input  frc_reach_t [RefineSegs-1:0] step_reach_i,
    output logic                        step_done_o,

    // steps whose chunks must stay, and steps with answers outstanding
    input  logic [Steps-1:0] live_i,
    output logic [Steps-1:0] pending_o,

    // read errors within the reach of the step about to be issued
    input  frc_reach_t [RefineSegs-1:0] check_reach_i,
    output logic       [RefineSegs-1:0] bad_o,

    // cache window port
    output logic         win_req_valid_o,
    input  logic         win_req_ready_i,
    output frc_win_req_t win_req_o,
    input  logic         win_rsp_valid_i,
    input  frc_win_rsp_t win_rsp_i,

    output frc_chunk_data_t ring_o[RefineSegs][RingRows][ChunkSlots]
);

  localparam int unsigned InfoDepth = 16;
  localparam int unsigned InfoBits = 4;
  localparam int unsigned PendBits = 8;

  typedef enum logic [1:0] {
    ColInside = 2'd0,
    ColLeft   = 2'd1,
    ColRight  = 2'd2
  } col_mode_e;

  // What a window answer is written to
  typedef struct packed {
    logic          stale;
    frc_step_t     step;
    frc_seg_t      seg;
    frc_slot_t     slot;
    frc_ring_row_t row;
    logic [1:0]    row_sel;
    col_mode_e     col_mode;
  } info_t;

  typedef struct packed {
    logic       valid;
    frc_chunk_t chunk;
    frc_line_t  line_lo;
    frc_line_t  line_hi;
  } tag_t;

  // ==========================================================================
  // Tags
  // ==========================================================================
  tag_t           [RefineSegs-1:0][ChunkSlots-1:0] tag_q;
  frc_slot_mask_t [     Steps-1:0][RefineSegs-1:0] used_q;
  frc_slot_mask_t [RefineSegs-1:0]                 held;

  always_comb begin
    held = '0;
    for (int step = 0; step < Steps; step++) begin
      if (live_i[step]) begin
        for (int seg = 0; seg < RefineSegs; seg++) begin
          held[seg] = held[seg] | used_q[step][seg];
        end
      end
    end
  end

  // ==========================================================================
  // Fill walk
  // ==========================================================================
  // For every segment the chunks of the step are compared with the tags at
  // once. Missing chunks are taken over together and then read pair by pair.
  typedef enum logic [1:0] {
    FillIdle  = 2'd0,
    FillCheck = 2'd1,
    FillIssue = 2'd2
  } fill_state_e;

  fill_state_e                                  state_q;
  frc_seg_t                                     seg_q;
  logic           [MaxChunks-1:0]               todo_q;
  frc_line_t      [MaxChunks-1:0]               todo_line_q;
  logic           [MaxChunks-1:0][PairBits-1:0] todo_pairs_q;
  logic           [ PairBits-1:0]               pair_q;

  frc_reach_t                                   reach;
  frc_line_t                                    reach_end;
  frc_chunk_t                                   chunk        [MaxChunks];
  frc_slot_t                                    chunk_slot   [MaxChunks];
  logic           [MaxChunks-1:0]               chunk_need;
  logic           [MaxChunks-1:0]               chunk_miss;
  frc_line_t      [MaxChunks-1:0]               fetch_line;
  logic           [MaxChunks-1:0][PairBits-1:0] fetch_pairs;
  frc_line_t      [MaxChunks-1:0]               keep_lo;
  frc_line_t      [MaxChunks-1:0]               keep_hi;
  logic                                         conflict;
  frc_slot_mask_t                               step_used;

  assign reach     = step_reach_i[seg_q];
  assign reach_end = reach.line_lo + LineBits'({reach.pairs, 1'b0}) - 1'b1;

  // A chunk that holds some of the lines keeps them and reads only the pairs
  // missing below or above, as long as the union still fits the ring. Lines
  // of the union map onto distinct ring rows, so live steps that use the
  // chunk are not disturbed and need not retire first.
  always_comb begin
    conflict  = 1'b0;
    step_used = '0;
    for (int j = 0; j < MaxChunks; j++) begin
      tag_t                     tag;
      logic                     same;
      logic                     below;
      logic                     above;
      logic      [PairBits-1:0] below_pairs;
      logic      [PairBits-1:0] above_pairs;
      frc_line_t                union_lo;
      frc_line_t                union_hi;
      frc_line_t                span_lo;
      frc_line_t                span_hi;
      logic                     extend;

      chunk[j]      = reach.chunk_lo + ChunkBits'(j);
      chunk_slot[j] = frc_slot_t'(chunk[j]);
      chunk_need[j] = 3'(j) <= reach.chunk_last;
      tag           = tag_q[seg_q][chunk_slot[j]];
      same          = tag.valid && tag.chunk == chunk[j];
      below         = tag.line_lo > reach.line_lo;
      above         = tag.line_hi < reach.line_hi;
      below_pairs   = PairBits'((tag.line_lo - reach.line_lo + 1'b1) >>> 1);
      above_pairs   = PairBits'((reach.line_hi - tag.line_hi + 1'b1) >>> 1);
      chunk_miss[j] = chunk_need[j] && !(same && !below && !above);

      // The pair rounding adds at most one line to the exact union.
      span_lo       = below ? reach.line_lo : tag.line_lo;
      span_hi       = above ? reach.line_hi : tag.line_hi;
      extend        = same && span_hi - span_lo < LineBits'(RingRows - 1);

      // Pairs to read and the lines held afterwards
      if (extend && below && !above) begin
        fetch_line[j]  = tag.line_lo - LineBits'({below_pairs, 1'b0});
        fetch_pairs[j] = below_pairs;
        union_lo       = fetch_line[j];
        union_hi       = tag.line_hi;
      end else if (extend && above && !below) begin
        fetch_line[j]  = tag.line_hi + 1'b1;
        fetch_pairs[j] = above_pairs;
        union_lo       = tag.line_lo;
        union_hi       = tag.line_hi + LineBits'({above_pairs, 1'b0});
      end else begin
        fetch_line[j]  = reach.line_lo;
        fetch_pairs[j] = reach.pairs;
        union_lo       = reach.line_lo;
        union_hi       = reach_end;
      end
      keep_lo[j] = union_lo;
      keep_hi[j] = union_hi;

      if (chunk_miss[j] && !extend && held[seg_q][chunk_slot[j]]) begin
        conflict = 1'b1;
      end
      if (chunk_need[j]) begin
        step_used[chunk_slot[j]] = 1'b1;
      end
    end
  end

  // Lowest chunk still to read
  logic [MaxChunks-1:0] todo_first;
  logic [          2:0] todo_index;
  logic                 last_pair;
  logic                 req_load;
  logic                 req_free;
  logic                 info_room;

  always_comb begin
    todo_first = todo_q & (~todo_q + 1'b1);
    todo_index = '0;
    for (int j = MaxChunks - 1; j >= 0; j--) begin
      if (todo_q[j]) begin
        todo_index = 3'(j);
      end
    end
  end

  // A segment ends with its last request, or at its compare when every
  // chunk is held already.
  logic seg_end;

  assign last_pair = pair_q + 1'b1 == todo_pairs_q[todo_index];
  assign req_load = state_q == FillIssue && todo_q != '0 && req_free && info_room;
  assign seg_end   = state_q == FillCheck && !conflict && chunk_miss == '0
                     || req_load && last_pair && (todo_q & ~todo_first) == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= FillIdle;
      seg_q        <= '0;
      todo_q       <= '0;
      todo_line_q  <= '0;
      todo_pairs_q <= '0;
      pair_q       <= '0;
      used_q       <= '0;
      tag_q        <= '0;
    end else if (flush_i) begin
      state_q <= FillIdle;
      seg_q   <= '0;
      todo_q  <= '0;
      pair_q  <= '0;
      tag_q   <= '0;
    end else begin
      case (state_q)
        FillIdle: begin
          if (step_valid_i) begin
            state_q <= FillCheck;
            seg_q   <= '0;
          end
        end
        FillCheck: begin
          if (!conflict) begin
            used_q[step_i][seg_q] <= step_used;
            todo_q                <= chunk_miss;
            todo_line_q           <= fetch_line;
            todo_pairs_q          <= fetch_pairs;
            pair_q                <= '0;
            if (seg_end) begin
              seg_q   <= seg_q + 1'b1;
              state_q <= seg_q == frc_seg_t'(RefineSegs - 1) ? FillIdle : FillCheck;
            end else begin
              state_q <= FillIssue;
            end
            for (int j = 0; j < MaxChunks; j++) begin
              if (chunk_miss[j]) begin
                tag_q[seg_q][chunk_slot[j]] <= '{
                    valid: 1'b1,
                    chunk: chunk[j],
                    line_lo: keep_lo[j],
                    line_hi: keep_hi[j]
                };
              end
            end
          end
        end
        FillIssue: begin
          if (req_load) begin
            pair_q <= last_pair ? '0 : pair_q + 1'b1;
            if (last_pair) begin
              todo_q <= todo_q & ~todo_first;
            end
          end
          if (seg_end) begin
            seg_q   <= seg_q + 1'b1;
            state_q <= seg_q == frc_seg_t'(RefineSegs - 1) ? FillIdle : FillCheck;
          end
        end
        default: state_q <= FillIdle;
      endcase
    end
  end

  assign step_done_o = seg_end && seg_q == frc_seg_t'(RefineSegs - 1);

  // ==========================================================================
  // Request stage
  // ==========================================================================
  // A request on the port is held until the cache takes it, across a flush
  // as well, and its answer is then dropped.
  logic         req_valid_q;
  frc_win_req_t req_q;
  info_t        req_info_q;
  logic         req_take;
  logic         req_stale_q;

  assign req_take = win_req_valid_o && win_req_ready_i;
  assign req_free = !req_valid_q || req_take;

  // Window and answer placement of the next pair. Chunks and lines outside
  // the picture read the edge window and replicate its edge samples.
  frc_win_req_t next_req;
  info_t        next_info;

  always_comb begin
    frc_line_t                   line;
    frc_line_t                   line_y;
    frc_line_t                   line_top;
    frc_line_t                   line_last;
    frc_line_t                   line_next;
    frc_line_t                   row0;
    frc_line_t                   row1;
    logic signed [ChunkBits+3:0] col;
    logic signed [ChunkBits+3:0] col_last;

    line               = todo_line_q[todo_index] + LineBits'({pair_q, 1'b0});
    line_top           = LineBits'(height_i) - LineBits'(WinHeight);
    line_last          = LineBits'(height_i) - 1'b1;
    line_next          = line + 1;
    line_y             = line < 0 ? '0 : (line > line_top ? line_top : line);
    row0               = line < 0 ? '0 : (line > line_last ? line_last : line);
    row1               = line_next < 0 ? '0 : (line_next > line_last ? line_last : line_next);
    col                = (ChunkBits + 4)'(chunk[todo_index]) <<< 3;
    col_last           = (ChunkBits + 4)'(width_i) - (ChunkBits + 4)'(WinWidth);

    next_req.buf_idx   = buf_i;
    next_req.y         = CoordBits'(line_y);
    next_req.x         = col < 0 ? '0 : (col > col_last ? CoordBits'(col_last) : CoordBits'(col));
    next_info.stale    = 1'b0;
    next_info.step     = step_i;
    next_info.seg      = seg_q;
    next_info.slot     = chunk_slot[todo_index];
    next_info.row      = frc_ring_row_t'(line);
    next_info.row_sel  = {row1 != line_y, row0 != line_y};
    next_info.col_mode = col < 0 ? ColLeft : (col > col_last ? ColRight : ColInside);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q       <= '0;
      req_info_q  <= '0;
      req_stale_q <= 1'b0;
    end else begin
      if (req_load && !flush_i) begin
        req_valid_q <= 1'b1;
        req_stale_q <= 1'b0;
        req_q       <= next_req;
        req_info_q  <= next_info;
      end else if (req_take) begin
        req_valid_q <= 1'b0;
      end
      if (flush_i) begin
        req_stale_q <= 1'b1;
      end
    end
  end

  assign win_req_valid_o = req_valid_q;
  assign win_req_o       = req_q;

  // ==========================================================================
  // Answer bookkeeping
  // ==========================================================================
  info_t                info_q       [InfoDepth];
  logic  [InfoBits-1:0] info_wr_q;
  logic  [InfoBits-1:0] info_rd_q;
  logic  [  InfoBits:0] info_count_q;
  info_t                head;
  logic                 head_live;
  logic  [PendBits-1:0] pend_q       [    Steps];

  // One slot is kept for the request being loaded.
  assign info_room = info_count_q + (InfoBits + 1)'(req_valid_q) < (InfoBits + 1)'(InfoDepth);
  assign head      = info_q[info_rd_q];
  assign head_live = win_rsp_valid_i && !head.stale;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info_wr_q    <= '0;
      info_rd_q    <= '0;
      info_count_q <= '0;
      for (int entry = 0; entry < InfoDepth; entry++) begin
        info_q[entry] <= '0;
      end
    end else begin
      if (flush_i) begin
        for (int entry = 0; entry < InfoDepth; entry++) begin
          info_q[entry].stale <= 1'b1;
        end
      end
      if (req_take) begin
        info_q[info_wr_q]       <= req_info_q;
        info_q[info_wr_q].stale <= req_stale_q || flush_i;
      end
      info_wr_q    <= info_wr_q + InfoBits'(req_take);
      info_rd_q    <= info_rd_q + InfoBits'(win_rsp_valid_i);
      info_count_q <= info_count_q + (InfoBits + 1)'(req_take) - (InfoBits + 1)'(win_rsp_valid_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int step = 0; step < Steps; step++) begin
        pend_q[step] <= '0;
      end
    end else if (flush_i) begin
      for (int step = 0; step < Steps; step++) begin
        pend_q[step] <= '0;
      end
    end else begin
      for (int step = 0; step < Steps; step++) begin
        pend_q[step] <= pend_q[step]
                        + PendBits'(req_take && !req_stale_q
                                    && req_info_q.step == frc_step_t'(step))
                        - PendBits'(head_live && head.step == frc_step_t'(step));
      end
    end
  end

  always_comb begin
    for (int step = 0; step < Steps; step++) begin
      pending_o[step] = pend_q[step] != '0;
    end
  end

  // ==========================================================================
  // Storage and read errors
  // ==========================================================================
  frc_row_mask_t                                 bad_q      [RefineSegs][ChunkSlots];

  // Ring position and window sample of every written sample
  frc_ring_row_t [WinHeight-1:0]                 write_row;
  frc_sample_t   [WinHeight-1:0][ChunkWidth-1:0] write_data;

  always_comb begin
    for (int r = 0; r < WinHeight; r++) begin
      write_row[r] = head.row + frc_ring_row_t'(r);
      for (int c = 0; c < ChunkWidth; c++) begin
        case (head.col_mode)
          ColLeft:  write_data[r][c] = win_rsp_i.pix[head.row_sel[r]][0].y;
          ColRight: write_data[r][c] = win_rsp_i.pix[head.row_sel[r]][WinWidth-1].y;
          default:  write_data[r][c] = win_rsp_i.pix[head.row_sel[r]][c].y;
        endcase
      end
    end
  end

  // Every chunk of a ring line is a register with its own write enable, and
  // the loops below index it by constants only, so the storage maps onto
  // plain enabled flops.
  frc_chunk_data_t chunk_q[RefineSegs][RingRows][ChunkSlots];

  always_ff @(posedge clk_i) begin
    for (int seg = 0; seg < RefineSegs; seg++) begin
      for (int row = 0; row < RingRows; row++) begin
        for (int slot = 0; slot < ChunkSlots; slot++) begin
          if (head_live && head.seg == frc_seg_t'(seg) && head.slot == frc_slot_t'(slot)) begin
            if (write_row[0] == frc_ring_row_t'(row)) begin
              chunk_q[seg][row][slot] <= write_data[0];
            end else if (write_row[1] == frc_ring_row_t'(row)) begin
              chunk_q[seg][row][slot] <= write_data[1];
            end
          end
        end
      end
    end
  end

  assign ring_o = chunk_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int seg = 0; seg < RefineSegs; seg++) begin
        for (int slot = 0; slot < ChunkSlots; slot++) begin
          bad_q[seg][slot] <= '0;
        end
      end
    end else begin
      // Every answer sets or clears the error marks of its own two rows
      // only, because a chunk keeps the marks of lines it still holds.
      if (head_live) begin
        bad_q[head.seg][head.slot][head.row]                    <= win_rsp_i.err;
        bad_q[head.seg][head.slot][head.row+frc_ring_row_t'(1)] <= win_rsp_i.err;
      end
    end
  end

  always_comb begin
    for (int seg = 0; seg < RefineSegs; seg++) begin
      // The pair count of the reach is not needed to find errors.
      /* verilator lint_off UNUSEDSIGNAL */
      frc_reach_t    check;
      /* verilator lint_on UNUSEDSIGNAL */
      frc_row_mask_t rows;
      check = check_reach_i[seg];
      rows  = '0;
      for (int r = 0; r < RingRows; r++) begin
        frc_line_t line;
        line = check.line_lo + LineBits'(r);
        if (line <= check.line_hi) begin
          rows[frc_ring_row_t'(line)] = 1'b1;
        end
      end
      bad_o[seg] = 1'b0;
      for (int j = 0; j < MaxChunks; j++) begin
        frc_slot_t slot;
        slot = frc_slot_t'(check.chunk_lo + ChunkBits'(j));
        if (3'(j) <= check.chunk_last && (bad_q[seg][slot] & rows) != '0) begin
          bad_o[seg] = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `FRC_ASSERT_STABLE(ReqStable, win_req_valid_o, win_req_ready_i, win_req_o)
  `FRC_ASSERT(AnswerExpected, win_rsp_valid_i |-> info_count_q != '0)
  `FRC_ASSERT(InfoBound, info_count_q <= (InfoBits + 1)'(InfoDepth))
  `FRC_ASSERT(EvenX, win_req_valid_o |-> !win_req_o.x[0])

endmodule
