// ============================================================================
// frc_reqack_sync.sv : four-phase request/acknowledge data bundle
// ============================================================================

`include "frc_assert.svh"

module frc_reqack_sync #(
    parameter int unsigned Width = 1
) (
    input  logic             src_clk_i,
    input  logic             src_rst_ni,
    input  logic             src_valid_i,
    output logic             src_ready_o,
    input  logic [Width-1:0] src_data_i,

    input  logic             dst_clk_i,
    input  logic             dst_rst_ni,
    output logic             dst_valid_o,
    output logic [Width-1:0] dst_data_o
);

  // ==========================================================================
  // Joint reset
  // ==========================================================================
  // The request, the held word and the acknowledge hold while their half is
  // in reset and are emptied only by the clears. Both nets are sampled by
  // the assertions too.
  /* verilator lint_off SYNCASYNCNET */
  logic src_rst_n;
  logic dst_rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic src_clear;
  logic dst_clear;

  frc_joint_reset u_joint_rst (
      .src_clk_i  (src_clk_i),
      .src_rst_ni (src_rst_ni),
      .src_rst_no (src_rst_n),
      .src_clear_o(src_clear),
      .dst_clk_i  (dst_clk_i),
      .dst_rst_ni (dst_rst_ni),
      .dst_rst_no (dst_rst_n),
      .dst_clear_o(dst_clear)
  );

  // ==========================================================================
  // Source
  // ==========================================================================
  logic             src_live_q;
  logic             src_req_q;
  logic [Width-1:0] src_data_q;
  logic             src_ack;
  logic             dst_ack_q;
  logic             src_take;

  assign src_ready_o = src_live_q && !src_req_q && !src_ack;
  assign src_take    = src_valid_i && src_ready_o;

  always_ff @(posedge src_clk_i or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_live_q <= 1'b0;
    end else begin
      src_live_q <= 1'b1;
    end
  end

  always_ff @(posedge src_clk_i) begin
    if (src_clear) begin
      src_req_q  <= 1'b0;
      src_data_q <= '0;
    end else if (src_take) begin
      src_req_q  <= 1'b1;
      src_data_q <= src_data_i;
    end else if (src_ack) begin
      src_req_q <= 1'b0;
    end
  end

  frc_sync_2ff u_ack_sync (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_n),
      .d_i   (dst_ack_q),
      .q_o   (src_ack)
  );

  // ==========================================================================
  // Destination
  // ==========================================================================
  // src_data_q is held from before the request rises until the acknowledge
  // returns, so it is captured here without its own synchronizer.
  logic             dst_live_q;
  logic             dst_req;
  logic             dst_valid_q;
  logic [Width-1:0] dst_data_q;

  frc_sync_2ff u_req_sync (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_n),
      .d_i   (src_req_q),
      .q_o   (dst_req)
  );

  logic dst_take;

  assign dst_take = dst_live_q && dst_req && !dst_ack_q;

  always_ff @(posedge dst_clk_i or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_live_q  <= 1'b0;
      dst_valid_q <= 1'b0;
      dst_data_q  <= '0;
    end else begin
      dst_live_q  <= 1'b1;
      dst_valid_q <= dst_take;
      if (dst_take) begin
        dst_data_q <= src_data_q;
      end
    end
  end

  always_ff @(posedge dst_clk_i) begin
    if (dst_clear) begin
      dst_ack_q <= 1'b0;
    end else if (dst_live_q) begin
      dst_ack_q <= dst_req;
    end
  end

  assign dst_valid_o = dst_valid_q;
  assign dst_data_o  = dst_data_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `FRC_ASSERT_STABLE_CLK(SrcStable, src_valid_i, src_ready_o, src_data_i, src_clk_i, src_live_q)
  `FRC_ASSERT_CLK(ReqHeld, src_req_q && !src_ack |=> src_req_q, src_clk_i, src_rst_n)
  `FRC_ASSERT_CLK(DataHeld, src_req_q |=> $stable(src_data_q), src_clk_i, src_rst_n)
  `FRC_ASSERT_CLK(DstValidSingle, dst_valid_o |=> !dst_valid_o, dst_clk_i, dst_rst_n)
  `FRC_COVER_CLK(Transfer, src_take, src_clk_i, src_rst_n)

endmodule
