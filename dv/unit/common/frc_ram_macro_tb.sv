// ============================================================================
// frc_ram_macro_tb.sv : RAM wrappers mapped onto stand-in ASAP7 macros
// ============================================================================

module frc_ram_macro_tb;

  // Shapes of the design's arrays: a cache row, the band buffer, the
  // signature bank, a median slot, the output line buffer, the gather
  // response FIFO and the occlusion line.
  localparam int unsigned NumShapes = 7;
  localparam int unsigned ShapeWidth[NumShapes] = '{640, 320, 112, 31, 82, 321, 192};
  localparam int unsigned ShapeDepth[NumShapes] = '{512, 2048, 4050, 960, 768, 16, 960};

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.25 clk = ~clk;

  initial begin
    repeat (2) @(posedge clk);
    rst_n = 1'b1;
  end

  int passes[NumShapes];
  int fails [NumShapes];
  int reads [NumShapes];

  for (genvar shape = 0; shape < NumShapes; shape++) begin : gen_shape
    frc_ram_macro_check #(
        .Width(ShapeWidth[shape]),
        .Depth(ShapeDepth[shape]),
        .Seed (32'h9e37_79b9 + shape)
    ) u_check (
        .clk_i   (clk),
        .rst_ni  (rst_n),
        .passes_o(passes[shape]),
        .fails_o (fails[shape]),
        .reads_o (reads[shape])
    );
  end

  initial begin
    int total_passes;
    int total_fails;
    repeat (40000) @(posedge clk);
    total_passes = 0;
    total_fails  = 0;
    for (int shape = 0; shape < NumShapes; shape++) begin
      total_passes += passes[shape];
      total_fails += fails[shape];
      // A shape whose reads never met a written word has checked nothing.
      if (reads[shape] < 1000) begin
        $display("%0dx%0d: only %0d checked reads", ShapeWidth[shape], ShapeDepth[shape],
                 reads[shape]);
        total_fails++;
      end
    end
    $display("%0d passed, %0d failed", total_passes, total_fails);
    if (total_fails != 0) begin
      $fatal(1, "frc_ram_macro_tb failed");
    end
    $finish;
  end

endmodule
