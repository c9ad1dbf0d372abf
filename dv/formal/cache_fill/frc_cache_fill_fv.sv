// ============================================================================
// frc_cache_fill_fv.sv : fill tags, beat placement and completion properties
// ============================================================================

`include "frc_assert.svh"

module frc_cache_fill_fv
  import frc_pkg::*;
  import frc_mem_pkg::*;
  import frc_cache_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic [511:0] choice_i
);

  // The fill engine is built with three tags, so three fills are in flight
  // at most.
  localparam int unsigned Fills = 3;
  localparam int unsigned FillBits = 2;
  localparam int unsigned WordBits = 32;
  localparam int unsigned MarkBits = TagBits + BeatBits;
  localparam int unsigned BeatWords = AxiDataBits / WordBits;
  localparam int unsigned RowWords = RowDataBits / WordBits;
  localparam int unsigned RowsPerTile = TileHeight;
  localparam int unsigned ForceWait = 16;

  typedef logic [FillBits-1:0] fill_t;
  typedef logic [3:0] row_count_t;
  typedef logic [4:0] wait_t;

  typedef enum logic [1:0] {
    FillFree,
    FillQueued,
    FillReading
  } fill_state_e;

  // A beat carries its tag and index in its first word, so every row shows
  // which beats it was assembled from.
  function automatic logic [WordBits-1:0] beat_word(frc_tag_t tag, frc_cache_beat_t beat);
    return WordBits'({tag, beat});
  endfunction

  // ==========================================================================
  // Free choices
  // ==========================================================================
  typedef struct packed {
    logic                    alloc;
    frc_cache_loc_t          loc;
    frc_tile_t               tile;
    logic                    prefetch;
    logic                    req_ready;
    logic                    beat;
    fill_t                   beat_fill;
    logic [1:0]              resp;
    logic [NumDataBanks-1:0] read_busy;
  } choice_t;

  choice_t pick;

  assign pick = choice_t'(choice_i[$bits(choice_t)-1:0]);

  // ==========================================================================
  // Reset at the first cycle only
  // ==========================================================================
`ifdef FORMAL
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  ResetFirst :
  assume property (@(posedge clk_i) first_q == !rst_ni);
