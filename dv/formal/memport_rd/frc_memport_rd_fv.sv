// ============================================================================
// frc_memport_rd_fv.sv : read limits and response routing properties
// ============================================================================

`include "frc_assert.svh"

module frc_memport_rd_fv
  import frc_mem_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic [511:0] choice_i
);

  localparam int unsigned PageNumBits = AxiAddrBits - frc_pkg::PageBits;
  localparam int unsigned CountBits = $clog2(MaxReadsOut + 1);

  typedef logic [CountBits-1:0] count_t;
  typedef logic [1:0] client_t;

  // ARID of a client's tag, and the client and tag an RID stands for
  function automatic frc_axi_id_t id_of(client_t client, frc_tag_t tag);
    if (client == client_t'(FRC_RD_CACHE)) begin
      return {1'b0, tag};
    end
    return {1'b1, client[0], tag[3:0]};
  endfunction

  function automatic client_t client_of(frc_axi_id_t id);
    if (!id[5]) begin
      return client_t'(FRC_RD_CACHE);
    end
    return id[4] ? client_t'(FRC_RD_RESCUE) : client_t'(FRC_RD_COARSE);
  endfunction

  function automatic frc_tag_t tag_of(frc_axi_id_t id);
    return id[5] ? {1'b0, id[3:0]} : id[4:0];
  endfunction

  // ==========================================================================
  // Free choices
  // ==========================================================================
  typedef struct packed {
    logic                                   stop;
    logic [NumRdClients-1:0][3:0]           qos;
    logic [NumRdClients-1:0][CountBits-1:0] limit;
    logic                                   rescue_first;
    logic [OtherTags-1:0]                   page_valid;
    logic [1:0][PageNumBits-1:0]            page;
    logic                                   page_add;
    logic [NumRdClients-1:0]                req_valid;
    frc_mem_req_t [NumRdClients-1:0]        req;
    logic                                   ar_ready;
    logic                                   r_valid;
    client_t                                r_client;
    frc_tag_t                               r_tag;
    logic                                   r_last;
    frc_resp_e                              r_resp;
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
  // Limits, drawn in reset and held
  // ==========================================================================
  logic [NumRdClients-1:0][CountBits-1:0] limit_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      limit_q <= pick.limit;
    end
  end

  // ==========================================================================
  // Clients and memory
  // ==========================================================================
  // Requests hold until taken. Other clients use four-bit tags, and every
  // request is one aligned burst inside a page. Coarse pages come from a
  // small set, so that some requests meet pending writes.
  logic         [NumRdClients-1:0] hold_q;
  frc_mem_req_t [NumRdClients-1:0] held_q;
  logic         [NumRdClients-1:0] req_valid;
  frc_mem_req_t [NumRdClients-1:0] fresh;
  frc_mem_req_t [NumRdClients-1:0] req;
  logic         [NumRdClients-1:0] req_ready;

  always_comb begin
    for (int c = 0; c < NumRdClients; c++) begin
      fresh[c]      = pick.req[c];
      fresh[c].addr = {pick.req[c].addr[AxiAddrBits-1:frc_pkg::PageBits], 7'd0, 5'd0};
      fresh[c].len  = AxiLenBits'(pick.req[c].len[6:0]);
      if (c != int'(FRC_RD_CACHE)) begin
        fresh[c].tag[4] = 1'b0;
      end
    end
    fresh[FRC_RD_COARSE].addr[AxiAddrBits-1:frc_pkg::PageBits] =
        pick.page[pick.req[FRC_RD_COARSE].tag[0]];
    for (int c = 0; c < NumRdClients; c++) begin
      req_valid[c] = hold_q[c] || pick.req_valid[c];
      req[c]       = hold_q[c] ? held_q[c] : fresh[c];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
      held_q <= '0;
    end else begin
      hold_q <= req_valid & ~req_ready;
      held_q <= req;
    end
  end

  // Reads whose address handshake is done and whose last beat is not, and
  // reads granted and not yet finished, per client
  count_t     [NumRdClients-1:0] open_q;
  count_t     [NumRdClients-1:0] granted_q;
  logic                          r_valid;
  frc_axi_r_t                    r;
  logic                          r_ready;

  // The proof lets memory answer with any tag of a client that has reads
  // open. Simulation answers only reads that are outstanding under their
  // own ID, as the interface check in the design expects.
  logic                          r_allowed;

  always_comb begin
    r      = '0;
    r.id   = id_of(pick.r_client, pick.r_tag);
    r.resp = pick.r_resp;
    r.last = pick.r_last;
  end

`ifdef FORMAL
  assign r_allowed = 1'b1;
