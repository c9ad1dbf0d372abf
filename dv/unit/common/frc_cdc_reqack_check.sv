// ============================================================================
// frc_cdc_reqack_check.sv : request/acknowledge bundle driver and checker
// ============================================================================

`include "frc_tb_check.svh"
`include "frc_tb_rand.svh"
`include "frc_cdc_hold.svh"

module frc_cdc_reqack_check #(
    parameter int unsigned Width = 24,
    parameter int unsigned Seed  = 1
) (
    input logic src_clk_i,
    input logic src_rst_ni,
    input logic dst_clk_i,
    input logic dst_rst_ni,
    input logic traffic_i
);

  int passes = 0;
  int fails = 0;
  int unsigned rng_state = Seed;
  `TB_RAND_FUNCTIONS

  // Flops start from random values and an async reset that is low from time
  // zero only takes hold at the first clock edge, so reset-time checks wait
  // for one edge.
  bit               src_settled = 1'b0;
  bit               dst_settled = 1'b0;

  logic             src_valid = 1'b0;
  logic             src_ready;
  logic [Width-1:0] src_data = '0;
  logic             dst_valid;
  logic [Width-1:0] dst_data;

  frc_reqack_sync #(
      .Width(Width)
  ) u_dut (
      .src_clk_i  (src_clk_i),
      .src_rst_ni (src_rst_ni),
      .src_valid_i(src_valid),
      .src_ready_o(src_ready),
      .src_data_i (src_data),
      .dst_clk_i  (dst_clk_i),
      .dst_rst_ni (dst_rst_ni),
      .dst_valid_o(dst_valid),
      .dst_data_o (dst_data)
  );

  // ==========================================================================
  // Model
  // ==========================================================================
  logic [Width-1:0] expected                  [$];
  logic [Width-1:0] held = '0;
  int               flight_cycles = 0;
  int               transfers = 0;
  int               window_transfers = 0;
  int               after_reset_transfers = 0;
  bit               first_after_reset = 1'b0;

  function automatic void flush();
    expected.delete();
    held = '0;
  endfunction

  // A word in flight can still arrive until the destination half is down,
  // and its word returns to zero then.
  `TB_CDC_RESET_MODEL(src_rst_ni, dst_rst_ni, flush)

  // ==========================================================================
  // Outputs across a reset of the other side
  // ==========================================================================
  logic [Width:0] dst_outs;

  assign dst_outs = {dst_valid, dst_data};

  `TB_CDC_HOLD(src_hold, src_clk_i, src_rst_ni, dst_rst_ni, src_ready)
  `TB_CDC_HOLD(dst_hold, dst_clk_i, dst_rst_ni, src_rst_ni, dst_outs)

  // ==========================================================================
  // Source and destination
  // ==========================================================================
  always @(posedge src_clk_i) begin
    src_settled <= 1'b1;
    if (src_down) begin
      if (src_settled) begin
        `TB_CHECK(!src_ready, "src_ready_o high while the source half is in reset")
      end
      first_after_reset = 1'b1;
      if (!src_valid) begin
        src_valid <= 1'b1;
        src_data  <= Width'(rnd());
      end
    end else begin
      if (src_valid && src_ready) begin
        expected.push_back(src_data);
        `TB_CHECK(expected.size() == 1, "second transfer accepted before the first arrived")
        flight_cycles = 0;
        if (first_after_reset) begin
          after_reset_transfers++;
          first_after_reset = 1'b0;
        end
      end
      if (!src_valid || src_ready) begin
        src_valid <= traffic_i && chance(50);
        src_data  <= Width'(rnd());
      end
    end

    // A word taken before the half follows a destination reset is lost.
    if (src_follows()) begin
      first_after_reset = 1'b1;
      expected.delete();
    end
    src_release();
  end

  always @(posedge dst_clk_i) begin
    dst_settled <= 1'b1;
    if (dst_down) begin
      if (dst_settled) begin
        `TB_CHECK(!dst_valid, "dst_valid_o while the destination half is in reset")
      end
    end else if (dst_valid) begin
      if (expected.size() == 0) begin
        `TB_CHECK(1'b0, "transfer at the destination that was never sent")
      end else begin
        `TB_CHECK(dst_data == expected[0], $sformatf("data %h, expected %h", dst_data, expected[0]))
        held = expected.pop_front();
        transfers++;
        if (dst_following) begin
          window_transfers++;
        end
      end
    end else begin
      `TB_CHECK(dst_data == held, "dst_data_o changed between transfers")
      if (expected.size() != 0) begin
        flight_cycles++;
        `TB_CHECK(flight_cycles < 8, "transfer not delivered within seven destination cycles")
      end
    end

    if (dst_follows()) begin
      flush();
    end
    dst_release();
  end

  task automatic finish();
    `TB_CHECK(expected.size() == 0, "transfer still in flight at the end")
    `TB_CHECK(transfers > 200, $sformatf("only %0d transfers", transfers))
    `TB_CHECK(after_reset_transfers > 4, "too few transfers right after a reset")
    `TB_CDC_HOLD_COVERED(src_hold, dst_hold)
    $display("%m: %0d transfers arrived in the window before a follow", window_transfers);
  endtask

endmodule
