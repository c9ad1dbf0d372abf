// ============================================================================
// frc_cap_tiles.sv : band reader, tile packing and tile bursts
// ============================================================================

`include "frc_assert.svh"

module frc_cap_tiles
  import frc_pkg::*;
  import frc_mem_pkg::*;
  import frc_cap_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // complete bands
    input  logic                              job_valid_i,
    output logic                              job_ready_o,
    input  frc_cap_band_job_t                 job_i,
    output frc_cap_slot_ev_t                  job_done_o,
    output logic                              job_done_half_o,
    input  frc_cap_layout_t   [SlotCount-1:0] layout_i,
    input  logic              [SlotCount-1:0] killed_i,

    // band buffer reads, one cycle latency
    output logic           rd_en_o,
    output logic           rd_half_o,
    output frc_band_addr_t rd_addr_o,
    input  frc_band_word_t rd_data_i,

    // bursts to the writer
    output logic           req_valid_o,
    input  logic           req_ready_i,
    output frc_cap_burst_t req_o,
    output logic           data_valid_o,
    input  logic           data_ready_i,
    output frc_cap_wbeat_t data_o
);

  localparam int unsigned WordQueue = 4;
  localparam int unsigned ProductBits = TileRowBits + 5;
  localparam int unsigned MergeBits = 2 * AxiDataBits;
  localparam int unsigned UnitBits = 64;
  localparam int unsigned FullUnits = AxiDataBits / UnitBits;

  typedef logic [2:0] units_t;
  typedef logic [$clog2(WordQueue+1)-1:0] fill_t;

  // Byte offset of each tile slot within its page
  function automatic logic [PageBits-1:0] slot_offset(logic [2:0] slot);
    return PageBits'(slot) * PageBits'(TileBytes);
  endfunction

  // ==========================================================================
  // Job setup
  // ==========================================================================
  // The row's first page is formed over two cycles so the multiply and the
  // page add sit in separate stages.
  logic                                active_q;
  logic              [            1:0] setup_q;
  frc_cap_band_job_t                   job_q;
  frc_tile_col_t                       tile_cols_q;
  logic              [ProductBits-1:0] product_q;
  logic                                running;
  logic                                killed;

  assign job_ready_o = !active_q;
  assign running     = active_q && setup_q == '0;
  assign killed      = killed_i[job_q.slot];

  // ==========================================================================
  // Requests
  // ==========================================================================
  logic                req_valid_q;
  frc_page_t           page_q;
  logic          [2:0] col_slot_q;
  frc_tile_col_t       req_tile_q;
  logic                more_tiles;

  assign more_tiles  = req_tile_q != tile_cols_q;

  assign req_valid_o = req_valid_q;
  assign req_o.addr  = {page_q, slot_offset(col_slot_q)};
  assign req_o.len   = AxiLenBits'(TileBeats - 1);
  assign req_o.slot  = job_q.slot;

  // ==========================================================================
  // Band reads
  // ==========================================================================
  // Words of a tile are read row by row, two words a row. A read is issued
  // only when the word queue has room for it.
  frc_tile_col_t                     read_tile_q;
  logic           [TileWordBits-1:0] read_word_q;
  logic                              inflight_q;
  fill_t                             word_count;
  logic                              word_valid;
  logic                              word_pop;
  frc_band_word_t                    word;

  assign rd_en_o   = running && read_tile_q != req_tile_q &&
                     (fill_t'(word_count) + fill_t'(inflight_q) < fill_t'(WordQueue));
  assign rd_half_o = job_q.half;
  assign rd_addr_o = {read_word_q[TileWordBits-1:1], read_tile_q, read_word_q[0]};

  frc_fifo #(
      .Width(WordBits),
      .Depth(WordQueue)
  ) u_words (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (inflight_q),
      /* verilator lint_off PINCONNECTEMPTY */
      // Reads are issued against the count, so the queue never refuses one.
      .in_ready_o (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data_i  (rd_data_i),
      .out_valid_o(word_valid),
      .out_ready_i(word_pop),
      .out_data_o (word),
      .count_o    (word_count)
  );

  // ==========================================================================
  // Packing
  // ==========================================================================
  // Sixteen 320-bit words make twenty 256-bit beats. The carry holds whole
  // 64-bit units, and every fifth beat comes from the carry alone.
  logic          [ AxiDataBits-1:0] carry_q;
  units_t                           units_q;
  logic          [   MergeBits-1:0] merged;
  logic          [TileBeatBits-1:0] data_beat_q;
  frc_tile_col_t                    data_tile_q;
  logic                             beat_out;
  logic                             carry_only;

  assign carry_only = units_q == units_t'(FullUnits);

  always_comb begin
    merged = MergeBits'(carry_q);
    case (units_q)
      3'd0:    merged = merged | (MergeBits'(word));
      3'd1:    merged = merged | (MergeBits'(word) << UnitBits);
      3'd2:    merged = merged | (MergeBits'(word) << (2 * UnitBits));
      3'd3:    merged = merged | (MergeBits'(word) << (3 * UnitBits));
      default: merged = MergeBits'(carry_q);
    endcase
  end

  assign data_valid_o = carry_only || word_valid;
  assign data_o.data  = merged[AxiDataBits-1:0];
  assign data_o.last  = data_beat_q == TileBeatBits'(TileBeats - 1);
  assign beat_out     = data_valid_o && data_ready_i;
  assign word_pop     = beat_out && !carry_only;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_q <= '0;
      units_q <= '0;
    end else if (beat_out) begin
      if (carry_only) begin
        carry_q <= '0;
        units_q <= '0;
      end else begin
        carry_q <= merged[MergeBits-1:AxiDataBits];
        units_q <= units_q + units_t'(1);
      end
    end
  end

  // ==========================================================================
  // Control
  // ==========================================================================
  logic finished;

  assign finished = running && !req_valid_q && data_tile_q == req_tile_q && (!more_tiles || killed);

  assign job_done_o.valid = finished;
  assign job_done_o.slot = job_q.slot;
  assign job_done_half_o = job_q.half;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q    <= 1'b0;
      setup_q     <= '0;
      job_q       <= '0;
      tile_cols_q <= '0;
      product_q   <= '0;
      req_valid_q <= 1'b0;
      page_q      <= '0;
      col_slot_q  <= '0;
      req_tile_q  <= '0;
      read_tile_q <= '0;
      read_word_q <= '0;
      inflight_q  <= 1'b0;
      data_beat_q <= '0;
      data_tile_q <= '0;
    end else begin
      inflight_q <= rd_en_o;

      // job start and setup
      if (job_valid_i && job_ready_o) begin
        active_q    <= 1'b1;
        setup_q     <= 2'd2;
        job_q       <= job_i;
        req_tile_q  <= '0;
        read_tile_q <= '0;
        read_word_q <= '0;
        data_tile_q <= '0;
        data_beat_q <= '0;
        col_slot_q  <= '0;
      end
      if (setup_q == 2'd2) begin
        tile_cols_q <= layout_i[job_q.slot].tile_cols;
        product_q   <= ProductBits'(job_q.row) * ProductBits'(layout_i[job_q.slot].row_pages);
        setup_q     <= 2'd1;
      end
      if (setup_q == 2'd1) begin
        page_q  <= layout_i[job_q.slot].fb_page + frc_page_t'(product_q);
        setup_q <= 2'd0;
      end

      // requests, held until granted
      if (req_valid_q && req_ready_i) begin
        req_valid_q <= 1'b0;
        req_tile_q  <= req_tile_q + frc_tile_col_t'(1);
        if (col_slot_q == 3'(TilesPerPage - 1)) begin
          col_slot_q <= '0;
          page_q     <= page_q + frc_page_t'(1);
        end else begin
          col_slot_q <= col_slot_q + 3'd1;
        end
      end else if (running && !req_valid_q && more_tiles && !killed) begin
        req_valid_q <= 1'b1;
      end

      // reads
      if (rd_en_o) begin
        read_word_q <= read_word_q + 1'b1;
        if (read_word_q == '1) begin
          read_tile_q <= read_tile_q + frc_tile_col_t'(1);
        end
      end

      // beats out
      if (beat_out) begin
        if (data_o.last) begin
          data_beat_q <= '0;
          data_tile_q <= data_tile_q + frc_tile_col_t'(1);
        end else begin
          data_beat_q <= data_beat_q + 1'b1;
        end
      end

      if (finished) begin
        active_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `FRC_ASSERT_STABLE(ReqStable, req_valid_o, req_ready_i, req_o)
  `FRC_ASSERT_STABLE(DataStable, data_valid_o, data_ready_i, data_o)
  `FRC_ASSERT(TileInPage, req_valid_o |-> 32'(req_o.addr[PageBits-1:0]) + TileBytes <= PageBytes)
  `FRC_ASSERT(WordQueueRoom, inflight_q |-> word_count < fill_t'(WordQueue))
  `FRC_ASSERT(ReadsFollowRequests, read_tile_q <= req_tile_q && data_tile_q <= read_tile_q)
  `FRC_ASSERT(CarryEmptyAtTile, data_beat_q == '0 |-> units_q == '0)
  `FRC_ASSERT(NoBeatWithoutRequest, data_valid_o |-> data_tile_q != req_tile_q)
  `FRC_COVER(KilledJob, finished && more_tiles)

endmodule
