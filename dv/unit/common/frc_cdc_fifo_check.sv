// ============================================================================
// frc_cdc_fifo_check.sv : async FIFO driver and scoreboard
// ============================================================================

`include "frc_tb_check.svh"
`include "frc_tb_rand.svh"
`include "frc_cdc_hold.svh"

module frc_cdc_fifo_check #(
    parameter int unsigned Width = 16,
    parameter int unsigned Depth = 8,
    parameter int unsigned Seed = 1,
    // write cycles from the release of both resets until the half is live
    parameter int unsigned LiveCycles = 8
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
  bit                     src_settled = 1'b0;
  bit                     dst_settled = 1'b0;

  logic                   wr_valid = 1'b0;
  logic                   wr_ready;
  logic [      Width-1:0] wr_data = '0;
  logic [$clog2(Depth):0] wr_count;
  logic                   wr_live;
  logic                   rd_valid;
  logic                   rd_ready = 1'b0;
  logic [      Width-1:0] rd_data;
  logic                   rd_live;

  frc_async_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_dut (
      .wr_clk_i  (src_clk_i),
      .wr_rst_ni (src_rst_ni),
      .wr_valid_i(wr_valid),
      .wr_ready_o(wr_ready),
      .wr_data_i (wr_data),
      .wr_count_o(wr_count),
      .wr_live_o (wr_live),
      .rd_clk_i  (dst_clk_i),
      .rd_rst_ni (dst_rst_ni),
      .rd_valid_o(rd_valid),
      .rd_ready_i(rd_ready),
      .rd_data_o (rd_data),
      .rd_live_o (rd_live)
  );

  // ==========================================================================
  // Scoreboard
  // ==========================================================================
  logic [Width-1:0] expected                  [$];
  int               transfers = 0;
  int               full_seen = 0;
  int               flushes = 0;
  int               after_reset_transfers = 0;
  int               window_reads = 0;
  bit               first_after_reset = 1'b0;

  function automatic void flush();
    expected.delete();
    flushes++;
  endfunction

  // ==========================================================================
  // Reset model
  // ==========================================================================
  // Until the read half follows a write reset it may still hand out the
  // entries written before it. A read reset loses them at once.
  `TB_CDC_RESET_MODEL(src_rst_ni, dst_rst_ni, flush)

  // ==========================================================================
  // Outputs across a reset of the other side
  // ==========================================================================
  // Data is compared only while it is valid, because a write may change the
  // word at the read pointer of an empty FIFO.
  logic [$clog2(Depth)+2:0] src_outs;
  logic [Width+1:0] dst_outs;

  assign src_outs = {wr_ready, wr_live, wr_count};
  assign dst_outs = {rd_live, rd_valid, rd_valid ? rd_data : Width'(0)};

  `TB_CDC_HOLD(src_hold, src_clk_i, src_rst_ni, dst_rst_ni, src_outs)
  `TB_CDC_HOLD(dst_hold, dst_clk_i, dst_rst_ni, src_rst_ni, dst_outs)

  // ==========================================================================
  // Write side
  // ==========================================================================
  int since_release = 0;
  int live_wait = 0;
  bit ready_seen = 1'b0;

  always @(posedge src_clk_i) begin
    src_settled <= 1'b1;
    if (src_down) begin
      if (src_settled) begin
        `TB_CHECK(!wr_ready, "wr_ready_o high while the write half is in reset")
        `TB_CHECK(!wr_live, "wr_live_o high while the write half is in reset")
      end
      since_release = 0;
      ready_seen = 1'b0;
      first_after_reset = 1'b1;
      // A write waits across the reset, so the first cycle after it offers one.
      wr_valid <= 1'b1;
    end else begin
      since_release++;
      if (wr_ready) begin
        ready_seen = 1'b1;
      end
      if (since_release == LiveCycles) begin
        `TB_CHECK(ready_seen, $sformatf("wr_ready_o still low %0d cycles after reset", LiveCycles))
      end
      if (since_release >= LiveCycles) begin
        `TB_CHECK(wr_live, $sformatf("wr_live_o low %0d cycles after reset", LiveCycles))
      end
      if (!wr_live) begin
        live_wait = since_release > live_wait ? since_release : live_wait;
      end
      `TB_CHECK(!wr_ready || wr_live, "wr_ready_o high with wr_live_o low")
      // The write-side level lags pops but never misses an entry.
      `TB_CHECK(32'(wr_count) >= expected.size() && 32'(wr_count) <= Depth, $sformatf(
                "wr_count_o %0d with %0d stored", wr_count, expected.size()))
      if (wr_live) begin
        `TB_CHECK(wr_ready == (32'(wr_count) < Depth), "wr_ready_o differs from wr_count_o")
      end
      if (wr_valid && wr_ready) begin
        expected.push_back(wr_data);
        transfers++;
        if (first_after_reset) begin
          after_reset_transfers++;
          first_after_reset = 1'b0;
        end
      end
      if (wr_valid && !wr_ready) begin
        full_seen++;
      end
      if (!wr_valid || wr_ready) begin
        wr_valid <= traffic_i && chance(70);
        wr_data  <= Width'(rnd());
      end
    end

    // Writes made before the half follows a read reset are lost.
    if (src_follows()) begin
      since_release = 0;
      ready_seen = 1'b0;
      first_after_reset = 1'b1;
      expected.delete();
    end
    src_release();
  end

  // ==========================================================================
  // Read side
  // ==========================================================================
  always @(posedge dst_clk_i) begin
    dst_settled <= 1'b1;
    if (dst_down) begin
      if (dst_settled) begin
        `TB_CHECK(!rd_valid, "rd_valid_o high while the read half is in reset")
        `TB_CHECK(!rd_live, "rd_live_o high while the read half is in reset")
      end
    end else if (rd_valid && rd_ready) begin
      if (expected.size() == 0) begin
        `TB_CHECK(1'b0, "entry read that was never written after the last reset")
      end else begin
        `TB_CHECK(rd_data == expected[0], $sformatf("data %h, expected %h", rd_data, expected[0]))
        void'(expected.pop_front());
      end
      if (dst_following) begin
        window_reads++;
      end
    end
    rd_ready <= chance(traffic_i ? 60 : 100);

    if (dst_follows()) begin
      flush();
    end
    dst_release();
  end

  // ==========================================================================
  // End of test
  // ==========================================================================
  task automatic finish();
    `TB_CHECK(expected.size() == 0, $sformatf("%0d entries never delivered", expected.size()))
    `TB_CHECK(transfers > 1000, $sformatf("only %0d transfers", transfers))
    `TB_CHECK(full_seen > 0, "FIFO never filled")
    `TB_CHECK(after_reset_transfers > 4, "too few transfers right after a reset")
    `TB_CDC_HOLD_COVERED(src_hold, dst_hold)
    $display("%m: %0d reads in the window before a follow, longest wait for wr_live_o %0d",
             window_reads, live_wait);
  endtask

endmodule
