// ============================================================================
// frc_cache_tags.sv : tag banks, line state and invalidation sweep
// ============================================================================

`include "frc_assert.svh"

module frc_cache_tags
  import frc_pkg::*;
  import frc_cache_pkg::*;
#(
    parameter int unsigned NumPorts = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // window port lookups
    input  logic           [   NumPorts-1:0]               lookup_valid_i,
    input  logic           [   NumPorts-1:0]               lookup_side_i,
    input  frc_cache_set_t [   NumPorts-1:0][NumQuads-1:0] lookup_set_i,
    output logic           [   NumPorts-1:0]               lookup_gnt_o,
    output frc_tile_t      [NumTagBanks-1:0][    Ways-1:0] line_tile_o,
    output logic           [NumTagBanks-1:0][    Ways-1:0] line_valid_o,
    output logic           [NumTagBanks-1:0][    Ways-1:0] line_pending_o,
    output logic           [NumTagBanks-1:0][    Ways-1:0] line_bad_o,

    // tile port lookups, one tag bank each
    input  logic             [TilePorts-1:0]           tile_valid_i,
    input  frc_cache_tbank_t [TilePorts-1:0]           tile_bank_i,
    input  frc_cache_set_t   [TilePorts-1:0]           tile_set_i,
    output logic             [TilePorts-1:0]           tile_gnt_o,
    output frc_cache_tag_t   [TilePorts-1:0][Ways-1:0] tile_line_tag_o,
    output logic             [TilePorts-1:0][Ways-1:0] tile_line_valid_o,
    output logic             [TilePorts-1:0][Ways-1:0] tile_line_pending_o,
    output logic             [TilePorts-1:0][Ways-1:0] tile_line_bad_o,
    output logic             [TilePorts-1:0][Ways-1:0] tile_line_pinned_o,

    // bad flag of the line a take reads
    input  frc_cache_loc_t [TilePorts-1:0] take_loc_i,
    output logic           [TilePorts-1:0] take_bad_o,

    // pins
    input logic                           pin_clear_i,
    input logic           [TilePorts-1:0] pin_inc_i,
    input frc_cache_loc_t [TilePorts-1:0] pin_inc_loc_i,
    input logic           [TilePorts-1:0] pin_dec_i,
    input frc_cache_loc_t [TilePorts-1:0] pin_dec_loc_i,
    input logic                           alloc_pin_i,
    input frc_cache_way_t                 alloc_pin_way_i,

    // allocator read
    input  logic                        alloc_read_i,
    input  frc_cache_tbank_t            alloc_bank_i,
    input  frc_cache_set_t              alloc_set_i,
    output frc_cache_tag_t   [Ways-1:0] alloc_tag_o,
    output logic             [Ways-1:0] alloc_valid_o,
    output logic             [Ways-1:0] alloc_pending_o,
    output logic             [Ways-1:0] alloc_pinned_o,

    // allocator write
    input logic                        write_i,
    input frc_cache_tbank_t            write_bank_i,
    input frc_cache_set_t              write_set_i,
    input frc_cache_tag_t   [Ways-1:0] write_tag_i,
    input logic                        claim_i,
    input frc_cache_way_t              claim_way_i,

    // fills landed
    input logic           done_i,
    input frc_cache_loc_t done_loc_i,
    input logic           done_bad_i,

    // invalidation
    input  logic                      inval_valid_i,
    input  frc_buf_t                  inval_buf_i,
    output logic                      inval_ready_o,
    input  logic     [MaxBuffers-1:0] fill_busy_i,
    output logic                      alloc_block_o,
    input  logic                      alloc_idle_i
);

  localparam int unsigned PortBits = NumPorts > 1 ? $clog2(NumPorts) : 1;
  localparam int unsigned BufSelBits = $clog2(MaxBuffers);

  typedef logic [PortBits-1:0] port_t;
  typedef frc_tile_t [Ways-1:0] tile_row_t;
  typedef frc_cache_tag_t [Ways-1:0] tag_row_t;
  typedef logic [PinBits-1:0] pin_count_t;

  typedef enum logic [2:0] {
    InvIdle,
    InvWait,
    InvBlock,
    InvSweep,
    InvLast,
    InvDone
  } inv_state_e;

  // ==========================================================================
  // Line state
  // ==========================================================================
  logic             [       Ways-1:0]                        valid_q     [NumTagBanks][NumSets];
  logic             [       Ways-1:0]                        pending_q   [NumTagBanks][NumSets];
  logic             [       Ways-1:0]                        bad_q       [NumTagBanks][NumSets];

  // The pin counts are one packed vector, because a clear writes all of them
  // in one cycle, which a memory of lines would turn into a write port per
  // line.
  pin_count_t       [NumTagBanks-1:0][NumSets-1:0][Ways-1:0] pins_q;

  // ==========================================================================
  // Registered writes, forwarded to later reads
  // ==========================================================================
  // The allocator decides late in its cycle, and a tag bit reaches 24 macro
  // pins, so the RAMs are written one cycle later from registers of their
  // own. A read then misses the last two writes, which are held in wr_tag_q
  // (the newer) and old_tag_q. Every write is a whole set, so a held row
  // replaces the RAM output outright.
  logic             [NumTagBanks-1:0]                        ram_write_q;
  frc_cache_set_t                                            ram_set_q;
  tag_row_t                                                  ram_tag_q;

  logic                                                      wr_valid_q;
  frc_cache_tbank_t                                          wr_bank_q;
  frc_cache_set_t                                            wr_set_q;
  tag_row_t                                                  wr_tag_q;

  tag_row_t                                                  old_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_write_q <= '0;
      wr_valid_q  <= 1'b0;
    end else begin
      for (int bank = 0; bank < NumTagBanks; bank++) begin
        ram_write_q[bank] <= write_i && write_bank_i == frc_cache_tbank_t'(bank);
      end
      wr_valid_q <= write_i;
    end
  end

  // The RAM copy loads in every cycle and the forwarding copy only on a
  // write, so synthesis keeps them apart and the macro load stays off the
  // forwarding muxes.
  always_ff @(posedge clk_i) begin
    ram_set_q <= write_set_i;
    ram_tag_q <= write_tag_i;
    if (write_i) begin
      wr_bank_q <= write_bank_i;
      wr_set_q  <= write_set_i;
      wr_tag_q  <= write_tag_i;
    end
    if (wr_valid_q) begin
      old_tag_q <= wr_tag_q;
    end
  end

  // Forward choice for a read of this cycle, registered with the read
  function automatic logic [1:0] forward_of(logic write, frc_cache_tbank_t write_bank,
                                            frc_cache_set_t write_set, logic held,
                                            frc_cache_tbank_t held_bank, frc_cache_set_t held_set,
                                            frc_cache_tbank_t bank, frc_cache_set_t set);
    return {
      write && write_bank == bank && write_set == set, held && held_bank == bank && held_set == set
    };
  endfunction

  // ==========================================================================
  // Lookup arbitration
  // ==========================================================================
  // Each side serves one port a cycle. Two ports meet on a side only when
  // their buffers carry the same bank bit, which the sequencer avoids for A
  // and B.
  logic  [1:0] side_gnt;
  port_t [1:0] side_port;
  port_t [1:0] rr_q;

  always_comb begin
    lookup_gnt_o = '0;
    side_gnt     = '0;
    side_port    = '0;
    for (int side = 0; side < 2; side++) begin
      for (int step = 0; step < NumPorts; step++) begin
        int unsigned port;
        port = int'(rr_q[side]) + step;
        if (port >= NumPorts) begin
          port = port - NumPorts;
        end
        if (!side_gnt[side] && lookup_valid_i[port] && lookup_side_i[port] == side[0]) begin
          side_gnt[side]     = 1'b1;
          side_port[side]    = port_t'(port);
          lookup_gnt_o[port] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_q <= '0;
    end else begin
      for (int side = 0; side < 2; side++) begin
        if (side_gnt[side]) begin
          rr_q[side] <= (int'(side_port[side]) == NumPorts - 1) ? '0 : side_port[side] + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Tile port arbitration
  // ==========================================================================
  // The tile ports read their own copy of the tiles. They meet on a bank only
  // when their buffers carry the same bank bit, and then take turns.
  logic tile_clash;
  logic tile_turn_q;

  assign tile_clash    = tile_valid_i == '1 && tile_bank_i[0] == tile_bank_i[1];
  assign tile_gnt_o[0] = tile_valid_i[0] && !(tile_clash && tile_turn_q);
  assign tile_gnt_o[1] = tile_valid_i[1] && !(tile_clash && !tile_turn_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_turn_q <= 1'b0;
    end else if (tile_clash) begin
      tile_turn_q <= !tile_turn_q;
    end
  end

  frc_cache_tbank_t [TilePorts-1:0]      tile_bank_q;
  frc_cache_set_t   [TilePorts-1:0]      tile_set_q;
  logic             [TilePorts-1:0][1:0] tile_forward_q;

  always_ff @(posedge clk_i) begin
    for (int port = 0; port < TilePorts; port++) begin
      if (tile_gnt_o[port]) begin
        tile_bank_q[port] <= tile_bank_i[port];
        tile_set_q[port] <= tile_set_i[port];
        tile_forward_q[port] <= forward_of(
            write_i,
            write_bank_i,
            write_set_i,
            wr_valid_q,
            wr_bank_q,
            wr_set_q,
            tile_bank_i[port],
            tile_set_i[port]
        );
      end
    end
  end

  // ==========================================================================
  // Tag RAMs
  // ==========================================================================
  // The lookup copy holds tiles only and serves the window ports, and the
  // tile copy the same for the tile ports. The allocation copy adds the
  // reserving row and frame and serves the allocator and the sweep. All
  // three take every write.
  inv_state_e     inv_state_q;
  frc_cache_set_t sweep_set_q;
  logic           sweep_read;

  assign sweep_read = inv_state_q == InvSweep;

  tile_row_t        [NumTagBanks-1:0] lookup_rdata;
  tag_row_t         [NumTagBanks-1:0] tile_rdata;
  tag_row_t         [NumTagBanks-1:0] alloc_rdata;
  frc_cache_set_t   [NumTagBanks-1:0] lookup_set_q;
  frc_cache_tbank_t                   alloc_bank_q;
  frc_cache_set_t                     alloc_set_q;

  for (genvar bank = 0; bank < NumTagBanks; bank++) begin : gen_bank
    localparam int unsigned Side = bank / NumQuads;
    localparam int unsigned Quad = bank % NumQuads;

    logic           lookup_read;
    frc_cache_set_t lookup_addr;
    logic           alloc_read;
    frc_cache_set_t alloc_addr;
    tile_row_t      write_tiles;
    logic           tile_read;
    frc_cache_set_t tile_addr;

    assign lookup_read = side_gnt[Side];
    assign lookup_addr = lookup_set_i[side_port[Side]][Quad];
    assign alloc_read = sweep_read || (alloc_read_i && alloc_bank_i == frc_cache_tbank_t'(bank));
    assign alloc_addr = sweep_read ? sweep_set_q : alloc_set_i;
    assign tile_read   = (tile_gnt_o[0] && tile_bank_i[0] == frc_cache_tbank_t'(bank))
                         || (tile_gnt_o[1] && tile_bank_i[1] == frc_cache_tbank_t'(bank));
    assign tile_addr   = (tile_gnt_o[0] && tile_bank_i[0] == frc_cache_tbank_t'(bank))
                         ? tile_set_i[0] : tile_set_i[1];

    always_comb begin
      for (int w = 0; w < Ways; w++) begin
        write_tiles[w] = ram_tag_q[w].tile;
      end
    end

    frc_ram_1r1w #(
        .Width($bits(tile_row_t)),
        .Depth(NumSets)
    ) u_lookup_ram (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .wr_en_i  (ram_write_q[bank]),
        .wr_addr_i(ram_set_q),
        .wr_data_i(write_tiles),
        .rd_en_i  (lookup_read),
        .rd_addr_i(lookup_addr),
        .rd_data_o(lookup_rdata[bank])
    );

    frc_ram_1r1w #(
        .Width($bits(tag_row_t)),
        .Depth(NumSets)
    ) u_tile_ram (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .wr_en_i  (ram_write_q[bank]),
        .wr_addr_i(ram_set_q),
        .wr_data_i(ram_tag_q),
        .rd_en_i  (tile_read),
        .rd_addr_i(tile_addr),
        .rd_data_o(tile_rdata[bank])
    );

    frc_ram_1r1w #(
        .Width($bits(tag_row_t)),
        .Depth(NumSets)
    ) u_alloc_ram (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .wr_en_i  (ram_write_q[bank]),
        .wr_addr_i(ram_set_q),
        .wr_data_i(ram_tag_q),
        .rd_en_i  (alloc_read),
        .rd_addr_i(alloc_addr),
        .rd_data_o(alloc_rdata[bank])
    );

    logic [1:0] forward_q;

    always_ff @(posedge clk_i) begin
      if (lookup_read) begin
        lookup_set_q[bank] <= lookup_addr;
        forward_q <= forward_of(
            write_i,
            write_bank_i,
            write_set_i,
            wr_valid_q,
            wr_bank_q,
            wr_set_q,
            frc_cache_tbank_t'(bank),
            lookup_addr
        );
      end
    end

    // lookup result with the current line state
    always_comb begin
      for (int w = 0; w < Ways; w++) begin
        if (forward_q[1]) begin
          line_tile_o[bank][w] = wr_tag_q[w].tile;
        end else if (forward_q[0]) begin
          line_tile_o[bank][w] = old_tag_q[w].tile;
        end else begin
          line_tile_o[bank][w] = lookup_rdata[bank][w];
        end
      end
    end

    assign line_valid_o[bank]   = valid_q[bank][lookup_set_q[bank]];
    assign line_pending_o[bank] = pending_q[bank][lookup_set_q[bank]];
    assign line_bad_o[bank]     = bad_q[bank][lookup_set_q[bank]];
  end

  // ==========================================================================
  // Tile port lookup results
  // ==========================================================================
  for (genvar port = 0; port < TilePorts; port++) begin : gen_tile_result
    always_comb begin
      for (int w = 0; w < Ways; w++) begin
        if (tile_forward_q[port][1]) begin
          tile_line_tag_o[port][w] = wr_tag_q[w];
        end else if (tile_forward_q[port][0]) begin
          tile_line_tag_o[port][w] = old_tag_q[w];
        end else begin
          tile_line_tag_o[port][w] = tile_rdata[tile_bank_q[port]][w];
        end
      end
    end

    assign tile_line_valid_o[port]   = valid_q[tile_bank_q[port]][tile_set_q[port]];
    assign tile_line_pending_o[port] = pending_q[tile_bank_q[port]][tile_set_q[port]];
    assign tile_line_bad_o[port]     = bad_q[tile_bank_q[port]][tile_set_q[port]];
    for (genvar w = 0; w < Ways; w++) begin : gen_pinned
      assign tile_line_pinned_o[port][w] = pins_q[tile_bank_q[port]][tile_set_q[port]][w] != '0;
    end
    assign take_bad_o[port] = bad_q[take_loc_i[port].bank][take_loc_i[port].set][take_loc_i[port].way];
  end

  // ==========================================================================
  // Allocator read result
  // ==========================================================================
  // The line state is read with the tag RAM and registered, so the victim
  // choice does not start behind a 512-way multiplexer. The fill that lands
  // in the read cycle is applied on the way in. The allocator never reads the
  // set that it decides on in the same cycle, so its own claim, pin and tag
  // write need no path back into this read.
  logic [Ways-1:0] alloc_valid_d;
  logic [Ways-1:0] alloc_pending_d;
  logic [Ways-1:0] alloc_valid_q;
  logic [Ways-1:0] alloc_pending_q;
  logic [Ways-1:0] alloc_pinned_d;
  logic [Ways-1:0] alloc_pinned_q;
  logic            done_here;

  assign done_here = done_i && done_loc_i.bank == alloc_bank_i && done_loc_i.set == alloc_set_i;

  always_comb begin
    alloc_valid_d   = valid_q[alloc_bank_i][alloc_set_i];
    alloc_pending_d = pending_q[alloc_bank_i][alloc_set_i];
    if (done_here) begin
      alloc_valid_d[done_loc_i.way]   = 1'b1;
      alloc_pending_d[done_loc_i.way] = 1'b0;
    end

    // Pins counted in this cycle are not in the counts yet.
    for (int w = 0; w < Ways; w++) begin
      alloc_pinned_d[w] = pins_q[alloc_bank_i][alloc_set_i][w] != '0;
    end
    for (int port = 0; port < TilePorts; port++) begin
      if (pin_inc_i[port] && pin_inc_loc_i[port].bank == alloc_bank_i
          && pin_inc_loc_i[port].set == alloc_set_i) begin
        alloc_pinned_d[pin_inc_loc_i[port].way] = 1'b1;
      end
    end
  end

  // The bank choice is kept one-hot and the forward choice is made in the
  // read cycle, so the victim choice starts right behind the macro outputs.
  logic [NumTagBanks-1:0] alloc_pick_q;
  logic                   alloc_forward_q;

  always_ff @(posedge clk_i) begin
    if (alloc_read_i) begin
      alloc_bank_q <= alloc_bank_i;
      alloc_set_q <= alloc_set_i;
      alloc_valid_q <= alloc_valid_d;
      alloc_pending_q <= alloc_pending_d;
      alloc_pinned_q <= pin_clear_i ? '0 : alloc_pinned_d;
      alloc_forward_q <= wr_valid_q && wr_bank_q == alloc_bank_i && wr_set_q == alloc_set_i;
      for (int bank = 0; bank < NumTagBanks; bank++) begin
        alloc_pick_q[bank] <= alloc_bank_i == frc_cache_tbank_t'(bank);
      end
    end
  end

  always_comb begin
    if (alloc_forward_q) begin
      alloc_tag_o = old_tag_q;
    end else begin
      alloc_tag_o = '0;
      for (int bank = 0; bank < NumTagBanks; bank++) begin
        if (alloc_pick_q[bank]) begin
          alloc_tag_o = alloc_tag_o | alloc_rdata[bank];
        end
      end
    end
  end

  assign alloc_valid_o   = alloc_valid_q;
  assign alloc_pending_o = alloc_pending_q;
  assign alloc_pinned_o  = alloc_pinned_q;

  // ==========================================================================
  // Pin counts
  // ==========================================================================
  // At most five pin events arrive in a cycle. Each event writes its line
  // with the sum of every event on that line, so events that meet on one
  // line write the same value. A clear wins over every event of its cycle,
  // so a pin or a release that meets a frame start of the motion path is
  // dropped with it.
  localparam int unsigned PinEvents = 2 * TilePorts + 1;

  logic           [PinEvents-1:0] event_valid;
  frc_cache_loc_t [PinEvents-1:0] event_loc;
  logic           [PinEvents-1:0] event_up;
  pin_count_t     [PinEvents-1:0] event_count;

  always_comb begin
    for (int port = 0; port < TilePorts; port++) begin
      event_valid[2*port]   = pin_inc_i[port];
      event_loc[2*port]     = pin_inc_loc_i[port];
      event_up[2*port]      = 1'b1;
      event_valid[2*port+1] = pin_dec_i[port];
      event_loc[2*port+1]   = pin_dec_loc_i[port];
      event_up[2*port+1]    = 1'b0;
    end
    event_valid[PinEvents-1] = alloc_pin_i;
    event_loc[PinEvents-1]   = '{bank: write_bank_i, set: write_set_i, way: alloc_pin_way_i};
    event_up[PinEvents-1]    = 1'b1;

    for (int index = 0; index < PinEvents; index++) begin
      pin_count_t count;
      count = pins_q[event_loc[index].bank][event_loc[index].set][event_loc[index].way];
      for (int other = 0; other < PinEvents; other++) begin
        if (event_valid[other] && event_loc[other] == event_loc[index]) begin
          count = event_up[other] ? count + 1'b1 : count - 1'b1;
        end
      end
      event_count[index] = count;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pins_q <= '0;
    end else if (pin_clear_i) begin
      pins_q <= '0;
    end else begin
      for (int index = 0; index < PinEvents; index++) begin
        if (event_valid[index]) begin
          pins_q[event_loc[index].bank][event_loc[index].set][event_loc[index].way] <= event_count[index];
        end
      end
    end
  end

  // ==========================================================================
  // Invalidation sweep
  // ==========================================================================
  // Every set of every bank is read once through the allocation copy while
  // the allocator is held, and each line of the buffer loses its valid bit.
  // Fills of the buffer land first, so no pending line is touched.
  frc_buf_t       inval_buf_q;
  logic           compare_q;
  frc_cache_set_t compare_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inv_state_q <= InvIdle;
      sweep_set_q <= '0;
      compare_q   <= 1'b0;
    end else begin
      compare_q <= sweep_read;
      unique case (inv_state_q)
        InvIdle: begin
          if (inval_valid_i) begin
            inv_state_q <= InvWait;
          end
        end
        InvWait: begin
          if (!fill_busy_i[BufSelBits'(inval_buf_q)]) begin
            inv_state_q <= InvBlock;
          end
        end
        InvBlock: begin
          if (alloc_idle_i) begin
            inv_state_q <= InvSweep;
            sweep_set_q <= '0;
          end
        end
        InvSweep: begin
          sweep_set_q <= sweep_set_q + 1'b1;
          if (sweep_set_q == frc_cache_set_t'(NumSets - 1)) begin
            inv_state_q <= InvLast;
          end
        end
        InvLast: begin
          inv_state_q <= InvDone;
        end
        InvDone: begin
          inv_state_q <= InvIdle;
        end
        default: begin
          inv_state_q <= InvIdle;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (inv_state_q == InvIdle && inval_valid_i) begin
      inval_buf_q <= inval_buf_i;
    end
    if (sweep_read) begin
      compare_set_q <= sweep_set_q;
    end
  end

  assign alloc_block_o = inv_state_q inside {InvBlock, InvSweep, InvLast};
  assign inval_ready_o = inv_state_q == InvDone;

  logic [NumTagBanks-1:0][Ways-1:0] sweep_hit;

  always_comb begin
    for (int bank = 0; bank < NumTagBanks; bank++) begin
      for (int w = 0; w < Ways; w++) begin
        sweep_hit[bank][w] = compare_q && alloc_rdata[bank][w].tile.buf_idx == inval_buf_q;
      end
    end
  end

  logic sweep_pending;

  always_comb begin
    sweep_pending = 1'b0;
    for (int bank = 0; bank < NumTagBanks; bank++) begin
      sweep_pending |= |(sweep_hit[bank] & pending_q[bank][compare_set_q]);
    end
  end

  // ==========================================================================
  // Line state update
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int bank = 0; bank < NumTagBanks; bank++) begin
        for (int set = 0; set < NumSets; set++) begin
          valid_q[bank][set]   <= '0;
          pending_q[bank][set] <= '0;
          bad_q[bank][set]     <= '0;
        end
      end
    end else begin
      if (claim_i) begin
        valid_q[write_bank_i][write_set_i][claim_way_i]   <= 1'b0;
        pending_q[write_bank_i][write_set_i][claim_way_i] <= 1'b1;
        bad_q[write_bank_i][write_set_i][claim_way_i]     <= 1'b0;
      end
      if (done_i) begin
        valid_q[done_loc_i.bank][done_loc_i.set][done_loc_i.way]   <= 1'b1;
        pending_q[done_loc_i.bank][done_loc_i.set][done_loc_i.way] <= 1'b0;
        bad_q[done_loc_i.bank][done_loc_i.set][done_loc_i.way]     <= done_bad_i;
      end
      for (int bank = 0; bank < NumTagBanks; bank++) begin
        for (int w = 0; w < Ways; w++) begin
          if (sweep_hit[bank][w]) begin
            valid_q[bank][compare_set_q][w] <= 1'b0;
            bad_q[bank][compare_set_q][w]   <= 1'b0;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `FRC_ASSERT(
      NoReadOfDecidedSet,
      alloc_read_i && !sweep_read && write_i |-> {alloc_bank_i, alloc_set_i} != {write_bank_i, write_set_i})
  `FRC_ASSERT(ClaimNotPending, claim_i |-> !pending_q[write_bank_i][write_set_i][claim_way_i])
  `FRC_ASSERT(ClaimWithWrite, claim_i |-> write_i)
  `FRC_ASSERT(DoneWasPending, done_i |-> pending_q[done_loc_i.bank][done_loc_i.set][done_loc_i.way])
  `FRC_ASSERT(DoneNotClaimed,
              done_i && claim_i |-> done_loc_i != {write_bank_i, write_set_i, claim_way_i})
  `FRC_ASSERT(SweepLeavesPending, compare_q |-> !sweep_pending)
  `FRC_ASSERT(NoAllocDuringSweep,
              alloc_block_o && inv_state_q != InvBlock |-> !alloc_read_i && !write_i)
  // A tile read left from an earlier frame may still claim a line of the
  // buffer while the sweep waits for it, but never from the sweep on.
  `FRC_ASSERT(
      NoClaimOfInvalBuffer,
      claim_i && !(inv_state_q inside {InvIdle, InvWait})
      |-> write_tag_i[claim_way_i].tile.buf_idx != inval_buf_q)
  `FRC_ASSERT(NoReadDuringCompare, alloc_read_i |-> !compare_q)
  `FRC_ASSERT(
      AllocStateCurrent,
      $past(alloc_read_i)
      |-> alloc_valid_q == valid_q[alloc_bank_q][alloc_set_q] && alloc_pending_q == pending_q[alloc_bank_q][alloc_set_q])
  `FRC_ASSERT(InvalReadyNoFill, inval_ready_o |-> !fill_busy_i[BufSelBits'(inval_buf_q)])
  `FRC_ASSERT(InvalHeld, inv_state_q != InvIdle |-> inval_valid_i && inval_buf_i == inval_buf_q)
  for (genvar port = 0; port < TilePorts; port++) begin : gen_pin_checks
    `FRC_ASSERT(TakeOfPinnedLine,
                pin_dec_i[port] && !pin_clear_i
                                  |-> pins_q[pin_dec_loc_i[port].bank][pin_dec_loc_i[port].set][pin_dec_loc_i[port].way] != '0)
    `FRC_ASSERT(PinCountBound,
                pin_inc_i[port] && !pin_clear_i
                               |-> pins_q[pin_inc_loc_i[port].bank][pin_inc_loc_i[port].set][pin_inc_loc_i[port].way] != '1)
  end

  `FRC_ASSERT(ClaimUnpinned, claim_i |-> pins_q[write_bank_i][write_set_i][claim_way_i] == '0)
  `FRC_ASSERT(
      PinOnlyOnLine,
      alloc_pin_i |-> valid_q[write_bank_i][write_set_i][alloc_pin_way_i] || pending_q[write_bank_i][write_set_i][alloc_pin_way_i] || claim_i)
  `FRC_COVER(SweepDone, inval_ready_o)
  `FRC_COVER(TileClash, tile_clash)
  `FRC_COVER(LookupConflict, lookup_valid_i != '0 && (lookup_valid_i & ~lookup_gnt_o) != '0)

endmodule
