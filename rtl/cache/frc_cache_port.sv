// ============================================================================
// frc_cache_port.sv : window port pipeline of the reference cache
// ============================================================================

`include "frc_assert.svh"

module frc_cache_port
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

    // windows
    input  logic         req_valid_i,
    output logic         req_ready_o,
    input  frc_win_req_t req_i,
    output logic         rsp_valid_o,
    output frc_win_rsp_t rsp_o,

    // tag lookup
    output logic                                       lookup_valid_o,
    output logic                                       lookup_side_o,
    output frc_cache_set_t [   NumQuads-1:0]           lookup_set_o,
    input  logic                                       lookup_gnt_i,
    input  frc_tile_t      [NumTagBanks-1:0][Ways-1:0] line_tile_i,
    input  logic           [NumTagBanks-1:0][Ways-1:0] line_valid_i,
    input  logic           [NumTagBanks-1:0][Ways-1:0] line_pending_i,
    input  logic           [NumTagBanks-1:0][Ways-1:0] line_bad_i,

    // misses to the allocator
    output logic              alloc_valid_o,
    input  logic              alloc_ready_i,
    output frc_cache_lookup_t alloc_o,

    // data banks
    output logic                                data_want_o,
    output logic             [NumDataBanks-1:0] data_mask_o,
    input  logic                                data_gnt_i,
    output logic             [    NumSlots-1:0] read_en_o,
    output frc_cache_dbank_t [    NumSlots-1:0] read_bank_o,
    output frc_cache_entry_t [    NumSlots-1:0] read_entry_o,
    input  frc_cache_row_t   [NumDataBanks-1:0] bank_data_i,

    // events
    output logic hit_o,
    output logic miss_o,
    output logic stall_o
);

  localparam int unsigned BufSelBits = $clog2(MaxBuffers);
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned QueueBits = $clog2(QueueDepth);

  typedef struct packed {
    logic                      side;
    logic [TileSubRowBits-1:0] sub_row;
    logic [OffsetBits-1:0]     offset;
    logic                      left_parity;
    logic                      err;
  } extract_t;

  function automatic frc_cache_win_t decode(frc_win_req_t req, logic side, frc_cache_set_t pairs);
    frc_cache_win_t win;
    frc_tile_col_t  col_left;
    frc_tile_col_t  col_right;
    frc_tile_row_t  row_top;
    frc_tile_row_t  row_bottom;
    logic           cross_x;
    logic           cross_y;

    col_left    = req.x[CoordBits-1:OffsetBits];
    cross_x     = req.x[OffsetBits-1:0] > OffsetBits'(TileWidth - WinWidth);
    col_right   = col_left + frc_tile_col_t'(cross_x);
    row_top     = req.y[CoordBits-1:TileSubRowBits];
    cross_y     = req.y[TileSubRowBits-1:0] == '1;
    row_bottom  = row_top + frc_tile_row_t'(cross_y);

    win.side    = side;
    win.buf_idx = req.buf_idx;
    for (int parity = 0; parity < 2; parity++) begin
      win.col[parity] = (col_left[0] == parity[0]) ? col_left : col_right;
      win.row[parity] = (row_top[0] == parity[0]) ? row_top : row_bottom;
    end
    for (int quad = 0; quad < NumQuads; quad++) begin
      win.need[quad] = (col_left[0] == quad[1] || cross_x) && (row_top[0] == quad[0] || cross_y);
      win.set[quad]  = frc_cache_set(win.col[quad[1]], win.row[quad[0]], pairs);
    end
    win.sub_row       = req.y[TileSubRowBits-1:0];
    win.offset        = req.x[OffsetBits-1:0];
    win.left_parity   = col_left[0];
    win.top_parity    = row_top[0];
    win.bottom_parity = row_bottom[0];
    return win;
  endfunction

  // ==========================================================================
  // Input buffer and decode
  // ==========================================================================
  logic           fifo_valid;
  logic           fifo_ready;
  logic           fifo_pop;
  frc_win_req_t   fifo_req;
  frc_cache_win_t fifo_win;
  logic           alive_q;

  // The buffer's ready is high in reset, so it is held low until the first
  // edge after reset to refuse a transfer the reset would lose.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign req_ready_o = fifo_ready && alive_q;

  // Requests wait in a queue that the probe below reads ahead of the head.
  frc_win_req_t                 queue_q       [QueueDepth];
  logic         [QueueBits-1:0] queue_wr_q;
  logic         [QueueBits-1:0] queue_rd_q;
  logic         [  QueueBits:0] queue_count_q;
  logic                         queue_push;

  assign fifo_ready = queue_count_q < (QueueBits + 1)'(QueueDepth);
  assign fifo_valid = queue_count_q != '0;
  assign fifo_req   = queue_q[queue_rd_q];
  assign queue_push = req_valid_i && req_ready_o;

  always_ff @(posedge clk_i) begin
    if (queue_push) begin
      queue_q[queue_wr_q] <= req_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_wr_q    <= '0;
      queue_rd_q    <= '0;
      queue_count_q <= '0;
    end else begin
      queue_wr_q    <= queue_wr_q + QueueBits'(queue_push);
      queue_rd_q    <= queue_rd_q + QueueBits'(fifo_pop);
      queue_count_q <= queue_count_q + (QueueBits + 1)'(queue_push) - (QueueBits + 1)'(fifo_pop);
    end
  end

  assign fifo_win = decode(
      fifo_req, buf_bank_i[BufSelBits'(fifo_req.buf_idx)], frc_cache_pairs(width_i)
  );

  // ==========================================================================
  // Pipeline state
  // ==========================================================================
  logic                         t_valid_q;
  frc_cache_win_t               t_q;

  logic                         c_valid_q;
  logic                         c_fresh_q;
  logic                         c_first_q;
  logic                         c_waited_q;
  frc_cache_win_t               c_q;

  // The tag read of a cycle serves the request in C only when C failed its
  // last compare or has no tags for the next one, otherwise the request in T
  // on the guess that C moves on. The choice is a register, so no compare
  // result reaches a RAM address.
  logic                         retry_q;

  // The probe reads the tags of queued requests and sends their missing
  // tiles to the allocator early, so several misses of one port are in
  // flight while responses still leave in order.
  logic                         p_valid_q;
  logic                         p_fresh_q;
  frc_cache_win_t               p_q;
  logic           [QueueBits:0] probe_ahead_q;

  logic                         t_adv;
  logic                         c_eval;
  logic                         c_adv;
  logic                         c_free;
  logic                         read_for_t;
  logic                         read_for_c;

  // ==========================================================================
  // Tag lookup
  // ==========================================================================
  // A probe takes every other tag read while C waits for a line, and any
  // read that neither C nor T wants.
  logic                         probe_look;
  logic                         probe_steal;
  logic                         probe_stole_q;
  logic                         probe_want;

  assign probe_steal    = probe_want && retry_q && c_waited_q && !probe_stole_q;
  assign probe_look     = probe_want && (probe_steal || !(retry_q || t_valid_q));

  assign lookup_valid_o = retry_q || t_valid_q || probe_look;
  assign lookup_side_o  = probe_look ? p_q.side : (retry_q ? c_q.side : t_q.side);
  assign lookup_set_o   = probe_look ? p_q.set : (retry_q ? c_q.set : t_q.set);

  assign read_for_t     = lookup_gnt_i && !retry_q && !probe_look;
  assign read_for_c     = lookup_gnt_i && retry_q && !probe_look;

  // ==========================================================================
  // Compare
  // ==========================================================================
  logic           [NumQuads-1:0] present;
  logic           [NumQuads-1:0] ready;
  logic           [NumQuads-1:0] bad;
  frc_cache_way_t [NumQuads-1:0] way;
  logic                          all_hit;
  logic           [NumQuads-1:0] missing;

  always_comb begin
    for (int quad = 0; quad < NumQuads; quad++) begin
      frc_cache_tbank_t            bank;
      frc_tile_t                   tile;
      logic             [Ways-1:0] match;

      bank = {c_q.side, frc_cache_quad_t'(quad)};
      tile = '{buf_idx: c_q.buf_idx, row: c_q.row[quad[0]], col: c_q.col[quad[1]]};
      for (int w = 0; w < Ways; w++) begin
        match[w] = (line_valid_i[bank][w] || line_pending_i[bank][w])
                   && line_tile_i[bank][w] == tile;
      end

      present[quad] = |match;
      ready[quad]   = |(match & line_valid_i[bank]);
      bad[quad]     = |(match & line_bad_i[bank]);
      way[quad]     = '0;
      for (int w = 0; w < Ways; w++) begin
        if (match[w]) begin
          way[quad] = frc_cache_way_t'(w);
        end
      end
    end
  end

  assign c_eval  = c_valid_q && c_fresh_q;
  assign all_hit = &(~c_q.need | ready);
  assign missing = c_q.need & ~present;

  // ==========================================================================
  // Data bank slots
  // ==========================================================================
  // Slot {s, parity} reads window row s from the tile of that column parity.
  logic             [NumSlots-1:0] slot_en;
  frc_cache_dbank_t [NumSlots-1:0] slot_bank;
  frc_cache_entry_t [NumSlots-1:0] slot_entry;

  always_comb begin
    data_mask_o = '0;
    for (int slot = 0; slot < NumSlots; slot++) begin
      logic                                 parity;
      logic                                 row_parity;
      logic            [TileSubRowBits-1:0] sub_row;
      frc_cache_quad_t                      quad;

      parity           = slot[0];
      row_parity       = slot[1] ? c_q.bottom_parity : c_q.top_parity;
      sub_row          = c_q.sub_row + TileSubRowBits'(slot[1]);
      quad             = {parity, row_parity};
      slot_en[slot]    = c_q.need[quad];
      slot_bank[slot]  = {c_q.side, parity, sub_row};
      slot_entry[slot] = {row_parity, c_q.set[quad], way[quad]};
      if (slot_en[slot]) begin
        data_mask_o[slot_bank[slot]] = 1'b1;
      end
    end
  end

  assign data_want_o = c_eval && all_hit;
  assign c_adv       = data_want_o && data_gnt_i;
  assign c_free      = !c_valid_q || c_adv;
  assign t_adv       = t_valid_q && c_free;
  assign fifo_pop    = fifo_valid && (!t_valid_q || t_adv);

  // ==========================================================================
  // Stage registers
  // ==========================================================================
  logic c_valid_d;
  logic c_fresh_d;

  always_comb begin
    if (c_free) begin
      c_valid_d = t_valid_q;
      c_fresh_d = read_for_t;
    end else begin
      c_valid_d = 1'b1;
      c_fresh_d = read_for_c;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t_valid_q  <= 1'b0;
      c_valid_q  <= 1'b0;
      c_fresh_q  <= 1'b0;
      c_first_q  <= 1'b0;
      c_waited_q <= 1'b0;
      retry_q    <= 1'b0;
    end else begin
      if (fifo_pop) begin
        t_valid_q <= 1'b1;
      end else if (t_adv) begin
        t_valid_q <= 1'b0;
      end

      c_valid_q <= c_valid_d;
      c_fresh_q <= c_fresh_d;
      retry_q   <= c_valid_d && (!c_fresh_d || (c_eval && !c_adv));
      if (c_free) begin
        c_first_q  <= 1'b1;
        c_waited_q <= 1'b0;
      end else if (c_eval) begin
        c_first_q  <= 1'b0;
        c_waited_q <= c_waited_q || !all_hit;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fifo_pop) begin
      t_q <= fifo_win;
    end
    if (t_adv) begin
      c_q <= t_q;
    end
  end

  // ==========================================================================
  // Probe
  // ==========================================================================
  logic         [NumQuads-1:0] p_present;
  logic         [NumQuads-1:0] p_missing;
  logic         [NumQuads-1:0] probe_mask_q;
  logic                        probe_load;
  logic                        probe_done;
  logic                        probe_send;
  logic         [NumQuads-1:0] alloc_pick;
  logic         [ QueueBits:0] probe_next;
  frc_win_req_t                probe_entry;

  always_comb begin
    for (int quad = 0; quad < NumQuads; quad++) begin
      frc_cache_tbank_t            bank;
      frc_tile_t                   tile;
      logic             [Ways-1:0] match;

      bank = {p_q.side, frc_cache_quad_t'(quad)};
      tile = '{buf_idx: p_q.buf_idx, row: p_q.row[quad[0]], col: p_q.col[quad[1]]};
      for (int w = 0; w < Ways; w++) begin
        match[w] = (line_valid_i[bank][w] || line_pending_i[bank][w])
                   && line_tile_i[bank][w] == tile;
      end
      p_present[quad] = |match;
    end
  end

  assign probe_entry = queue_q[queue_rd_q+probe_ahead_q[QueueBits-1:0]];
  assign p_missing = p_q.need & ~p_present;
  assign probe_want = p_valid_q && !p_fresh_q && probe_mask_q == '0;
  assign probe_load = !p_valid_q && probe_ahead_q < queue_count_q;
  assign probe_done = p_fresh_q && p_missing == '0
                      || probe_mask_q != '0 && (probe_mask_q & ~alloc_pick) == '0 && probe_send
                         && alloc_ready_i;

  // Entries probed so far, counted from the head of the queue. An entry
  // popped while it is probed is simply dropped from the count.
  always_comb begin
    probe_next = probe_ahead_q + (QueueBits + 1)'(probe_load);
    if (fifo_pop && probe_next != '0) begin
      probe_next = probe_next - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p_valid_q     <= 1'b0;
      p_fresh_q     <= 1'b0;
      probe_stole_q <= 1'b0;
      probe_ahead_q <= '0;
    end else begin
      p_fresh_q     <= probe_look && lookup_gnt_i;
      probe_stole_q <= probe_steal;
      if (probe_load) begin
        p_valid_q <= 1'b1;
      end else if (probe_done) begin
        p_valid_q <= 1'b0;
      end

      probe_ahead_q <= probe_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (probe_load) begin
      p_q <= decode(probe_entry, buf_bank_i[BufSelBits'(probe_entry.buf_idx)],
                    frc_cache_pairs(width_i));
    end
  end

  // ==========================================================================
  // Misses
  // ==========================================================================
  // Missing tiles go to the allocator one at a time, those of C ahead of
  // those of the probe. The mask of C is reloaded only once the allocator
  // has written the tags of the last tile sent, so a retry never sends a
  // tile twice.
  logic [NumQuads-1:0] alloc_mask_q;
  logic                alloc_sent_q;
  logic                alloc_busy;
  logic [NumQuads-1:0] send_mask;

  assign probe_send = alloc_mask_q == '0;
  assign send_mask  = probe_send ? probe_mask_q : alloc_mask_q;

  always_comb begin
    alloc_pick = '0;
    for (int quad = NumQuads - 1; quad >= 0; quad--) begin
      if (send_mask[quad]) begin
        alloc_pick = NumQuads'(1) << quad;
      end
    end
  end

  always_comb begin
    // Only the tiles and sets of the window are sent.
    /* verilator lint_off UNUSEDSIGNAL */
    frc_cache_win_t win;
    /* verilator lint_on UNUSEDSIGNAL */
    win     = probe_send ? p_q : c_q;
    alloc_o = '0;
    for (int quad = 0; quad < NumQuads; quad++) begin
      if (alloc_pick[quad]) begin
        alloc_o.tile.buf_idx = win.buf_idx;
        alloc_o.tile.row     = win.row[quad[0]];
        alloc_o.tile.col     = win.col[quad[1]];
        alloc_o.side         = win.side;
        alloc_o.set          = win.set[quad];
      end
    end
  end

  assign alloc_valid_o = |send_mask;
  assign alloc_busy    = alloc_valid_o || alloc_sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_mask_q <= '0;
      probe_mask_q <= '0;
      alloc_sent_q <= 1'b0;
    end else begin
      alloc_sent_q <= alloc_valid_o && alloc_ready_i;
      if (c_adv) begin
        alloc_mask_q <= '0;
      end else if (c_eval && !all_hit && !alloc_busy) begin
        alloc_mask_q <= missing;
      end else if (alloc_valid_o && alloc_ready_i && !probe_send) begin
        alloc_mask_q <= alloc_mask_q & ~alloc_pick;
      end
      if (p_fresh_q) begin
        probe_mask_q <= p_missing;
      end else if (alloc_valid_o && alloc_ready_i && probe_send) begin
        probe_mask_q <= probe_mask_q & ~alloc_pick;
      end
    end
  end

  // ==========================================================================
  // Data read and extraction
  // ==========================================================================
  logic     d_valid_q;
  extract_t d_info_q;
  logic     x_valid_q;
  extract_t x_info_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_valid_q <= 1'b0;
      read_en_o <= '0;
      x_valid_q <= 1'b0;
    end else begin
      d_valid_q <= c_adv;
      read_en_o <= c_adv ? slot_en : '0;
      x_valid_q <= d_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c_adv) begin
      read_bank_o          <= slot_bank;
      read_entry_o         <= slot_entry;
      d_info_q.side        <= c_q.side;
      d_info_q.sub_row     <= c_q.sub_row;
      d_info_q.offset      <= c_q.offset;
      d_info_q.left_parity <= c_q.left_parity;
      d_info_q.err         <= |(c_q.need & bad);
    end
    if (d_valid_q) begin
      x_info_q <= d_info_q;
    end
  end

  // Both tiles of a window row side by side, so pixel offset + c is taken
  // across the tile-column boundary without a special case.
  frc_win_rsp_t extracted;

  always_comb begin
    extracted.err = x_info_q.err;
    for (int row = 0; row < WinHeight; row++) begin
      logic [TileSubRowBits-1:0] sub_row;
      frc_pix_t [2*TileWidth-1:0] pair;

      sub_row = x_info_q.sub_row + TileSubRowBits'(row);
      pair = {
        bank_data_i[{x_info_q.side, !x_info_q.left_parity, sub_row}],
        bank_data_i[{x_info_q.side, x_info_q.left_parity, sub_row}]
      };
      for (int col = 0; col < WinWidth; col++) begin
        extracted.pix[row][col] = pair[{1'b0, x_info_q.offset}+(OffsetBits+1)'(col)];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_o <= 1'b0;
    end else begin
      rsp_valid_o <= x_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (x_valid_q) begin
      rsp_o <= extracted;
    end
  end

  // ==========================================================================
  // Events
  // ==========================================================================
  assign hit_o   = c_eval && c_first_q && all_hit;
  assign miss_o  = c_eval && c_first_q && !all_hit;
  assign stall_o = c_valid_q && !c_adv && (c_waited_q || (c_eval && !all_hit));

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifdef FRC_ASSERT_ON
  // Responses leave in the order of acceptance. A sequence number follows
  // each request through the stages.
  typedef logic [3:0] seq_t;

  seq_t seq_in_q;
  seq_t seq_t_q;
  seq_t seq_c_q;
  seq_t seq_d_q;
  seq_t seq_x_q;
  seq_t seq_rsp_q;
  seq_t seq_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_in_q  <= '0;
      seq_out_q <= '0;
    end else begin
      seq_in_q  <= seq_in_q + seq_t'(fifo_pop);
      seq_out_q <= seq_out_q + seq_t'(rsp_valid_o);
    end
  end

  always_ff @(posedge clk_i) begin
    if (fifo_pop) begin
      seq_t_q <= seq_in_q;
    end
    if (t_adv) begin
      seq_c_q <= seq_t_q;
    end
    if (c_adv) begin
      seq_d_q <= seq_c_q;
    end
    if (d_valid_q) begin
      seq_x_q <= seq_d_q;
    end
    if (x_valid_q) begin
      seq_rsp_q <= seq_x_q;
    end
  end

  `FRC_ASSERT(RspInOrder, rsp_valid_o |-> seq_rsp_q == seq_out_q)
`endif

  `FRC_ASSERT(WinEvenX, req_valid_i |-> !req_i.x[0])
  `FRC_ASSERT(WinInsideX, req_valid_i |-> 32'(req_i.x) + WinWidth <= 32'(width_i))
  `FRC_ASSERT(WinInsideY, req_valid_i |-> 32'(req_i.y) + WinHeight <= 32'(height_i))
  `FRC_ASSERT_STABLE(ReqStable, req_valid_i, req_ready_o, req_i)
  `FRC_ASSERT(RetryHoldsC, retry_q |-> c_valid_q)
  `FRC_ASSERT(AdvanceOnHit, c_adv |-> c_eval && all_hit)
  `FRC_ASSERT(AllocOnlyWaiting, alloc_mask_q != '0 |-> c_valid_q)
  `FRC_ASSERT(ProbeInQueue, probe_ahead_q <= queue_count_q)
  `FRC_ASSERT_KNOWN(RspValidKnown, rsp_valid_o)
  `FRC_COVER(MissWaited, c_waited_q && c_adv)
  `FRC_COVER(CrossBoth, c_adv && c_q.need == '1)

endmodule
