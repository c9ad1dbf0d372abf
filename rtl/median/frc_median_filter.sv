// ============================================================================
// frc_median_filter.sv : componentwise 3x3 median of four pixels
// ============================================================================

`include "frc_assert.svh"

module frc_median_filter
  import frc_pkg::*;
  import frc_median_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic      nb_valid_i,
    input frc_nbhd_t nb_i,

    output logic           out_valid_o,
    output frc_vec_group_t out_o
);

  // The median of nine is the median of the largest column minimum, the
  // median of the column medians and the smallest column maximum, once each
  // column of three is sorted. The six columns are sorted once and shared by
  // the four pixels. Both components are compared as signed x-width values.
  typedef logic signed [VecXBits-1:0] comp_t;

  localparam int unsigned NumComps = 2;
  localparam int unsigned CompX = 0;
  localparam int unsigned CompY = 1;

  typedef struct packed {
    comp_t low;
    comp_t mid;
    comp_t high;
  } sorted_t;

  // Each selection takes its three comparisons in parallel.
  function automatic comp_t min3(comp_t a, comp_t b, comp_t c);
    logic a_gt_b;
    logic a_gt_c;
    logic b_gt_c;
    a_gt_b = a > b;
    a_gt_c = a > c;
    b_gt_c = b > c;
    if (a_gt_b) begin
      return b_gt_c ? c : b;
    end
    return a_gt_c ? c : a;
  endfunction

  function automatic comp_t max3(comp_t a, comp_t b, comp_t c);
    logic a_gt_b;
    logic a_gt_c;
    logic b_gt_c;
    a_gt_b = a > b;
    a_gt_c = a > c;
    b_gt_c = b > c;
    if (a_gt_b) begin
      return a_gt_c ? a : c;
    end
    return b_gt_c ? b : c;
  endfunction

  function automatic comp_t med3(comp_t a, comp_t b, comp_t c);
    logic a_gt_b;
    logic a_gt_c;
    logic b_gt_c;
    a_gt_b = a > b;
    a_gt_c = a > c;
    b_gt_c = b > c;
    if (a_gt_b) begin
      if (b_gt_c) begin
        return b;
      end
      return a_gt_c ? c : a;
    end
    if (a_gt_c) begin
      return a;
    end
    return b_gt_c ? c : b;
  endfunction

  function automatic sorted_t sort3(comp_t a, comp_t b, comp_t c);
    sorted_t sorted;
    sorted.low  = min3(a, b, c);
    sorted.mid  = med3(a, b, c);
    sorted.high = max3(a, b, c);
    return sorted;
  endfunction

  // ==========================================================================
  // Stage 1: column sort
  // ==========================================================================
  comp_t         above      [NumComps][NbCols];
  comp_t         centre     [NumComps][NbCols];
  comp_t         below      [NumComps][NbCols];
  logic          s1_valid_q;
  frc_coord_t    s1_y_q;
  frc_coord_t    s1_x_q;
  frc_info_row_t s1_info_q;
  sorted_t       s1_col_q   [NumComps][NbCols];

  always_comb begin
    for (int col = 0; col < NbCols; col++) begin
      above[CompX][col]  = comp_t'(nb_i.above[col].x);
      above[CompY][col]  = comp_t'(nb_i.above[col].y);
      centre[CompX][col] = comp_t'(nb_i.centre[col].x);
      centre[CompY][col] = comp_t'(nb_i.centre[col].y);
      below[CompX][col]  = comp_t'(nb_i.below[col].x);
      below[CompY][col]  = comp_t'(nb_i.below[col].y);
    end
  end

  always_ff @(posedge clk_i) begin
    if (nb_valid_i) begin
      s1_y_q    <= nb_i.y;
      s1_x_q    <= nb_i.x;
      s1_info_q <= nb_i.info;
      for (int comp = 0; comp < NumComps; comp++) begin
        for (int col = 0; col < NbCols; col++) begin
          s1_col_q[comp][col] <= sort3(above[comp][col], centre[comp][col], below[comp][col]);
        end
      end
    end
  end

  // ==========================================================================
  // Stage 2: across columns
  // ==========================================================================
  logic          s2_valid_q;
  frc_coord_t    s2_y_q;
  frc_coord_t    s2_x_q;
  frc_info_row_t s2_info_q;
  sorted_t       pick       [NumComps][GroupPixels];
  sorted_t       s2_pick_q  [NumComps][GroupPixels];

  always_comb begin
    for (int comp = 0; comp < NumComps; comp++) begin
      for (int pixel = 0; pixel < GroupPixels; pixel++) begin
        pick[comp][pixel].low = max3(s1_col_q[comp][pixel].low, s1_col_q[comp][pixel+1].low,
                                     s1_col_q[comp][pixel+2].low);
        pick[comp][pixel].mid = med3(s1_col_q[comp][pixel].mid, s1_col_q[comp][pixel+1].mid,
                                     s1_col_q[comp][pixel+2].mid);
        pick[comp][pixel].high = min3(s1_col_q[comp][pixel].high, s1_col_q[comp][pixel+1].high,
                                      s1_col_q[comp][pixel+2].high);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_y_q    <= s1_y_q;
      s2_x_q    <= s1_x_q;
      s2_info_q <= s1_info_q;
      s2_pick_q <= pick;
    end
  end

  // ==========================================================================
  // Stage 3: median of the three picks
  // ==========================================================================
  comp_t median[NumComps][GroupPixels];

  always_comb begin
    for (int comp = 0; comp < NumComps; comp++) begin
      for (int pixel = 0; pixel < GroupPixels; pixel++) begin
        median[comp][pixel] = med3(s2_pick_q[comp][pixel].low, s2_pick_q[comp][pixel].mid,
                                   s2_pick_q[comp][pixel].high);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      out_o.y <= s2_y_q;
      out_o.x <= s2_x_q;
      for (int pixel = 0; pixel < GroupPixels; pixel++) begin
        out_o.pix[pixel].vec.x    <= VecXBits'(median[CompX][pixel]);
        out_o.pix[pixel].vec.y    <= VecYBits'(median[CompY][pixel]);
        out_o.pix[pixel].bme      <= s2_info_q[pixel].bme;
        out_o.pix[pixel].reliable <= s2_info_q[pixel].reliable;
      end
    end
  end

  // ==========================================================================
  // Valid pipeline
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q  <= 1'b0;
      s2_valid_q  <= 1'b0;
      out_valid_o <= 1'b0;
    end else if (clear_i) begin
      s1_valid_q  <= 1'b0;
      s2_valid_q  <= 1'b0;
      out_valid_o <= 1'b0;
    end else begin
      s1_valid_q  <= nb_valid_i;
      s2_valid_q  <= s1_valid_q;
      out_valid_o <= s2_valid_q;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  for (genvar comp = 0; comp < NumComps; comp++) begin : gen_comp_check
    for (genvar col = 0; col < NbCols; col++) begin : gen_col_check
      `FRC_ASSERT(ColumnSorted,
                  s1_valid_q |-> (s1_col_q[comp][col].low <= s1_col_q[comp][col].mid)
                  && (s1_col_q[comp][col].mid <= s1_col_q[comp][col].high))
    end
  end

endmodule
