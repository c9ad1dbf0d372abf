// ============================================================================
// frc_coarse_lines.sv : search lines of one frame
// ============================================================================

`include "frc_assert.svh"

module frc_coarse_lines
  import frc_pkg::*;
  import frc_mem_pkg::*;
  import frc_coarse_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // line beats from the fill
    input logic      wr_en_i,
    input frc_slot_t wr_slot_i,
    input frc_beat_t wr_beat_i,
    input frc_data_t wr_data_i,

    // block read, two cycles to the samples
    input  logic                   rd_en_i,
    input  frc_sgroup_t            rd_group_i,
    input  logic        [1:0]      rd_bank_i,
    input  logic        [7:0]      rd_word_i,
    input  logic        [3:0][1:0] rd_row_i,
    input  logic        [3:0][3:0] rd_byte_i,
    output frc_qblock_t            rd_block_o
);

  typedef logic [StoreAddrBits-1:0] addr_t;
  typedef logic [WordBytes*8-1:0] word_t;

  // ==========================================================================
  // Write addressing
  // ==========================================================================
  // A beat of line L holds words 4b to 4b + 3, one per word bank.
  frc_sgroup_t       wr_group;
  logic        [1:0] wr_bank;
  addr_t             wr_addr;

  assign wr_group = frc_sgroup_t'(wr_slot_i >> 2);
  assign wr_bank  = wr_slot_i[1:0];
  assign wr_addr  = addr_t'(wr_group) * addr_t'(LineBeats) + addr_t'(wr_beat_i);

  // Beats are written one cycle late from registers held per line bank,
  // because the macro pins are not buffered before placement and one net
  // would otherwise drive the address of all 128 macros. A line is read no
  // earlier than two cycles after its last beat, so the delay is not seen.
  logic  [LineBanks-1:0] wr_en_q;
  addr_t [LineBanks-1:0] wr_addr_q;
  word_t [WordBanks-1:0] wr_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_en_q <= '0;
    end else begin
      for (int bank = 0; bank < LineBanks; bank++) begin
        wr_en_q[bank] <= wr_en_i && wr_bank == 2'(bank);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int bank = 0; bank < LineBanks; bank++) begin
      if (wr_en_i && wr_bank == 2'(bank)) begin
        wr_addr_q[bank] <= wr_addr;
      end
    end
    if (wr_en_i) begin
      wr_data_q <= wr_data_i;
    end
  end

  // ==========================================================================
  // Read addressing
  // ==========================================================================
  // Line bank j holds the line of the four with L mod 4 = j, which lies one
  // group further on for the banks below the first line's bank. Word bank k
  // likewise holds word w0 or w0 + 1.
  addr_t [LineBanks-1:0] row_base;
  addr_t [LineBanks-1:0][WordBanks-1:0] rd_addr;

  always_comb begin
    for (int bank = 0; bank < LineBanks; bank++) begin
      logic [StoreGroupBits:0] group;
      group = {1'b0, rd_group_i} + ((StoreGroupBits + 1)'(bank < int'(rd_bank_i)));
      if (group >= (StoreGroupBits + 1)'(StoreGroups)) begin
        group = group - (StoreGroupBits + 1)'(StoreGroups);
      end
      row_base[bank] = addr_t'(group) * addr_t'(LineBeats);
      // The word after the last of a line is never selected, so its bank
      // reads the last beat to stay inside the group.
      for (int word = 0; word < WordBanks; word++) begin
        logic step;
        step = word < int'(rd_word_i[1:0]) && 32'(rd_word_i >> 2) < LineBeats - 1;
        rd_addr[bank][word] = row_base[bank] + addr_t'(rd_word_i[7:2]) + addr_t'(step);
      end
    end
  end

  // ==========================================================================
  // Banks
  // ==========================================================================
  word_t [LineBanks-1:0][WordBanks-1:0] rd_data;

  for (genvar bank = 0; bank < LineBanks; bank++) begin : gen_line_bank
    for (genvar word = 0; word < WordBanks; word++) begin : gen_word_bank
      frc_ram_1r1w #(
          .Width($bits(word_t)),
          .Depth(StoreDepth)
      ) u_ram (
          .clk_i    (clk_i),
          .rst_ni   (rst_ni),
          .wr_en_i  (wr_en_q[bank]),
          .wr_addr_i(wr_addr_q[bank]),
          .wr_data_i(wr_data_q[word]),
          .rd_en_i  (rd_en_i),
          .rd_addr_i(rd_addr[bank][word]),
          .rd_data_o(rd_data[bank][word])
      );
    end
  end

  // ==========================================================================
  // Sample select
  // ==========================================================================
  logic        [1:0]      sel_word_q;
  logic        [1:0]      sel_bank_q;
  logic        [3:0][1:0] sel_row_q;
  logic        [3:0][3:0] sel_byte_q;
  frc_qblock_t            block_q;

  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      sel_word_q <= rd_word_i[1:0];
      sel_bank_q <= rd_bank_i;
      sel_row_q  <= rd_row_i;
      sel_byte_q <= rd_byte_i;
    end
  end

  frc_qblock_t block;

  always_comb begin
    for (int row = 0; row < 4; row++) begin
      logic [ 1:0]      bank;
      logic [15:0][7:0] window;
      bank         = sel_bank_q + sel_row_q[row];
      window[7:0]  = rd_data[bank][sel_word_q];
      window[15:8] = rd_data[bank][sel_word_q+2'd1];
      for (int lane = 0; lane < 4; lane++) begin
        block[row][lane] = window[sel_byte_q[lane]];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    block_q <= block;
  end

  assign rd_block_o = block_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `FRC_ASSERT(WriteGroup, wr_en_i |-> wr_group < frc_sgroup_t'(StoreGroups))
  `FRC_ASSERT(WriteBeat, wr_en_i |-> 32'(wr_beat_i) < LineBeats)
  `FRC_ASSERT(ReadGroup, rd_en_i |-> rd_group_i < frc_sgroup_t'(StoreGroups))
  `FRC_ASSERT(ReadWord, rd_en_i |-> 32'(rd_word_i >> 2) < LineBeats)

endmodule
