// ============================================================================
// frc_cache_refetch.sv : repeated fills of a tile within a frame
// ============================================================================

`include "frc_assert.svh"

module frc_cache_refetch
  import frc_pkg::*;
  import frc_cache_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic frame_start_i,

    // fills issued
    input logic          issue_i,
    input logic          side_i,
    input frc_tile_row_t row_i,
    input frc_tile_col_t col_i,

    output logic refetch_o
);

  // One word per tile row and side holds a bit per tile column. A word not
  // written since the frame start reads as zero, so the RAM never needs
  // clearing.
  localparam int unsigned Depth = 2 * MaxTileRows;
  localparam int unsigned AddrBits = $clog2(Depth);

  typedef logic [AddrBits-1:0] addr_t;
  typedef logic [MaxTileCols-1:0] word_t;

  function automatic addr_t word_addr(logic side, frc_tile_row_t row);
    return addr_t'({row, side});
  endfunction

  logic          [Depth-1:0] touched_q;
  logic                      check_q;
  addr_t                     check_addr_q;
  frc_tile_col_t             check_col_q;
  word_t                     ram_word;
  logic                      wr_valid_q;
  addr_t                     wr_addr_q;
  word_t                     wr_word_q;
  word_t                     word;
  word_t                     word_new;

  // ==========================================================================
  // Read
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q <= 1'b0;
    end else begin
      check_q <= issue_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_i) begin
      check_addr_q <= word_addr(side_i, row_i);
      check_col_q  <= col_i;
    end
  end

  frc_ram_1r1w #(
      .Width(MaxTileCols),
      .Depth(Depth)
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (check_q),
      .wr_addr_i(check_addr_q),
      .wr_data_i(word_new),
      .rd_en_i  (issue_i),
      .rd_addr_i(word_addr(side_i, row_i)),
      .rd_data_o(ram_word)
  );

  // ==========================================================================
  // Test and set
  // ==========================================================================
  // The word written in the cycle of the read is taken from its register.
  always_comb begin
    if (wr_valid_q && wr_addr_q == check_addr_q) begin
      word = wr_word_q;
    end else if (touched_q[check_addr_q]) begin
      word = ram_word;
    end else begin
      word = '0;
    end
    word_new              = word;
    word_new[check_col_q] = 1'b1;
  end

  assign refetch_o = check_q && word[check_col_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      touched_q  <= '0;
      wr_valid_q <= 1'b0;
    end else if (frame_start_i) begin
      touched_q  <= '0;
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= check_q;
      if (check_q) begin
        touched_q[check_addr_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (check_q) begin
      wr_addr_q <= check_addr_q;
      wr_word_q <= word_new;
    end
  end

  `FRC_ASSERT(ColumnInRange, issue_i |-> 32'(col_i) < MaxTileCols)
  `FRC_ASSERT(RowInRange, issue_i |-> 32'(row_i) < MaxTileRows)

endmodule
