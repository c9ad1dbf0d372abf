// ============================================================================
// frc_formal_tb.sv : random choice driver for the proof harnesses
// ============================================================================

// The harness is named on the command line, for example
// -DFRC_FV_TOP=frc_cache_alloc_fv. Its free choices, which the proofs leave
// open, are drawn here from the seeded generator.
`ifndef FRC_FV_TOP
`define FRC_FV_TOP frc_cache_alloc_fv
`endif

module frc_formal_tb;

  localparam int unsigned ChoiceBits = 512;
  localparam int unsigned WordBits = 32;
  localparam int unsigned ResetCycles = 2;

  logic                         clk;
  logic                         rst_n;
  logic        [ChoiceBits-1:0] choice;
  int unsigned                  cycles;

  `FRC_FV_TOP u_harness (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .choice_i(choice)
  );

  function automatic logic [ChoiceBits-1:0] draw();
    logic [ChoiceBits-1:0] value;
    for (int word = 0; word < ChoiceBits / WordBits; word++) begin
      value[word*WordBits+:WordBits] = $urandom();
    end
    return value;
  endfunction

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Choices change on the falling edge, so every rising edge samples a
  // settled set.
  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 100000;
    end
    rst_n  = 1'b0;
    choice = draw();
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      choice = draw();
      @(negedge clk);
    end
    $display("%m: %0d cycles without an assertion failure", cycles);
    $finish;
  end

endmodule
