// ============================================================================
// frc_cap_signature.sv : tile signatures and frame difference sum
// ============================================================================

`include "frc_assert.svh"

module frc_cap_signature
  import frc_pkg::*;
  import frc_cap_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic           qbeat_valid_i,
    input frc_cap_qbeat_t qbeat_i,

    output frc_cap_slot_ev_t                   diff_valid_o,
    output logic             [DiffSumBits-1:0] diff_o
);

  localparam int unsigned PairBits = QtrBits + 1;
  localparam int unsigned RunBits = QtrBits + 4;
  localparam int unsigned DistBits = SigBits + 1;

  typedef logic [SigAddrBits-1:0] sig_addr_t;
  typedef logic [SigPairBits-1:0] sig_pair_idx_t;
  typedef frc_sig_t [1:0] sig_pair_t;
  typedef sig_pair_t [SigWordPairs-1:0] sig_word_t;

  // ==========================================================================
  // Column sums
  // ==========================================================================
  // A tile covers eight beats of four quarter lines. The running sum of one
  // quarter line meets the partial sum of the lines above, kept per tile
  // column in a small RAM that is read when the column starts.
  logic                         t1_valid_q;
  logic          [PairBits-1:0] t1_pair_q;
  logic                         t1_first_q;
  logic                         t1_start_q;
  logic                         t1_end_q;
  logic          [         1:0] t1_row_q;
  frc_tile_col_t                t1_col_q;
  logic                         t1_eof_q;
  frc_cap_slot_t                t1_slot_q;
  logic                         t1_bank_q;
  logic          [         1:0] qtr_row;
  logic                         col_start;

  assign qtr_row   = qbeat_i.line[2:1];
  assign col_start = qbeat_i.beat[2:0] == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t1_valid_q <= 1'b0;
    end else begin
      t1_valid_q <= qbeat_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (qbeat_valid_i) begin
      t1_pair_q  <= PairBits'(qbeat_i.sample[0]) + PairBits'(qbeat_i.sample[1]);
      t1_first_q <= qbeat_i.line == frc_coord_t'(1) && qbeat_i.beat == '0;
      t1_start_q <= col_start;
      t1_end_q   <= qbeat_i.beat[2:0] == '1;
      t1_row_q   <= qtr_row;
      t1_col_q   <= frc_tile_col_t'(qbeat_i.beat >> 3);
      t1_eof_q   <= qbeat_i.eof;
      t1_slot_q  <= qbeat_i.slot;
      t1_bank_q  <= qbeat_i.bank;
    end
  end

  logic     [RunBits-1:0] run_q;
  logic     [RunBits-1:0] partial;
  frc_sig_t               above;
  frc_sig_t               total;
  logic                   col_write;

  assign partial   = run_q + RunBits'(t1_pair_q);
  assign total     = (t1_row_q == '0) ? SigBits'(partial) : above + SigBits'(partial);
  assign col_write = t1_valid_q && t1_end_q && t1_row_q != '1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= '0;
    end else if (t1_valid_q) begin
      run_q <= t1_start_q ? RunBits'(t1_pair_q) : partial;
    end
  end

  frc_ram_1r1w #(
      .Width(SigBits),
      .Depth(ColRamDepth)
  ) u_col_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (col_write),
      .wr_addr_i(t1_col_q),
      .wr_data_i(total),
      .rd_en_i  (qbeat_valid_i && col_start && qtr_row != '0),
      .rd_addr_i(frc_tile_col_t'(qbeat_i.beat >> 3)),
      .rd_data_o(above)
  );

  // ==========================================================================
  // Signature banks
  // ==========================================================================
  // The frame writes its own bank and reads the other, which holds the
  // frame before. A bank word serves four pairs of tiles. It is read at the
  // first even tile of its first pair and written at its last odd tile or at
  // the end of the frame.
  logic          t2_valid_q;
  frc_sig_t      t2_sig_q;
  logic          t2_odd_q;
  logic          t2_first_q;
  logic          t2_eof_q;
  frc_cap_slot_t t2_slot_q;
  logic          t2_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t2_valid_q <= 1'b0;
      t2_first_q <= 1'b0;
    end else begin
      t2_valid_q <= t1_valid_q && t1_end_q && t1_row_q == '1;
      if (t1_valid_q && t1_first_q) begin
        t2_first_q <= 1'b1;
      end else if (t2_valid_q) begin
        t2_first_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (t1_valid_q && t1_end_q && t1_row_q == '1) begin
      t2_sig_q  <= total;
      t2_odd_q  <= t1_col_q[0];
      t2_eof_q  <= t1_eof_q;
      t2_slot_q <= t1_slot_q;
      t2_bank_q <= t1_bank_q;
    end
  end

  sig_addr_t     addr_q;
  sig_addr_t     addr;
  sig_pair_idx_t pair_q;
  sig_pair_idx_t pair;
  frc_sig_t      even_q;
  sig_word_t     gather_q;
  sig_word_t     wr_word;
  logic          prev_read;
  logic          cur_write;
  logic          word_read;
  logic          word_write;
  sig_pair_t     prev_data;
  sig_word_t     bank_data   [2];
  logic          prev_bank_q;

  // The first pair of a frame restarts the bank address.
  assign addr       = t2_first_q ? '0 : addr_q;
  assign pair       = t2_first_q ? '0 : pair_q;
  assign prev_read  = t2_valid_q && !t2_odd_q;
  assign cur_write  = t2_valid_q && t2_odd_q;
  assign word_read  = prev_read && pair == '0;
  assign word_write = cur_write && (pair == '1 || t2_eof_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_q      <= '0;
      pair_q      <= '0;
      prev_bank_q <= 1'b0;
    end else begin
      if (cur_write) begin
        pair_q <= pair + sig_pair_idx_t'(1);
        if (pair == '1) begin
          addr_q <= (addr == sig_addr_t'(SigDepth - 1)) ? '0 : addr + sig_addr_t'(1);
        end else begin
          addr_q <= addr;
        end
      end else if (t2_valid_q) begin
        addr_q <= addr;
        pair_q <= pair;
      end
      if (word_read) begin
        prev_bank_q <= !t2_bank_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (prev_read) begin
      even_q <= t2_sig_q;
    end
    if (cur_write) begin
      gather_q[pair] <= {t2_sig_q, even_q};
    end
  end

  always_comb begin
    wr_word       = gather_q;
    wr_word[pair] = {t2_sig_q, even_q};
  end

  for (genvar b = 0; b < 2; b++) begin : gen_bank
    logic write;
    logic read;

    assign write = word_write && t2_bank_q == 1'(b);
    assign read  = word_read && t2_bank_q != 1'(b);

    frc_ram_1p #(
        .Width($bits(sig_word_t)),
        .Depth(SigDepth)
    ) u_bank (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (write || read),
        .we_i   (write),
        .addr_i (addr),
        .wdata_i(wr_word),
        .rdata_o(bank_data[b])
    );
  end

  // The read data of a macro is valid only in the cycle after the read, and
  // the later pairs of the word come many cycles later, so it is held here.
  logic      prev_valid_q;
  sig_word_t prev_held_q;
  sig_word_t prev_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_valid_q <= 1'b0;
    end else begin
      prev_valid_q <= word_read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (prev_valid_q) begin
      prev_held_q <= bank_data[prev_bank_q];
    end
  end

  assign prev_word = prev_valid_q ? bank_data[prev_bank_q] : prev_held_q;
  assign prev_data = prev_word[pair];

  // ==========================================================================
  // Difference sum
  // ==========================================================================
  function automatic frc_sig_t distance(frc_sig_t left, frc_sig_t right);
    return (left > right) ? left - right : right - left;
  endfunction

  logic                            t3_valid_q;
  logic                            t3_first_q;
  logic                            t3_eof_q;
  frc_cap_slot_t                   t3_slot_q;
  logic          [   DistBits-1:0] t3_dist_q;
  logic                            pair_first_q;
  logic          [DiffSumBits-1:0] sum_q;
  logic                            done_q;
  frc_cap_slot_t                   done_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t3_valid_q   <= 1'b0;
      t3_first_q   <= 1'b0;
      pair_first_q <= 1'b0;
      sum_q        <= '0;
      done_q       <= 1'b0;
      done_slot_q  <= '0;
    end else begin
      if (prev_read) begin
        pair_first_q <= t2_first_q;
      end
      t3_valid_q <= cur_write;
      t3_first_q <= pair_first_q;
      if (t3_valid_q) begin
        sum_q <= (t3_first_q ? '0 : sum_q) + DiffSumBits'(t3_dist_q);
      end
      done_q      <= t3_valid_q && t3_eof_q;
      done_slot_q <= t3_slot_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cur_write) begin
      t3_dist_q <= DistBits'(distance(
          even_q, prev_data[0]
      )) + DistBits'(distance(
          t2_sig_q, prev_data[1]
      ));
      t3_eof_q <= t2_eof_q;
      t3_slot_q <= t2_slot_q;
    end
  end

  assign diff_valid_o.valid = done_q;
  assign diff_valid_o.slot  = done_slot_q;
  assign diff_o             = sum_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  logic even_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      even_seen_q <= 1'b0;
    end else if (t2_valid_q) begin
      even_seen_q <= !t2_odd_q;
    end
  end

  `FRC_ASSERT(FirstTileEven, t2_valid_q && t2_first_q |-> !t2_odd_q)
  `FRC_ASSERT(EndOnOddTile, t2_valid_q && t2_eof_q |-> t2_odd_q)
  `FRC_ASSERT(OddAfterEven, cur_write && !t2_first_q |-> even_seen_q)
  `FRC_COVER(FrameDone, done_q)

endmodule
