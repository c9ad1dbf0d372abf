// ============================================================================
// frc_refine_walk.sv : coarse-vector requests and block records
// ============================================================================

`include "frc_assert.svh"

module frc_refine_walk
  import frc_pkg::*;
  import frc_refine_pkg::*;
(
    input logic           clk_i,
    input logic           rst_ni,
    input logic           flush_i,
    input logic           start_i,
    input frc_block_col_t seg_blocks_i,
    input frc_block_col_t blocks_w_i,
    input frc_tile_row_t  blocks_h_i,
    input frc_row_group_t groups_i,

    // coarse vectors
    output logic           cvec_req_valid_o,
    output frc_tile_row_t  cvec_req_row_o,
    output frc_block_col_t cvec_req_col_o,
    input  logic           cvec_rsp_valid_i,
    input  frc_cvec_t      cvec_rsp_i,

    // block records in step order
    output logic            blk_valid_o,
    input  logic            blk_ready_i,
    output frc_refine_blk_t blk_o
);

  localparam int unsigned MaxOutstanding = 8;
  localparam int unsigned CountBits = 4;
  localparam int unsigned RecDepth = 4;
  localparam int unsigned RecBits = 2;

  typedef logic [CountBits-1:0] count_t;

  // Kinds in request order
  typedef enum logic [1:0] {
    KindLeft  = 2'd0,
    KindC     = 2'd1,
    KindRight = 2'd2,
    KindVert  = 2'd3
  } kind_e;

  typedef struct packed {
    frc_row_group_t group;
    frc_block_col_t bx;
    frc_seg_t       seg;
    logic           first;
    logic [3:0]     need;
  } rec_t;

  // ==========================================================================
  // Walk position
  // ==========================================================================
  logic                 run_q;
  frc_row_group_t       group_q;
  frc_block_col_t       block_q;
  frc_seg_t             seg_q;
  kind_e                kind_q;

  frc_block_col_t       bx;
  frc_tile_row_t        by;
  frc_tile_row_t        vrow;
  logic                 vert_in;
  logic                 first;
  logic           [3:0] need;

  always_comb begin
    bx              = frc_block_col_t'(seg_blocks_i * seg_q) + block_q;
    by              = frc_tile_row_t'(group_q >> 1);
    first           = block_q == '0;
    vert_in         = group_q[0] ? (by + 1'b1 < blocks_h_i) : (by != '0);
    vrow            = group_q[0] ? by + 1'b1 : by - 1'b1;
    need            = '0;
    need[KindLeft]  = first && bx != '0;
    need[KindC]     = first;
    need[KindRight] = bx + 1'b1 < blocks_w_i;
    need[KindVert]  = vert_in;
  end

  // ==========================================================================
  // Requests
  // ==========================================================================
  count_t outstanding_q;
  count_t drop_q;
  count_t ans_count_q;
  logic   rec_full;
  logic   rec_push;
  logic   req_fire;
  logic   step_ok;
  logic   rsp_live;

  // A record enters the queue with its first kind, and the walk spends one
  // cycle per kind whether or not the kind is asked for.
  assign step_ok  = run_q
                    && (kind_q != KindLeft || !rec_full)
                    && (!need[kind_q] || outstanding_q + ans_count_q < count_t'(MaxOutstanding));
  assign rec_push = step_ok && kind_q == KindLeft && !flush_i;
  assign req_fire = step_ok && need[kind_q] && !flush_i;

  assign cvec_req_valid_o = req_fire;
  assign cvec_req_row_o = kind_q == KindVert ? vrow : by;
  always_comb begin
    case (kind_q)
      KindLeft:  cvec_req_col_o = bx - 1'b1;
      KindRight: cvec_req_col_o = bx + 1'b1;
      default:   cvec_req_col_o = bx;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q   <= 1'b0;
      group_q <= '0;
      block_q <= '0;
      seg_q   <= '0;
      kind_q  <= KindLeft;
    end else if (flush_i) begin
      run_q   <= 1'b0;
      group_q <= '0;
      block_q <= '0;
      seg_q   <= '0;
      kind_q  <= KindLeft;
    end else if (start_i) begin
      run_q <= 1'b1;
    end else if (step_ok) begin
      kind_q <= kind_e'(kind_q + 1'b1);
      if (kind_q == KindVert) begin
        seg_q <= seg_q + 1'b1;
        if (seg_q == frc_seg_t'(RefineSegs - 1)) begin
          if (block_q + 1'b1 == seg_blocks_i) begin
            block_q <= '0;
            if (group_q + 1'b1 == groups_i) begin
              run_q <= 1'b0;
            end
            group_q <= group_q + 1'b1;
          end else begin
            block_q <= block_q + 1'b1;
          end
        end
      end
    end
  end

  // Responses to requests made before a flush are dropped.
  assign rsp_live = cvec_rsp_valid_i && drop_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      drop_q        <= '0;
    end else begin
      outstanding_q <= outstanding_q + count_t'(req_fire) - count_t'(cvec_rsp_valid_i);
      if (flush_i) begin
        drop_q <= outstanding_q - count_t'(cvec_rsp_valid_i);
      end else if (cvec_rsp_valid_i && drop_q != '0) begin
        drop_q <= drop_q - 1'b1;
      end
    end
  end

  // ==========================================================================
  // Record queue
  // ==========================================================================
  rec_t               rec_q       [RecDepth];
  logic [RecBits-1:0] rec_wr_q;
  logic [RecBits-1:0] rec_rd_q;
  logic [  RecBits:0] rec_count_q;
  logic               rec_pop;
  rec_t               head;

  assign rec_full = rec_count_q == (RecBits + 1)'(RecDepth);
  assign head     = rec_q[rec_rd_q];

  always_ff @(posedge clk_i) begin
    if (rec_push) begin
      rec_q[rec_wr_q] <= '{group: group_q, bx: bx, seg: seg_q, first: first, need: need};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_wr_q    <= '0;
      rec_rd_q    <= '0;
      rec_count_q <= '0;
    end else if (flush_i) begin
      rec_wr_q    <= '0;
      rec_rd_q    <= '0;
      rec_count_q <= '0;
    end else begin
      rec_wr_q    <= rec_wr_q + RecBits'(rec_push);
      rec_rd_q    <= rec_rd_q + RecBits'(rec_pop);
      rec_count_q <= rec_count_q + (RecBits + 1)'(rec_push) - (RecBits + 1)'(rec_pop);
    end
  end

  // ==========================================================================
  // Answer queue
  // ==========================================================================
  // Answers wait here until the record they belong to is at the head.
  frc_cvec_t       ans_q    [MaxOutstanding];
  logic      [2:0] ans_wr_q;
  logic      [2:0] ans_rd_q;
  logic            ans_pop;

  always_ff @(posedge clk_i) begin
    if (rsp_live) begin
      ans_q[ans_wr_q] <= cvec_rsp_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ans_wr_q    <= '0;
      ans_rd_q    <= '0;
      ans_count_q <= '0;
    end else if (flush_i) begin
      ans_wr_q    <= '0;
      ans_rd_q    <= '0;
      ans_count_q <= '0;
    end else begin
      ans_wr_q    <= ans_wr_q + 3'(rsp_live);
      ans_rd_q    <= ans_rd_q + 3'(ans_pop);
      ans_count_q <= ans_count_q + count_t'(rsp_live) - count_t'(ans_pop);
    end
  end

  // ==========================================================================
  // Assembly
  // ==========================================================================
  // Each answer fills the lowest kind of the head record still missing.
  frc_cvec_t       [           3:0] got_vec_q;
  logic            [           3:0] got_q;
  logic            [           3:0] missing;
  logic            [           3:0] take;
  frc_cvec_t       [RefineSegs-1:0] prev_c_q;
  frc_cvec_t       [RefineSegs-1:0] prev_right_q;
  logic                             complete;
  logic                             out_free;
  frc_refine_blk_t                  blk;

  assign missing  = rec_count_q != '0 ? head.need & ~got_q : '0;
  assign take     = missing & (~missing + 1'b1);
  assign ans_pop  = missing != '0 && ans_count_q != '0;
  assign complete = rec_count_q != '0 && missing == '0;
  assign out_free = !blk_valid_o || blk_ready_i;
  assign rec_pop  = complete && out_free;

  always_comb begin
    frc_cvec_t c;

    c = head.first ? got_vec_q[KindC] : prev_right_q[head.seg];
    blk.group = head.group;
    blk.bx = head.bx;
    blk.first = head.first;
    blk.nb.c = c;
    blk.nb.left = head.first ? (head.need[KindLeft] ? got_vec_q[KindLeft] : c) : prev_c_q[head.seg];
    blk.nb.right = head.need[KindRight] ? got_vec_q[KindRight] : c;
    blk.nb.vert = head.need[KindVert] ? got_vec_q[KindVert] : c;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      got_q        <= '0;
      got_vec_q    <= '0;
      prev_c_q     <= '0;
      prev_right_q <= '0;
    end else if (flush_i) begin
      got_q <= '0;
    end else begin
      if (rec_pop) begin
        got_q                  <= '0;
        prev_c_q[head.seg]     <= blk.nb.c;
        prev_right_q[head.seg] <= blk.nb.right;
      end else if (ans_pop) begin
        got_q <= got_q | take;
      end
      if (ans_pop) begin
        for (int kind = 0; kind < 4; kind++) begin
          if (take[kind]) begin
            got_vec_q[kind] <= ans_q[ans_rd_q];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blk_valid_o <= 1'b0;
      blk_o       <= '0;
    end else if (flush_i) begin
      blk_valid_o <= 1'b0;
    end else if (out_free) begin
      blk_valid_o <= rec_pop;
      if (rec_pop) begin
        blk_o <= blk;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `FRC_ASSERT(OutstandingLimit, outstanding_q <= count_t'(MaxOutstanding))
  `FRC_ASSERT(DropWithinOutstanding, drop_q <= outstanding_q)
  `FRC_ASSERT(AnswerRoom, rsp_live |-> ans_count_q < count_t'(MaxOutstanding) || ans_pop)
  logic blk_held;

  assign blk_held = blk_valid_o && !blk_ready_i && !flush_i;

  `FRC_ASSERT(BlkStable, blk_held |=> blk_valid_o && $stable(blk_o) || flush_i)

endmodule
