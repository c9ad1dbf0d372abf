// ============================================================================
// frc_refine_loop.sv : four-stage candidate loop of the four lanes
// ============================================================================

`include "frc_assert.svh"

module frc_refine_loop
  import frc_pkg::*;
  import frc_refine_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             flush_i,
    input logic [KBits-1:0] k_weight_i,

    // pixel issue
    input logic                                             issue_i,
    input frc_step_t                                        issue_step_i,
    input frc_seg_t                                         issue_seg_i,
    input logic             [PixelBits-1:0]                 issue_pixel_i,
    input logic                                             issue_bad_i,
    input frc_refine_desc_t [    Steps-1:0][RefineSegs-1:0] desc_i,

    // segment windows of A and B
    input frc_chunk_data_t ring_a_i[RefineSegs][RingRows][ChunkSlots],
    input frc_chunk_data_t ring_b_i[RefineSegs][RingRows][ChunkSlots],

    // one column of four lines
    output logic            out_valid_o,
    output frc_refine_out_t out_o
);

  localparam int signed QuinX[QuinSamples] = '{-1, 1, -2, 0, 2, -2, 0, 2};
  localparam int signed QuinY[QuinSamples] = '{0, 0, -1, -1, -1, 1, 1, 1};
  localparam int unsigned MagBits = DistBits;
  localparam int unsigned WeightOne = 256;

  typedef logic [PixBits-1:0] diff_t;

  // Per-pixel state carried down the stages
  typedef struct packed {
    logic       valid;
    frc_seg_t   seg;
    logic       bad;
    logic       reliable;
    frc_coord_t x;
    frc_coord_t y;
  } pix_t;

  // Stage 2 input of one candidate
  typedef struct packed {
    frc_ring_col_t col_a;
    frc_ring_col_t col_b;
    frc_ring_row_t row_a;
    frc_ring_row_t row_b;
    frc_square_t   dist_x;
    frc_square_t   dist_y;
    frc_square_t   mag_x;
    frc_square_t   mag_y;
    frc_vec_t      vec;
  } addr_t;

  // Stage 3 input of one candidate
  typedef struct packed {
    diff_t [QuinSamples-1:0] diff;
    logic [WeightBits-1:0]   weight;
    logic [MagBits-1:0]      mag;
    frc_vec_t                vec;
  } match_t;

  // Stage 4 input of one candidate
  typedef struct packed {
    logic [WciBits-1:0] wci;
    logic [BmeBits-1:0] bme;
    logic [MagBits-1:0] mag;
    frc_vec_t           vec;
  } score_t;

  // ==========================================================================
  // Stage 1: address
  // ==========================================================================
  // Registers loaded at issue
  logic                      s1_valid_q;
  frc_step_t                 s1_step_q;
  frc_seg_t                  s1_seg_q;
  logic      [PixelBits-1:0] s1_pixel_q;
  logic                      s1_bad_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_step_q  <= '0;
      s1_seg_q   <= '0;
      s1_pixel_q <= '0;
      s1_bad_q   <= 1'b0;
    end else begin
      s1_valid_q <= issue_i && !flush_i;
      if (issue_i) begin
        s1_step_q  <= issue_step_i;
        s1_seg_q   <= issue_seg_i;
        s1_pixel_q <= issue_pixel_i;
        s1_bad_q   <= issue_bad_i;
      end
    end
  end

  frc_vec_t         [ RefineSegs-1:0][RefineLanes-1:0] left_q;
  // The window reach of the block is for the fills only.
  /* verilator lint_off UNUSEDSIGNAL */
  frc_refine_desc_t                                    desc;
  /* verilator lint_on UNUSEDSIGNAL */
  pix_t                                                s1_pix;
  addr_t            [RefineLanes-1:0][      Cands-1:0] s1_addr;

  assign desc = desc_i[s1_step_q][s1_seg_q];

  always_comb begin
    s1_pix.valid    = s1_valid_q;
    s1_pix.seg      = s1_seg_q;
    s1_pix.bad      = s1_bad_q;
    s1_pix.reliable = desc.reliable;
    s1_pix.x        = desc.x + CoordBits'(s1_pixel_q);
    s1_pix.y        = desc.y;

    for (int lane = 0; lane < RefineLanes; lane++) begin
      frc_vec_t                 left;
      logic signed [VecXBits:0] rel_x;
      logic signed [VecXBits:0] rel_y;
      frc_offset_t [       2:0] near_x;
      frc_offset_t [       2:0] near_y;
      frc_offset_t [ Cands-1:0] ox;
      frc_offset_t [ Cands-1:0] oy;

      // The first pixel of a segment starts from C.
      left  = (desc.first && s1_pixel_q == '0) ? desc.coarse : left_q[s1_seg_q][lane];
      rel_x = (VecXBits + 1)'(left.x) - (VecXBits + 1)'(desc.base.x);
      rel_y = (VecXBits + 1)'(left.y) - (VecXBits + 1)'(desc.base.y);
      for (int d = 0; d < 3; d++) begin
        logic signed [VecXBits:0] px;
        logic signed [VecXBits:0] py;
        px = rel_x + (VecXBits + 1)'(d - 1);
        py = rel_y + (VecXBits + 1)'(d - 1);
        near_x[d] = px < 0 ? '0 : (px > (VecXBits + 1)'(desc.top_x) ? desc.top_x : OffsetBits'(px));
        near_y[d] = py < 0 ? '0 : (py > (VecXBits + 1)'(desc.top_y) ? desc.top_y : OffsetBits'(py));
      end

      // candidates 0 to 8 around L, then C, H and V
      for (int c = 0; c < NeighCands; c++) begin
        ox[c] = near_x[c%3];
        oy[c] = near_y[c/3];
      end
      ox[CandC]   = desc.cand_x[NbC];
      oy[CandC]   = desc.cand_y[NbC];
      ox[CandC+1] = s1_pixel_q < 3'd4 ? desc.cand_x[NbLeft] : desc.cand_x[NbRight];
      oy[CandC+1] = s1_pixel_q < 3'd4 ? desc.cand_y[NbLeft] : desc.cand_y[NbRight];
      ox[CandC+2] = desc.cand_x[NbVert];
      oy[CandC+2] = desc.cand_y[NbVert];

      for (int c = 0; c < Cands; c++) begin
        s1_addr[lane][c].col_a  = desc.tab_x.ring_a[ox[c]] + RingColBits'(s1_pixel_q);
        s1_addr[lane][c].col_b  = desc.tab_x.ring_b[ox[c]] + RingColBits'(s1_pixel_q);
        s1_addr[lane][c].row_a  = RingRowBits'(desc.tab_y.ring_a[oy[c]]) + RingRowBits'(lane);
        s1_addr[lane][c].row_b  = RingRowBits'(desc.tab_y.ring_b[oy[c]]) + RingRowBits'(lane);
        s1_addr[lane][c].dist_x = desc.tab_x.distance[ox[c]];
        s1_addr[lane][c].dist_y = desc.tab_y.distance[oy[c]];
        s1_addr[lane][c].mag_x  = desc.tab_x.mag[ox[c]];
        s1_addr[lane][c].mag_y  = desc.tab_y.mag[oy[c]];
        s1_addr[lane][c].vec.x  = desc.base.x + VecXBits'(ox[c]);
        s1_addr[lane][c].vec.y  = desc.base.y + VecYBits'(oy[c]);
      end
    end
  end

  // ==========================================================================
  // Stage 2: window read and weights
  // ==========================================================================
  pix_t                                s2_pix_q;
  addr_t  [RefineLanes-1:0][Cands-1:0] s2_addr_q;
  match_t [RefineLanes-1:0][Cands-1:0] s2_match;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_pix_q  <= '0;
      s2_addr_q <= '0;
    end else begin
      s2_pix_q       <= s1_pix;
      s2_pix_q.valid <= s1_pix.valid && !flush_i;
      if (s1_pix.valid) begin
        s2_addr_q <= s1_addr;
      end
    end
  end

  // The window of the segment in stage 2 is selected once. Each candidate
  // then takes the three lines of its quincunx as whole ring lines and picks
  // its samples from them, which keeps every read to one 32-way and one
  // 64-way select.
  typedef frc_sample_t [RingCols-1:0] ring_line_t;

  ring_line_t [RingRows-1:0] cur_a;
  ring_line_t [RingRows-1:0] cur_b;

  // Every index is a constant here, so the selection is a 4-way mux per
  // sample rather than an indexed read of the whole ring.
  always_comb begin
    for (int row = 0; row < RingRows; row++) begin
      for (int slot = 0; slot < ChunkSlots; slot++) begin
        case (s2_pix_q.seg)
          2'd0: begin
            cur_a[row][slot*ChunkWidth+:ChunkWidth] = ring_a_i[0][row][slot];
            cur_b[row][slot*ChunkWidth+:ChunkWidth] = ring_b_i[0][row][slot];
          end
          2'd1: begin
            cur_a[row][slot*ChunkWidth+:ChunkWidth] = ring_a_i[1][row][slot];
            cur_b[row][slot*ChunkWidth+:ChunkWidth] = ring_b_i[1][row][slot];
          end
          2'd2: begin
            cur_a[row][slot*ChunkWidth+:ChunkWidth] = ring_a_i[2][row][slot];
            cur_b[row][slot*ChunkWidth+:ChunkWidth] = ring_b_i[2][row][slot];
          end
          default: begin
            cur_a[row][slot*ChunkWidth+:ChunkWidth] = ring_a_i[3][row][slot];
            cur_b[row][slot*ChunkWidth+:ChunkWidth] = ring_b_i[3][row][slot];
          end
        endcase
      end
    end
  end

  for (genvar lane = 0; lane < RefineLanes; lane++) begin : gen_read_lane
    for (genvar c = 0; c < Cands; c++) begin : gen_read_cand
      addr_t                         addr;
      ring_line_t  [            2:0] band_a;
      ring_line_t  [            2:0] band_b;
      frc_sample_t [QuinSamples-1:0] sample_a;
      frc_sample_t [QuinSamples-1:0] sample_b;
      logic        [   DistBits-1:0] distance;

      assign addr = s2_addr_q[lane][c];

      for (genvar dy = 0; dy < 3; dy++) begin : gen_band
        assign band_a[dy] = cur_a[addr.row_a+RingRowBits'(dy-1)];
        assign band_b[dy] = cur_b[addr.row_b+RingRowBits'(dy-1)];
      end

      for (genvar q = 0; q < QuinSamples; q++) begin : gen_sample
        assign sample_a[q] = band_a[QuinY[q]+1][addr.col_a+RingColBits'(QuinX[q])];
        assign sample_b[q] = band_b[QuinY[q]+1][addr.col_b+RingColBits'(QuinX[q])];
        assign s2_match[lane][c].diff[q] = sample_a[q] > sample_b[q] ? sample_a[q] - sample_b[q]
                                                                     : sample_b[q] - sample_a[q];
      end

      assign distance = DistBits'(addr.dist_x) + DistBits'(addr.dist_y);
      assign s2_match[lane][c].weight = WeightBits'(WeightOne)
                                        + WeightBits'(k_weight_i) * WeightBits'(distance);
      assign s2_match[lane][c].mag = MagBits'(addr.mag_x) + MagBits'(addr.mag_y);
      assign s2_match[lane][c].vec = addr.vec;
    end
  end

  // ==========================================================================
  // Stage 3: BME and weighted index
  // ==========================================================================
  // The eight differences and the product form one carry-save tree, so the
  // BME is resolved only for the output.
  pix_t                                s3_pix_q;
  match_t [RefineLanes-1:0][Cands-1:0] s3_match_q;
  score_t [RefineLanes-1:0][Cands-1:0] s3_score;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_pix_q   <= '0;
      s3_match_q <= '0;
    end else begin
      s3_pix_q       <= s2_pix_q;
      s3_pix_q.valid <= s2_pix_q.valid && !flush_i;
      if (s2_pix_q.valid) begin
        s3_match_q <= s2_match;
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < RefineLanes; lane++) begin
      for (int c = 0; c < Cands; c++) begin
        logic [BmeBits-1:0] bme;
        logic [WciBits-1:0] wci;
        bme = '0;
        wci = '0;
        for (int q = 0; q < QuinSamples; q++) begin
          bme = bme + BmeBits'(s3_match_q[lane][c].diff[q]);
          wci = wci + WciBits'(s3_match_q[lane][c].diff[q]) * WciBits'(s3_match_q[lane][c].weight);
        end
        s3_score[lane][c].wci = wci;
        s3_score[lane][c].bme = bme;
        s3_score[lane][c].mag = s3_match_q[lane][c].mag;
        s3_score[lane][c].vec = s3_match_q[lane][c].vec;
      end
    end
  end

  // ==========================================================================
  // Stage 4: compare and select
  // ==========================================================================
  // Every pair is compared at once. A candidate wins when it is below every
  // later one and not above any earlier one, on WCI and then length.
  pix_t                                   s4_pix_q;
  score_t    [RefineLanes-1:0][Cands-1:0] s4_score_q;
  frc_rvec_t [RefineLanes-1:0]            s4_result;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_pix_q   <= '0;
      s4_score_q <= '0;
    end else begin
      s4_pix_q       <= s3_pix_q;
      s4_pix_q.valid <= s3_pix_q.valid && !flush_i;
      if (s3_pix_q.valid) begin
        s4_score_q <= s3_score;
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < RefineLanes; lane++) begin
      logic      [Cands-1:0][Cands-1:0] ahead;
      logic      [Cands-1:0]            win;
      frc_rvec_t                        result;

      for (int i = 0; i < Cands; i++) begin
        for (int j = 0; j < Cands; j++) begin
          ahead[i][j] = 1'b0;
        end
      end
      for (int i = 0; i < Cands; i++) begin
        for (int j = i + 1; j < Cands; j++) begin
          ahead[i][j] = {s4_score_q[lane][i].wci, s4_score_q[lane][i].mag}
                         <= {s4_score_q[lane][j].wci, s4_score_q[lane][j].mag};
          ahead[j][i] = !ahead[i][j];
        end
      end
      for (int i = 0; i < Cands; i++) begin
        win[i] = 1'b1;
        for (int j = 0; j < Cands; j++) begin
          if (j != i && !ahead[i][j]) begin
            win[i] = 1'b0;
          end
        end
      end

      result = '0;
      for (int i = 0; i < Cands; i++) begin
        if (win[i]) begin
          result.vec = result.vec | s4_score_q[lane][i].vec;
          result.bme = result.bme | s4_score_q[lane][i].bme;
        end
      end
      result.reliable = s4_pix_q.reliable;
      if (s4_pix_q.bad) begin
        result.vec = s4_score_q[lane][CandC].vec;
        result.bme = BmeUnmatched;
      end
      s4_result[lane] = result;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_q      <= '0;
      out_valid_o <= 1'b0;
      out_o       <= '0;
    end else begin
      out_valid_o <= s4_pix_q.valid && !flush_i;
      if (s4_pix_q.valid) begin
        for (int lane = 0; lane < RefineLanes; lane++) begin
          left_q[s4_pix_q.seg][lane] <= s4_result[lane].vec;
        end
        out_o.x   <= s4_pix_q.x;
        out_o.y   <= s4_pix_q.y;
        out_o.pix <= s4_result;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  for (genvar lane = 0; lane < RefineLanes; lane++) begin : gen_check
    logic [Cands-1:0] win_check;
    always_comb begin
      for (int i = 0; i < Cands; i++) begin
        win_check[i] = 1'b1;
        for (int j = 0; j < Cands; j++) begin
          if (j < i && {s4_score_q[lane][j].wci, s4_score_q[lane][j].mag}
                       <= {s4_score_q[lane][i].wci, s4_score_q[lane][i].mag}) begin
            win_check[i] = 1'b0;
          end
          if (j > i && {s4_score_q[lane][j].wci, s4_score_q[lane][j].mag}
                       < {s4_score_q[lane][i].wci, s4_score_q[lane][i].mag}) begin
            win_check[i] = 1'b0;
          end
        end
      end
    end
    `FRC_ASSERT(OneWinner, s4_pix_q.valid |-> $onehot(win_check))
  end

endmodule