`else
  count_t [(1<<AxiIdBits)-1:0] id_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_open_q <= '0;
    end else begin
      for (int id = 0; id < (1 << AxiIdBits); id++) begin
        id_open_q[id] <= id_open_q[id]
                         + count_t'(ar_valid && pick.ar_ready && ar.id == AxiIdBits'(id))
                         - count_t'(r_valid && r_ready && r.last && r.id == AxiIdBits'(id));
      end
    end
  end

  assign r_allowed = id_open_q[r.id] != '0;
`endif

  assign r_valid = pick.r_valid && pick.r_client != 2'd3 && open_q[pick.r_client] != '0
                   && r_allowed;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic        [NumRdClients-1:0] rsp_valid;
  frc_rd_rsp_t                    rsp;
  logic                           ar_valid;
  frc_axi_ax_t                    ar;
  logic                           busy;
  logic        [NumRdClients-1:0] beat;

  frc_memport_rd u_rd (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .stop_i         (pick.stop),
      .qos_i          (pick.qos),
      .limit_i        (limit_q),
      .rescue_first_i (pick.rescue_first),
      .page_valid_i   (pick.page_valid),
      .page_i         ({(OtherTags / 2) {pick.page}}),
      .page_add_i     (pick.page_add),
      .page_add_page_i(pick.page[0]),
      .rd_req_valid_i (req_valid),
      .rd_req_ready_o (req_ready),
      .rd_req_i       (req),
      .rd_rsp_valid_o (rsp_valid),
      .rd_rsp_o       (rsp),
      .ar_valid_o     (ar_valid),
      .ar_ready_i     (pick.ar_ready),
      .ar_o           (ar),
      .r_valid_i      (r_valid),
      .r_ready_o      (r_ready),
      .r_i            (r),
      .busy_o         (busy),
      .beat_o         (beat)
  );

  // ==========================================================================
  // Reference of grants, addresses and responses
  // ==========================================================================
  logic        r_take;
  logic        r_done;
  client_t     r_client;
  logic        grant_any;
  client_t     grant_client;
  logic        ar_expect_q;
  frc_axi_id_t ar_id_q;
  logic        rsp_expect_q;
  client_t     rsp_client_q;
  frc_tag_t    rsp_tag_q;
  logic        rsp_last_q;
  logic        ar_stable_q;
  frc_axi_ax_t ar_last_q;

  assign r_take   = r_valid && r_ready;
  assign r_done   = r_take && r.last;
  assign r_client = client_of(r.id);

  always_comb begin
    grant_any    = 1'b0;
    grant_client = '0;
    for (int c = 0; c < NumRdClients; c++) begin
      if (req_valid[c] && req_ready[c]) begin
        grant_any    = 1'b1;
        grant_client = client_t'(c);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q       <= '0;
      granted_q    <= '0;
      ar_expect_q  <= 1'b0;
      ar_id_q      <= '0;
      rsp_expect_q <= 1'b0;
      rsp_client_q <= '0;
      rsp_tag_q    <= '0;
      rsp_last_q   <= 1'b0;
      ar_stable_q  <= 1'b0;
      ar_last_q    <= '0;
    end else begin
      for (int c = 0; c < NumRdClients; c++) begin
        open_q[c] <= open_q[c] + count_t'(ar_valid && pick.ar_ready && client_of(
            ar.id
        ) == c) - count_t'(r_done && r_client == client_t'(c));
        granted_q[c] <= granted_q[c] + count_t'(req_valid[c] && req_ready[c])
                        - count_t'(r_done && r_client == client_t'(c));
      end
      ar_expect_q  <= grant_any;
      ar_id_q      <= id_of(grant_client, req[grant_client].tag);
      rsp_expect_q <= r_take;
      rsp_client_q <= r_client;
      rsp_tag_q    <= tag_of(r.id);
      rsp_last_q   <= r.last;
      ar_stable_q  <= ar_valid && !pick.ar_ready;
      ar_last_q    <= ar;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  logic limits_ok;
  logic counts_ok;
  logic total_ok;
  logic rsp_ok;
  logic ar_ok;
  logic held_ok;

  always_comb begin
    int unsigned total;
    limits_ok = 1'b1;
    counts_ok = 1'b1;
    total     = 0;
    for (int c = 0; c < NumRdClients; c++) begin
      total = total + 32'(granted_q[c]);
      if (granted_q[c] > limit_q[c]) begin
        limits_ok = 1'b0;
      end
      if (u_rd.count_q[c] != granted_q[c]
          || 32'(granted_q[c])
             != 32'(open_q[c]) + 32'(ar_valid && client_of(
              ar.id
          ) == client_t'(c))) begin
        counts_ok = 1'b0;
      end
    end
    total_ok = total <= MaxReadsOut && 32'(u_rd.total_q) == total;
  end

  assign rsp_ok = rsp_expect_q
                  ? (rsp_valid == NumRdClients'(1) << rsp_client_q && rsp.tag == rsp_tag_q
                     && rsp.last == rsp_last_q)
                  : rsp_valid == '0;

  assign held_ok = !(req_valid[FRC_RD_CACHE] && req_ready[FRC_RD_CACHE] && pick.rescue_first
                     && granted_q[FRC_RD_CACHE] >= count_t'(RescueCacheReads));

  assign ar_ok = (!ar_expect_q || (ar_valid && ar.id == ar_id_q))
                 && (!ar_stable_q || (ar_valid && ar == ar_last_q));

`ifdef FORMAL
  ClientLimit :
  assert property (@(posedge clk_i) !rst_ni || limits_ok);

  TotalLimit :
  assert property (@(posedge clk_i) !rst_ni || total_ok);

  RoutedToOwner :
  assert property (@(posedge clk_i) !rst_ni || rsp_ok);

  IdOfGrant :
  assert property (@(posedge clk_i) !rst_ni || ar_ok);

  NoGrantStopped :
  assert property (@(posedge clk_i) !pick.stop || req_ready == '0);

  ModelCounts :
  assert property (@(posedge clk_i) !rst_ni || counts_ok);

  CacheHeldForRescue :
  assert property (@(posedge clk_i) !rst_ni || held_ok);

  CoverAllOut :
  cover property (@(posedge clk_i) u_rd.total_q == count_t'(MaxReadsOut));
`else
  `FRC_ASSERT(ClientLimit, limits_ok)
  `FRC_ASSERT(TotalLimit, total_ok)
  `FRC_ASSERT(RoutedToOwner, rsp_ok)
  `FRC_ASSERT(IdOfGrant, ar_ok)
  `FRC_ASSERT(NoGrantStopped, pick.stop |-> req_ready == '0)
  `FRC_ASSERT(ModelCounts, counts_ok)
  `FRC_ASSERT(CacheHeldForRescue, held_ok)
`endif

endmodule
