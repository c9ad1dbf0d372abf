// ============================================================================
// frc_memport_wr.sv : write clients, AW and W issue, B routing
// ============================================================================

`include "frc_assert.svh"

module frc_memport_wr
  import frc_mem_pkg::*;
#(
    parameter  int unsigned CaptureBeats = 128,
    parameter  int unsigned CoarseBeats  = 64,
    localparam int unsigned PageNumBits  = AxiAddrBits - frc_pkg::PageBits
) (
    input logic clk_i,
    // Assertions sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic [NumWrClients-1:0][3:0] qos_i,

    input  logic         [NumWrClients-1:0] wr_req_valid_i,
    output logic         [NumWrClients-1:0] wr_req_ready_o,
    input  frc_mem_req_t [NumWrClients-1:0] wr_req_i,
    input  logic         [NumWrClients-1:0] wr_data_valid_i,
    output logic         [NumWrClients-1:0] wr_data_ready_o,
    input  frc_wr_data_t [NumWrClients-1:0] wr_data_i,
    output logic         [NumWrClients-1:0] wr_rsp_valid_o,
    output frc_wr_rsp_t                     wr_rsp_o,

    output logic        aw_valid_o,
    input  logic        aw_ready_i,
    output frc_axi_ax_t aw_o,
    output logic        w_valid_o,
    input  logic        w_ready_i,
    output frc_axi_w_t  w_o,
    input  logic        b_valid_i,
    output logic        b_ready_o,
    input  frc_axi_b_t  b_i,

    // coarse writes awaiting their response, by tag
    output logic [  OtherTags-1:0]                  page_valid_o,
    output logic [  OtherTags-1:0][PageNumBits-1:0] page_o,
    output logic                                    page_add_o,
    output logic [PageNumBits-1:0]                  page_add_page_o,

    output logic                    busy_o,
    output logic [NumWrClients-1:0] beat_o
);

  localparam int unsigned MaxWritesOut = 32;
  localparam int unsigned ReqDepth = 4;
  localparam int unsigned OrderDepth = 4;
  localparam int unsigned MaxBeats = CaptureBeats > CoarseBeats ? CaptureBeats : CoarseBeats;
  localparam int unsigned BurstCountBits = $clog2(MaxBeats + 1);
  localparam int unsigned WriteCountBits = $clog2(MaxWritesOut + 1);
  localparam int unsigned OrderCountBits = $clog2(OrderDepth + 1);

  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [2:0] SizeBeat = 3'($clog2(AxiBeatBytes));
  localparam logic [3:0] CacheModifiable = 4'b0011;

  typedef logic [BurstCountBits-1:0] burst_count_t;
  typedef logic [WriteCountBits-1:0] write_count_t;

  typedef struct packed {
    frc_wr_client_e        client;
    logic [AxiLenBits-1:0] len;
  } order_t;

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
  // Coarse page table
  // ==========================================================================
  // One entry per coarse tag, from the request handshake to the response. A
  // coarse request waits while its tag is still in the table.
  logic [OtherTags-1:0]                  page_valid_q;
  logic [OtherTags-1:0][PageNumBits-1:0] page_q;
  logic [OtherTags-1:0]                  page_clear;
  logic [          3:0]                  coarse_tag;
  logic                                  coarse_tag_busy;

  assign coarse_tag      = wr_req_i[FRC_WR_COARSE].tag[3:0];
  assign coarse_tag_busy = page_valid_q[coarse_tag];
  assign page_add_o      = wr_req_valid_i[FRC_WR_COARSE] && wr_req_ready_o[FRC_WR_COARSE];
  assign page_add_page_o = wr_req_i[FRC_WR_COARSE].addr[AxiAddrBits-1:frc_pkg::PageBits];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_valid_q <= '0;
      page_q       <= '0;
    end else begin
      page_valid_q <= page_valid_q & ~page_clear;
      if (page_add_o) begin
        page_valid_q[coarse_tag] <= 1'b1;
        page_q[coarse_tag]       <= page_add_page_o;
      end
    end
  end

  assign page_valid_o = page_valid_q;
  assign page_o       = page_q;

  // ==========================================================================
  // Client buffers
  // ==========================================================================
  logic         [NumWrClients-1:0] req_avail;
  frc_mem_req_t [NumWrClients-1:0] req_head;
  logic         [NumWrClients-1:0] req_empty;
  logic         [NumWrClients-1:0] data_avail;
  frc_wr_data_t [NumWrClients-1:0] data_head;
  logic         [NumWrClients-1:0] data_empty;
  logic         [NumWrClients-1:0] data_pop;
  burst_count_t [NumWrClients-1:0] bursts_q;
  logic         [NumWrClients-1:0] grant;

  for (genvar c = 0; c < NumWrClients; c++) begin : gen_client
    localparam int unsigned Beats = (c == FRC_WR_CAPTURE) ? CaptureBeats : CoarseBeats;
    localparam int unsigned ReqCountBits = $clog2(ReqDepth + 1);
    localparam int unsigned DataCountBits = $clog2(Beats + 1);

    logic                     req_space;
    logic                     req_push;
    logic [ ReqCountBits-1:0] req_count;
    logic                     data_space;
    logic                     data_push;
    logic [DataCountBits-1:0] data_count;
    logic                     tag_busy;

    assign tag_busy = (c == FRC_WR_COARSE) && coarse_tag_busy;
    assign req_push = wr_req_valid_i[c] && !tag_busy;
    assign wr_req_ready_o[c] = req_space && !tag_busy;

    frc_fifo #(
        .Width($bits(frc_mem_req_t)),
        .Depth(ReqDepth)
    ) u_req_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (req_push),
        .in_ready_o (req_space),
        .in_data_i  (wr_req_i[c]),
        .out_valid_o(req_avail[c]),
        .out_ready_i(grant[c]),
        .out_data_o (req_head[c]),
        .count_o    (req_count)
    );

    assign req_empty[c] = req_count == '0;
    assign data_push = wr_data_valid_i[c];
    assign wr_data_ready_o[c] = data_space;

    frc_fifo #(
        .Width($bits(frc_wr_data_t)),
        .Depth(Beats)
    ) u_data_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (data_push),
        .in_ready_o (data_space),
        .in_data_i  (wr_data_i[c]),
        .out_valid_o(data_avail[c]),
        .out_ready_i(data_pop[c]),
        .out_data_o (data_head[c]),
        .count_o    (data_count)
    );

    assign data_empty[c] = data_count == '0;

    // Complete bursts in the data buffer whose address is not yet issued
    logic burst_in;

    assign burst_in = wr_data_valid_i[c] && wr_data_ready_o[c] && wr_data_i[c].last;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bursts_q[c] <= '0;
      end else begin
        bursts_q[c] <= bursts_q[c] + burst_count_t'(burst_in) - burst_count_t'(grant[c]);
      end
    end

    `FRC_ASSERT_STABLE(ReqStable, wr_req_valid_i[c], wr_req_ready_o[c], wr_req_i[c])
    `FRC_ASSERT_STABLE(DataStable, wr_data_valid_i[c], wr_data_ready_o[c], wr_data_i[c])
    `FRC_ASSERT(ReqAligned, wr_req_valid_i[c] |-> wr_req_i[c].addr[4:0] == '0)
    `FRC_ASSERT(ReqInPage,
                wr_req_valid_i[c] |-> 14'(wr_req_i[c].addr[frc_pkg::PageBits-1:0]) + (14'(wr_req_i[c].len) + 14'd1) * 14'(AxiBeatBytes) <= 14'(frc_pkg::PageBytes))
    `FRC_ASSERT(ReqFitsBuffer, wr_req_valid_i[c] |-> 32'(wr_req_i[c].len) < Beats)
    `FRC_ASSERT(ReqTagRange, wr_req_valid_i[c] |-> !wr_req_i[c].tag[4])
    `FRC_ASSERT(BurstsBound, 32'(bursts_q[c]) <= Beats)
  end

  // ==========================================================================
  // Arbitration
  // ==========================================================================
  // A burst is offered only once all its beats are buffered. STOP is not
  // applied here, because every burst in the port must drain for IDLE.
  logic                              aw_valid_q;
  logic                              aw_slot_free;
  logic                              order_space;
  logic                              order_avail;
  order_t                            order_head;
  logic         [OrderCountBits-1:0] order_count;
  write_count_t                      writes_q;
  logic         [  NumWrClients-1:0] eligible;

  assign aw_slot_free = !aw_valid_q || aw_ready_i;

  always_comb begin
    for (int unsigned c = 0; c < NumWrClients; c++) begin
      eligible[c] = req_avail[c] && bursts_q[c] != '0 && live_q && aw_slot_free &&
          order_space && writes_q < write_count_t'(MaxWritesOut);
    end
  end

  frc_memport_arb #(
      .NumClients(NumWrClients),
      .QosBits   (4)
  ) u_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(1'b1),
      .req_i   (eligible),
      .qos_i   (qos_i),
      .grant_o (grant)
  );

  // ==========================================================================
  // AW register
  // ==========================================================================
  frc_axi_ax_t aw_d;
  frc_axi_ax_t aw_q;
  order_t      order_in;

  always_comb begin
    aw_d       = aw_q;
    aw_d.size  = SizeBeat;
    aw_d.burst = BurstIncr;
    aw_d.lock  = 1'b0;
    aw_d.cache = CacheModifiable;
    aw_d.prot  = 3'b000;
    order_in   = '0;
    for (int unsigned c = 0; c < NumWrClients; c++) begin
      if (grant[c]) begin
        aw_d.id         = {2'(c), req_head[c].tag[3:0]};
        aw_d.addr       = req_head[c].addr;
        aw_d.len        = req_head[c].len;
        aw_d.qos        = qos_i[c];
        order_in.client = frc_wr_client_e'(c);
        order_in.len    = req_head[c].len;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_q       <= '0;
    end else begin
      if (grant != '0) begin
        aw_valid_q <= 1'b1;
        aw_q       <= aw_d;
      end else if (aw_ready_i) begin
        aw_valid_q <= 1'b0;
      end
    end
  end

  assign aw_valid_o = aw_valid_q;
  assign aw_o       = aw_q;

  // ==========================================================================
  // Write order
  // ==========================================================================
  // Bursts enter in grant order. The youngest entry may still sit in the AW
  // register, and its beats wait for its address handshake.
  logic order_pop;

  frc_fifo #(
      .Width($bits(order_t)),
      .Depth(OrderDepth)
  ) u_order_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (grant != '0),
      .in_ready_o (order_space),
      .in_data_i  (order_in),
      .out_valid_o(order_avail),
      .out_ready_i(order_pop),
      .out_data_o (order_head),
      .count_o    (order_count)
  );

  // ==========================================================================
  // W register
  // ==========================================================================
  logic                            w_valid_q;
  frc_axi_w_t                      w_q;
  frc_wr_client_e                  w_client_q;
  logic           [AxiLenBits-1:0] beat_q;
  logic                            w_slot_free;
  logic                            w_sendable;
  logic                            w_load;
  logic                            w_last;

  assign w_slot_free = !w_valid_q || w_ready_i;
  assign w_sendable  = order_avail && (order_count > OrderCountBits'(aw_valid_q));
  assign w_load      = w_slot_free && w_sendable && data_avail[order_head.client];
  assign w_last      = beat_q == order_head.len;
  assign order_pop   = w_load && w_last;

  always_comb begin
    data_pop = '0;
    data_pop[order_head.client] = w_load;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q  <= 1'b0;
      w_q        <= '0;
      w_client_q <= FRC_WR_CAPTURE;
      beat_q     <= '0;
    end else begin
      if (w_load) begin
        w_valid_q  <= 1'b1;
        w_q.data   <= data_head[order_head.client].data;
        w_q.strb   <= data_head[order_head.client].strb;
        w_q.last   <= w_last;
        w_client_q <= order_head.client;
        beat_q     <= w_last ? '0 : beat_q + AxiLenBits'(1);
      end else if (w_ready_i) begin
        w_valid_q <= 1'b0;
      end
    end
  end

  assign w_valid_o = w_valid_q;
  assign w_o       = w_q;

  // ==========================================================================
  // B routing
  // ==========================================================================
  logic                              b_take;
  frc_wr_client_e                    b_client;
  logic           [NumWrClients-1:0] rsp_valid_q;
  frc_wr_rsp_t                       rsp_q;
  logic           [NumWrClients-1:0] w_beat_q;

  assign b_ready_o = live_q;
  assign b_take    = b_valid_i && b_ready_o;
  assign b_client  = frc_wr_client_e'(b_i.id[4]);

  always_comb begin
    page_clear = '0;
    if (b_take && b_client == FRC_WR_COARSE) begin
      page_clear[b_i.id[3:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= '0;
      rsp_q       <= '0;
      writes_q    <= '0;
      w_beat_q    <= '0;
    end else begin
      rsp_valid_q <= '0;
      if (b_take) begin
        rsp_valid_q[b_client] <= 1'b1;
        rsp_q.tag             <= {1'b0, b_i.id[3:0]};
        rsp_q.resp            <= b_i.resp;
      end
      writes_q <= writes_q + write_count_t'(grant != '0) - write_count_t'(b_take);
      w_beat_q <= '0;
      if (w_valid_o && w_ready_i) begin
        w_beat_q[w_client_q] <= 1'b1;
      end
    end
  end

  assign wr_rsp_valid_o = rsp_valid_q;
  assign wr_rsp_o = rsp_q;
  assign beat_o = w_beat_q;

  assign busy_o = !(&req_empty) || !(&data_empty) || aw_valid_q || order_count != '0 ||
      w_valid_q || writes_q != '0 || rsp_valid_q != '0;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `FRC_ASSERT_STABLE(AwStable, aw_valid_o, aw_ready_i, aw_o)
  `FRC_ASSERT_STABLE(WStable, w_valid_o, w_ready_i, w_o)
  `FRC_ASSERT(WritesBound, writes_q <= write_count_t'(MaxWritesOut))
  `FRC_ASSERT(BufferedBeat, w_sendable && w_slot_free |-> data_avail[order_head.client])
  `FRC_ASSERT(LastMatchesLen, w_load |-> data_head[order_head.client].last == w_last)

`ifdef FRC_ASSERT_ON
  // Interface and ordering checks kept apart from the datapath: every W beat
  // follows a completed AW handshake, and every B matches an outstanding AW.
  localparam int unsigned NumIds = 1 << AxiIdBits;

  logic [      NumIds-1:0][WriteCountBits-1:0] id_count_q;
  logic [WriteCountBits:0]                     aw_done_q;
  logic [WriteCountBits:0]                     w_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_count_q <= '0;
      aw_done_q  <= '0;
      w_done_q   <= '0;
    end else begin
      for (int unsigned i = 0; i < NumIds; i++) begin
        id_count_q[i] <= id_count_q[i]
            + write_count_t'(aw_valid_o && aw_ready_i && aw_o.id == AxiIdBits'(i))
            - write_count_t'(b_take && b_i.id == AxiIdBits'(i));
      end
      aw_done_q <= aw_done_q + (WriteCountBits + 1)'(aw_valid_o && aw_ready_i);
      w_done_q  <= w_done_q + (WriteCountBits + 1)'(w_valid_o && w_ready_i && w_o.last);
    end
  end

  `FRC_ASSERT(WAfterAw, w_valid_o |-> aw_done_q != w_done_q)
  `FRC_ASSERT(BIdOutstanding, b_valid_i |-> id_count_q[b_i.id] != '0)
`endif

endmodule
