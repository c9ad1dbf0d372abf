// ============================================================================
// frc_coarse_median.sv : componentwise lower median of the final field
// ============================================================================

`include "frc_assert.svh"

module frc_coarse_median
  import frc_pkg::*;
  import frc_coarse_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                     clear_i,
    input  logic                     add_i,
    input  frc_cand_t                vec_i,
    input  logic                     scan_i,
    input  logic      [HistBits-1:0] rank_i,
    output logic                     busy_o,
    output frc_cand_t                median_o
);

  localparam int unsigned XOffset = HistXBins / 2;
  localparam int unsigned YOffset = HistYBins / 2;

  typedef logic [HistBits-1:0] count_t;
  typedef logic [BinBits-1:0] bin_t;
  typedef logic [BinBits-2:0] ybin_t;

  // ==========================================================================
  // Counting
  // ==========================================================================
  // Each count is a read, then a write of the incremented value in the next
  // cycle. Blocks arrive at least eight cycles apart, so no count is read
  // while its own update is pending. The valid bits clear a histogram in
  // one cycle.
  logic   [HistXBins-1:0] x_valid_q;
  logic   [HistYBins-1:0] y_valid_q;
  logic                   add_q;
  bin_t                   add_x_q;
  ybin_t                  add_y_q;
  bin_t                   add_x;
  ybin_t                  add_y;
  logic                   add_x_valid_q;
  logic                   add_y_valid_q;
  count_t                 x_count;
  count_t                 y_count;

  assign add_x = bin_t'(signed'(BinBits'(vec_i.x)) + signed'(BinBits'(XOffset)));
  assign add_y = ybin_t'(signed'((BinBits - 1)'(vec_i.y)) + signed'((BinBits - 1)'(YOffset)));

  // ==========================================================================
  // Scan
  // ==========================================================================
  logic   scanning_q;
  bin_t   scan_bin_q;
  logic   scan_data_q;
  bin_t   scan_data_bin_q;
  logic   scan_x_valid_q;
  logic   scan_y_valid_q;
  count_t x_sum_q;
  count_t y_sum_q;
  logic   x_found_q;
  logic   y_found_q;
  bin_t   x_median_q;
  bin_t   y_median_q;
  logic   scan_last;

  assign scan_last = scan_bin_q == bin_t'(HistXBins - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scanning_q  <= 1'b0;
      scan_bin_q  <= '0;
      scan_data_q <= 1'b0;
    end else begin
      scan_data_q <= scanning_q;
      if (scan_i) begin
        scanning_q <= 1'b1;
        scan_bin_q <= '0;
      end else if (scanning_q) begin
        scan_bin_q <= scan_bin_q + 1'b1;
        if (scan_last) begin
          scanning_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (scanning_q) begin
      scan_data_bin_q <= scan_bin_q;
      scan_x_valid_q  <= x_valid_q[scan_bin_q];
      scan_y_valid_q  <= 32'(scan_bin_q) < HistYBins && y_valid_q[ybin_t'(scan_bin_q)];
    end
  end

  // ==========================================================================
  // Histograms
  // ==========================================================================
  bin_t  x_rd_bin;
  ybin_t y_rd_bin;

  assign x_rd_bin = scanning_q ? scan_bin_q : add_x;
  assign y_rd_bin = scanning_q ? ybin_t'(scan_bin_q) : add_y;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_valid_q <= '0;
      y_valid_q <= '0;
      add_q     <= 1'b0;
    end else begin
      add_q <= add_i;
      if (clear_i) begin
        x_valid_q <= '0;
        y_valid_q <= '0;
      end else if (add_q) begin
        x_valid_q[add_x_q] <= 1'b1;
        y_valid_q[add_y_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (add_i) begin
      add_x_q       <= add_x;
      add_y_q       <= add_y;
      add_x_valid_q <= x_valid_q[add_x];
      add_y_valid_q <= y_valid_q[add_y];
    end
  end

  count_t x_old;
  count_t y_old;

  assign x_old = add_x_valid_q ? x_count : '0;
  assign y_old = add_y_valid_q ? y_count : '0;

  frc_ram_1r1w #(
      .Width(HistBits),
      .Depth(HistXBins)
  ) u_x_hist (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (add_q && !clear_i),
      .wr_addr_i(add_x_q),
      .wr_data_i(x_old + 1'b1),
      .rd_en_i  (add_i || scanning_q),
      .rd_addr_i(x_rd_bin),
      .rd_data_o(x_count)
  );

  frc_ram_1r1w #(
      .Width(HistBits),
      .Depth(HistYBins)
  ) u_y_hist (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (add_q && !clear_i),
      .wr_addr_i(add_y_q),
      .wr_data_i(y_old + 1'b1),
      .rd_en_i  (add_i || (scanning_q && 32'(scan_bin_q) < HistYBins)),
      .rd_addr_i(y_rd_bin),
      .rd_data_o(y_count)
  );

  // ==========================================================================
  // Ranks
  // ==========================================================================
  // The median is the first bin whose running count passes the rank.
  count_t x_sum;
  count_t y_sum;

  assign x_sum = x_sum_q + (scan_x_valid_q ? x_count : '0);
  assign y_sum = y_sum_q + (scan_y_valid_q ? y_count : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_sum_q    <= '0;
      y_sum_q    <= '0;
      x_found_q  <= 1'b0;
      y_found_q  <= 1'b0;
      x_median_q <= bin_t'(XOffset);
      y_median_q <= bin_t'(YOffset);
    end else if (scan_i) begin
      x_sum_q   <= '0;
      y_sum_q   <= '0;
      x_found_q <= 1'b0;
      y_found_q <= 1'b0;
    end else if (scan_data_q) begin
      x_sum_q <= x_sum;
      y_sum_q <= y_sum;
      if (!x_found_q && x_sum > rank_i) begin
        x_found_q  <= 1'b1;
        x_median_q <= scan_data_bin_q;
      end
      if (!y_found_q && y_sum > rank_i && 32'(scan_data_bin_q) < HistYBins) begin
        y_found_q  <= 1'b1;
        y_median_q <= scan_data_bin_q;
      end
    end
  end

  assign busy_o     = scanning_q || scan_data_q;
  assign median_o.x = CoarseXBits'($signed({1'b0, x_median_q}) - $signed(9'(XOffset)));
  assign median_o.y = CoarseYBits'($signed({1'b0, y_median_q}) - $signed(9'(YOffset)));

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `FRC_ASSERT(AddsApart, add_i |=> !add_i)
  `FRC_ASSERT(NoAddWhileScanning, add_i |-> !scanning_q)
  `FRC_ASSERT(XInRange, add_i |-> vec_i.x >= -8'sd64 && vec_i.x <= 8'sd64)
  `FRC_ASSERT(YInRange, add_i |-> vec_i.y >= -7'sd32 && vec_i.y <= 7'sd32)
  `FRC_ASSERT(MedianFound, $fell(busy_o) |-> x_found_q && y_found_q)

endmodule
