// ============================================================================
// frc_cache_tport.sv : tile port of the reference cache
// ============================================================================

`include "frc_assert.svh"

module frc_cache_tport
  import frc_pkg::*;
  import frc_cache_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input frc_coord_t                  width_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the assertions use the height.
    input frc_coord_t                  height_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [MaxBuffers-1:0] buf_bank_i,

    // tiles
    input  logic          req_valid_i,
    output logic          req_ready_o,
    input  frc_tile_req_t req_i,
    output logic          rsp_valid_o,
    output frc_tile_rsp_t rsp_o,

    // tag lookup, answered in the cycle after the grant
    output logic                        lookup_valid_o,
    output frc_cache_tbank_t            lookup_bank_o,
    output frc_cache_set_t              lookup_set_o,
    input  logic                        lookup_gnt_i,
    input  frc_tile_t        [Ways-1:0] line_tile_i,
    input  logic             [Ways-1:0] line_valid_i,
    input  logic             [Ways-1:0] line_pending_i,
    input  logic             [Ways-1:0] line_bad_i,

    // line events
    input logic           claim_i,
    input frc_cache_loc_t claim_loc_i,
    input logic           done_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // A landed fill wakes every request waiting on its set, whatever the way.
    input frc_cache_loc_t done_loc_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // misses to the allocator
    output logic              alloc_valid_o,
    input  logic              alloc_ready_i,
    output frc_cache_lookup_t alloc_o,

    // data banks
    output logic             [  TileHeight-1:0] row_want_o,
    output logic                                row_side_o,
    output logic                                row_parity_o,
    output frc_cache_entry_t                    row_entry_o,
    input  logic             [  TileHeight-1:0] row_gnt_i,
    input  logic             [    NumQuads-1:0] window_near_i,
    input  frc_cache_row_t   [NumDataBanks-1:0] bank_data_i,

    // events
    output logic hit_o,
    output logic miss_o
);

  localparam int unsigned BufSelBits = $clog2(MaxBuffers);

  typedef enum logic [2:0] {
    EntFree,
    EntLookup,
    EntCompare,
    EntWait,
    EntAlloc,
    EntSent,
    EntRead,
    EntAssemble
  } entry_state_e;

  typedef logic [TileTags-1:0] entry_mask_t;
  typedef logic [TileHeight-1:0] row_mask_t;

  // Lowest set bit at or after start, wrapping around
  function automatic frc_tile_tag_t pick_from(entry_mask_t mask, frc_tile_tag_t start);
    entry_mask_t   turned;
    frc_tile_tag_t offset;

    turned = TileTags'({mask, mask} >> start);
    offset = '0;
    for (int index = TileTags - 1; index >= 0; index--) begin
      if (turned[index]) begin
        offset = frc_tile_tag_t'(index);
      end
    end
    return start + offset;
  endfunction


  // ==========================================================================
  // Entries, one per tag
  // ==========================================================================
  // The requester never reuses a tag before its answer, so a request takes
  // the entry of its own tag and the port is never full.
  entry_state_e                    state_q [TileTags];
  logic             [TileTags-1:0] first_q;
  frc_tile_t                       tile_q  [TileTags];
  frc_cache_tbank_t                bank_q  [TileTags];
  frc_cache_set_t                  set_q   [TileTags];
  frc_cache_way_t                  way_q   [TileTags];
  logic             [TileTags-1:0] bad_q;
  logic                            alive_q;
  logic                            accept;

  // Ready is held low in the first cycle after reset, as the window ports do.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign req_ready_o = alive_q;
  assign accept      = req_valid_i && req_ready_o;

  // A claim comes late in the allocator's cycle, so it is registered here.
  // The entry still sees it long before the new fill can write the line.
  logic           claim_q;
  frc_cache_loc_t claim_loc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_q <= 1'b0;
    end else begin
      claim_q <= claim_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (claim_i) begin
      claim_loc_q <= claim_loc_i;
    end
  end

  entry_mask_t in_lookup;
  entry_mask_t in_alloc;
  entry_mask_t in_read;
  entry_mask_t landed;
  entry_mask_t claimed;
  entry_mask_t waiting;
  entry_mask_t clear;

  always_comb begin
    for (int entry = 0; entry < TileTags; entry++) begin
      logic same_set;
      same_set = set_q[entry] == done_loc_i.set && bank_q[entry] == done_loc_i.bank;
      landed[entry] = done_i && same_set;
      claimed[entry]   = claim_q && claim_loc_q.bank == bank_q[entry]
                         && claim_loc_q.set == set_q[entry] && claim_loc_q.way == way_q[entry];
      in_lookup[entry] = state_q[entry] == EntLookup;
      in_alloc[entry] = state_q[entry] == EntAlloc;
      in_read[entry] = state_q[entry] == EntRead && !claimed[entry];
      clear[entry] = !window_near_i[{bank_q[entry][TagBankBits-1], tile_q[entry].col[0]}];
      waiting[entry] = state_q[entry] inside {EntWait, EntAlloc, EntSent};
    end
  end

  // ==========================================================================
  // Tag lookup
  // ==========================================================================
  frc_tile_tag_t    lookup_turn_q;
  frc_tile_tag_t    lookup_pick;
  logic             lookup_take;

  logic             cmp_valid_q;
  frc_tile_tag_t    cmp_tag_q;
  frc_tile_t        cmp_tile_q;
  frc_cache_tbank_t cmp_bank_q;
  frc_cache_set_t   cmp_set_q;

  assign lookup_pick    = pick_from(in_lookup, lookup_turn_q);
  assign lookup_valid_o = in_lookup != '0;
  assign lookup_bank_o  = bank_q[lookup_pick];
  assign lookup_set_o   = set_q[lookup_pick];
  assign lookup_take    = lookup_valid_o && lookup_gnt_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_turn_q <= '0;
      cmp_valid_q   <= 1'b0;
    end else begin
      cmp_valid_q <= lookup_take;
      if (lookup_take) begin
        lookup_turn_q <= lookup_pick + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_take) begin
      cmp_tag_q  <= lookup_pick;
      cmp_tile_q <= tile_q[lookup_pick];
      cmp_bank_q <= bank_q[lookup_pick];
      cmp_set_q  <= set_q[lookup_pick];
    end
  end

  // ==========================================================================
  // Compare
  // ==========================================================================
  logic           [Ways-1:0] match;
  logic                      cmp_present;
  logic                      cmp_hit;
  logic                      cmp_bad;
  frc_cache_way_t            cmp_way;
  logic                      cmp_landed;

  always_comb begin
    cmp_way = '0;
    for (int w = 0; w < Ways; w++) begin
      match[w] = (line_valid_i[w] || line_pending_i[w]) && line_tile_i[w] == cmp_tile_q;
      if (match[w]) begin
        cmp_way = frc_cache_way_t'(w);
      end
    end
  end

  // A fill that lands in the compare cycle is not in the line state yet, so
  // it sends the request back to the lookup. A victim claimed in that cycle
  // reaches the entry through the claim register.
  assign cmp_present = match != '0;
  assign cmp_hit = |(match & line_valid_i);
  assign cmp_bad = |(match & line_bad_i);
  assign cmp_landed = done_i && done_loc_i.bank == cmp_bank_q && done_loc_i.set == cmp_set_q;

  logic cmp_ready;

  assign cmp_ready = cmp_valid_q && cmp_hit;

  // ==========================================================================
  // Misses
  // ==========================================================================
  // One miss at a time waits in the output register for the allocator. The
  // entry looks its tile up again once the allocator has taken it.
  logic          alloc_valid_q;
  frc_tile_tag_t alloc_tag_q;
  frc_tile_tag_t alloc_turn_q;
  frc_tile_tag_t alloc_pick;
  logic          alloc_load;
  logic          alloc_taken;

  assign alloc_taken = alloc_valid_q && alloc_ready_i;
  assign alloc_pick  = pick_from(in_alloc, alloc_turn_q);
  assign alloc_load  = in_alloc != '0 && (!alloc_valid_q || alloc_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_valid_q <= 1'b0;
      alloc_turn_q  <= '0;
    end else begin
      if (alloc_load) begin
        alloc_valid_q <= 1'b1;
        alloc_turn_q  <= alloc_pick + 1'b1;
      end else if (alloc_ready_i) begin
        alloc_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_load) begin
      alloc_tag_q  <= alloc_pick;
      alloc_o.tile <= tile_q[alloc_pick];
      alloc_o.side <= bank_q[alloc_pick][TagBankBits-1];
      alloc_o.set  <= set_q[alloc_pick];
    end
  end

  assign alloc_valid_o = alloc_valid_q;

  // ==========================================================================
  // Assembly slot
  // ==========================================================================
  // One tile at a time collects its rows. Each cycle it reads every missing
  // row whose bank is free, and a tile whose banks are all free is read in
  // one cycle. A hit goes straight into a free slot when no earlier hit
  // waits for it.
  logic             slot_valid_q;
  frc_tile_tag_t    slot_tag_q;
  row_mask_t        slot_done_q;
  logic             slot_side_q;
  logic             slot_parity_q;
  frc_cache_entry_t slot_entry_q;
  logic             slot_err_q;

  frc_tile_tag_t    read_turn_q;
  frc_tile_tag_t    read_pick;
  logic             slot_finish;
  logic             slot_drop;
  logic             slot_free;
  logic             slot_from_read;
  logic             slot_from_cmp;

  // A tile whose banks the window ports are about to read would wait in the
  // slot and hold up the tiles behind it, so a tile of a quiet side and
  // column parity goes first.
  assign read_pick = pick_from((in_read & clear) != '0 ? in_read & clear : in_read, read_turn_q);
  assign slot_finish = slot_valid_q && (slot_done_q | row_gnt_i) == '1;
  assign slot_drop = slot_valid_q && !slot_finish && claimed[slot_tag_q];
  assign slot_free = !slot_valid_q || slot_finish || slot_drop;
  assign slot_from_read = slot_free && in_read != '0;
  assign slot_from_cmp = slot_free && in_read == '0 && cmp_ready;

  assign row_want_o = slot_valid_q ? ~slot_done_q : '0;
  assign row_side_o = slot_side_q;
  assign row_parity_o = slot_parity_q;
  assign row_entry_o = slot_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= 1'b0;
      slot_done_q  <= '0;
      read_turn_q  <= '0;
    end else begin
      if (slot_from_read || slot_from_cmp) begin
        slot_valid_q <= 1'b1;
        slot_done_q  <= '0;
      end else if (slot_free) begin
        slot_valid_q <= 1'b0;
        slot_done_q  <= '0;
      end else begin
        slot_done_q <= slot_done_q | row_gnt_i;
      end
      if (slot_from_read) begin
        read_turn_q <= read_pick + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_from_read) begin
      slot_tag_q    <= read_pick;
      slot_side_q   <= bank_q[read_pick][TagBankBits-1];
      slot_parity_q <= tile_q[read_pick].col[0];
      slot_entry_q  <= {tile_q[read_pick].row[0], set_q[read_pick], way_q[read_pick]};
      slot_err_q    <= bad_q[read_pick];
    end else if (slot_from_cmp) begin
      slot_tag_q    <= cmp_tag_q;
      slot_side_q   <= cmp_bank_q[TagBankBits-1];
      slot_parity_q <= cmp_tile_q.col[0];
      slot_entry_q  <= {cmp_tile_q.row[0], cmp_set_q, cmp_way};
      slot_err_q    <= cmp_bad;
    end
  end

  // ==========================================================================
  // Entry state
  // ==========================================================================
  frc_cache_set_t new_set;
  logic           new_side;

  assign new_set  = frc_cache_set(req_i.tile.col, req_i.tile.row, frc_cache_pairs(width_i));
  assign new_side = buf_bank_i[BufSelBits'(req_i.tile.buf_idx)];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int entry = 0; entry < TileTags; entry++) begin
        state_q[entry] <= EntFree;
      end
      first_q <= '0;
    end else begin
      for (int entry = 0; entry < TileTags; entry++) begin
        unique case (state_q[entry])
          EntWait: begin
            if (landed[entry]) begin
              state_q[entry] <= EntLookup;
            end
          end
          EntRead: begin
            if (claimed[entry]) begin
              state_q[entry] <= EntLookup;
            end
          end
          default: ;
        endcase
      end

      if (lookup_take) begin
        state_q[lookup_pick] <= EntCompare;
      end

      if (cmp_valid_q) begin
        first_q[cmp_tag_q] <= 1'b0;
        if (slot_from_cmp) begin
          state_q[cmp_tag_q] <= EntAssemble;
        end else if (cmp_ready) begin
          state_q[cmp_tag_q] <= EntRead;
        end else if (cmp_present && cmp_landed) begin
          state_q[cmp_tag_q] <= EntLookup;
        end else if (cmp_present) begin
          state_q[cmp_tag_q] <= EntWait;
        end else begin
          state_q[cmp_tag_q] <= EntAlloc;
        end
      end

      if (alloc_load) begin
        state_q[alloc_pick] <= EntSent;
      end
      if (alloc_taken) begin
        state_q[alloc_tag_q] <= EntLookup;
      end

      if (slot_from_read) begin
        state_q[read_pick] <= EntAssemble;
      end
      if (slot_finish) begin
        state_q[slot_tag_q] <= EntFree;
      end else if (slot_drop) begin
        state_q[slot_tag_q] <= EntLookup;
      end

      if (accept) begin
        state_q[req_i.tag] <= EntLookup;
        first_q[req_i.tag] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      tile_q[req_i.tag] <= req_i.tile;
      bank_q[req_i.tag] <= {new_side, req_i.tile.col[0], req_i.tile.row[0]};
      set_q[req_i.tag]  <= new_set;
    end
    if (cmp_ready) begin
      way_q[cmp_tag_q] <= cmp_way;
      bad_q[cmp_tag_q] <= cmp_bad;
    end
  end

  // ==========================================================================
  // Rows and answer
  // ==========================================================================
  // The answer register collects the rows as they arrive. It changes only
  // after the cycle in which it is shown, because the next tile's first rows
  // arrive one cycle after the last rows of this one.
  row_mask_t     arrive_q;
  logic          arrive_side_q;
  logic          arrive_parity_q;
  logic          answer_q;
  frc_tile_tag_t answer_tag_q;
  logic          answer_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrive_q    <= '0;
      answer_q    <= 1'b0;
      rsp_valid_o <= 1'b0;
    end else begin
      arrive_q    <= slot_valid_q ? row_gnt_i : '0;
      answer_q    <= slot_finish;
      rsp_valid_o <= answer_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_valid_q) begin
      arrive_side_q   <= slot_side_q;
      arrive_parity_q <= slot_parity_q;
    end
    if (slot_finish) begin
      answer_tag_q <= slot_tag_q;
      answer_err_q <= slot_err_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int row = 0; row < TileHeight; row++) begin
      if (arrive_q[row]) begin
        frc_cache_row_t data;
        data = bank_data_i[{arrive_side_q, arrive_parity_q, TileSubRowBits'(row)}];
        for (int col = 0; col < TileWidth; col++) begin
          rsp_o.luma[row][col] <= data[2*PixBits*col+:PixBits];
        end
      end
    end
    if (answer_q) begin
      rsp_o.tag <= answer_tag_q;
      rsp_o.err <= answer_err_q;
    end
  end

  // ==========================================================================
  // Events
  // ==========================================================================
  assign hit_o  = cmp_valid_q && first_q[cmp_tag_q] && cmp_hit;
  assign miss_o = cmp_valid_q && first_q[cmp_tag_q] && !cmp_hit;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `FRC_ASSERT_STABLE(ReqStable, req_valid_i, req_ready_o, req_i)
  `FRC_ASSERT(TagFree, accept |-> state_q[req_i.tag] == EntFree)
  `FRC_ASSERT(TileInsideX, req_valid_i |-> 32'(req_i.tile.col) * TileWidth < 32'(width_i))
  `FRC_ASSERT(TileInsideY, req_valid_i |-> 32'(req_i.tile.row) * TileHeight < 32'(height_i))
  `FRC_ASSERT(GrantWanted, (row_gnt_i & ~row_want_o) == '0)
  `FRC_ASSERT(AnswerBusy, rsp_valid_o |-> state_q[rsp_o.tag] == EntFree)
  `FRC_ASSERT(LookupOwn, cmp_valid_q |-> state_q[cmp_tag_q] == EntCompare)
  `FRC_ASSERT(SlotOwn, slot_valid_q |-> state_q[slot_tag_q] == EntAssemble)
  `FRC_ASSERT(AllocOwn, alloc_valid_q |-> state_q[alloc_tag_q] == EntSent)
  `FRC_ASSERT_STABLE(AllocStable, alloc_valid_o, alloc_ready_i, alloc_o)
  `FRC_ASSERT_KNOWN(RspValidKnown, rsp_valid_o)
  `FRC_COVER(HitBehindMiss, slot_finish && waiting != '0)
  `FRC_COVER(RowsOverCycles, slot_valid_q && slot_done_q != '0)
  `FRC_COVER(ReadClaimed, slot_drop || (in_read & claimed) != '0)

`ifdef FRC_ASSERT_ON
  // A tag is open from its acceptance to its answer, and only an open tag
  // is answered.
  entry_mask_t open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      for (int entry = 0; entry < TileTags; entry++) begin
        if (accept && req_i.tag == frc_tile_tag_t'(entry)) begin
          open_q[entry] <= 1'b1;
        end else if (rsp_valid_o && rsp_o.tag == frc_tile_tag_t'(entry)) begin
          open_q[entry] <= 1'b0;
        end
      end
    end
  end

  `FRC_ASSERT(AnswerOpen, rsp_valid_o |-> open_q[rsp_o.tag])
`endif

endmodule
