// ============================================================================
// frc_cache_set_fv.sv : allocator and tag store, one tile per set
// ============================================================================

`include "frc_assert.svh"

module frc_cache_set_fv
  import frc_pkg::*;
  import frc_mem_pkg::*;
  import frc_cache_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic [511:0] choice_i
);

  // Requests name 16 tiles of tag bank 0, eight in each of sets 0 and 1, so
  // that they meet on lines and fill sets. Five fill tags are modelled, so
  // the walk of the next frame waits while any fill is in flight.
  localparam int unsigned NumPorts = 2;
  localparam int unsigned FillTags = 5;
  localparam int unsigned FillBits = 3;
  localparam int unsigned ProbeSets = 2;
  localparam int unsigned MaxPinned = 3;

  typedef logic [FillBits-1:0] fill_t;
  typedef logic [PinBits-1:0] pin_count_t;

  // ==========================================================================
  // Free choices
  // ==========================================================================
  typedef struct packed {
    logic [3:0] tile;
    logic [1:0] rank;
  } pick_req_t;

  typedef struct packed {
    logic [NumPorts-1:0]            demand_valid;
    pick_req_t [NumPorts-1:0]       demand;
    logic [NumPorts-1:0]            demand_touch;
    logic                           prefetch_valid;
    pick_req_t                      prefetch;
    logic                           prefetch_ahead;
    logic                           prefetch_wait;
    logic                           wait_drop;
    logic                           next_open;
    logic [1:0]                     cur_row;
    frc_cache_frame_t               cur_frame;
    logic [2:0]                     frame_start;
    logic [2:0]                     motion_start;
    logic                           land;
    fill_t                          land_fill;
    logic                           land_bad;
    logic                           take;
    logic                           take_set;
    frc_cache_way_t                 take_way;
    logic                           probe;
    logic                           probe_set;
    logic [1:0]                     inval;
    logic                           inval_buf;
  } choice_t;

  choice_t pick;

  assign pick = choice_t'(choice_i[$bits(choice_t)-1:0]);

  // Tile i lies in tag bank 0 (side 0, even column, even row) and in set
  // i[0], which is bit 1 of its column.
  function automatic frc_cache_lookup_t lookup_of(logic [3:0] index);
    frc_cache_lookup_t value;
    value              = '0;
    value.tile.buf_idx = index[3] ? frc_buf_t'(2) : frc_buf_t'(0);
    value.tile.col     = frc_tile_col_t'({index[1:0], 1'b0});
    value.tile.row     = frc_tile_row_t'({index[2], 1'b0});
    value.side         = 1'b0;
    value.set          = frc_cache_set_t'(index[0]);
    return value;
  endfunction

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
  // Stimulus
  // ==========================================================================
  logic                             inval_valid;
  frc_buf_t                         inval_buf;
  logic              [NumPorts-1:0] demand_valid;
  frc_cache_lookup_t [NumPorts-1:0] demand;
  frc_tile_row_t     [NumPorts-1:0] demand_rank;
  frc_cache_lookup_t                prefetch;
  logic                             prefetch_valid;
  logic                             next_open_q;
  logic                             prefetch_ahead;
  logic                             frame_start;
  logic                             motion_start;

  // No request names a buffer while its invalidation is asked for, because
  // the sequencer frees only buffers that no frame uses.
  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      demand[port]       = lookup_of(pick.demand[port].tile);
      demand_rank[port]  = frc_tile_row_t'(pick.demand[port].rank);
      demand_valid[port] = pick.demand_valid[port]
                           && !(inval_valid && demand[port].tile.buf_idx == inval_buf);
    end
  end

  assign prefetch       = lookup_of(pick.prefetch.tile);
  assign prefetch_valid = pick.prefetch_valid && !(inval_valid && prefetch.tile.buf_idx == inval_buf);
  assign prefetch_ahead = pick.prefetch_ahead && next_open_q;
  assign frame_start    = pick.frame_start == '1;
  assign motion_start   = pick.motion_start == '1 || frame_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_open_q <= 1'b0;
    end else begin
      next_open_q <= pick.next_open;
    end
  end

  // ==========================================================================
  // Fills in flight
  // ==========================================================================
  logic           [FillTags-1:0] busy_q;
  frc_cache_loc_t [FillTags-1:0] loc_q;
  frc_tile_t      [FillTags-1:0] tile_q;
  logic           [ TagBits:0]   free_count;
  frc_tag_t                      free_tag;
  logic                          land;
  fill_t                         land_fill;

  always_comb begin
    free_count = (TagBits + 1)'(FillTags - $countones(busy_q));
    free_tag   = '0;
    for (int t = FillTags - 1; t >= 0; t--) begin
      if (!busy_q[t]) begin
        free_tag = frc_tag_t'(t);
      end
    end
  end

  assign land_fill = pick.land_fill;
  assign land      = pick.land && 32'(land_fill) < FillTags && busy_q[land_fill];

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic              [NumPorts-1:0]  demand_ready;
  logic              [NumPorts-1:0]  result_pinned;
  logic                              prefetch_ready;
  logic                              parked;
  frc_buf_t                          parked_buf;
  logic                              a1_valid;
  frc_buf_t                          a1_buf;
  logic                              idle;
  logic                              block;
  logic                              read;
  frc_cache_tbank_t                  read_bank;
  frc_cache_set_t                    read_set;
  frc_cache_tag_t    [    Ways-1:0]  alloc_tag;
  logic              [    Ways-1:0]  alloc_valid;
  logic              [    Ways-1:0]  alloc_pending;
  logic              [    Ways-1:0]  alloc_pinned;
  logic                              write;
  frc_cache_tbank_t                  write_bank;
  frc_cache_set_t                    write_set;
  frc_cache_tag_t    [    Ways-1:0]  write_tag;
  logic                              claim;
  frc_cache_way_t                    claim_way;
  logic                              pin;
  frc_cache_way_t                    pin_way;
  logic                              fill_valid;
  frc_cache_fill_t                   fill;
  logic              [TilePorts-1:0] probe_gnt;
  frc_cache_tag_t    [TilePorts-1:0][Ways-1:0] probe_tag;
  logic              [TilePorts-1:0][Ways-1:0] probe_valid;
  logic              [TilePorts-1:0][Ways-1:0] probe_pending;
  logic              [MaxBuffers-1:0]          fill_busy;
  logic                                        inval_ready;
  logic              [TilePorts-1:0]           take;
  frc_cache_loc_t    [TilePorts-1:0]           take_loc;
  logic              [TilePorts-1:0]           probe_valid_in;
  frc_cache_tbank_t  [TilePorts-1:0]           probe_bank;
  frc_cache_set_t    [TilePorts-1:0]           probe_set;

  frc_cache_alloc #(
      .NumPorts(NumPorts)
  ) u_alloc (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cur_row_i       (frc_tile_row_t'(pick.cur_row)),
      .cur_frame_i     (pick.cur_frame),
      .next_open_i     (next_open_q),
      .frame_start_i   (frame_start),
      .motion_start_i  (motion_start),
      .block_i         (block),
      .idle_o          (idle),
      .demand_valid_i  (demand_valid),
      .demand_ready_o  (demand_ready),
      .demand_i        (demand),
      .demand_touch_i  (pick.demand_touch),
      .demand_rank_i   (demand_rank),
      .result_pinned_o (result_pinned),
      .prefetch_valid_i(prefetch_valid),
      .prefetch_ready_o(prefetch_ready),
      .prefetch_i      (prefetch),
      .prefetch_row_i  (frc_tile_row_t'(pick.prefetch.rank)),
      .prefetch_ahead_i(prefetch_ahead),
      .prefetch_wait_i (pick.prefetch_wait && prefetch_ahead),
      .wait_drop_i     (pick.wait_drop),
      .parked_o        (parked),
      .parked_buf_o    (parked_buf),
      .a1_valid_o      (a1_valid),
      .a1_buf_o        (a1_buf),
      .read_o          (read),
      .read_bank_o     (read_bank),
      .read_set_o      (read_set),
      .tag_i           (alloc_tag),
      .valid_i         (alloc_valid),
      .pending_i       (alloc_pending),
      .pinned_i        (alloc_pinned),
      .pin_inc_i       ('0),
      .pin_inc_loc_i   ('0),
      .write_o         (write),
      .write_bank_o    (write_bank),
      .write_set_o     (write_set),
      .write_tag_o     (write_tag),
      .claim_o         (claim),
      .claim_way_o     (claim_way),
      .pin_o           (pin),
      .pin_way_o       (pin_way),
      .free_count_i    (free_count),
      .free_tag_i      (free_tag),
      .fill_valid_o    (fill_valid),
      .fill_o          (fill)
  );

  // The tile port lookups probe the two sets, and takes release pins.
  always_comb begin
    probe_valid_in = '0;
    probe_bank     = '0;
    probe_set      = '0;
    probe_valid_in[0] = pick.probe;
    probe_set[0]      = frc_cache_set_t'(pick.probe_set);
  end

  frc_cache_tags #(
      .NumPorts(NumPorts)
  ) u_tags (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .lookup_valid_i     ('0),
      .lookup_side_i      ('0),
      .lookup_set_i       ('0),
      .lookup_gnt_o       (),
      .line_tile_o        (),
      .line_valid_o       (),
      .line_pending_o     (),
      .line_bad_o         (),
      .tile_valid_i       (probe_valid_in),
      .tile_bank_i        (probe_bank),
      .tile_set_i         (probe_set),
      .tile_gnt_o         (probe_gnt),
      .tile_line_tag_o    (probe_tag),
      .tile_line_valid_o  (probe_valid),
      .tile_line_pending_o(probe_pending),
      .tile_line_pinned_o (),
      .tile_line_bad_o    (),
      .take_loc_i         ('0),
      .take_bad_o         (),
      .pin_clear_i        (motion_start),
      .pin_inc_i          ('0),
      .pin_inc_loc_i      ('0),
      .pin_dec_i          (take),
      .pin_dec_loc_i      (take_loc),
      .alloc_pin_i        (pin),
      .alloc_pin_way_i    (pin_way),
      .alloc_read_i       (read),
      .alloc_bank_i       (read_bank),
      .alloc_set_i        (read_set),
      .alloc_tag_o        (alloc_tag),
      .alloc_valid_o      (alloc_valid),
      .alloc_pending_o    (alloc_pending),
      .alloc_pinned_o     (alloc_pinned),
      .write_i            (write),
      .write_bank_i       (write_bank),
      .write_set_i        (write_set),
      .write_tag_i        (write_tag),
      .claim_i            (claim),
      .claim_way_i        (claim_way),
      .done_i             (land),
      .done_loc_i         (loc_q[land_fill]),
      .done_bad_i         (pick.land_bad),
      .inval_valid_i      (inval_valid),
      .inval_buf_i        (inval_buf),
      .inval_ready_o      (inval_ready),
      .fill_busy_i        (fill_busy),
      .alloc_block_o      (block),
      .alloc_idle_i       (idle)
  );

  // ==========================================================================
  // Model of pins, fills and the request being decided
  // ==========================================================================
  // A decision falls in the cycle after the allocator reads its set.
  logic                                  read_q;
  frc_cache_set_t                        read_set_q;
  pin_count_t [ProbeSets-1:0][Ways-1:0]  pins_q;
  logic                                  take_ok;

  assign take_ok     = pick.take && pins_q[pick.take_set][pick.take_way] != '0 && !motion_start;
  assign take[0]     = take_ok;
  assign take[1]     = 1'b0;
  assign take_loc[0] = '{bank: '0, set: frc_cache_set_t'(pick.take_set), way: pick.take_way};
  assign take_loc[1] = '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q     <= 1'b0;
      read_set_q <= '0;
    end else begin
      read_q     <= read;
      read_set_q <= read_set;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pins_q <= '0;
    end else if (motion_start) begin
      pins_q <= '0;
    end else begin
      if (pin && read_q && 32'(read_set_q) < ProbeSets) begin
        pins_q[read_set_q[0]][pin_way] <= pins_q[read_set_q[0]][pin_way] + 1'b1;
      end
      if (take_ok) begin
        pins_q[pick.take_set][pick.take_way] <= pins_q[pick.take_set][pick.take_way] - 1'b1;
        if (pin && read_q && read_set_q == frc_cache_set_t'(pick.take_set)
            && pin_way == pick.take_way) begin
          pins_q[pick.take_set][pick.take_way] <= pins_q[pick.take_set][pick.take_way];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      loc_q  <= '0;
      tile_q <= '0;
    end else begin
      if (fill_valid && 32'(fill.tag) < FillTags) begin
        busy_q[fill_t'(fill.tag)] <= 1'b1;
        loc_q[fill_t'(fill.tag)]  <= fill.loc;
        tile_q[fill_t'(fill.tag)] <= fill.tile;
      end
      if (land) begin
        busy_q[land_fill] <= 1'b0;
      end
    end
  end

  // A buffer counts as busy while a fill of it is in flight, or a request of
  // it waits in the allocator or is being decided there.
  always_comb begin
    fill_busy = '0;
    for (int t = 0; t < FillTags; t++) begin
      if (busy_q[t]) begin
        fill_busy[3'(tile_q[t].buf_idx)] = 1'b1;
      end
    end
    if (parked) fill_busy[3'(parked_buf)] = 1'b1;
    if (a1_valid) fill_busy[3'(a1_buf)] = 1'b1;
  end

  // Invalidations of buffer 0 or 2, held until acknowledged
  logic     inval_q;
  frc_buf_t inval_buf_q;

  assign inval_valid = inval_q || pick.inval == '1;
  assign inval_buf   = inval_q ? inval_buf_q : (pick.inval_buf ? frc_buf_t'(2) : frc_buf_t'(0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inval_q     <= 1'b0;
      inval_buf_q <= '0;
    end else begin
      inval_q     <= inval_valid && !inval_ready;
      inval_buf_q <= inval_buf;
    end
  end

  // ==========================================================================
  // Checks
  // ==========================================================================
  // The probe answers in the cycle after its grant with the four lines of the
  // set. No tile may sit in two of them, valid or being filled.
  logic probe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_q <= 1'b0;
    end else begin
      probe_q <= probe_valid_in[0] && probe_gnt[0];
    end
  end

  // A waiting walk request that leaves the allocator without a fill and
  // without being dropped has found its tile on its own compare.
  logic parked_q;
  logic fill_valid_q;
  logic parked_found;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parked_q     <= 1'b0;
      fill_valid_q <= 1'b0;
    end else begin
      parked_q     <= parked;
      fill_valid_q <= fill_valid;
    end
  end

  assign parked_found = parked_q && !parked && !fill_valid && !fill_valid_q && !pick.wait_drop
                        && !motion_start;

  logic one_way;

  always_comb begin
    one_way = 1'b1;
    for (int first = 0; first < Ways; first++) begin
      for (int second = first + 1; second < Ways; second++) begin
        if ((probe_valid[0][first] || probe_pending[0][first])
            && (probe_valid[0][second] || probe_pending[0][second])
            && probe_tag[0][first].tile == probe_tag[0][second].tile) begin
          one_way = 1'b0;
        end
      end
    end
  end

  // A fill goes to the set of its tile and is the only fill of that tile in
  // flight, and its way is not pinned.
  logic fill_ok;
  logic claim_ok;
  logic pins_ok;

  always_comb begin
    fill_ok = 1'b1;
    if (fill_valid) begin
      fill_ok = fill.loc.bank == '0 && fill.loc.set == frc_cache_set_t'(fill.tile.col[1])
                && 32'(fill.tag) < FillTags && !busy_q[fill_t'(fill.tag)]
                && fill.tag == free_tag;
      for (int t = 0; t < FillTags; t++) begin
        if (busy_q[t] && tile_q[t] == fill.tile) begin
          fill_ok = 1'b0;
        end
      end
    end
  end

  assign claim_ok = !claim || !read_q || 32'(read_set_q) >= ProbeSets
                    || pins_q[read_set_q[0]][claim_way] == '0;

  // Lines pinned per set, at most three
  always_comb begin
    pins_ok = 1'b1;
    for (int set = 0; set < ProbeSets; set++) begin
      int unsigned lines;
      lines = 0;
      for (int way = 0; way < Ways; way++) begin
        lines += 32'(pins_q[set][way] != '0);
      end
      if (lines > MaxPinned) begin
        pins_ok = 1'b0;
      end
    end
  end

  // Once a buffer's invalidation is acknowledged, no fill of it starts and no
  // line of it is seen until a new request of it is accepted, so no request
  // of the buffer waited or was in flight across the sweep.
  logic [1:0] freed_q;
  logic [1:0] named;
  logic       freed_ok;

  function automatic logic [1:0] buffer_bit(frc_buf_t buf_idx);
    return buf_idx == frc_buf_t'(0) ? 2'b01 : (buf_idx == frc_buf_t'(2) ? 2'b10 : 2'b00);
  endfunction

  always_comb begin
    named = '0;
    for (int port = 0; port < NumPorts; port++) begin
      if (demand_valid[port] && demand_ready[port]) begin
        named |= buffer_bit(demand[port].tile.buf_idx);
      end
    end
    if (prefetch_valid && prefetch_ready) begin
      named |= buffer_bit(prefetch.tile.buf_idx);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freed_q <= '0;
    end else begin
      freed_q <= (freed_q | ((inval_valid && inval_ready) ? buffer_bit(inval_buf) : 2'b00))
                 & ~named;
    end
  end

  always_comb begin
    freed_ok = !(fill_valid && (buffer_bit(fill.tile.buf_idx) & freed_q) != '0);
    if (probe_q) begin
      for (int way = 0; way < Ways; way++) begin
        if ((probe_valid[0][way] || probe_pending[0][way])
            && (buffer_bit(probe_tag[0][way].tile.buf_idx) & freed_q) != '0) begin
          freed_ok = 1'b0;
        end
      end
    end
  end

`ifdef FORMAL
  OneWayPerTile :
  assert property (@(posedge clk_i) !rst_ni || !probe_q || one_way);

  FillToItsSet :
  assert property (@(posedge clk_i) !rst_ni || fill_ok);

  ClaimUnpinned :
  assert property (@(posedge clk_i) !rst_ni || claim_ok);

  ThreePinnedLines :
  assert property (@(posedge clk_i) !rst_ni || pins_ok);

  FreedStaysFree :
  assert property (@(posedge clk_i) !rst_ni || freed_ok);

  CoverSharedSet :
  cover property (@(posedge clk_i)
      probe_q && $countones(probe_valid[0] | probe_pending[0]) >= 2);

  CoverParked :
  cover property (@(posedge clk_i) parked && fill_valid);

  CoverParkedFound :
  cover property (@(posedge clk_i) parked_found);
