// ============================================================================
// frc_seq_divider_tb.sv : phase divider against an integer model
// ============================================================================

module frc_seq_divider_tb;

  import frc_pkg::*;
  import frc_seq_pkg::*;

  localparam int unsigned SmallWidth = 8;
  localparam int unsigned WideWidth = TimeBits;
  localparam int unsigned WideCases = 4000;

  logic clk;
  logic rst_n;

  int unsigned passed = 0;
  int unsigned failed = 0;
  longint unsigned rng_state = 64'h5EED_0D1F_1DE5_0001;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ==========================================================================
  // Seeded generator
  // ==========================================================================
  function automatic longint unsigned next_random();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state;
  endfunction

  // ==========================================================================
  // Reference model
  // ==========================================================================
  // q = floor((2Q num + den) / (2 den)), k = q * 16 / Q
  function automatic void model(input longint unsigned num, input longint unsigned den,
                                input int step, output int q, output int k, output bit full);
    longint unsigned steps;
    steps = longint'(2) << step;
    q = int'((2 * steps * num + den) / (2 * den));
    full = (q == int'(steps));
    k = (q * 16 / int'(steps)) % 16;
  endfunction

  // ==========================================================================
  // Devices
  // ==========================================================================
  logic                        small_clear;
  logic                        small_start;
  logic       [SmallWidth-1:0] small_num;
  logic       [SmallWidth-1:0] small_den;
  frc_step_e                   small_step;
  logic                        small_busy;
  logic                        small_done;
  frc_phase_t                  small_k;
  logic                        small_full;

  frc_seq_divider #(
      .Width(SmallWidth)
  ) u_small (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .clear_i(small_clear),
      .start_i(small_start),
      .num_i  (small_num),
      .den_i  (small_den),
      .step_i (small_step),
      .busy_o (small_busy),
      .done_o (small_done),
      .k_o    (small_k),
      .full_o (small_full)
  );

  logic                       wide_clear;
  logic                       wide_start;
  logic       [WideWidth-1:0] wide_num;
  logic       [WideWidth-1:0] wide_den;
  frc_step_e                  wide_step;
  logic                       wide_busy;
  logic                       wide_done;
  frc_phase_t                 wide_k;
  logic                       wide_full;

  frc_seq_divider #(
      .Width(WideWidth)
  ) u_wide (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .clear_i(wide_clear),
      .start_i(wide_start),
      .num_i  (wide_num),
      .den_i  (wide_den),
      .step_i (wide_step),
      .busy_o (wide_busy),
      .done_o (wide_done),
      .k_o    (wide_k),
      .full_o (wide_full)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================
  // k and full give q back: q = Q when full, else k * Q / 16.
  function automatic void check(string name, longint unsigned num, longint unsigned den, int step,
                                int got_k, bit got_full);
    int q;
    int k;
    bit full;
    int got_q;
    model(num, den, step, q, k, full);
    got_q = got_full ? (2 << step) : got_k * (2 << step) / 16;
    if (got_q == q && got_k == k && got_full == full && (got_k * (2 << step)) % 16 == 0) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("FAIL %s num=%0d den=%0d step=%0d: q=%0d k=%0d full=%0d, expected %0d %0d %0d",
                 name, num, den, step, got_q, got_k, got_full, q, k, full);
      end
    end
  endfunction

  task automatic run_small(longint unsigned num, longint unsigned den, int step);
    int cycles;
    @(negedge clk);
    small_start = 1'b1;
    small_num   = SmallWidth'(num);
    small_den   = SmallWidth'(den);
    small_step  = frc_step_e'(step);
    @(negedge clk);
    small_start = 1'b0;
    small_num   = 'x;
    small_den   = 'x;
    cycles      = 0;
    while (!small_done && cycles < 64) begin
      @(negedge clk);
      cycles++;
    end
    if (!small_done) begin
      failed++;
      $display("FAIL small divider never finished num=%0d den=%0d", num, den);
    end else begin
      check("small", num, den, step, int'(small_k), small_full);
    end
  endtask

  task automatic run_wide(longint unsigned num, longint unsigned den, int step, bit abort);
    int cycles;
    @(negedge clk);
    wide_start = 1'b1;
    wide_num   = WideWidth'(num);
    wide_den   = WideWidth'(den);
    wide_step  = frc_step_e'(step);
    @(negedge clk);
    wide_start = 1'b0;

    // An aborted division must leave no trace in the next one.
    if (abort) begin
      repeat (int'(next_random() % 8)) @(negedge clk);
      wide_clear = 1'b1;
      @(negedge clk);
      wide_clear = 1'b0;
      if (wide_busy || wide_done) begin
        failed++;
        $display("FAIL clear left the divider busy");
      end else begin
        passed++;
      end
      return;
    end

    cycles = 0;
    while (!wide_done && cycles < 64) begin
      @(negedge clk);
      cycles++;
    end
    if (!wide_done) begin
      failed++;
      $display("FAIL wide divider never finished num=%0d den=%0d", num, den);
    end else begin
      check("wide", num, den, step, int'(wide_k), wide_full);
    end
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  initial begin
    longint unsigned num;
    longint unsigned den;
    longint unsigned span;
    int step;

    small_clear = 1'b0;
    small_start = 1'b0;
    small_step  = FRC_STEP_HALF;
    wide_clear  = 1'b0;
    wide_start  = 1'b0;
    wide_step   = FRC_STEP_HALF;
    rst_n       = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Every num below den at eight bits, all four steps
    for (step = 0; step < 4; step++) begin
      for (den = 1; den < (1 << SmallWidth); den++) begin
        for (num = 0; num < den; num++) begin
          run_small(num, den, step);
        end
      end
    end

    // Exact ties at full width: num / den = (2j + 1) / (4Q)
    for (step = 0; step < 4; step++) begin
      for (int j = 0; j < (4 << step); j++) begin
        den = (longint'(1) << 46) + 12345;
        den = den - den % (8 << step);
        num = den / (8 << step) * (2 * j + 1);
        run_wide(num, den, step, 1'b0);
      end
    end

    // Random operands at full width, with some divisions cut short
    for (int i = 0; i < WideCases; i++) begin
      step = int'(next_random() % 4);
      span = longint'(1) << (1 + next_random() % 47);
      den  = 1 + next_random() % span;
      num  = next_random() % den;
      run_wide(num, den, step, (next_random() % 16) == 0);
    end

    // Largest operands
    for (step = 0; step < 4; step++) begin
      den = (longint'(1) << WideWidth) - 1;
      run_wide(den - 1, den, step, 1'b0);
      run_wide(0, den, step, 1'b0);
      run_wide(den / 2, den, step, 1'b0);
    end

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
