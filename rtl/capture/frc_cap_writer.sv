// ============================================================================
// frc_cap_writer.sv : capture write client, tags and responses
// ============================================================================

`include "frc_assert.svh"

module frc_cap_writer
  import frc_pkg::*;
  import frc_mem_pkg::*;
  import frc_cap_pkg::*;
#(
    parameter int unsigned NumSources = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // burst sources, the highest index wins
    input  logic           [NumSources-1:0] req_valid_i,
    output logic           [NumSources-1:0] req_ready_o,
    input  frc_cap_burst_t [NumSources-1:0] req_i,
    input  logic           [NumSources-1:0] data_valid_i,
    output logic           [NumSources-1:0] data_ready_o,
    input  frc_cap_wbeat_t [NumSources-1:0] data_i,

    // bookkeeping
    output frc_cap_slot_ev_t grant_o,
    output frc_cap_rsp_ev_t  rsp_o,

    // memory port client
    output logic         wr_req_valid_o,
    input  logic         wr_req_ready_i,
    output frc_mem_req_t wr_req_o,
    output logic         wr_data_valid_o,
    input  logic         wr_data_ready_i,
    output frc_wr_data_t wr_data_o,
    input  logic         wr_rsp_valid_i,
    input  frc_wr_rsp_t  wr_rsp_i
);

  localparam int unsigned SourceBits = NumSources > 1 ? $clog2(NumSources) : 1;
  localparam int unsigned OrderDepth = 4;

  typedef logic [SourceBits-1:0] source_t;

  // ==========================================================================
  // Tags
  // ==========================================================================
  // Each tag carries one burst at a time, so a response names its burst.
  logic          [CapTags-1:0] free_q;
  frc_cap_slot_t [CapTags-1:0] tag_slot_q;
  logic                        any_free;
  frc_cap_tag_t                pick;

  assign any_free = free_q != '0;

  always_comb begin
    pick = '0;
    for (int i = CapTags - 1; i >= 0; i--) begin
      if (free_q[i]) begin
        pick = frc_cap_tag_t'(i);
      end
    end
  end

  // ==========================================================================
  // Grant
  // ==========================================================================
  // Bursts are granted whole, in a fixed priority, and their data follows
  // in grant order.
  logic         req_room;
  logic         order_room;
  logic         can_grant;
  logic         granted;
  source_t      winner;
  frc_mem_req_t req_in;

  always_comb begin
    winner = '0;
    for (int unsigned s = 0; s < NumSources; s++) begin
      if (req_valid_i[s]) begin
        winner = source_t'(s);
      end
    end
  end

  assign can_grant = any_free && req_room && order_room;
  assign granted   = can_grant && req_valid_i != '0;

  always_comb begin
    req_ready_o = '0;
    if (granted) begin
      req_ready_o[winner] = 1'b1;
    end
  end

  assign req_in.addr = req_i[winner].addr;
  assign req_in.len = req_i[winner].len;
  assign req_in.tag = frc_tag_t'(pick);

  assign grant_o.valid = granted;
  assign grant_o.slot = req_i[winner].slot;

  frc_fifo #(
      .Width($bits(frc_mem_req_t)),
      .Depth(2)
  ) u_req (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (granted),
      .in_ready_o (req_room),
      .in_data_i  (req_in),
      .out_valid_o(wr_req_valid_o),
      .out_ready_i(wr_req_ready_i),
      .out_data_o (wr_req_o),
      /* verilator lint_off PINCONNECTEMPTY */
      // Ready alone paces the grants.
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ==========================================================================
  // Data in grant order
  // ==========================================================================
  logic           order_valid;
  source_t        order_head;
  logic           data_room;
  logic           data_push;
  frc_cap_wbeat_t data_in;
  frc_cap_wbeat_t data_out;

  frc_fifo #(
      .Width(SourceBits),
      .Depth(OrderDepth)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (granted),
      .in_ready_o (order_room),
      .in_data_i  (winner),
      .out_valid_o(order_valid),
      .out_ready_i(data_push && data_in.last),
      .out_data_o (order_head),
      /* verilator lint_off PINCONNECTEMPTY */
      // Ready alone paces the grants.
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign data_in   = data_i[order_head];
  assign data_push = order_valid && data_valid_i[order_head] && data_room;

  always_comb begin
    data_ready_o = '0;
    if (order_valid && data_room) begin
      data_ready_o[order_head] = 1'b1;
    end
  end

  frc_fifo #(
      .Width($bits(frc_cap_wbeat_t)),
      .Depth(2)
  ) u_data (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (data_push),
      .in_ready_o (data_room),
      .in_data_i  (data_in),
      .out_valid_o(wr_data_valid_o),
      .out_ready_i(wr_data_ready_i),
      .out_data_o (data_out),
      /* verilator lint_off PINCONNECTEMPTY */
      // Ready alone paces the beats.
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign wr_data_o.data = data_out.data;
  assign wr_data_o.strb = '1;
  assign wr_data_o.last = data_out.last;

  // ==========================================================================
  // Responses
  // ==========================================================================
  // The response reaches the frame unit one cycle late. The path from the
  // memory port's response register through the drop count to the event
  // counters does not fit one cycle at 400 MHz.
  frc_cap_tag_t    rsp_tag;
  frc_cap_rsp_ev_t rsp_q;

  assign rsp_tag = frc_cap_tag_t'(wr_rsp_i.tag);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q.valid <= wr_rsp_valid_i;
      rsp_q.slot  <= tag_slot_q[rsp_tag];
      rsp_q.error <= wr_rsp_i.resp == FRC_RESP_SLVERR || wr_rsp_i.resp == FRC_RESP_DECERR;
    end
  end

  assign rsp_o = rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q     <= '1;
      tag_slot_q <= '0;
    end else begin
      if (granted) begin
        free_q[pick]     <= 1'b0;
        tag_slot_q[pick] <= req_i[winner].slot;
      end
      if (wr_rsp_valid_i) begin
        free_q[rsp_tag] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  int unsigned burst_end;

  assign burst_end = 32'(wr_req_o.addr[PageBits-1:0]) + (32'(wr_req_o.len) + 1) * AxiBeatBytes;

  `FRC_ASSERT(ResponseBusyTag,
              wr_rsp_valid_i |-> !free_q[rsp_tag] && wr_rsp_i.tag < frc_tag_t'(CapTags))
  `FRC_ASSERT(GrantFreeTag, granted |-> free_q[pick])
  `FRC_ASSERT(GrantQueueRoom, granted |-> req_room && order_room)
  `FRC_ASSERT(DataQueueRoom, data_push |-> data_room)
  `FRC_ASSERT(DataFollowsGrant,
              data_valid_i[order_head] && data_ready_o[order_head] |-> order_valid)
  `FRC_ASSERT_STABLE(ReqStable, wr_req_valid_o, wr_req_ready_i, wr_req_o)
  `FRC_ASSERT_STABLE(DataStable, wr_data_valid_o, wr_data_ready_i, wr_data_o)
  `FRC_ASSERT(FullBeats, wr_data_valid_o |-> wr_data_o.strb == '1)
  `FRC_ASSERT(BurstInPage, wr_req_valid_o |-> burst_end <= PageBytes)
  `FRC_COVER(TagsExhausted, req_valid_i != '0 && !any_free)
  `FRC_COVER(BothRequest, req_valid_i == '1)

endmodule