`else
  `FRC_ASSERT(OneWayPerTile, probe_q |-> one_way)
  `FRC_ASSERT(FillToItsSet, fill_ok)
  `FRC_ASSERT(ClaimUnpinned, claim_ok)
  `FRC_ASSERT(ThreePinnedLines, pins_ok)
  `FRC_ASSERT(FreedStaysFree, freed_ok)

  // ==========================================================================
  // Simulation reach
  // ==========================================================================
  int unsigned seen_full;
  int unsigned seen_touch_fill;
  int unsigned seen_parked_fill;
  int unsigned seen_sweep;
  int unsigned seen_found;

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      if (probe_q && (probe_valid[0] | probe_pending[0]) == '1) begin
        seen_full <= seen_full + 1;
      end
      if (fill_valid && pin) begin
        seen_touch_fill <= seen_touch_fill + 1;
      end
      if (fill_valid && parked) begin
        seen_parked_fill <= seen_parked_fill + 1;
      end
      if (inval_valid && inval_ready) begin
        seen_sweep <= seen_sweep + 1;
      end
      if (parked_found) begin
        seen_found <= seen_found + 1;
      end
    end
  end

  final begin
    $display("%m: %0d full sets probed, %0d touch fills, %0d fills beside a waiting walk, %0d sweeps",
             seen_full, seen_touch_fill, seen_parked_fill, seen_sweep);
    $display("%m: %0d waiting walk requests found their tile", seen_found);
    if (seen_full == 0 || seen_touch_fill == 0 || seen_sweep == 0 || seen_found == 0) begin
      $error("%m: a checked case never occurred");
    end
  end
`endif

endmodule
