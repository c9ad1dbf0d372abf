// ============================================================================
// frc_cdc_tb.sv : crossing wrappers across two unrelated clocks
// ============================================================================

`include "frc_tb_check.svh"
`include "frc_tb_rand.svh"

module frc_cdc_tb;

  int passes = 0;
  int fails = 0;
  int unsigned rng_state = 32'h2545_F491;
  `TB_RAND_FUNCTIONS

  // ==========================================================================
  // Clocks and resets
  // ==========================================================================
  // 270 MHz and 189 MHz, with no common edge over the run
  logic clk_a = 1'b0;
  logic clk_b = 1'b0;
  logic rst_a_raw_n = 1'b1;
  logic rst_b_raw_n = 1'b1;
  logic rst_a_n;
  logic rst_b_n;
  logic traffic = 1'b0;

  localparam realtime PeriodA = 3.702;
  localparam realtime PeriodB = 5.294;

  // A half takes transfers again within seven cycles of each clock after
  // both resets are released, counted here in cycles of the write clock.
  localparam int unsigned LiveA = 8 + int'($ceil(7.0 * PeriodB / PeriodA));
  localparam int unsigned LiveB = 8 + int'($ceil(7.0 * PeriodA / PeriodB));

  always #(PeriodA / 2) clk_a = ~clk_a;
  always #(PeriodB / 2) clk_b = ~clk_b;

  frc_reset_sync u_rst_a (
      .clk_i (clk_a),
      .rst_ni(rst_a_raw_n),
      .rst_no(rst_a_n)
  );

  frc_reset_sync u_rst_b (
      .clk_i (clk_b),
      .rst_ni(rst_b_raw_n),
      .rst_no(rst_b_n)
  );

  // ==========================================================================
  // Units under test, both directions
  // ==========================================================================
  frc_cdc_fifo_check #(
      .Width(16),
      .Depth(8),
      .Seed(11),
      .LiveCycles(LiveA)
  ) u_fifo_ab (
      .src_clk_i (clk_a),
      .src_rst_ni(rst_a_n),
      .dst_clk_i (clk_b),
      .dst_rst_ni(rst_b_n),
      .traffic_i (traffic)
  );

  frc_cdc_fifo_check #(
      .Width(9),
      .Depth(16),
      .Seed(12),
      .LiveCycles(LiveB)
  ) u_fifo_ba (
      .src_clk_i (clk_b),
      .src_rst_ni(rst_b_n),
      .dst_clk_i (clk_a),
      .dst_rst_ni(rst_a_n),
      .traffic_i (traffic)
  );

  frc_cdc_pulse_check #(
      .Seed(13)
  ) u_pulse_ab (
      .src_clk_i (clk_a),
      .src_rst_ni(rst_a_n),
      .dst_clk_i (clk_b),
      .dst_rst_ni(rst_b_n),
      .traffic_i (traffic)
  );

  frc_cdc_pulse_check #(
      .Seed(14)
  ) u_pulse_ba (
      .src_clk_i (clk_b),
      .src_rst_ni(rst_b_n),
      .dst_clk_i (clk_a),
      .dst_rst_ni(rst_a_n),
      .traffic_i (traffic)
  );

  frc_cdc_reqack_check #(
      .Width(24),
      .Seed (15)
  ) u_reqack_ab (
      .src_clk_i (clk_a),
      .src_rst_ni(rst_a_n),
      .dst_clk_i (clk_b),
      .dst_rst_ni(rst_b_n),
      .traffic_i (traffic)
  );

  frc_cdc_reqack_check #(
      .Width(7),
      .Seed (16)
  ) u_reqack_ba (
      .src_clk_i (clk_b),
      .src_rst_ni(rst_b_n),
      .dst_clk_i (clk_a),
      .dst_rst_ni(rst_a_n),
      .traffic_i (traffic)
  );

  // ==========================================================================
  // Reset synchronizer
  // ==========================================================================
  // rst_no falls with rst_ni and rises on the second clk_a edge after it.
  int a_edges_since_release = 0;

  always @(negedge rst_a_raw_n) begin
    #0.01;
    `TB_CHECK(!rst_a_n, "reset synchronizer did not assert at once")
  end

  always @(posedge clk_a) begin
    a_edges_since_release = rst_a_raw_n ? a_edges_since_release + 1 : 0;
    #0.01;
    `TB_CHECK(rst_a_n == (rst_a_raw_n && a_edges_since_release >= 2), $sformatf(
              "reset synchronizer output %b after %0d edges", rst_a_n, a_edges_since_release))
  end

  // ==========================================================================
  // Level synchronizer
  // ==========================================================================
  logic [3:0] level_in = '0;
  logic [3:0] level_out;
  logic [3:0] level_seen[2];

  frc_sync_2ff #(
      .Width     (4),
      .ResetValue(4'hA)
  ) u_level (
      .clk_i (clk_b),
      .rst_ni(rst_b_n),
      .d_i   (level_in),
      .q_o   (level_out)
  );

  always @(posedge clk_a) begin
    level_in <= 4'(rnd());
  end

  // The flops load their reset value on the first edge if the reset had no
  // falling edge at time zero.
  int b_reset_edges = 0;

  always @(posedge clk_b) begin
    if (!rst_b_n) begin
      if (b_reset_edges > 0) begin
        `TB_CHECK(level_out == 4'hA, "level synchronizer reset value")
      end
      b_reset_edges++;
      level_seen[0] = 4'hA;
      level_seen[1] = 4'hA;
    end else begin
      `TB_CHECK(level_out == level_seen[1], "level synchronizer is not two stages")
      level_seen[1] = level_seen[0];
      level_seen[0] = level_in;
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  int resets_a = 0;
  int resets_b = 0;

  task automatic reset_one_side(bit side_a);
    // Assert strictly between two edges of the other clock, at least 0.3 ns
    // from each, hold for a random time, release between edges.
    #(real'(pick(0, 300)) * 0.1);
    if (side_a) begin
      @(posedge clk_b);
      #(0.3 + real'(pick(0, 100)) * 0.01 * (PeriodB - 0.6));
      rst_a_raw_n = 1'b0;
      resets_a++;
    end else begin
      @(posedge clk_a);
      #(0.3 + real'(pick(0, 100)) * 0.01 * (PeriodA - 0.6));
      rst_b_raw_n = 1'b0;
      resets_b++;
    end
    #(real'(pick(2, 120)) * 0.97);
    rst_a_raw_n = 1'b1;
    rst_b_raw_n = 1'b1;
  endtask

  initial begin
    #0.5;
    rst_a_raw_n = 1'b0;
    rst_b_raw_n = 1'b0;
    #40.3;
    rst_a_raw_n = 1'b1;
    #7.9;
    rst_b_raw_n = 1'b1;
    traffic = 1'b1;
    #3000;

    for (int i = 0; i < 40; i++) begin
      reset_one_side(i % 2 == 0);
      #(real'(pick(20, 600)));
    end

    // both at once, then a quiet drain
    #13.1;
    rst_a_raw_n = 1'b0;
    #2.2;
    rst_b_raw_n = 1'b0;
    #30.7;
    rst_b_raw_n = 1'b1;
    #5.3;
    rst_a_raw_n = 1'b1;
    #2000;
    traffic = 1'b0;
    #500;

    u_fifo_ab.finish();
    u_fifo_ba.finish();
    u_pulse_ab.finish();
    u_pulse_ba.finish();
    u_reqack_ab.finish();
    u_reqack_ba.finish();
    `TB_CHECK(resets_a >= 20 && resets_b >= 20, "one-sided resets missing")

    passes += u_fifo_ab.passes + u_fifo_ba.passes + u_pulse_ab.passes + u_pulse_ba.passes +
        u_reqack_ab.passes + u_reqack_ba.passes;
    fails += u_fifo_ab.fails + u_fifo_ba.fails + u_pulse_ab.fails + u_pulse_ba.fails +
        u_reqack_ab.fails + u_reqack_ba.fails;
    $display("%0d passed, %0d failed", passes, fails);
    if (fails != 0) begin
      $fatal(1, "frc_cdc_tb failed");
    end
    $finish;
  end

endmodule
