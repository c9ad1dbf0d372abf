// ============================================================================
// frc_memport_rd.sv : read clients, AR issue and R routing
// ============================================================================

`include "frc_assert.svh"

module frc_memport_rd
  import frc_mem_pkg::*;
#(
    localparam int unsigned PageNumBits = AxiAddrBits - frc_pkg::PageBits,
    localparam int unsigned CountBits   = $clog2(MaxReadsOut + 1)
) (
    input logic clk_i,
    // Assertions sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic                                   stop_i,
    input logic [NumRdClients-1:0][          3:0] qos_i,
    input logic [NumRdClients-1:0][CountBits-1:0] limit_i,
    input logic                                   rescue_first_i,

    // coarse writes awaiting their response, by tag
    input logic [  OtherTags-1:0]                  page_valid_i,
    input logic [  OtherTags-1:0][PageNumBits-1:0] page_i,
    input logic                                    page_add_i,
    input logic [PageNumBits-1:0]                  page_add_page_i,

    input  logic         [NumRdClients-1:0] rd_req_valid_i,
    output logic         [NumRdClients-1:0] rd_req_ready_o,
    input  frc_mem_req_t [NumRdClients-1:0] rd_req_i,
    output logic         [NumRdClients-1:0] rd_rsp_valid_o,
    output frc_rd_rsp_t                     rd_rsp_o,

    output logic        ar_valid_o,
    input  logic        ar_ready_i,
    output frc_axi_ax_t ar_o,
    input  logic        r_valid_i,
    output logic        r_ready_o,
    input  frc_axi_r_t  r_i,

    output logic                    busy_o,
    output logic [NumRdClients-1:0] beat_o
);

  typedef logic [CountBits-1:0] count_t;

  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [2:0] SizeBeat = 3'($clog2(AxiBeatBytes));
  localparam logic [3:0] CacheModifiable = 4'b0011;

  // ==========================================================================
  // Live flag
  // ==========================================================================
  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Read after write for the coarse client
  // ==========================================================================
  // The page match is registered, so a coarse request is first checked for a
  // cycle. It is the same request afterwards because a waiting request holds.
  logic [PageNumBits-1:0] coarse_page;
  logic                   coarse_match;
  logic                   table_match;
  logic                   coarse_hazard_q;
  logic                   coarse_checked_q;
  logic                   coarse_clear;

  assign coarse_page = rd_req_i[FRC_RD_COARSE].addr[AxiAddrBits-1:frc_pkg::PageBits];

  always_comb begin
    table_match = 1'b0;
    for (int unsigned t = 0; t < OtherTags; t++) begin
      if (page_valid_i[t] && page_i[t] == coarse_page) begin
        table_match = 1'b1;
      end
    end
  end

  assign coarse_match = table_match || (page_add_i && page_add_page_i == coarse_page);

  assign coarse_clear = coarse_checked_q && !coarse_hazard_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coarse_hazard_q  <= 1'b0;
      coarse_checked_q <= 1'b0;
    end else begin
      coarse_hazard_q  <= coarse_match;
      coarse_checked_q <= rd_req_valid_i[FRC_RD_COARSE] && !rd_req_ready_o[FRC_RD_COARSE];
    end
  end

  // ==========================================================================
  // Arbitration
  // ==========================================================================
  count_t [NumRdClients-1:0] count_q;
  count_t                    total_q;
  logic                      ar_valid_q;
  logic                      slot_free;
  logic   [NumRdClients-1:0] eligible;
  logic   [NumRdClients-1:0] grant;

  assign slot_free = !ar_valid_q || ar_ready_i;

  // While the rescue reader has a read of its first band on the way, the
  // cache keeps only a few reads in flight. The memory returns beats of all
  // clients alike, and a full window of fills ahead of the rescue reads
  // would leave line 0 black at a frame start.
  logic cache_held;

  assign cache_held = rescue_first_i && (count_q[FRC_RD_CACHE] >= count_t'(RescueCacheReads));

  // ARREADY and the stop bit arrive late in the cycle, so they only enable
  // the arbiter's grant and stay out of the eligibility and priority logic.
  always_comb begin
    for (int unsigned c = 0; c < NumRdClients; c++) begin
      eligible[c] = rd_req_valid_i[c] && live_q &&
          (count_q[c] < limit_i[c]) && (total_q < count_t'(MaxReadsOut));
    end
    eligible[FRC_RD_COARSE] = eligible[FRC_RD_COARSE] && coarse_clear;
    eligible[FRC_RD_CACHE]  = eligible[FRC_RD_CACHE] && !cache_held;
  end

  frc_memport_arb #(
      .NumClients(NumRdClients),
      .QosBits   (4)
  ) u_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(slot_free && !stop_i),
      .req_i   (eligible),
      .qos_i   (qos_i),
      .grant_o (grant)
  );

  assign rd_req_ready_o = grant;

  // ==========================================================================
  // AR register
  // ==========================================================================
  frc_axi_ax_t ar_d;
  frc_axi_ax_t ar_q;

  always_comb begin
    ar_d       = ar_q;
    ar_d.size  = SizeBeat;
    ar_d.burst = BurstIncr;
    ar_d.lock  = 1'b0;
    ar_d.cache = CacheModifiable;
    ar_d.prot  = 3'b000;
    for (int unsigned c = 0; c < NumRdClients; c++) begin
      if (grant[c]) begin
        ar_d.addr = rd_req_i[c].addr;
        ar_d.len  = rd_req_i[c].len;
        ar_d.qos  = qos_i[c];
        if (c == 32'(FRC_RD_CACHE)) begin
          ar_d.id = {1'b0, rd_req_i[c].tag};
        end else begin
          ar_d.id = {1'b1, c[0], rd_req_i[c].tag[3:0]};
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_q       <= '0;
    end else begin
      if (grant != '0) begin
        ar_valid_q <= 1'b1;
        ar_q       <= ar_d;
      end else if (ar_ready_i) begin
        ar_valid_q <= 1'b0;
      end
    end
  end

  assign ar_valid_o = ar_valid_q;
  assign ar_o       = ar_q;

  // ==========================================================================
  // R routing
  // ==========================================================================
  logic        [NumRdClients-1:0] r_client;
  logic                           r_beat;
  logic        [NumRdClients-1:0] rsp_valid_q;
  frc_rd_rsp_t                    rsp_q;

  assign r_ready_o = live_q;
  assign r_beat    = r_valid_i && r_ready_o;

  always_comb begin
    r_client = '0;
    if (!r_i.id[5]) begin
      r_client[FRC_RD_CACHE] = 1'b1;
    end else if (r_i.id[4]) begin
      r_client[FRC_RD_RESCUE] = 1'b1;
    end else begin
      r_client[FRC_RD_COARSE] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= '0;
      rsp_q       <= '0;
    end else begin
      rsp_valid_q <= r_beat ? r_client : '0;
      if (r_beat) begin
        rsp_q.tag  <= r_i.id[5] ? {1'b0, r_i.id[3:0]} : r_i.id[4:0];
        rsp_q.data <= r_i.data;
        rsp_q.resp <= r_i.resp;
        rsp_q.last <= r_i.last;
      end
    end
  end

  assign rd_rsp_valid_o = rsp_valid_q;
  assign rd_rsp_o       = rsp_q;
  assign beat_o         = rsp_valid_q;
  assign busy_o         = total_q != '0 || rsp_valid_q != '0;

  // ==========================================================================
  // Outstanding reads
  // ==========================================================================
  // A read counts from its grant until its last beat.
  logic   [NumRdClients-1:0] done;
  count_t                    total_d;

  assign done = (r_beat && r_i.last) ? r_client : '0;

  always_comb begin
    total_d = total_q;
    if (grant != '0) begin
      total_d = total_d + count_t'(1);
    end
    if (done != '0) begin
      total_d = total_d - count_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      total_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumRdClients; c++) begin
        count_q[c] <= count_q[c] + count_t'(grant[c]) - count_t'(done[c]);
      end
      total_q <= total_d;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  for (genvar c = 0; c < NumRdClients; c++) begin : gen_client_checks
    `FRC_ASSERT_STABLE(ReqStable, rd_req_valid_i[c], rd_req_ready_o[c], rd_req_i[c])
    `FRC_ASSERT(ReqAligned, rd_req_valid_i[c] |-> rd_req_i[c].addr[4:0] == '0)
    `FRC_ASSERT(ReqInPage,
                rd_req_valid_i[c] |-> 14'(rd_req_i[c].addr[frc_pkg::PageBits-1:0]) + (14'(rd_req_i[c].len) + 14'd1) * 14'(AxiBeatBytes) <= 14'(frc_pkg::PageBytes))
    `FRC_ASSERT(ReqTagRange, rd_req_valid_i[c] && c != 32'(FRC_RD_CACHE) |-> !rd_req_i[c].tag[4])
    `FRC_ASSERT(GrantBelowLimit, grant[c] |-> count_q[c] < limit_i[c])
    `FRC_ASSERT(CountBound, count_q[c] <= count_t'(MaxReadsOut))
    `FRC_COVER(ClientAtLimit, rd_req_valid_i[c] && count_q[c] >= limit_i[c])
  end

  `FRC_ASSERT(TotalBound, total_q <= count_t'(MaxReadsOut))
  `FRC_ASSERT(TotalSum, 32'(total_q) == 32'(count_q[0]) + 32'(count_q[1]) + 32'(count_q[2]))
  `FRC_ASSERT(NoGrantWhenStopped, stop_i |-> grant == '0)
  `FRC_ASSERT(CoarseAfterWrite, grant[FRC_RD_COARSE] |-> !table_match)
  `FRC_ASSERT(CacheHeldForRescue, grant[FRC_RD_CACHE] |-> !cache_held)
  `FRC_ASSERT_STABLE(ArStable, ar_valid_o, ar_ready_i, ar_o)

  `FRC_COVER(ReadsAtLimit, total_q == count_t'(MaxReadsOut))
  `FRC_COVER(CoarseWaitsForWrite,
             rd_req_valid_i[FRC_RD_COARSE] && coarse_checked_q && coarse_hazard_q)
  `FRC_COVER(StoppedWithRequest, stop_i && rd_req_valid_i != '0)
  `FRC_COVER(CacheWaitsForRescue, rd_req_valid_i[FRC_RD_CACHE] && cache_held)

`ifdef FRC_ASSERT_ON
  // Interface check on the slave: every R beat belongs to a read whose
  // address handshake is done and whose last beat has not been seen.
  localparam int unsigned NumIds = 1 << AxiIdBits;

  logic [NumIds-1:0][CountBits-1:0] id_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_count_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NumIds; i++) begin
        id_count_q[i] <= id_count_q[i]
            + count_t'(ar_valid_o && ar_ready_i && ar_o.id == AxiIdBits'(i))
            - count_t'(r_beat && r_i.last && r_i.id == AxiIdBits'(i));
      end
    end
  end

  `FRC_ASSERT(RIdOutstanding, r_valid_i |-> id_count_q[r_i.id] != '0)
`endif

endmodule
