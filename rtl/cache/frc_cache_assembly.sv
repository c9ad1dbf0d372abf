// ============================================================================
// frc_cache_assembly.sv : tile assembly and answers of a tile port
// ============================================================================

`include "frc_assert.svh"

module frc_cache_assembly
  import frc_pkg::*;
  import frc_cache_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // entries of the port
    input frc_tile_op_e                    op_i    [TileTags],
    input frc_tile_t                       tile_i  [TileTags],
    input frc_cache_tbank_t                bank_i  [TileTags],
    input frc_cache_set_t                  set_i   [TileTags],
    input frc_cache_way_t                  way_i   [TileTags],
    input logic             [TileTags-1:0] bad_i,
    input logic             [TileTags-1:0] read_i,
    input logic             [TileTags-1:0] clear_i,
    input logic             [TileTags-1:0] answer_i,

    // valid read or take placed in a slot
    output logic          read_take_o,
    output frc_tile_tag_t read_pick_o,

    // hit from the compare, placed when no entry waits to be read
    input  logic             cmp_read_i,
    input  frc_tile_tag_t    cmp_tag_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the parities of the tile choose its banks.
    input  frc_tile_t        cmp_tile_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  frc_cache_tbank_t cmp_bank_i,
    input  frc_cache_set_t   cmp_set_i,
    input  frc_cache_way_t   cmp_way_i,
    input  logic             cmp_bad_i,
    output logic             cmp_take_o,

    // victim claim, registered by the port
    input logic           claim_i,
    input frc_cache_loc_t claim_loc_i,

    // data banks
    input  logic             [NumDataBanks-1:0] bank_free_i,
    output logic             [NumDataBanks-1:0] bank_req_o,
    output frc_cache_entry_t [NumDataBanks-1:0] bank_entry_o,
    input  logic             [NumDataBanks-1:0] bank_gnt_i,
    input  frc_cache_row_t   [NumDataBanks-1:0] bank_data_i,

    // slots left because their line was claimed
    output logic          [AsmSlots-1:0] drop_o,
    output frc_tile_tag_t [AsmSlots-1:0] drop_tag_o,

    // answer, a complete tile or else a touch
    output logic          answer_slot_o,
    output frc_tile_tag_t answer_tag_o,
    output logic          answer_touch_o,
    output frc_tile_tag_t answer_pick_o,
    output logic          rsp_valid_o,
    output frc_tile_rsp_t rsp_o
);

  localparam int unsigned SlotBits = $clog2(AsmSlots);

  typedef logic [TileHeight-1:0] row_mask_t;
  typedef logic [SlotBits-1:0] slot_t;
  typedef frc_sample_t [TileHeight-1:0][TileWidth-1:0] luma_t;

  // The eight banks of a side and column parity are chosen first, so that
  // each sample comes from a fixed position.
  function automatic luma_t unpack_rows(luma_t old, row_mask_t rows, logic side, logic parity,
                                        frc_cache_row_t [NumDataBanks-1:0] data);
    luma_t                           luma;
    frc_cache_row_t [TileHeight-1:0] group;
    unique case ({
      side, parity
    })
      2'd0: group = data[TileHeight-1:0];
      2'd1: group = data[2*TileHeight-1:TileHeight];
      2'd2: group = data[3*TileHeight-1:2*TileHeight];
      default: group = data[4*TileHeight-1:3*TileHeight];
    endcase
    luma = old;
    for (int row = 0; row < TileHeight; row++) begin
      if (rows[row]) begin
        for (int col = 0; col < TileWidth; col++) begin
          luma[row][col] = group[row][2*PixBits*col+:PixBits];
        end
      end
    end
    return luma;
  endfunction

  // ==========================================================================
  // Slots
  // ==========================================================================
  // Several tiles collect their rows at once. Each row goes to the oldest
  // slot that wants its bank, so a tile held up by a window leaves the
  // other banks to the tiles behind it.
  logic             [AsmSlots-1:0]               slot_valid_q;
  frc_tile_tag_t    [AsmSlots-1:0]               slot_tag_q;
  logic             [AsmSlots-1:0]               slot_side_q;
  logic             [AsmSlots-1:0]               slot_parity_q;
  frc_cache_entry_t [AsmSlots-1:0]               slot_entry_q;
  frc_cache_tbank_t [AsmSlots-1:0]               slot_bank_q;
  logic             [AsmSlots-1:0]               slot_err_q;
  row_mask_t        [AsmSlots-1:0]               slot_done_q;
  row_mask_t        [AsmSlots-1:0]               slot_got_q;
  row_mask_t        [AsmSlots-1:0]               slot_arrive_q;
  luma_t            [AsmSlots-1:0]               slot_luma_q;
  logic             [AsmSlots-1:0][AsmSlots-1:0] older_q;

  row_mask_t        [AsmSlots-1:0]               win;
  row_mask_t        [AsmSlots-1:0]               gnt;
  logic             [AsmSlots-1:0]               slot_full;
  logic             [AsmSlots-1:0]               slot_drop;

  always_comb begin
    bank_req_o   = '0;
    bank_entry_o = '0;
    for (int slot = 0; slot < AsmSlots; slot++) begin
      for (int row = 0; row < TileHeight; row++) begin
        frc_cache_dbank_t bank;
        logic             ahead;
        bank  = {slot_side_q[slot], slot_parity_q[slot], TileSubRowBits'(row)};
        ahead = 1'b0;
        for (int other = 0; other < AsmSlots; other++) begin
          ahead |= slot_valid_q[other] && older_q[other][slot] && !slot_done_q[other][row]
                   && slot_side_q[other] == slot_side_q[slot]
                   && slot_parity_q[other] == slot_parity_q[slot];
        end
        win[slot][row] = slot_valid_q[slot] && !slot_done_q[slot][row] && bank_free_i[bank] && !ahead;
        if (win[slot][row]) begin
          bank_req_o[bank]   = 1'b1;
          bank_entry_o[bank] = bank_entry_o[bank] | slot_entry_q[slot];
        end
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < AsmSlots; slot++) begin
      for (int row = 0; row < TileHeight; row++) begin
        gnt[slot][row] = win[slot][row]
                         && bank_gnt_i[{slot_side_q[slot], slot_parity_q[slot], TileSubRowBits'(row)}];
      end
      slot_full[slot] = slot_valid_q[slot] && (slot_got_q[slot] | slot_arrive_q[slot]) == '1;
      slot_drop[slot] = slot_valid_q[slot] && !slot_full[slot] && claim_i
                        && claim_loc_i == frc_cache_loc_t'{
          slot_bank_q[slot],
          slot_entry_q[slot][EntryBits-2:WayBits],
          slot_entry_q[slot][WayBits-1:0]
      };
    end
  end

  assign drop_o     = slot_drop;
  assign drop_tag_o = slot_tag_q;

  // ==========================================================================
  // Answer choice
  // ==========================================================================
  // Oldest complete tile
  logic  answer_slot;
  slot_t answer_index;

  always_comb begin
    answer_slot  = 1'b0;
    answer_index = '0;
    for (int slot = 0; slot < AsmSlots; slot++) begin
      logic behind;
      behind = 1'b0;
      for (int other = 0; other < AsmSlots; other++) begin
        behind |= slot_full[other] && older_q[other][slot];
      end
      if (slot_full[slot] && !behind) begin
        answer_slot  = 1'b1;
        answer_index = slot_t'(slot);
      end
    end
  end

  // Then a touch answer
  logic          answer_touch;
  frc_tile_tag_t answer_turn_q;
  frc_tile_tag_t answer_pick;

  assign answer_pick = frc_cache_pick_tag(answer_i, answer_turn_q);
  assign answer_touch = !answer_slot && answer_i != '0;

  assign answer_slot_o = answer_slot;
  assign answer_tag_o = slot_tag_q[answer_index];
  assign answer_touch_o = answer_touch;
  assign answer_pick_o = answer_pick;

  logic [AsmSlots-1:0] slot_leave;

  always_comb begin
    for (int slot = 0; slot < AsmSlots; slot++) begin
      slot_leave[slot] = slot_drop[slot] || (answer_slot && answer_index == slot_t'(slot));
    end
  end

  // ==========================================================================
  // Slot load
  // ==========================================================================
  // One tile a cycle goes into the lowest free slot.
  logic          slot_free_any;
  slot_t         slot_free;
  frc_tile_tag_t read_turn_q;
  frc_tile_tag_t read_pick;
  logic          read_take;
  logic          cmp_take;
  logic          load;

  always_comb begin
    slot_free_any = 1'b0;
    slot_free     = '0;
    for (int slot = AsmSlots - 1; slot >= 0; slot--) begin
      if (!slot_valid_q[slot]) begin
        slot_free_any = 1'b1;
        slot_free     = slot_t'(slot);
      end
    end
  end

  // A tile whose banks the window ports are about to read would hold a slot,
  // so a tile of a quiet side and column parity goes first.
  assign read_pick = frc_cache_pick_tag(
      (read_i & clear_i) != '0 ? read_i & clear_i : read_i, read_turn_q
  );
  assign read_take = slot_free_any && read_i != '0;
  assign cmp_take = slot_free_any && read_i == '0 && cmp_read_i;
  assign load = read_take || cmp_take;

  assign read_take_o = read_take;
  assign read_pick_o = read_pick;
  assign cmp_take_o = cmp_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q  <= '0;
      slot_done_q   <= '0;
      slot_got_q    <= '0;
      slot_arrive_q <= '0;
      older_q       <= '0;
      read_turn_q   <= '0;
      answer_turn_q <= '0;
    end else begin
      for (int slot = 0; slot < AsmSlots; slot++) begin
        if (load && slot_free == slot_t'(slot)) begin
          slot_valid_q[slot]  <= 1'b1;
          slot_done_q[slot]   <= '0;
          slot_got_q[slot]    <= '0;
          slot_arrive_q[slot] <= '0;
          for (int other = 0; other < AsmSlots; other++) begin
            older_q[slot][other] <= 1'b0;
            older_q[other][slot] <= other != slot && slot_valid_q[other];
          end
        end else if (slot_leave[slot]) begin
          slot_valid_q[slot]  <= 1'b0;
          slot_arrive_q[slot] <= '0;
        end else begin
          slot_done_q[slot]   <= slot_done_q[slot] | gnt[slot];
          slot_got_q[slot]    <= slot_got_q[slot] | slot_arrive_q[slot];
          slot_arrive_q[slot] <= gnt[slot];
        end
      end
      if (read_take) begin
        read_turn_q <= read_pick + 1'b1;
      end
      if (answer_touch) begin
        answer_turn_q <= answer_pick + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < AsmSlots; slot++) begin
      if (load && slot_free == slot_t'(slot)) begin
        if (read_take) begin
          slot_tag_q[slot]    <= read_pick;
          slot_side_q[slot]   <= bank_i[read_pick][TagBankBits-1];
          slot_parity_q[slot] <= tile_i[read_pick].col[0];
          slot_bank_q[slot]   <= bank_i[read_pick];
          slot_entry_q[slot]  <= {tile_i[read_pick].row[0], set_i[read_pick], way_i[read_pick]};
          slot_err_q[slot]    <= bad_i[read_pick];
        end else begin
          slot_tag_q[slot]    <= cmp_tag_i;
          slot_side_q[slot]   <= cmp_bank_i[TagBankBits-1];
          slot_parity_q[slot] <= cmp_tile_i.col[0];
          slot_bank_q[slot]   <= cmp_bank_i;
          slot_entry_q[slot]  <= {cmp_tile_i.row[0], cmp_set_i, cmp_way_i};
          slot_err_q[slot]    <= cmp_bad_i;
        end
      end
      if (slot_valid_q[slot] && slot_arrive_q[slot] != '0) begin
        slot_luma_q[slot] <= unpack_rows(
            slot_luma_q[slot],
            slot_arrive_q[slot],
            slot_side_q[slot],
            slot_parity_q[slot],
            bank_data_i
        );
      end
    end
  end

  // ==========================================================================
  // Answer
  // ==========================================================================
  // Rows that arrive in the cycle of the answer go straight into it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_o <= 1'b0;
    end else begin
      rsp_valid_o <= answer_slot || answer_touch;
    end
  end

  always_ff @(posedge clk_i) begin
    if (answer_slot) begin
      rsp_o.tag <= slot_tag_q[answer_index];
      rsp_o.op <= op_i[slot_tag_q[answer_index]];
      rsp_o.err <= slot_err_q[answer_index];
      rsp_o.way <= slot_entry_q[answer_index][WayBits-1:0];
      rsp_o.luma <= unpack_rows(
          slot_luma_q[answer_index],
          slot_arrive_q[answer_index],
          slot_side_q[answer_index],
          slot_parity_q[answer_index],
          bank_data_i
      );
    end else if (answer_touch) begin
      rsp_o.tag <= answer_pick;
      rsp_o.op  <= TileTouch;
      rsp_o.err <= bad_i[answer_pick];
      rsp_o.way <= way_i[answer_pick];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `FRC_ASSERT(OneAnswer, !(answer_slot && answer_touch))
  `FRC_ASSERT(
      SlotGrantOnce,
      (gnt[0] & gnt[1]) == '0 || slot_side_q[0] != slot_side_q[1] || slot_parity_q[0] != slot_parity_q[1])
  `FRC_COVER(RowsOverCycles, slot_valid_q[0] && slot_done_q[0] != '0 && !slot_full[0])
  `FRC_COVER(TwoSlotsRead, gnt[0] != '0 && gnt[1] != '0)

endmodule
