// ============================================================================
// frc_cache.sv : reference tile cache with fills and prefetch
// ============================================================================

`include "frc_assert.svh"

module frc_cache
  import frc_pkg::*;
  import frc_mem_pkg::*;
  import frc_reg_pkg::*;
  import frc_cache_pkg::*;
#(
    parameter int unsigned NumPorts = 2
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // The configuration and the descriptor are shared by every unit. The cache
    // reads the picture, the pair and the phase.
    input frc_cfg_t                        cfg_i,
    input logic                            frame_start_i,
    input frc_desc_t                       desc_i,
    input frc_desc_t                       next_desc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                            next_desc_valid_i,
    input logic           [MaxBuffers-1:0] buf_bank_i,
    input frc_buf_pages_t [MaxBuffers-1:0] buf_pages_i,
    input logic                            motion_start_i,
    input logic                            refine_busy_i,

    // window ports: 0 for A, 1 for B
    input  logic         [NumPorts-1:0] win_req_valid_i,
    output logic         [NumPorts-1:0] win_req_ready_o,
    input  frc_win_req_t [NumPorts-1:0] win_req_i,
    output logic         [NumPorts-1:0] win_rsp_valid_o,
    output frc_win_rsp_t [NumPorts-1:0] win_rsp_o,

    // tile ports: 0 for A, 1 for B
    input  logic          [TilePorts-1:0] tile_req_valid_i,
    output logic          [TilePorts-1:0] tile_req_ready_o,
    input  frc_tile_req_t [TilePorts-1:0] tile_req_i,
    output logic          [TilePorts-1:0] tile_rsp_valid_o,
    output frc_tile_rsp_t [TilePorts-1:0] tile_rsp_o,

    // prefetch guidance
    input  logic           [TileRowBits-1:0] consume_row_i,
    output logic                             cvec_req_valid_o,
    output logic                             cvec_req_next_o,
    output frc_tile_row_t                    cvec_req_row_o,
    output frc_block_col_t                   cvec_req_col_o,
    input  logic                             cvec_rsp_valid_i,
    input  frc_cvec_t                        cvec_rsp_i,

    // invalidation
    input  logic     inval_valid_i,
    input  frc_buf_t inval_buf_i,
    output logic     inval_ready_o,

    // memory reads
    output logic         rd_req_valid_o,
    input  logic         rd_req_ready_i,
    output frc_mem_req_t rd_req_o,
    input  logic         rd_rsp_valid_i,
    input  frc_rd_rsp_t  rd_rsp_i,

    output frc_events_t events_o
);

  localparam int unsigned PortBits = NumPorts > 1 ? $clog2(NumPorts) : 1;
  localparam int unsigned Requesters = NumPorts + TilePorts;

  // The per-cycle window event increments stay within EventIncBits.
  if (NumPorts < 1 || NumPorts > 4) begin : gen_bad_ports
    $error("frc_cache supports one to four window ports");
  end

  typedef logic [PortBits-1:0] port_t;

  // ==========================================================================
  // Frame and consumed row
  // ==========================================================================
  // After a frame start the row is taken as 0 until the interpolator reports
  // row 0, because until then it may still show the last row of the frame
  // before.
  frc_cache_frame_t frame_q;
  frc_tile_row_t    cur_row_q;
  logic             row_synced_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_q      <= '0;
      cur_row_q    <= '0;
      row_synced_q <= 1'b0;
    end else if (frame_start_i) begin
      frame_q      <= frame_q + 1'b1;
      cur_row_q    <= '0;
      row_synced_q <= 1'b0;
    end else if (!row_synced_q) begin
      row_synced_q <= consume_row_i == '0;
    end else begin
      cur_row_q <= consume_row_i;
    end
  end

  // ==========================================================================
  // Window ports
  // ==========================================================================
  logic              [    NumPorts-1:0]                   lookup_valid;
  logic              [    NumPorts-1:0]                   lookup_side;
  frc_cache_set_t    [    NumPorts-1:0][    NumQuads-1:0] lookup_set;
  logic              [    NumPorts-1:0]                   lookup_gnt;
  frc_tile_t         [ NumTagBanks-1:0][        Ways-1:0] line_tile;
  logic              [ NumTagBanks-1:0][        Ways-1:0] line_valid;
  logic              [ NumTagBanks-1:0][        Ways-1:0] line_pending;
  logic              [ NumTagBanks-1:0][        Ways-1:0] line_bad;

  logic              [  Requesters-1:0]                   demand_valid;
  logic              [  Requesters-1:0]                   demand_ready;
  frc_cache_lookup_t [  Requesters-1:0]                   demand;
  logic              [  Requesters-1:0]                   demand_touch;
  frc_tile_row_t     [  Requesters-1:0]                   demand_rank;
  logic              [  Requesters-1:0]                   result_pinned;

  logic              [    NumPorts-1:0]                   data_want;
  logic              [    NumPorts-1:0][NumDataBanks-1:0] data_mask;
  logic              [    NumPorts-1:0]                   data_gnt;
  logic              [    NumPorts-1:0][    NumSlots-1:0] read_en;
  frc_cache_dbank_t  [    NumPorts-1:0][    NumSlots-1:0] read_bank;
  frc_cache_entry_t  [    NumPorts-1:0][    NumSlots-1:0] read_entry;
  logic              [NumDataBanks-1:0]                   read_busy;
  frc_cache_row_t    [NumDataBanks-1:0]                   read_data;

  logic              [    NumPorts-1:0]                   port_hit;
  logic              [    NumPorts-1:0]                   port_miss;
  logic              [    NumPorts-1:0]                   port_stall;

  for (genvar port = 0; port < NumPorts; port++) begin : gen_port
    assign demand_touch[port] = 1'b0;
    assign demand_rank[port]  = '0;

    frc_cache_port u_port (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .width_i       (cfg_i.width),
        .height_i      (cfg_i.height),
        .buf_bank_i    (buf_bank_i),
        .req_valid_i   (win_req_valid_i[port]),
        .req_ready_o   (win_req_ready_o[port]),
        .req_i         (win_req_i[port]),
        .rsp_valid_o   (win_rsp_valid_o[port]),
        .rsp_o         (win_rsp_o[port]),
        .lookup_valid_o(lookup_valid[port]),
        .lookup_side_o (lookup_side[port]),
        .lookup_set_o  (lookup_set[port]),
        .lookup_gnt_i  (lookup_gnt[port]),
        .line_tile_i   (line_tile),
        .line_valid_i  (line_valid),
        .line_pending_i(line_pending),
        .line_bad_i    (line_bad),
        .alloc_valid_o (demand_valid[port]),
        .alloc_ready_i (demand_ready[port]),
        .alloc_o       (demand[port]),
        .data_want_o   (data_want[port]),
        .data_mask_o   (data_mask[port]),
        .data_gnt_i    (data_gnt[port]),
        .read_en_o     (read_en[port]),
        .read_bank_o   (read_bank[port]),
        .read_entry_o  (read_entry[port]),
        .bank_data_i   (read_data),
        .hit_o         (port_hit[port]),
        .miss_o        (port_miss[port]),
        .stall_o       (port_stall[port])
    );
  end

  // ==========================================================================
  // Tile ports
  // ==========================================================================
  frc_cache_tbank_t                                   tag_write_bank;
  frc_cache_set_t                                     tag_write_set;
  logic             [   TilePorts-1:0]                   tile_lookup_valid;
  frc_cache_tbank_t [   TilePorts-1:0]                   tile_lookup_bank;
  frc_cache_set_t   [   TilePorts-1:0]                   tile_lookup_set;
  logic             [   TilePorts-1:0]                   tile_lookup_gnt;
  frc_cache_tag_t   [   TilePorts-1:0][        Ways-1:0] tile_line_tag;
  logic             [   TilePorts-1:0][        Ways-1:0] tile_line_valid;
  logic             [   TilePorts-1:0][        Ways-1:0] tile_line_pending;
  logic             [   TilePorts-1:0][        Ways-1:0] tile_line_bad;
  logic             [   TilePorts-1:0][NumDataBanks-1:0] tile_bank_free;
  logic             [   TilePorts-1:0][NumDataBanks-1:0] tile_bank_req;
  frc_cache_entry_t [   TilePorts-1:0][NumDataBanks-1:0] tile_bank_entry;
  logic             [   TilePorts-1:0][NumDataBanks-1:0] tile_bank_gnt;
  logic             [NumDataBanks-1:0]                   tile_read;
  frc_cache_entry_t [NumDataBanks-1:0]                   tile_read_entry;
  logic             [   TilePorts-1:0]                   pin_inc;
  frc_cache_loc_t   [   TilePorts-1:0]                   pin_inc_loc;
  logic             [   TilePorts-1:0]                   pin_dec;
  frc_cache_loc_t   [   TilePorts-1:0]                   pin_dec_loc;
  frc_cache_loc_t   [   TilePorts-1:0]                   take_loc;
  logic             [   TilePorts-1:0]                   take_bad;
  logic                                                  alloc_pin;
  frc_cache_way_t                                        alloc_pin_way;
  frc_cache_loc_t                                        alloc_pin_loc;
  logic                                                  a1_valid;
  logic             [   TilePorts-1:0][        Ways-1:0] tile_line_pinned;
  logic             [   TilePorts-1:0]                   tile_hit;
  logic             [   TilePorts-1:0]                   tile_miss;
  logic             [   TilePorts-1:0][  MaxBuffers-1:0] tile_buf_open;
  logic             [    NumQuads-1:0]                   window_near;

  logic                                                  claim;
  frc_cache_way_t                                        claim_way;
  frc_cache_loc_t                                        claim_loc;
  logic                                                  done;
  frc_cache_loc_t                                        done_loc;

  for (genvar port = 0; port < TilePorts; port++) begin : gen_tport
    frc_cache_tport u_tport (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .width_i        (cfg_i.width),
        .height_i       (cfg_i.height),
        .buf_bank_i     (buf_bank_i),
        .cur_frame_i    (frame_q),
        .motion_start_i (motion_start_i),
        .req_valid_i    (tile_req_valid_i[port]),
        .req_ready_o    (tile_req_ready_o[port]),
        .req_i          (tile_req_i[port]),
        .rsp_valid_o    (tile_rsp_valid_o[port]),
        .rsp_o          (tile_rsp_o[port]),
        .lookup_valid_o (tile_lookup_valid[port]),
        .lookup_bank_o  (tile_lookup_bank[port]),
        .lookup_set_o   (tile_lookup_set[port]),
        .lookup_gnt_i   (tile_lookup_gnt[port]),
        .line_tag_i     (tile_line_tag[port]),
        .line_valid_i   (tile_line_valid[port]),
        .line_pending_i (tile_line_pending[port]),
        .line_bad_i     (tile_line_bad[port]),
        .line_pinned_i  (tile_line_pinned[port]),
        .pin_seen_i     (pin_inc),
        .pin_seen_loc_i (pin_inc_loc),
        .alloc_pin_i    (alloc_pin),
        .alloc_pin_loc_i(alloc_pin_loc),
        .claim_i        (claim),
        .claim_loc_i    (claim_loc),
        .done_i         (done),
        .done_loc_i     (done_loc),
        .alloc_valid_o  (demand_valid[NumPorts+port]),
        .alloc_ready_i  (demand_ready[NumPorts+port]),
        .alloc_o        (demand[NumPorts+port]),
        .alloc_touch_o  (demand_touch[NumPorts+port]),
        .alloc_rank_o   (demand_rank[NumPorts+port]),
        .result_pinned_i(result_pinned[NumPorts+port]),
        .decide_i       (a1_valid),
        .decide_bank_i  (tag_write_bank),
        .decide_set_i   (tag_write_set),
        .pin_inc_o      (pin_inc[port]),
        .pin_inc_loc_o  (pin_inc_loc[port]),
        .pin_dec_o      (pin_dec[port]),
        .pin_dec_loc_o  (pin_dec_loc[port]),
        .take_loc_o     (take_loc[port]),
        .take_bad_i     (take_bad[port]),
        .bank_free_i    (tile_bank_free[port]),
        .bank_req_o     (tile_bank_req[port]),
        .bank_entry_o   (tile_bank_entry[port]),
        .bank_gnt_i     (tile_bank_gnt[port]),
        .window_near_i  (window_near),
        .bank_data_i    (read_data),
        .buf_open_o     (tile_buf_open[port]),
        .hit_o          (tile_hit[port]),
        .miss_o         (tile_miss[port])
    );
  end

  // Sides and column parities whose banks a waiting window holds or will
  // read, from registers only
  always_comb begin
    window_near = '0;
    for (int port = 0; port < NumPorts; port++) begin
      for (int bank = 0; bank < NumDataBanks; bank++) begin
        if (data_mask[port][bank]) begin
          window_near[QuadBits'(bank>>TileSubRowBits)] = 1'b1;
        end
      end
      for (int slot = 0; slot < NumSlots; slot++) begin
        if (read_en[port][slot]) begin
          window_near[read_bank[port][slot][DataBankBits-1:TileSubRowBits]] = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Data bank grant
  // ==========================================================================
  // A window moves to its bank read only if no port ahead of it in turn
  // wants one of its banks and no fill row has been forced onto one of them.
  logic             fill_force;
  frc_cache_dbank_t fill_force_bank;
  port_t            data_rr_q;

  always_comb begin
    logic [NumDataBanks-1:0] taken;

    taken = '0;
    if (fill_force) begin
      taken[fill_force_bank] = 1'b1;
    end
    data_gnt = '0;
    for (int step = 0; step < NumPorts; step++) begin
      int unsigned port;
      port = int'(data_rr_q) + step;
      if (port >= NumPorts) begin
        port = port - NumPorts;
      end
      data_gnt[port] = data_want[port] && (data_mask[port] & taken) == '0;
      if (data_want[port]) begin
        taken = taken | data_mask[port];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_rr_q <= '0;
    end else if ((data_want & ~data_gnt) != '0) begin
      data_rr_q <= (int'(data_rr_q) == NumPorts - 1) ? '0 : data_rr_q + 1'b1;
    end
  end

  // Tile rows take the banks that neither a window read nor a fill write
  // holds in this cycle. The fill writes one row per cycle and never the same
  // bank in two cycles running, so it cannot hold a tile row back for long,
  // and tile reads never make a fill wait. The ports meet on a bank only when
  // their buffers share a side, and then take turns.
  logic             row_write;
  frc_cache_dbank_t row_bank;
  logic             tile_turn_q;

  always_comb begin
    logic [NumDataBanks-1:0] taken;

    taken = read_busy;
    if (row_write) begin
      taken[row_bank] = 1'b1;
    end
    for (int port = 0; port < TilePorts; port++) begin
      tile_bank_free[port] = ~taken;
    end
    tile_bank_gnt[0] = tile_bank_req[0] & ~(tile_turn_q ? tile_bank_req[1] : '0);
    tile_bank_gnt[1] = tile_bank_req[1] & ~(tile_turn_q ? '0 : tile_bank_req[0]);
    tile_read = tile_bank_gnt[0] | tile_bank_gnt[1];
    for (int bank = 0; bank < NumDataBanks; bank++) begin
      tile_read_entry[bank] = tile_bank_gnt[0][bank] ? tile_bank_entry[0][bank]
                                                      : tile_bank_entry[1][bank];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_turn_q <= 1'b0;
    end else begin
      tile_turn_q <= !tile_turn_q;
    end
  end

  // ==========================================================================
  // Tags and allocation
  // ==========================================================================
  logic                               alloc_read;
  frc_cache_tbank_t                   alloc_bank;
  frc_cache_set_t                     alloc_set;
  frc_cache_tag_t    [      Ways-1:0] alloc_tag;
  logic              [      Ways-1:0] alloc_valid;
  logic              [      Ways-1:0] alloc_pending;
  logic              [      Ways-1:0] alloc_pinned;
  logic              [MaxBuffers-1:0] buf_wait;
  logic                               parked;
  frc_buf_t                           parked_buf;
  frc_buf_t                           a1_buf;
  logic                               pf_wait;
  logic                               wait_drop;
  logic                               tag_write;
  frc_cache_tag_t    [      Ways-1:0] tag_write_tag;
  logic                               alloc_block;
  logic                               alloc_idle;

  logic                               pf_valid;
  logic                               pf_ready;
  frc_cache_lookup_t                  pf;
  frc_tile_row_t                      pf_row;
  logic                               pf_ahead;
  logic                               next_open;

  logic              [     TagBits:0] free_count;
  frc_tag_t                           free_tag;
  logic                               fill_valid;
  frc_cache_fill_t                    fill;
  logic              [MaxBuffers-1:0] fill_busy;
  logic                               done_bad;

  frc_cache_tags #(
      .NumPorts(NumPorts)
  ) u_tags (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .lookup_valid_i     (lookup_valid),
      .lookup_side_i      (lookup_side),
      .lookup_set_i       (lookup_set),
      .lookup_gnt_o       (lookup_gnt),
      .line_tile_o        (line_tile),
      .line_valid_o       (line_valid),
      .line_pending_o     (line_pending),
      .line_bad_o         (line_bad),
      .tile_valid_i       (tile_lookup_valid),
      .tile_bank_i        (tile_lookup_bank),
      .tile_set_i         (tile_lookup_set),
      .tile_gnt_o         (tile_lookup_gnt),
      .tile_line_tag_o    (tile_line_tag),
      .tile_line_valid_o  (tile_line_valid),
      .tile_line_pending_o(tile_line_pending),
      .tile_line_bad_o    (tile_line_bad),
      .tile_line_pinned_o (tile_line_pinned),
      .take_loc_i         (take_loc),
      .take_bad_o         (take_bad),
      .pin_clear_i        (motion_start_i),
      .pin_inc_i          (pin_inc),
      .pin_inc_loc_i      (pin_inc_loc),
      .pin_dec_i          (pin_dec),
      .pin_dec_loc_i      (pin_dec_loc),
      .alloc_pin_i        (alloc_pin),
      .alloc_pin_way_i    (alloc_pin_way),
      .alloc_read_i       (alloc_read),
      .alloc_bank_i       (alloc_bank),
      .alloc_set_i        (alloc_set),
      .alloc_tag_o        (alloc_tag),
      .alloc_valid_o      (alloc_valid),
      .alloc_pending_o    (alloc_pending),
      .alloc_pinned_o     (alloc_pinned),
      .write_i            (tag_write),
      .write_bank_i       (tag_write_bank),
      .write_set_i        (tag_write_set),
      .write_tag_i        (tag_write_tag),
      .claim_i            (claim),
      .claim_way_i        (claim_way),
      .done_i             (done),
      .done_loc_i         (done_loc),
      .done_bad_i         (done_bad),
      .inval_valid_i      (inval_valid_i),
      .inval_buf_i        (inval_buf_i),
      .inval_ready_o      (inval_ready_o),
      .fill_busy_i        (buf_wait),
      .alloc_block_o      (alloc_block),
      .alloc_idle_i       (alloc_idle)
  );

  assign claim_loc = '{bank: tag_write_bank, set: tag_write_set, way: claim_way};
  assign alloc_pin_loc = '{bank: tag_write_bank, set: tag_write_set, way: alloc_pin_way};

  frc_cache_alloc #(
      .NumPorts(Requesters)
  ) u_alloc (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cur_row_i       (cur_row_q),
      .cur_frame_i     (frame_q),
      .next_open_i     (next_open),
      .frame_start_i   (frame_start_i),
      .motion_start_i  (motion_start_i),
      .block_i         (alloc_block),
      .idle_o          (alloc_idle),
      .demand_valid_i  (demand_valid),
      .demand_ready_o  (demand_ready),
      .demand_i        (demand),
      .demand_touch_i  (demand_touch),
      .demand_rank_i   (demand_rank),
      .result_pinned_o (result_pinned),
      .prefetch_valid_i(pf_valid),
      .prefetch_ready_o(pf_ready),
      .prefetch_i      (pf),
      .prefetch_row_i  (pf_row),
      .prefetch_ahead_i(pf_ahead),
      .prefetch_wait_i (pf_wait),
      .wait_drop_i     (wait_drop),
      .parked_o        (parked),
      .parked_buf_o    (parked_buf),
      .a1_valid_o      (a1_valid),
      .a1_buf_o        (a1_buf),
      .read_o          (alloc_read),
      .read_bank_o     (alloc_bank),
      .read_set_o      (alloc_set),
      .tag_i           (alloc_tag),
      .valid_i         (alloc_valid),
      .pending_i       (alloc_pending),
      .pinned_i        (alloc_pinned),
      .pin_inc_i       (pin_inc),
      .pin_inc_loc_i   (pin_inc_loc),
      .write_o         (tag_write),
      .write_bank_o    (tag_write_bank),
      .write_set_o     (tag_write_set),
      .write_tag_o     (tag_write_tag),
      .claim_o         (claim),
      .claim_way_o     (claim_way),
      .pin_o           (alloc_pin),
      .pin_way_o       (alloc_pin_way),
      .free_count_i    (free_count),
      .free_tag_i      (free_tag),
      .fill_valid_o    (fill_valid),
      .fill_o          (fill)
  );

  // ==========================================================================
  // Fills and data
  // ==========================================================================
  frc_cache_entry_t row_entry;
  frc_cache_row_t   row_data;
  logic             issue;
  logic             issue_prefetch;
  logic             issue_side;
  frc_tile_row_t    issue_row;
  frc_tile_col_t    issue_col;
  frc_buf_t         issue_buf;

  frc_cache_fill u_fill (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .width_i         (cfg_i.width),
      .buf_pages_i     (buf_pages_i),
      .free_count_o    (free_count),
      .free_tag_o      (free_tag),
      .alloc_valid_i   (fill_valid),
      .alloc_i         (fill),
      .buf_busy_o      (fill_busy),
      .rd_req_valid_o  (rd_req_valid_o),
      .rd_req_ready_i  (rd_req_ready_i),
      .rd_req_o        (rd_req_o),
      .rd_rsp_valid_i  (rd_rsp_valid_i),
      .rd_rsp_i        (rd_rsp_i),
      .read_busy_i     (read_busy),
      .write_o         (row_write),
      .write_bank_o    (row_bank),
      .write_entry_o   (row_entry),
      .write_data_o    (row_data),
      .force_o         (fill_force),
      .force_bank_o    (fill_force_bank),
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

  frc_cache_banks #(
      .NumPorts(NumPorts)
  ) u_banks (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .read_en_i    (read_en),
      .read_bank_i  (read_bank),
      .read_entry_i (read_entry),
      .read_busy_o  (read_busy),
      .read_data_o  (read_data),
      .tile_en_i    (tile_read),
      .tile_entry_i (tile_read_entry),
      .write_i      (row_write),
      .write_bank_i (row_bank),
      .write_entry_i(row_entry),
      .write_data_i (row_data)
  );

  // ==========================================================================
  // Prefetch
  // ==========================================================================
  frc_cache_prefetch u_prefetch (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .width_i         (cfg_i.width),
      .height_i        (cfg_i.height),
      .frame_start_i   (frame_start_i),
      .has_a_i         (desc_i.has_a),
      .has_b_i         (desc_i.has_b),
      .copy_i          (desc_i.copy),
      .k_i             (desc_i.k),
      .buf_a_i         (desc_i.buf_a),
      .buf_b_i         (desc_i.buf_b),
      .buf_bank_i      (buf_bank_i),
      .cur_row_i       (cur_row_q),
      .refine_busy_i   (refine_busy_i),
      .next_valid_i    (next_desc_valid_i),
      .next_has_a_i    (next_desc_i.has_a),
      .next_has_b_i    (next_desc_i.has_b),
      .next_copy_i     (next_desc_i.copy),
      .next_k_i        (next_desc_i.k),
      .next_buf_a_i    (next_desc_i.buf_a),
      .next_buf_b_i    (next_desc_i.buf_b),
      .ahead_o         (next_open),
      .cvec_req_valid_o(cvec_req_valid_o),
      .cvec_req_next_o (cvec_req_next_o),
      .cvec_req_row_o  (cvec_req_row_o),
      .cvec_req_col_o  (cvec_req_col_o),
      .cvec_rsp_valid_i(cvec_rsp_valid_i),
      .cvec_rsp_i      (cvec_rsp_i),
      .pf_valid_o      (pf_valid),
      .pf_ready_i      (pf_ready),
      .pf_o            (pf),
      .pf_row_o        (pf_row),
      .pf_ahead_o      (pf_ahead),
      .pf_wait_o       (pf_wait),
      .wait_drop_o     (wait_drop)
  );

  // A buffer is invalidated only when no fill, no tile request and no
  // waiting request of it is left.
  always_comb begin
    for (int index = 0; index < MaxBuffers; index++) begin
      buf_wait[index] = fill_busy[index] || tile_buf_open[0][index] || tile_buf_open[1][index]
                        || (parked && parked_buf == frc_buf_t'(index))
                        || (a1_valid && a1_buf == frc_buf_t'(index))
                        || (pf_valid && pf.tile.buf_idx == frc_buf_t'(index));
    end
  end

  // ==========================================================================
  // Events
  // ==========================================================================
  // Only fills of the frame's own A and B are checked for refetches. The
  // frame scheduled next may use a buffer on the same side, and its fills
  // would otherwise count against tiles of the frame being shown.
  logic refetch;
  logic issue_own;

  assign issue_own = issue && desc_i.has_a
                     && (issue_buf == desc_i.buf_a || (desc_i.has_b && issue_buf == desc_i.buf_b));

  frc_cache_refetch u_refetch (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .frame_start_i(frame_start_i),
      .issue_i      (issue_own),
      .side_i       (issue_side),
      .row_i        (issue_row),
      .col_i        (issue_col),
      .refetch_o    (refetch)
  );

  always_comb begin
    events_o = '0;
    for (int port = 0; port < NumPorts; port++) begin
      events_o[FRC_EV_CACHE_HIT] += EventIncBits'(port_hit[port]);
      events_o[FRC_EV_CACHE_MISS] += EventIncBits'(port_miss[port]);
      events_o[FRC_EV_CACHE_STALL] += EventIncBits'(port_stall[port]);
    end
    for (int port = 0; port < TilePorts; port++) begin
      events_o[FRC_EV_TILE_HIT] += EventIncBits'(tile_hit[port]);
      events_o[FRC_EV_TILE_MISS] += EventIncBits'(tile_miss[port]);
    end
    events_o[FRC_EV_CACHE_FILL]      = EventIncBits'(issue);
    events_o[FRC_EV_CACHE_PREFETCH]  = EventIncBits'(issue && issue_prefetch);
    events_o[FRC_EV_CACHE_RRESP_ERR] = EventIncBits'(done && done_bad);
    events_o[FRC_EV_CACHE_REFETCH]   = EventIncBits'(refetch);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `FRC_ASSERT_STABLE(InvalStable, inval_valid_i, inval_ready_o, inval_buf_i)
  `FRC_COVER(DataConflict, (data_want & ~data_gnt) != '0)
  `FRC_COVER(TileRowRefused, (tile_bank_req[0] & ~tile_bank_gnt[0]) != '0)

`ifdef FRC_ASSERT_ON
  // The bound on how long fill writes can hold a tile row rests on this.
  logic             row_write_q;
  frc_cache_dbank_t row_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_write_q <= 1'b0;
      row_bank_q  <= '0;
    end else begin
      row_write_q <= row_write;
      row_bank_q  <= row_bank;
    end
  end

  `FRC_ASSERT(FillBankChanges, row_write && row_write_q |-> row_bank != row_bank_q)
`endif

endmodule