`endif

  // ==========================================================================
  // Model of the fills
  // ==========================================================================
  fill_state_e     [Fills-1:0] state_q;
  frc_cache_loc_t  [Fills-1:0] loc_q;
  frc_cache_beat_t [Fills-1:0] beats_q;
  row_count_t      [Fills-1:0] rows_q;
  logic            [Fills-1:0] bad_q;

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  logic            [TagBits:0] free_count;
  frc_tag_t                    free_tag;
  logic                        alloc_valid;
  frc_cache_fill_t             alloc;
  logic                        beat_valid;
  frc_rd_rsp_t                 beat;
  fill_t                       beat_fill;

  assign alloc_valid = pick.alloc && free_count != '0;

  always_comb begin
    alloc          = '0;
    alloc.tag      = free_tag;
    alloc.tile     = pick.tile;
    alloc.loc      = pick.loc;
    alloc.prefetch = pick.prefetch;
  end

  // Memory returns the beats of issued reads in any interleaving.
  assign beat_fill = pick.beat_fill;
  assign beat_valid = pick.beat && 32'(beat_fill) < Fills && state_q[beat_fill] == FillReading
                      && 32'(beats_q[beat_fill]) < TileBeats;

  always_comb begin
    beat      = '0;
    beat.tag  = frc_tag_t'(beat_fill);
    beat.resp = frc_resp_e'(pick.resp);
    beat.last = 32'(beats_q[beat_fill]) == TileBeats - 1;
    beat.data = frc_data_t'(beat_word(beat.tag, beats_q[beat_fill]));
  end

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic             [MaxBuffers-1:0] buf_busy;
  logic                              req_valid;
  frc_mem_req_t                      req;
  logic                              write;
  frc_cache_dbank_t                  write_bank;
  frc_cache_entry_t                  write_entry;
  frc_cache_row_t                    write_data;
  logic                              force_write;
  frc_cache_dbank_t                  force_bank;
  logic                              done;
  frc_cache_loc_t                    done_loc;
  logic                              done_bad;
  logic                              issue;
  logic                              issue_prefetch;
  logic                              issue_side;
  frc_tile_row_t                     issue_row;
  frc_tile_col_t                     issue_col;
  frc_buf_t                          issue_buf;

  frc_cache_fill #(
      .Tags(Fills)
  ) u_fill (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .width_i         (frc_coord_t'(MaxWidth)),
      .buf_pages_i     ('0),
      .free_count_o    (free_count),
      .free_tag_o      (free_tag),
      .alloc_valid_i   (alloc_valid),
      .alloc_i         (alloc),
      .buf_busy_o      (buf_busy),
      .rd_req_valid_o  (req_valid),
      .rd_req_ready_i  (pick.req_ready),
      .rd_req_o        (req),
      .rd_rsp_valid_i  (beat_valid),
      .rd_rsp_i        (beat),
      .read_busy_i     (pick.read_busy),
      .write_o         (write),
      .write_bank_o    (write_bank),
      .write_entry_o   (write_entry),
      .write_data_o    (write_data),
      .force_o         (force_write),
      .force_bank_o    (force_bank),
      .done_o          (done),
      .done_loc_o      (done_loc),
      .done_bad_o      (done_bad),
      .issue_o         (issue),
      .issue_prefetch_o(issue_prefetch),
      .issue_side_o    (issue_side),
      .issue_row_o     (issue_row),
      .issue_col_o     (issue_col),
      .issue_buf_o     (issue_buf)
  );

  // ==========================================================================
  // Checks of each event against the model
  // ==========================================================================
  frc_tag_t row_tag;
  fill_t    row_fill;
  frc_tag_t done_tag;
  fill_t    done_fill;
  fill_t    req_fill;
  logic     alloc_ok;
  logic     req_ok;
  logic     row_ok;
  logic     data_ok;
  logic     done_ok;

  // The row queue head and the released tag are read inside the design,
  // since a row write does not carry its tag.
  assign row_tag = u_fill.row_head.tag;
  assign row_fill = fill_t'(row_tag);
  assign done_tag = u_fill.release_id;
  assign done_fill = fill_t'(done_tag);
  assign req_fill = fill_t'(req.tag);

  assign alloc_ok = !alloc_valid || (32'(free_tag) < Fills
                                     && state_q[fill_t'(free_tag)] == FillFree);

  assign req_ok = !(req_valid && pick.req_ready)
                  || (32'(req.tag) < Fills && state_q[req_fill] == FillQueued);

  // A row goes to the way and set recorded for its tag, in row order, and
  // only once the beats it is made of have arrived.
  always_comb begin
    int unsigned needed;
    needed = 0;
    row_ok = 1'b1;
    if (write) begin
      needed = ((32'(rows_q[row_fill]) + 1) * RowWords + BeatWords - 1) / BeatWords;
      row_ok = 32'(row_tag) < Fills && state_q[row_fill] == FillReading
               && write_entry == {loc_q[row_fill].bank[0], loc_q[row_fill].set, loc_q[row_fill].way}
               && write_bank == {loc_q[row_fill].bank[2:1], TileSubRowBits'(rows_q[row_fill])}
               && 32'(rows_q[row_fill]) < RowsPerTile
               && 32'(beats_q[row_fill]) >= needed;
    end
  end

  always_comb begin
    data_ok = 1'b1;
    if (write) begin
      for (int word = 0; word < RowWords; word++) begin
        int unsigned position;
        position = 32'(rows_q[row_fill]) * RowWords + word;
        if (position % BeatWords == 0 && write_data[word*WordBits+:MarkBits] != MarkBits'(beat_word(
                row_tag, frc_cache_beat_t'(position / BeatWords)
            ))) begin
          data_ok = 1'b0;
        end
      end
    end
  end

  assign done_ok = !done || (write && row_tag == done_tag && 32'(done_tag) < Fills
                             && state_q[done_fill] == FillReading
                             && 32'(beats_q[done_fill]) == TileBeats
                             && 32'(rows_q[done_fill]) == RowsPerTile - 1
                             && done_loc == loc_q[done_fill] && done_bad == bad_q[done_fill]);

  // ==========================================================================
  // Model update
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {Fills{FillFree}};
      loc_q   <= '0;
      beats_q <= '0;
      rows_q  <= '0;
      bad_q   <= '0;
    end else begin
      if (alloc_valid) begin
        state_q[fill_t'(free_tag)] <= FillQueued;
        loc_q[fill_t'(free_tag)]   <= pick.loc;
        beats_q[fill_t'(free_tag)] <= '0;
        rows_q[fill_t'(free_tag)]  <= '0;
        bad_q[fill_t'(free_tag)]   <= 1'b0;
      end
      if (req_valid && pick.req_ready) begin
        state_q[req_fill] <= FillReading;
      end
      if (beat_valid) begin
        beats_q[beat_fill] <= beats_q[beat_fill] + 1'b1;
        if (beat.resp[1]) begin
          bad_q[beat_fill] <= 1'b1;
        end
      end
      if (write) begin
        rows_q[row_fill] <= rows_q[row_fill] + 1'b1;
      end
      if (done) begin
        state_q[done_fill] <= FillFree;
      end
    end
  end

  // ==========================================================================
  // Row write delay
  // ==========================================================================
  // A row at the head of the queue waits at most ForceWait cycles for its
  // bank and is then forced.
  wait_t row_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_wait_q <= '0;
    end else if (!u_fill.row_valid || write) begin
      row_wait_q <= '0;
    end else if (row_wait_q != '1) begin
      row_wait_q <= row_wait_q + 1'b1;
    end
  end

  // ==========================================================================
  // Model and design agree
  // ==========================================================================
  // These place every fill of the model inside the engine, which makes the
  // properties inductive. A queued fill sits in exactly one of the address
  // stages, the two request queues and the request register. A fill whose
  // beats have all arrived sits in the completion queue, the drain or the
  // row queue, with the rows already written matching the beats drained.
  localparam int unsigned QueueDepth = Fills;
  localparam int unsigned RowDepth = 2;

  typedef logic [2:0] seen_t;
  typedef seen_t [Fills-1:0] seen_set_t;

  // Layouts of the engine's queue entries
  typedef struct packed {
    frc_mem_req_t req;
    logic         prefetch;
    logic         side;
    frc_tile_t    tile;
  } queue_entry_t;

  typedef struct packed {
    frc_cache_row_t   data;
    frc_cache_dbank_t bank;
    frc_cache_entry_t entry;
    logic             last;
    frc_tag_t         tag;
  } row_entry_t;

  // Rows that end before beat n, two rows to every five beats
  function automatic row_count_t rows_before(int unsigned beats);
    row_count_t rows;
    rows = '0;
    for (int unsigned b = 0; b < TileBeats; b++) begin
      if (b < beats && (b % 5 == 2 || b % 5 == 4)) begin
        rows = rows + 1'b1;
      end
    end
    return rows;
  endfunction

  logic              live_q;
  logic              stray;
  seen_t [Fills-1:0] queued_seen;
  seen_t [Fills-1:0] complete_seen;
  seen_t [Fills-1:0] rows_seen;
  logic  [Fills-1:0] pend;
  logic              fills_ok;
  logic              wait_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  always_comb begin
    frc_tag_t     tag;
    int unsigned  slot;
    queue_entry_t queue_entry;
    row_entry_t   row_entry;

    tag           = '0;
    slot          = 0;
    queue_entry   = '0;
    row_entry     = '0;
    stray         = 1'b0;
    queued_seen   = '0;
    complete_seen = '0;
    rows_seen     = '0;

    // queued fills
    for (int stage = 0; stage < 3 + 2 * QueueDepth; stage++) begin
      logic used;
      used = 1'b0;
      tag  = '0;
      if (stage == 0) begin
        used = u_fill.addr_valid_q;
        tag  = u_fill.addr_fill_q.tag;
      end else if (stage == 1) begin
        used = u_fill.page_valid_q;
        tag  = u_fill.page_fill_q.tag;
      end else if (stage == 2) begin
        used = u_fill.out_valid_q;
        tag  = u_fill.out_q.req.tag;
      end else if (stage < 3 + QueueDepth) begin
        slot        = (32'(u_fill.u_demand_queue.rd_addr_q) + stage - 3) % QueueDepth;
        used        = stage - 3 < 32'(u_fill.u_demand_queue.count_q);
        queue_entry = queue_entry_t'(u_fill.u_demand_queue.gen_flops.mem_q[slot]);
        tag         = queue_entry.req.tag;
      end else begin
        slot = (32'(u_fill.u_prefetch_queue.rd_addr_q) + stage - 3 - QueueDepth) % QueueDepth;
        used = stage - 3 - QueueDepth < 32'(u_fill.u_prefetch_queue.count_q);
        queue_entry = queue_entry_t'(u_fill.u_prefetch_queue.gen_flops.mem_q[slot]);
        tag = queue_entry.req.tag;
      end
      if (used) begin
        if (32'(tag) < Fills && state_q[fill_t'(tag)] == FillQueued) begin
          queued_seen[fill_t'(tag)] = queued_seen[fill_t'(tag)] + 1'b1;
        end else begin
          stray = 1'b1;
        end
      end
    end

    // completed fills waiting for the drain
    for (int k = 0; k < QueueDepth; k++) begin
      slot = (32'(u_fill.u_complete.rd_addr_q) + k) % QueueDepth;
      tag  = u_fill.u_complete.gen_flops.mem_q[slot];
      if (k < 32'(u_fill.u_complete.count_q)) begin
        if (32'(tag) < Fills) begin
          complete_seen[fill_t'(tag)] = complete_seen[fill_t'(tag)] + 1'b1;
        end else begin
          stray = 1'b1;
        end
      end
    end

    // rows waiting for their bank, in row order
    for (int k = 0; k < RowDepth; k++) begin
      slot      = (32'(u_fill.u_rows.rd_addr_q) + k) % RowDepth;
      row_entry = row_entry_t'(u_fill.u_rows.gen_flops.mem_q[slot]);
      tag       = row_entry.tag;
      if (k < 32'(u_fill.u_rows.count_q)) begin
        if (32'(tag) < Fills && state_q[fill_t'(tag)] == FillReading) begin
          fill_t          fill;
          frc_cache_loc_t loc;
          row_count_t     row;
          fill = fill_t'(tag);
          loc  = loc_q[fill];
          row  = rows_q[fill] + row_count_t'(rows_seen[fill]);
          if (row_entry.bank != {loc.bank[2:1], TileSubRowBits'(row)}
              || row_entry.entry != {loc.bank[0], loc.set, loc.way}
              || row_entry.last != (32'(row) == RowsPerTile - 1)
              || 32'(row) >= RowsPerTile) begin
            stray = 1'b1;
          end
          rows_seen[fill] = rows_seen[fill] + 1'b1;
        end else begin
          stray = 1'b1;
        end
      end
    end
  end

  always_comb begin
    fills_ok = !stray && live_q == u_fill.u_demand_queue.live_q
               && live_q == u_fill.u_prefetch_queue.live_q && live_q == u_fill.u_complete.live_q
               && live_q == u_fill.u_rows.live_q;

    // queue levels and pointers
    fills_ok &= 32'(u_fill.u_demand_queue.count_q) <= QueueDepth
                && 32'(u_fill.u_prefetch_queue.count_q) <= QueueDepth
                && 32'(u_fill.u_complete.count_q) <= QueueDepth
                && 32'(u_fill.u_rows.count_q) <= RowDepth;
    fills_ok &= 32'(u_fill.u_demand_queue.wr_addr_q)
                == (32'(u_fill.u_demand_queue.rd_addr_q) + 32'(u_fill.u_demand_queue.count_q))
                % QueueDepth;
    fills_ok &= 32'(u_fill.u_prefetch_queue.wr_addr_q)
                == (32'(u_fill.u_prefetch_queue.rd_addr_q) + 32'(u_fill.u_prefetch_queue.count_q))
                % QueueDepth;
    fills_ok &= 32'(u_fill.u_complete.wr_addr_q)
                == (32'(u_fill.u_complete.rd_addr_q) + 32'(u_fill.u_complete.count_q))
                % QueueDepth;
    fills_ok &= 32'(u_fill.u_rows.wr_addr_q)
                == (32'(u_fill.u_rows.rd_addr_q) + 32'(u_fill.u_rows.count_q)) % RowDepth;
    fills_ok &= 32'(u_fill.u_complete.rd_addr_q) < QueueDepth
                && 32'(u_fill.u_demand_queue.rd_addr_q) < QueueDepth
                && 32'(u_fill.u_prefetch_queue.rd_addr_q) < QueueDepth;

    // tag pool and drain registers
    fills_ok &= 32'(u_fill.free_count_q) + 32'($countones(u_fill.busy_q)) == Fills;
    fills_ok &= !u_fill.beat_valid_q || 32'(u_fill.beat_q.tag) < Fills;
    fills_ok &= !u_fill.drain_active_q
                || (32'(u_fill.drain_tag_q) < Fills && u_fill.drain_beat_q != '0
                    && 32'(u_fill.drain_beat_q) < TileBeats);
    fills_ok &= !u_fill.data_valid_q || 32'(u_fill.data_tag_q) < Fills;
    fills_ok &= 32'(u_fill.u_rows.count_q) + 32'(u_fill.data_valid_q
                                                && (u_fill.data_beat_q % 5 == 2
                                                    || u_fill.data_beat_q % 5 == 4)) <= RowDepth;

    for (int t = 0; t < Fills; t++) begin
      logic        draining;
      logic        finishing;
      logic        complete;
      row_count_t  written;
      int unsigned drained;

      pend[t]   = u_fill.beat_valid_q && u_fill.beat_q.tag == frc_tag_t'(t);
      draining  = u_fill.drain_active_q && u_fill.drain_tag_q == frc_tag_t'(t);
      finishing = !draining && u_fill.data_valid_q && u_fill.data_tag_q == frc_tag_t'(t);
      complete  = state_q[t] == FillReading && 32'(beats_q[t]) == TileBeats && !pend[t];
      written   = rows_q[t] + row_count_t'(rows_seen[t]);
      drained   = 32'(u_fill.drain_beat_q) - 32'(u_fill.data_valid_q);

      if (u_fill.busy_q[t] != (state_q[t] != FillFree)
          || queued_seen[t] != seen_t'(state_q[t] == FillQueued)
          || (state_q[t] != FillFree && u_fill.loc_q[t] != loc_q[t])
          || (state_q[t] == FillQueued && (bad_q[t] || u_fill.err_q[t] || beats_q[t] != '0))
          || (state_q[t] == FillReading
              && (u_fill.err_q[t] || (pend[t] && u_fill.beat_q.resp[1])) != bad_q[t])
          || (state_q[t] != FillReading && (pend[t] || u_fill.count_q[t] != '0))
          || (state_q[t] != FillFree && rows_q[t] != '0 && !complete)
          || 32'(beats_q[t]) > TileBeats) begin
        fills_ok = 1'b0;
      end

      // beats counted so far
      if (state_q[t] == FillReading) begin
        if (complete) begin
          if (u_fill.count_q[t] != '0) begin
            fills_ok = 1'b0;
          end
        end else if (32'(u_fill.count_q[t]) + 32'(pend[t]) != 32'(beats_q[t])) begin
          fills_ok = 1'b0;
        end
      end

      // drain progress of a complete fill
      if (!complete) begin
        if (complete_seen[t] != '0 || draining || finishing || rows_seen[t] != '0) begin
          fills_ok = 1'b0;
        end
      end else if (complete_seen[t] != '0) begin
        if (complete_seen[t] != 3'd1 || draining || finishing || written != '0) begin
          fills_ok = 1'b0;
        end
      end else if (draining) begin
        if (written != rows_before(drained)) begin
          fills_ok = 1'b0;
        end
        if (u_fill.data_valid_q && (u_fill.data_tag_q != frc_tag_t'(t)
                                    || 32'(u_fill.data_beat_q) + 1 != 32'(u_fill.drain_beat_q)))
            begin
          fills_ok = 1'b0;
        end
      end else if (finishing) begin
        if (32'(u_fill.data_beat_q) != TileBeats - 1 || written != rows_before(TileBeats - 1)) begin
          fills_ok = 1'b0;
        end
      end else if (rows_seen[t] == '0 || 32'(written) != RowsPerTile) begin
        fills_ok = 1'b0;
      end
    end
  end

  // Beat marks held in the staging RAM, the read register, the partial row
  // and the row queue
  function automatic logic [MarkBits-1:0] mark(int unsigned tag, int unsigned index);
    return MarkBits'(beat_word(frc_tag_t'(tag), frc_cache_beat_t'(index)));
  endfunction

  logic data_held_ok;

  always_comb begin
    int unsigned slot;
    int unsigned processed;
    row_entry_t  row_entry;
    row_count_t  row;
    seen_set_t   earlier;

    slot         = 0;
    row_entry    = '0;
    row          = '0;
    data_held_ok = 1'b1;
    for (int t = 0; t < Fills; t++) begin
      int unsigned written;
      written = (state_q[t] == FillReading && 32'(beats_q[t]) == TileBeats && !pend[t])
                ? TileBeats : 32'(u_fill.count_q[t]);
      for (int b = 0; b < TileBeats; b++) begin
        if (state_q[t] == FillReading && b < written
            && u_fill.u_stage.gen_model.mem_q[t*TileBeats+b][MarkBits-1:0] != mark(
                t, b
            )) begin
          data_held_ok = 1'b0;
        end
      end
    end

    if (u_fill.data_valid_q && u_fill.u_stage.gen_model.rd_data_q[MarkBits-1:0] != mark(
            32'(u_fill.data_tag_q), 32'(u_fill.data_beat_q)
        )) begin
      data_held_ok = 1'b0;
    end

    // beats already folded into the row being assembled
    processed = 0;
    if (u_fill.drain_active_q) begin
      processed = 32'(u_fill.drain_beat_q) - 32'(u_fill.data_valid_q);
    end else if (u_fill.data_valid_q) begin
      processed = 32'(u_fill.data_beat_q);
    end
    if (u_fill.drain_active_q || u_fill.data_valid_q) begin
      int unsigned tag;
      tag = u_fill.drain_active_q ? 32'(u_fill.drain_tag_q) : 32'(u_fill.data_tag_q);
      if ((processed % 5 == 1 || processed % 5 == 2)
          && u_fill.assembly_q[(processed%5-1)*AxiDataBits+:MarkBits]
             != mark(
              tag, processed - 1
          )) begin
        data_held_ok = 1'b0;
      end
      if (processed % 5 == 2 && u_fill.assembly_q[0+:MarkBits] != mark(tag, processed - 2)) begin
        data_held_ok = 1'b0;
      end
      if (processed % 5 == 4 && u_fill.assembly_q[AxiDataBits/2+:MarkBits] != mark(
              tag, processed - 1
          )) begin
        data_held_ok = 1'b0;
      end
    end

    earlier = '0;
    for (int k = 0; k < RowDepth; k++) begin
      slot      = (32'(u_fill.u_rows.rd_addr_q) + k) % RowDepth;
      row_entry = row_entry_t'(u_fill.u_rows.gen_flops.mem_q[slot]);
      if (k < 32'(u_fill.u_rows.count_q) && 32'(row_entry.tag) < Fills) begin
        row = rows_q[fill_t'(row_entry.tag)] + row_count_t'(earlier[fill_t'(row_entry.tag)]);
        earlier[fill_t'(row_entry.tag)] = earlier[fill_t'(row_entry.tag)] + 1'b1;
        for (int word = 0; word < RowWords; word++) begin
          int unsigned position;
          position = 32'(row) * RowWords + word;
          if (position % BeatWords == 0 && row_entry.data[word*WordBits+:MarkBits] != mark(
                  32'(row_entry.tag), position / BeatWords
              )) begin
            data_held_ok = 1'b0;
          end
        end
      end
    end
  end

  // The row write delay counted here against the engine's own wait counter
  assign wait_ok = u_fill.row_valid
                   ? (u_fill.force_q ? (32'(row_wait_q) == ForceWait && u_fill.wait_full)
                                     : (row_wait_q == wait_t'(u_fill.wait_q)))
                   : (u_fill.wait_q == '0 && row_wait_q == '0 && !u_fill.force_q);

  // ==========================================================================
  // Properties
  // ==========================================================================
`ifdef FORMAL
  AllocFreeTag :
  assert property (@(posedge clk_i) !rst_ni || alloc_ok);

  OneReadPerFill :
  assert property (@(posedge clk_i) !rst_ni || req_ok);

  RowToItsLine :
  assert property (@(posedge clk_i) !rst_ni || row_ok);

  DoneOnce :
  assert property (@(posedge clk_i) !rst_ni || done_ok);

  RowWriteBound :
  assert property (@(posedge clk_i) 32'(row_wait_q) <= ForceWait);

  ModelFills :
  assert property (@(posedge clk_i) !rst_ni || fills_ok);

  ModelWait :
  assert property (@(posedge clk_i) !rst_ni || wait_ok);

  CoverInterleaved :
  cover property (@(posedge clk_i)
      done && done_fill == 2'd0 && state_q[1] == FillReading && beats_q[1] != '0
      && 32'(beats_q[1]) < TileBeats);

`ifdef FRC_FV_DATA
  RowData :
  assert property (@(posedge clk_i) !rst_ni || data_ok);

  ModelData :
  assert property (@(posedge clk_i) !rst_ni || data_held_ok);
`endif
`else
  `FRC_ASSERT(AllocFreeTag, alloc_ok)
  `FRC_ASSERT(OneReadPerFill, req_ok)
  `FRC_ASSERT(RowToItsLine, row_ok)
  `FRC_ASSERT(RowData, data_ok)
  `FRC_ASSERT(DoneOnce, done_ok)
  `FRC_ASSERT(RowWriteBound, 32'(row_wait_q) <= ForceWait)
  `FRC_ASSERT(ModelFills, fills_ok)
  `FRC_ASSERT(ModelWait, wait_ok)
  `FRC_ASSERT(ModelData, data_held_ok)
`endif

endmodule
