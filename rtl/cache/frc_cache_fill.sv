// ============================================================================
// frc_cache_fill.sv : tile fill reads, staging and row writes
// ============================================================================

`include "frc_assert.svh"

module frc_cache_fill
  import frc_pkg::*;
  import frc_mem_pkg::*;
  import frc_cache_pkg::*;
#(
    // Fill tags in use. Fewer than CacheTags only in the formal harness.
    parameter int unsigned Tags = CacheTags
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input frc_coord_t                      width_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the tile pages are read.
    input frc_buf_pages_t [MaxBuffers-1:0] buf_pages_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // allocation
    output logic            [     TagBits:0] free_count_o,
    output frc_tag_t                         free_tag_o,
    input  logic                             alloc_valid_i,
    input  frc_cache_fill_t                  alloc_i,
    output logic            [MaxBuffers-1:0] buf_busy_o,

    // memory
    output logic         rd_req_valid_o,
    input  logic         rd_req_ready_i,
    output frc_mem_req_t rd_req_o,
    input  logic         rd_rsp_valid_i,
    input  frc_rd_rsp_t  rd_rsp_i,

    // data bank writes
    input  logic             [NumDataBanks-1:0] read_busy_i,
    output logic                                write_o,
    output frc_cache_dbank_t                    write_bank_o,
    output frc_cache_entry_t                    write_entry_o,
    output frc_cache_row_t                      write_data_o,
    output logic                                force_o,
    output frc_cache_dbank_t                    force_bank_o,

    // fills landed
    output logic           done_o,
    output frc_cache_loc_t done_loc_o,
    output logic           done_bad_o,

    // fills issued
    output logic          issue_o,
    output logic          issue_prefetch_o,
    output logic          issue_side_o,
    output frc_tile_row_t issue_row_o,
    output frc_tile_col_t issue_col_o,
    output frc_buf_t      issue_buf_o
);

  localparam int unsigned StageDepth = Tags * TileBeats;
  localparam int unsigned StageBits = $clog2(StageDepth);
  localparam int unsigned BufSelBits = $clog2(MaxBuffers);

  // A row write waits at most this many cycles for its bank to be free of
  // window reads, then takes it and stalls the reading port for two cycles.
  localparam int unsigned ForceWait = 16;
  localparam int unsigned WaitBits = $clog2(ForceWait);

  typedef logic [StageBits-1:0] stage_addr_t;
  typedef logic [PageBits-1:0] page_offset_t;
  typedef logic [27:0] page_t;
  typedef logic [TileRowBits+4:0] row_page_t;

  typedef struct packed {
    frc_mem_req_t req;
    logic         prefetch;
    logic         side;
    frc_tile_t    tile;
  } issue_t;

  typedef struct packed {
    frc_cache_row_t   data;
    frc_cache_dbank_t bank;
    frc_cache_entry_t entry;
    logic             last;
    frc_tag_t         tag;
  } row_t;

  function automatic stage_addr_t stage_addr(frc_tag_t tag, frc_cache_beat_t beat);
    return (stage_addr_t'(tag) << 4) + (stage_addr_t'(tag) << 2) + stage_addr_t'(beat);
  endfunction

  // Two rows of a tile take five beats. Rows end in beats 2 and 4 of each five.
  function automatic logic [1:0] beat_pair(frc_cache_beat_t beat);
    if (beat >= 5'd15) begin
      return 2'd3;
    end else if (beat >= 5'd10) begin
      return 2'd2;
    end else if (beat >= 5'd5) begin
      return 2'd1;
    end
    return 2'd0;
  endfunction

  function automatic logic [2:0] beat_phase(frc_cache_beat_t beat);
    frc_cache_beat_t base;
    base = {1'b0, beat_pair(beat), 2'b00} + frc_cache_beat_t'(beat_pair(beat));
    return 3'(beat - base);
  endfunction

  function automatic logic ends_row(frc_cache_beat_t beat);
    return beat_phase(beat) == 3'd2 || beat_phase(beat) == 3'd4;
  endfunction

  // ==========================================================================
  // Fill tags
  // ==========================================================================
  logic           [ Tags-1:0] busy_q;
  frc_cache_loc_t [ Tags-1:0] loc_q;
  frc_buf_t       [ Tags-1:0] buf_q;
  logic           [ Tags-1:0] err_q;
  logic           [TagBits:0] free_count_q;
  logic                       release_tag;
  frc_tag_t                   release_id;

  always_comb begin
    free_tag_o = '0;
    for (int tag = Tags - 1; tag >= 0; tag--) begin
      if (!busy_q[tag]) begin
        free_tag_o = frc_tag_t'(tag);
      end
    end
  end

  assign free_count_o = free_count_q;

  always_comb begin
    buf_busy_o = '0;
    for (int tag = 0; tag < Tags; tag++) begin
      if (busy_q[tag]) begin
        buf_busy_o[BufSelBits'(buf_q[tag])] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= '0;
      free_count_q <= (TagBits + 1)'(Tags);
    end else begin
      if (alloc_valid_i) begin
        busy_q[alloc_i.tag] <= 1'b1;
      end
      if (release_tag) begin
        busy_q[release_id] <= 1'b0;
      end
      free_count_q <= free_count_q - (TagBits + 1)'(alloc_valid_i) + (TagBits + 1)'(release_tag);
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_valid_i) begin
      loc_q[alloc_i.tag] <= alloc_i.loc;
      buf_q[alloc_i.tag] <= alloc_i.tile.buf_idx;
    end
  end

  // ==========================================================================
  // Read address
  // ==========================================================================
  // The buffer's first tile page comes from the layout it was captured with.
  // The row and column pages are added to it in the second stage.
  logic                  addr_valid_q;
  frc_cache_fill_t       addr_fill_q;
  logic                  page_valid_q;
  frc_cache_fill_t       page_fill_q;
  page_t                 buf_page_q;
  row_page_t             row_page_q;
  logic            [2:0] slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_valid_q <= 1'b0;
      page_valid_q <= 1'b0;
    end else begin
      addr_valid_q <= alloc_valid_i;
      page_valid_q <= addr_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_valid_i) begin
      addr_fill_q <= alloc_i;
    end
    if (addr_valid_q) begin
      page_fill_q <= addr_fill_q;
      buf_page_q <= buf_pages_i[BufSelBits'(addr_fill_q.tile.buf_idx)].fb_page;
      row_page_q <= row_page_t'(addr_fill_q.tile.row) * row_page_t'(frc_row_pages(
          width_i
      )) + row_page_t'(frc_col_page(
          addr_fill_q.tile.col
      ));
      slot_q <= frc_col_slot(addr_fill_q.tile.col);
    end
  end

  issue_t       issue_new;
  page_offset_t slot_offset;

  assign slot_offset = page_offset_t'(slot_q) * page_offset_t'(TileBytes);

  always_comb begin
    issue_new.req.addr = {buf_page_q + page_t'(row_page_q), slot_offset};
    issue_new.req.len  = AxiLenBits'(TileBeats - 1);
    issue_new.req.tag  = page_fill_q.tag;
    issue_new.prefetch = page_fill_q.prefetch;
    issue_new.side     = page_fill_q.loc.bank[TagBankBits-1];
    issue_new.tile     = page_fill_q.tile;
  end

  // ==========================================================================
  // Read request queues
  // ==========================================================================
  // Demand fills overtake queued prefetches. Each queue holds every tag, so
  // a push never waits.
  logic   demand_valid;
  logic   demand_pop;
  issue_t demand_head;
  logic   prefetch_valid;
  logic   prefetch_pop;
  issue_t prefetch_head;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the assertions read the input readies, the tag pool bounds each queue.
  logic   demand_in_ready;
  logic   prefetch_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  frc_fifo #(
      .Width($bits(issue_t)),
      .Depth(Tags)
  ) u_demand_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (page_valid_q && !page_fill_q.prefetch),
      .in_ready_o (demand_in_ready),
      .in_data_i  (issue_new),
      .out_valid_o(demand_valid),
      .out_ready_i(demand_pop),
      .out_data_o (demand_head),
      /* verilator lint_off PINCONNECTEMPTY */
      // Tags bound the occupancy, so the level is not needed.
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  frc_fifo #(
      .Width($bits(issue_t)),
      .Depth(Tags)
  ) u_prefetch_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (page_valid_q && page_fill_q.prefetch),
      .in_ready_o (prefetch_in_ready),
      .in_data_i  (issue_new),
      .out_valid_o(prefetch_valid),
      .out_ready_i(prefetch_pop),
      .out_data_o (prefetch_head),
      /* verilator lint_off PINCONNECTEMPTY */
      // Tags bound the occupancy, so the level is not needed.
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  logic   out_valid_q;
  issue_t out_q;
  logic   out_load;

  assign out_load     = !out_valid_q || rd_req_ready_i;
  assign demand_pop   = out_load && demand_valid;
  assign prefetch_pop = out_load && !demand_valid && prefetch_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= demand_valid || prefetch_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load) begin
      out_q <= demand_valid ? demand_head : prefetch_head;
    end
  end

  assign rd_req_valid_o   = out_valid_q;
  assign rd_req_o         = out_q.req;

  assign issue_o          = out_valid_q && rd_req_ready_i;
  assign issue_prefetch_o = out_q.prefetch;
  assign issue_side_o     = out_q.side;
  assign issue_row_o      = out_q.tile.row;
  assign issue_col_o      = out_q.tile.col;
  assign issue_buf_o      = out_q.tile.buf_idx;

  // ==========================================================================
  // Read data staging
  // ==========================================================================
  // Beats of different tags may interleave, so each beat is parked at its
  // tag's slot and a tile is moved into the banks only once it is complete.
  logic                       beat_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The last flag is only checked against the beat count by an assertion.
  frc_rd_rsp_t                beat_q;
  /* verilator lint_on UNUSEDSIGNAL */
  frc_cache_beat_t [Tags-1:0] count_q;
  frc_cache_beat_t            beat_index;
  logic                       beat_last;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the assertions read it, the tag pool bounds the queue.
  logic                       complete_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= rd_rsp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_rsp_valid_i) begin
      beat_q <= rd_rsp_i;
    end
  end

  assign beat_index = count_q[beat_q.tag];
  assign beat_last  = beat_index == frc_cache_beat_t'(TileBeats - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (beat_valid_q) begin
      count_q[beat_q.tag] <= beat_last ? '0 : beat_index + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_valid_i) begin
      err_q[alloc_i.tag] <= 1'b0;
    end
    if (beat_valid_q && beat_q.resp[1]) begin
      err_q[beat_q.tag] <= 1'b1;
    end
  end

  // ==========================================================================
  // Drain
  // ==========================================================================
  logic     complete_valid;
  logic     complete_pop;
  frc_tag_t complete_tag;

  frc_fifo #(
      .Width(TagBits),
      .Depth(Tags)
  ) u_complete (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (beat_valid_q && beat_last),
      .in_ready_o (complete_ready),
      .in_data_i  (beat_q.tag),
      .out_valid_o(complete_valid),
      .out_ready_i(complete_pop),
      .out_data_o (complete_tag),
      /* verilator lint_off PINCONNECTEMPTY */
      // Tags bound the occupancy, so the level is not needed.
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  logic                  drain_active_q;
  frc_tag_t              drain_tag_q;
  frc_cache_beat_t       drain_beat_q;
  logic                  read_valid;
  frc_tag_t              read_tag;
  frc_cache_beat_t       read_beat;
  logic                  read_issue;

  logic                  data_valid_q;
  frc_tag_t              data_tag_q;
  frc_cache_beat_t       data_beat_q;
  frc_data_t             stage_data;

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the assertions read it, the read credit bounds the queue.
  logic                  row_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  row_valid;
  logic                  row_pop;
  row_t                  row_head;
  logic            [1:0] row_count;
  logic                  row_in_flight;

  assign read_valid = drain_active_q || complete_valid;
  assign read_tag = drain_active_q ? drain_tag_q : complete_tag;
  assign read_beat = drain_active_q ? drain_beat_q : '0;

  // A beat that ends a row is read only if the row queue can take the row.
  assign row_in_flight = data_valid_q && ends_row(data_beat_q);
  assign read_issue = read_valid && (!ends_row(
      read_beat
  ) || 2'(row_count) + 2'(row_in_flight) < 2'd2);
  assign complete_pop = read_issue && !drain_active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_active_q <= 1'b0;
      data_valid_q   <= 1'b0;
    end else begin
      if (read_issue) begin
        drain_active_q <= read_beat != frc_cache_beat_t'(TileBeats - 1);
      end
      data_valid_q <= read_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_issue) begin
      drain_tag_q  <= read_tag;
      drain_beat_q <= read_beat + 1'b1;
      data_tag_q   <= read_tag;
      data_beat_q  <= read_beat;
    end
  end

  frc_ram_1r1w #(
      .Width(AxiDataBits),
      .Depth(StageDepth)
  ) u_stage (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (beat_valid_q),
      .wr_addr_i(stage_addr(beat_q.tag, beat_index)),
      .wr_data_i(beat_q.data),
      .rd_en_i  (read_issue),
      .rd_addr_i(stage_addr(read_tag, read_beat)),
      .rd_data_o(stage_data)
  );

  // ==========================================================================
  // Row assembly
  // ==========================================================================
  logic           [2*AxiDataBits-1:0] assembly_q;
  logic                               row_push;
  row_t                               row_new;
  logic           [              2:0] phase;
  frc_cache_loc_t                     data_loc;

  assign phase    = beat_phase(data_beat_q);
  assign row_push = data_valid_q && ends_row(data_beat_q);
  assign data_loc = loc_q[data_tag_q];

  always_ff @(posedge clk_i) begin
    if (data_valid_q) begin
      unique case (phase)
        3'd0: assembly_q[0+:AxiDataBits] <= stage_data;
        3'd1: assembly_q[AxiDataBits+:AxiDataBits] <= stage_data;
        3'd2: assembly_q[0+:AxiDataBits/2] <= stage_data[AxiDataBits/2+:AxiDataBits/2];
        3'd3: assembly_q[AxiDataBits/2+:AxiDataBits] <= stage_data;
        default: ;
      endcase
    end
  end

  always_comb begin
    logic [TileSubRowBits-1:0] sub_row;

    sub_row = {beat_pair(data_beat_q), phase == 3'd4};
    if (phase == 3'd4) begin
      row_new.data = {stage_data, assembly_q[0+:RowDataBits-AxiDataBits]};
    end else begin
      row_new.data = {stage_data[0+:RowDataBits-2*AxiDataBits], assembly_q};
    end
    row_new.bank  = {data_loc.bank[2], data_loc.bank[1], sub_row};
    row_new.entry = {data_loc.bank[0], data_loc.set, data_loc.way};
    row_new.last  = sub_row == '1;
    row_new.tag   = data_tag_q;
  end

  frc_fifo #(
      .Width($bits(row_t)),
      .Depth(2)
  ) u_rows (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (row_push),
      .in_ready_o (row_in_ready),
      .in_data_i  (row_new),
      .out_valid_o(row_valid),
      .out_ready_i(row_pop),
      .out_data_o (row_head),
      .count_o    (row_count)
  );

  // ==========================================================================
  // Row write
  // ==========================================================================
  logic                wait_full;
  logic [WaitBits-1:0] wait_q;
  logic                force_q;

  assign write_o       = row_valid && (force_q || !read_busy_i[row_head.bank]);
  assign write_bank_o  = row_head.bank;
  assign write_entry_o = row_head.entry;
  assign write_data_o  = row_head.data;
  assign row_pop       = write_o;

  assign wait_full     = wait_q == WaitBits'(ForceWait - 1);
  assign force_o       = row_valid && !write_o && wait_full;
  assign force_bank_o  = row_head.bank;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q  <= '0;
      force_q <= 1'b0;
    end else begin
      force_q <= force_o;
      if (write_o) begin
        wait_q <= '0;
      end else if (row_valid && !wait_full) begin
        wait_q <= wait_q + 1'b1;
      end
    end
  end

  assign release_tag = write_o && row_head.last;
  assign release_id  = row_head.tag;

  assign done_o      = release_tag;
  assign done_loc_o  = loc_q[row_head.tag];
  assign done_bad_o  = err_q[row_head.tag];

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `FRC_ASSERT(AllocTagFree, alloc_valid_i |-> !busy_q[alloc_i.tag])
  `FRC_ASSERT(BeatTagOutstanding, rd_rsp_valid_i |-> busy_q[rd_rsp_i.tag])
  `FRC_ASSERT(BeatLastMatches, beat_valid_q |-> beat_q.last == beat_last)
  `FRC_ASSERT(QueuesNeverFull, page_valid_q |-> demand_in_ready && prefetch_in_ready)
  `FRC_ASSERT(CompleteNeverFull, beat_valid_q && beat_last |-> complete_ready)
  `FRC_ASSERT(RowQueueNeverFull, row_push |-> row_in_ready)
  `FRC_ASSERT(ForcedWrite, force_q |-> write_o)
  `FRC_ASSERT(FreeCount, 32'(free_count_q) + 32'($countones(busy_q)) == Tags)
  `FRC_ASSERT(ReleaseBusy, release_tag |-> busy_q[release_id])
  `FRC_ASSERT_STABLE(ReqStable, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `FRC_ASSERT(ReqInPage,
              rd_req_valid_o |-> 32'(rd_req_o.addr[PageBits-1:0]) + TileBytes <= PageBytes)
  `FRC_COVER(ForcedRow, force_q)
  `FRC_COVER(DemandOvertakes, demand_pop && prefetch_valid)
  `FRC_COVER(InterleavedBeats,
             beat_valid_q && rd_rsp_valid_i && rd_rsp_i.tag != beat_q.tag && !beat_last)

endmodule
