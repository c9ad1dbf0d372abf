// ============================================================================
// frc_sync_2ff_model.sv : synchronizer with random first-stage resolution
// ============================================================================

`include "frc_tb_rand.svh"

// Stands in for the two-flop synchronizer in the output unit test. A first
// stage that samples a changing input may resolve to the old value, so a
// changed input is taken one cycle late at random. The whole word is held,
// because a Gray pointer that is partly old and partly new could pass the
// real one. Every instance draws from its own stream, seeded from
// +SYNC_SEED and the instance path.
module frc_sync_2ff #(
    parameter int unsigned             Width      = 1,
    parameter logic        [Width-1:0] ResetValue = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] d_i,
    output logic [Width-1:0] q_o
);

  localparam int unsigned LatePercent = 50;

  int unsigned rng_state;
  `TB_RAND_FUNCTIONS

  initial begin
    string       path;
    int unsigned seed;
    path = $sformatf("%m");
    if (!$value$plusargs("SYNC_SEED=%d", seed)) seed = 1;
    rng_state = 32'h9E37_79B9 ^ (seed * 32'h85EB_CA6B);
    foreach (path[i]) rng_state = (rng_state ^ 32'(path[i])) * 32'h0100_0193;
    if (rng_state == 0) rng_state = 1;
  end

  logic        [Width-1:0] meta_q;
  logic        [Width-1:0] sync_q;
  logic                    held_q;

  // late captures, read by the test
  int unsigned             late_count = 0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= ResetValue;
      sync_q <= ResetValue;
      held_q <= 1'b0;
    end else begin
      if (d_i != meta_q && !held_q && chance(LatePercent)) begin
        held_q     <= 1'b1;
        late_count <= late_count + 1;
      end else begin
        meta_q <= d_i;
        held_q <= 1'b0;
      end
      sync_q <= meta_q;
    end
  end

  assign q_o = sync_q;

endmodule
