// ============================================================================
// frc_refine_loop.sv : four-stage candidate loop of the four lanes
// ============================================================================

`include "frc_assert.svh"

module frc_refine_loop
  import frc_pkg::*;
  import frc_refine_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // pixel issue
    input logic                                             issue_i,
    input frc_step_t                                        issue_slot_i,
    input frc_seg_t                                         issue_seg_i,
    input logic             [PixelBits-1:0]                 issue_pixel_i,
    input logic                                             issue_bad_i,
    input frc_refine_desc_t [    Steps-1:0][RefineSegs-1:0] desc_i,

    // BME of C, H and V from the bands
    output logic                                      fetch_bank_o,
    output frc_seg_t                                  fetch_seg_o,
    output logic     [PixelBits-1:0]                  fetch_pixel_o,
    input  frc_bme_t [BandKinds-1:0][RefineLanes-1:0] fetch_bme_i,

    input frc_window_t win_a_i[RefineSegs][WinBanks],
    input frc_window_t win_b_i[RefineSegs][WinBanks],

    // one column of four lines
    output logic            out_valid_o,
    output frc_refine_out_t out_o
);

  localparam int unsigned HalfBlock = BlockSize / 2;
  localparam int unsigned Top = Offsets - 1;
  localparam int unsigned RelBits = VecXBits + 2;
  localparam int unsigned RiseBits = OffsetBits - 1;
  localparam int unsigned PatchMidCol = PatchCols / 2;
  localparam int unsigned PatchMidLine = PatchLines / 2;

  typedef logic signed [RelBits-1:0] rel_t;

  // Pixel state carried down the stages
  typedef struct packed {
    logic       valid;
    frc_seg_t   seg;
    logic       bank;
    logic       bad;
    logic       reliable;
    frc_coord_t x;
    frc_coord_t y;
  } pix_t;

  // One component of L clamped into the box, with the neighbours it keeps
  typedef struct packed {
    frc_offset_t pos;
    logic        keep_lo;
    logic        keep_hi;
  } clamp_t;

  function automatic clamp_t clamp_comp(rel_t rel, frc_offset_t top);
    clamp_t result;
    logic   in_box;
    in_box         = rel >= 0 && rel <= rel_t'(top);
    result.pos     = rel < 0 ? '0 : (rel > rel_t'(top) ? top : OffsetBits'(rel));
    result.keep_lo = in_box && rel != 0;
    result.keep_hi = in_box && rel != rel_t'(top);
    return result;
  endfunction

  // ==========================================================================
  // Stage 1: clamp L and look up the tables
  // ==========================================================================
  logic                      s1_valid_q;
  frc_step_t                 s1_slot_q;
  frc_seg_t                  s1_seg_q;
  logic      [PixelBits-1:0] s1_pixel_q;
  logic                      s1_bad_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_slot_q  <= '0;
      s1_seg_q   <= '0;
      s1_pixel_q <= '0;
      s1_bad_q   <= 1'b0;
    end else begin
      s1_valid_q <= issue_i && !flush_i;
      if (issue_i) begin
        s1_slot_q  <= issue_slot_i;
        s1_seg_q   <= issue_seg_i;
        s1_pixel_q <= issue_pixel_i;
        s1_bad_q   <= issue_bad_i;
      end
    end
  end

  assign fetch_bank_o  = s1_slot_q[0];
  assign fetch_seg_o   = s1_seg_q;
  assign fetch_pixel_o = s1_pixel_q;

  frc_vec_t           [ RefineSegs-1:0][RefineLanes-1:0] left_q;
  // The reach of the block is for the fills and the band origins for the
  // band reader.
  /* verilator lint_off UNUSEDSIGNAL */
  frc_refine_desc_t                                      desc;
  /* verilator lint_on UNUSEDSIGNAL */
  pix_t                                                  s1_pix;
  frc_refine_near_t   [RefineLanes-1:0]                  s1_near;
  frc_refine_origin_t [RefineLanes-1:0]                  s1_origin;
  frc_refine_cand_t   [  BandKinds-1:0]                  s1_fixed;

  assign desc = desc_i[s1_slot_q][s1_seg_q];

  always_comb begin
    frc_coord_t x;

    x                  = desc.x + CoordBits'(s1_pixel_q);
    s1_pix.valid       = s1_valid_q;
    s1_pix.seg         = s1_seg_q;
    s1_pix.bank        = s1_slot_q[0];
    s1_pix.bad         = s1_bad_q;
    s1_pix.reliable    = desc.reliable;
    s1_pix.x           = x;
    s1_pix.y           = desc.y;

    s1_fixed[0].vec    = desc.fixed[FixC].vec;
    s1_fixed[0].weight = desc.fixed[FixC].weight;
    s1_fixed[0].mag    = desc.fixed[FixC].mag;
    if (s1_pixel_q < PixelBits'(HalfBlock)) begin
      s1_fixed[1].vec    = desc.fixed[FixLeft].vec;
      s1_fixed[1].weight = desc.fixed[FixLeft].weight;
      s1_fixed[1].mag    = desc.fixed[FixLeft].mag;
    end else begin
      s1_fixed[1].vec    = desc.fixed[FixRight].vec;
      s1_fixed[1].weight = desc.fixed[FixRight].weight;
      s1_fixed[1].mag    = desc.fixed[FixRight].mag;
    end
    s1_fixed[2].vec    = desc.fixed[FixVert].vec;
    s1_fixed[2].weight = desc.fixed[FixVert].weight;
    s1_fixed[2].mag    = desc.fixed[FixVert].mag;

    for (int lane = 0; lane < RefineLanes; lane++) begin
      frc_vec_t      left;
      clamp_t        cx;
      clamp_t        cy;
      frc_offset_t   lo_x;
      frc_offset_t   hi_x;
      frc_offset_t   lo_y;
      frc_offset_t   hi_y;
      frc_win_col_t  fx;
      frc_win_line_t fy;

      // The first pixel of a segment starts from C.
      left = (desc.first && s1_pixel_q == '0) ? desc.coarse : left_q[s1_seg_q][lane];
      cx = clamp_comp(rel_t'(left.x) - rel_t'(desc.base.x), desc.top_x);
      cy = clamp_comp(rel_t'(left.y) - rel_t'(desc.base.y), desc.top_y);
      lo_x = cx.pos == '0 ? '0 : cx.pos - 1'b1;
      hi_x = cx.pos == OffsetBits'(Top) ? cx.pos : cx.pos + 1'b1;
      lo_y = cy.pos == '0 ? '0 : cy.pos - 1'b1;
      hi_y = cy.pos == OffsetBits'(Top) ? cy.pos : cy.pos + 1'b1;
      fx = WinColBits'(desc.tab_x.shift[cx.pos]);
      fy = WinLineBits'(desc.tab_y.shift[cy.pos]);

      s1_near[lane].centre.x = desc.base.x + VecXBits'(cx.pos);
      s1_near[lane].centre.y = desc.base.y + VecYBits'(cy.pos);
      s1_near[lane].rise_x[0] = cx.pos != '0 && desc.tab_x.rise[RiseBits'(lo_x)];
      s1_near[lane].rise_x[1] = cx.pos != OffsetBits'(Top) && desc.tab_x.rise[RiseBits'(cx.pos)];
      s1_near[lane].rise_y[0] = cy.pos != '0 && desc.tab_y.rise[RiseBits'(lo_y)];
      s1_near[lane].rise_y[1] = cy.pos != OffsetBits'(Top) && desc.tab_y.rise[RiseBits'(cy.pos)];
      s1_near[lane].pen_x = {
        desc.tab_x.penalty[hi_x], desc.tab_x.penalty[cx.pos], desc.tab_x.penalty[lo_x]
      };
      s1_near[lane].pen_y = {
        desc.tab_y.penalty[hi_y], desc.tab_y.penalty[cy.pos], desc.tab_y.penalty[lo_y]
      };
      s1_near[lane].mag_x = {desc.tab_x.mag[hi_x], desc.tab_x.mag[cx.pos], desc.tab_x.mag[lo_x]};
      s1_near[lane].mag_y = {desc.tab_y.mag[hi_y], desc.tab_y.mag[cy.pos], desc.tab_y.mag[lo_y]};

      // A neighbour that the clamp moves repeats another candidate exactly.
      for (int c = 0; c < NeighCands; c++) begin
        logic keep_x;
        logic keep_y;
        case (c % 3)
          0:       keep_x = cx.keep_lo;
          2:       keep_x = cx.keep_hi;
          default: keep_x = 1'b1;
        endcase
        case (c / 3)
          0:       keep_y = cy.keep_lo;
          2:       keep_y = cy.keep_hi;
          default: keep_y = 1'b1;
        endcase
        s1_near[lane].keep[c] = keep_x && keep_y;
      end

      // Patch origins, picture position modulo the window
      s1_origin[lane].col[0] = WinColBits'(x) - fx - WinColBits'(PatchMidCol);
      s1_origin[lane].col[1]  = WinColBits'(x) + WinColBits'(s1_near[lane].centre.x) - fx
                                - WinColBits'(PatchMidCol);
      s1_origin[lane].line[0] = WinLineBits'(desc.y) + WinLineBits'(lane) - fy
                                - WinLineBits'(PatchMidLine);
      s1_origin[lane].line[1] = WinLineBits'(desc.y) + WinLineBits'(lane)
                                + WinLineBits'(s1_near[lane].centre.y) - fy
                                - WinLineBits'(PatchMidLine);
    end
  end

  // ==========================================================================
  // Stages 2 to 4
  // ==========================================================================
  pix_t                                                s2_pix_q;
  frc_refine_cand_t [  BandKinds-1:0]                  s2_fixed_q;
  frc_bme_t         [  BandKinds-1:0][RefineLanes-1:0] s2_fixed_bme_q;
  pix_t                                                s3_pix_q;
  frc_refine_cand_t [  BandKinds-1:0]                  s3_fixed_q;
  frc_bme_t         [RefineLanes-1:0][  BandKinds-1:0] s3_fixed_bme_q;
  // The window bank is of no use after the read.
  /* verilator lint_off UNUSEDSIGNAL */
  pix_t                                                s4_pix_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_pix_q <= '0;
      s3_pix_q <= '0;
      s4_pix_q <= '0;
    end else begin
      s2_pix_q       <= s1_pix;
      s2_pix_q.valid <= s1_pix.valid && !flush_i;
      s3_pix_q       <= s2_pix_q;
      s3_pix_q.valid <= s2_pix_q.valid && !flush_i;
      s4_pix_q       <= s3_pix_q;
      s4_pix_q.valid <= s3_pix_q.valid && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_pix.valid) begin
      s2_fixed_q     <= s1_fixed;
      s2_fixed_bme_q <= fetch_bme_i;
    end
    if (s2_pix_q.valid) begin
      s3_fixed_q <= s2_fixed_q;
      for (int lane = 0; lane < RefineLanes; lane++) begin
        for (int n = 0; n < BandKinds; n++) begin
          s3_fixed_bme_q[lane][n] <= s2_fixed_bme_q[n][lane];
        end
      end
    end
  end

  // The window selects and the patches keep their own copies of the
  // segment, bank and patch origins.
  frc_window_t cur_a;
  frc_window_t cur_b;

  frc_refine_win_select u_select_a (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .seg_i (s1_pix.seg),
      .bank_i(s1_pix.bank),
      .win_i (win_a_i),
      .win_o (cur_a)
  );

  frc_refine_win_select u_select_b (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .seg_i (s1_pix.seg),
      .bank_i(s1_pix.bank),
      .win_i (win_b_i),
      .win_o (cur_b)
  );

  frc_rvec_t [RefineLanes-1:0] s4_result;

  for (genvar lane = 0; lane < RefineLanes; lane++) begin : gen_lane
    frc_refine_lane u_lane (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .load_i     (s1_pix.valid),
        .near_i     (s1_near[lane]),
        .origin_i   (s1_origin[lane]),
        .s2_valid_i (s2_pix_q.valid),
        .win_a_i    (cur_a),
        .win_b_i    (cur_b),
        .s3_valid_i (s3_pix_q.valid),
        .fixed_i    (s3_fixed_q),
        .fixed_bme_i(s3_fixed_bme_q[lane]),
        .s4_valid_i (s4_pix_q.valid),
        .s4_bad_i   (s4_pix_q.bad),
        .vec_o      (s4_result[lane].vec),
        .bme_o      (s4_result[lane].bme)
    );

    assign s4_result[lane].reliable = s4_pix_q.reliable;
  end

  // ==========================================================================
  // Output
  // ==========================================================================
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
  `FRC_ASSERT(FlushDrops, flush_i |=> !s2_pix_q.valid && !s3_pix_q.valid && !s4_pix_q.valid)

endmodule
