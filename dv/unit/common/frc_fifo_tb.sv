// ============================================================================
// frc_fifo_tb.sv : synchronous FIFO in flops and in RAM
// ============================================================================

`include "frc_tb_check.svh"

module frc_fifo_tb;

  int   passes = 0;
  int   fails = 0;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic stream = 1'b0;

  always #1.25 clk = ~clk;

  // ==========================================================================
  // Storage kinds and depths
  // ==========================================================================
  frc_fifo_check #(
      .Width(8),
      .Depth(5),
      .Seed (21)
  ) u_flop_odd (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .stream_i(stream)
  );

  frc_fifo_check #(
      .Width(8),
      .Depth(1),
      .Seed (22)
  ) u_flop_one (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .stream_i(stream)
  );

  frc_fifo_check #(
      .Width(64),
      .Depth(64),
      .Seed (23)
  ) u_flop_max (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .stream_i(stream)
  );

  frc_fifo_check #(
      .Width(300),
      .Depth(20),
      .Seed (24)
  ) u_ram_odd (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .stream_i(stream)
  );

  frc_fifo_check #(
      .Width(65),
      .Depth(64),
      .Seed (25)
  ) u_ram_pow2 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .stream_i(stream)
  );

  frc_fifo_check #(
      .Width(289),
      .Depth(2),
      .Seed (26)
  ) u_ram_short (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .stream_i(stream)
  );

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    #0.5;
    rst_n = 1'b0;
    #10.3;
    rst_n = 1'b1;
    for (int round = 0; round < 12; round++) begin
      repeat (3000) @(posedge clk);
      // stream both sides for a while, then reset in mid-traffic
      @(negedge clk);
      stream = 1'b1;
      repeat (200) @(posedge clk);
      @(negedge clk);
      stream = 1'b0;
      repeat (37 * round) @(posedge clk);
      #0.4;
      rst_n = 1'b0;
      #(3.1 + round);
      @(negedge clk);
      rst_n = 1'b1;
    end
    repeat (100) @(posedge clk);

    u_flop_odd.finish();
    u_flop_one.finish();
    u_flop_max.finish();
    u_ram_odd.finish();
    u_ram_pow2.finish();
    u_ram_short.finish();

    passes += u_flop_odd.passes + u_flop_one.passes + u_flop_max.passes + u_ram_odd.passes +
        u_ram_pow2.passes + u_ram_short.passes;
    fails += u_flop_odd.fails + u_flop_one.fails + u_flop_max.fails + u_ram_odd.fails +
        u_ram_pow2.fails + u_ram_short.fails;
    $display("%0d passed, %0d failed", passes, fails);
    if (fails != 0) begin
      $fatal(1, "frc_fifo_tb failed");
    end
    $finish;
  end

endmodule
