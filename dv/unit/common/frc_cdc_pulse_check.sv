// ============================================================================
// frc_cdc_pulse_check.sv : pulse synchronizer driver and checker
// ============================================================================

`include "frc_tb_check.svh"
`include "frc_tb_rand.svh"
`include "frc_cdc_hold.svh"

module frc_cdc_pulse_check #(
    parameter int unsigned Seed = 1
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
  bit   src_settled = 1'b0;
  bit   dst_settled = 1'b0;

  logic want = 1'b0;
  logic src_pulse;
  logic src_busy;
  logic dst_pulse;

  // A sender raises its pulse only when the crossing is not busy.
  assign src_pulse = want && !src_busy;

  frc_pulse_sync u_dut (
      .src_clk_i  (src_clk_i),
      .src_rst_ni (src_rst_ni),
      .src_pulse_i(src_pulse),
      .src_busy_o (src_busy),
      .dst_clk_i  (dst_clk_i),
      .dst_rst_ni (dst_rst_ni),
      .dst_pulse_o(dst_pulse)
  );

  // ==========================================================================
  // Model
  // ==========================================================================
  // At most one pulse is in flight. A reset of either side may drop it.
  bit in_flight = 1'b0;
  int flight_cycles = 0;
  int sent = 0;
  int received = 0;
  int dropped = 0;
  int window_received = 0;
  int after_reset_sent = 0;
  bit first_after_reset = 1'b0;

  task automatic drop();
    if (in_flight) begin
      dropped++;
    end
    in_flight = 1'b0;
  endtask

  // A pulse in flight can still arrive until the destination half is down.
  `TB_CDC_RESET_MODEL(src_rst_ni, dst_rst_ni, drop)

  // ==========================================================================
  // Outputs across a reset of the other side
  // ==========================================================================
  `TB_CDC_HOLD(src_hold, src_clk_i, src_rst_ni, dst_rst_ni, src_busy)
  `TB_CDC_HOLD(dst_hold, dst_clk_i, dst_rst_ni, src_rst_ni, dst_pulse)

  // ==========================================================================
  // Source and destination
  // ==========================================================================
  always @(posedge src_clk_i) begin
    src_settled <= 1'b1;
    if (src_down) begin
      if (src_settled) begin
        `TB_CHECK(src_busy, "src_busy_o low while the source half is in reset")
      end
      first_after_reset = 1'b1;
      want <= 1'b1;
    end else begin
      if (src_pulse) begin
        `TB_CHECK(!in_flight, "pulse accepted while the previous one is in flight")
        in_flight = 1'b1;
        flight_cycles = 0;
        sent++;
        if (first_after_reset) begin
          after_reset_sent++;
          first_after_reset = 1'b0;
        end
        want <= 1'b0;
      end else if (!want) begin
        want <= traffic_i && chance(30);
      end
    end

    // A pulse sent before the half follows a destination reset is lost.
    if (src_follows()) begin
      first_after_reset = 1'b1;
      drop();
    end
    src_release();
  end

  always @(posedge dst_clk_i) begin
    dst_settled <= 1'b1;
    if (dst_down) begin
      if (dst_settled) begin
        `TB_CHECK(!dst_pulse, "dst_pulse_o while the destination half is in reset")
      end
    end else begin
      if (dst_pulse) begin
        `TB_CHECK(in_flight, "pulse at the destination that was never sent")
        in_flight = 1'b0;
        received++;
        if (dst_following) begin
          window_received++;
        end
      end else if (in_flight) begin
        flight_cycles++;
        `TB_CHECK(flight_cycles < 6, "pulse not delivered within five destination cycles")
      end
    end

    if (dst_follows()) begin
      drop();
    end
    dst_release();
  end

  task automatic finish();
    `TB_CHECK(!in_flight, "pulse still in flight at the end")
    `TB_CHECK(sent == received + dropped, $sformatf("sent %0d, received %0d, dropped %0d", sent,
                                                    received, dropped))
    `TB_CHECK(sent > 200, $sformatf("only %0d pulses", sent))
    `TB_CHECK(after_reset_sent > 4, "too few pulses right after a reset")
    `TB_CDC_HOLD_COVERED(src_hold, dst_hold)
    $display("%m: %0d pulses arrived in the window before a follow", window_received);
  endtask

endmodule
