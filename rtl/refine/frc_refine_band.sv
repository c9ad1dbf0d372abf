// ============================================================================
// frc_refine_band.sv : BME of C, H and V from per-block bands
// ============================================================================

`include "frc_assert.svh"

module frc_refine_band
  import frc_pkg::*;
  import frc_refine_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // step whose bands are read, held until taken
    input  logic                              step_valid_i,
    input  frc_step_t                         step_slot_i,
    input  frc_refine_desc_t [RefineSegs-1:0] desc_i,
    input  logic             [RefineSegs-1:0] filled_i,
    output logic                              step_taken_o,
    output logic                              done_o,
    output frc_step_t                         done_slot_o,

    input frc_window_t win_a_i[RefineSegs][WinBanks],
    input frc_window_t win_b_i[RefineSegs][WinBanks],

    // BME of C, H and V for one pixel of every lane
    input  logic                                      fetch_bank_i,
    input  frc_seg_t                                  fetch_seg_i,
    input  logic     [PixelBits-1:0]                  fetch_pixel_i,
    output frc_bme_t [BandKinds-1:0][RefineLanes-1:0] fetch_bme_o
);

  localparam int signed QuinX[QuinSamples] = '{-1, 1, -2, 0, 2, -2, 0, 2};
  localparam int signed QuinY[QuinSamples] = '{0, 0, -1, -1, -1, 1, 1, 1};
  localparam int unsigned KindBits = 2;
  localparam int unsigned HalfBlock = BlockSize / 2;

  // Kinds of the store, H holding the left band for pixels 0 to 3 and the
  // right band for 4 to 7
  localparam int unsigned StoreC = 0;
  localparam int unsigned StoreH = 1;
  localparam int unsigned StoreV = 2;

  typedef logic [KindBits-1:0] kind_t;

  // ==========================================================================
  // Read order
  // ==========================================================================
  // Each segment is read as soon as both of its windows are filled, kinds in
  // the order of the fixed candidates.
  frc_seg_t seg_q;
  frc_seg_t seg_d;
  kind_t    kind_q;
  kind_t    kind_d;
  logic     read;
  logic     last;

  assign read         = step_valid_i && filled_i[seg_q] && !flush_i;
  assign last         = seg_q == frc_seg_t'(RefineSegs - 1) && kind_q == kind_t'(Fixed - 1);
  assign step_taken_o = read && last;

  always_comb begin
    seg_d  = seg_q;
    kind_d = kind_q;
    if (flush_i) begin
      seg_d  = '0;
      kind_d = '0;
    end else if (read) begin
      kind_d = kind_q + 1'b1;
      if (kind_q == kind_t'(Fixed - 1)) begin
        seg_d = seg_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_q  <= '0;
      kind_q <= '0;
    end else begin
      seg_q  <= seg_d;
      kind_q <= kind_d;
    end
  end

  // ==========================================================================
  // Band read
  // ==========================================================================
  // The window selects register the segment and bank of the next cycle. The
  // bank follows the slot, which the parent clears on a flush and advances
  // on every step taken.
  logic                bank_d;
  frc_win_line_t [1:0] band_line;
  frc_win_col_t  [1:0] band_col;
  frc_window_t         cur_a;
  frc_window_t         cur_b;
  frc_band_t           band_a_q;
  frc_band_t           band_b_q;

  assign bank_d    = flush_i ? 1'b0 : step_slot_i[0] ^ step_taken_o;
  assign band_line = desc_i[seg_q].fixed[kind_q].band_line;
  assign band_col  = desc_i[seg_q].fixed[kind_q].band_col;

  frc_refine_win_select u_select_a (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .seg_i (seg_d),
      .bank_i(bank_d),
      .win_i (win_a_i),
      .win_o (cur_a)
  );

  frc_refine_win_select u_select_b (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .seg_i (seg_d),
      .bank_i(bank_d),
      .win_i (win_b_i),
      .win_o (cur_b)
  );

  frc_refine_band_cut u_cut_a (
      .clk_i (clk_i),
      .load_i(read),
      .win_i (cur_a),
      .line_i(band_line[0]),
      .col_i (band_col[0]),
      .band_o(band_a_q)
  );

  frc_refine_band_cut u_cut_b (
      .clk_i (clk_i),
      .load_i(read),
      .win_i (cur_b),
      .line_i(band_line[1]),
      .col_i (band_col[1]),
      .band_o(band_b_q)
  );

  logic      band_valid_q;
  logic      band_last_q;
  logic      band_bank_q;
  frc_seg_t  band_seg_q;
  kind_t     band_kind_q;
  frc_step_t band_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      band_valid_q <= 1'b0;
      band_last_q  <= 1'b0;
      band_bank_q  <= 1'b0;
      band_seg_q   <= '0;
      band_kind_q  <= '0;
      band_slot_q  <= '0;
    end else begin
      band_valid_q <= read;
      band_last_q  <= read && last;
      if (read) begin
        band_bank_q <= step_slot_i[0];
        band_seg_q  <= seg_q;
        band_kind_q <= kind_q;
        band_slot_q <= step_slot_i;
      end
    end
  end

  // ==========================================================================
  // Scoring
  // ==========================================================================
  // Pixel p of lane l takes the band from column p and line l.
  frc_bme_t [BlockSize-1:0][RefineLanes-1:0] score;

  always_comb begin
    for (int p = 0; p < BlockSize; p++) begin
      for (int lane = 0; lane < RefineLanes; lane++) begin
        frc_bme_t sum;
        sum = '0;
        for (int q = 0; q < QuinSamples; q++) begin
          frc_sample_t sample_a;
          frc_sample_t sample_b;
          sample_a = band_a_q[lane+1+QuinY[q]][p+2+QuinX[q]];
          sample_b = band_b_q[lane+1+QuinY[q]][p+2+QuinX[q]];
          sum += BmeBits'(sample_a > sample_b ? PixBits'(sample_a - sample_b)
                                              : PixBits'(sample_b - sample_a));
        end
        score[p][lane] = sum;
      end
    end
  end

  // ==========================================================================
  // BME store
  // ==========================================================================
  // One bank per window bank. A bank is written for step n + 2 only after
  // step n has been released, and its pixels fetch before their window read.
  // Packed, so synthesis keeps the store in flops rather than inferring a
  // memory that the flow would reject for its size.
  //
  // Each bank and segment decodes its own write, so that the write index is
  // constant in every assignment. A write through the registered bank and
  // segment would become a shifter across the whole store for every pixel.
  frc_bme_t [WinBanks-1:0][RefineSegs-1:0][BandKinds-1:0][BlockSize-1:0][RefineLanes-1:0] store;

  for (genvar bank = 0; bank < WinBanks; bank++) begin : gen_store_bank
    for (genvar seg = 0; seg < RefineSegs; seg++) begin : gen_store_seg
      logic                                                     hit;
      frc_bme_t [BandKinds-1:0][BlockSize-1:0][RefineLanes-1:0] store_q;

      assign hit = band_valid_q && band_bank_q == 1'(bank) && band_seg_q == frc_seg_t'(seg);

      always_ff @(posedge clk_i) begin
        if (hit) begin
          for (int p = 0; p < BlockSize; p++) begin
            case (band_kind_q)
              kind_t'(FixC): store_q[StoreC][p] <= score[p];
              kind_t'(FixLeft): begin
                if (p < HalfBlock) store_q[StoreH][p] <= score[p];
              end
              kind_t'(FixRight): begin
                if (p >= HalfBlock) store_q[StoreH][p] <= score[p];
              end
              default: store_q[StoreV][p] <= score[p];
            endcase
          end
        end
      end

      assign store[bank][seg] = store_q;
    end
  end

  assign done_o      = band_last_q && !flush_i;
  assign done_slot_o = band_slot_q;

  always_comb begin
    for (int kind = 0; kind < BandKinds; kind++) begin
      fetch_bme_o[kind] = store[fetch_bank_i][fetch_seg_i][kind][fetch_pixel_i];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `FRC_ASSERT(SlotFollowed, step_slot_i[0] == $past(bank_d))
  `FRC_ASSERT(SlotHeld, step_valid_i && !step_taken_o && (seg_q != '0 || kind_q != '0) |=> $stable
                        (step_slot_i) || flush_i || $past(flush_i))

endmodule
