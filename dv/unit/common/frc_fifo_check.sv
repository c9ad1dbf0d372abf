// ============================================================================
// frc_fifo_check.sv : synchronous FIFO driver and queue model
// ============================================================================

`include "frc_tb_check.svh"
`include "frc_tb_rand.svh"

module frc_fifo_check #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4,
    parameter int unsigned Seed  = 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic stream_i
);

  localparam int unsigned CountBits = $clog2(Depth + 1);
  localparam bit UseRam = Width * Depth > 4096;
  // Cycles from a push to the word showing at the output of an empty FIFO
  localparam int unsigned FallThrough = UseRam ? 3 : 1;
  // One word a cycle needs room for the words in flight
  localparam bit FullRate = Depth > FallThrough;

  int passes = 0;
  int fails = 0;
  int unsigned rng_state = Seed;
  `TB_RAND_FUNCTIONS

  logic                 flush = 1'b0;
  logic                 in_valid = 1'b0;
  logic                 in_ready;
  logic [    Width-1:0] in_data = '0;
  logic                 out_valid;
  logic                 out_ready = 1'b0;
  logic [    Width-1:0] out_data;
  logic [CountBits-1:0] count;

  frc_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data),
      .count_o    (count)
  );

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    for (int i = 0; i < Width; i += 32) begin
      word = (word << 32) | Width'(rnd());
    end
    return word;
  endfunction

  // ==========================================================================
  // Model
  // ==========================================================================
  logic   [Width-1:0] model                [$];
  longint             pushed_at            [$];
  longint             cycle = 0;
  bit                 live = 1'b0;
  int                 stream_cycles = 0;
  int                 transfers = 0;
  int                 full_cycles = 0;
  int                 full_rate_cycles = 0;
  int                 in_percent = 50;
  int                 out_percent = 50;
  int                 flush_percent = 0;
  int                 flushes = 0;
  int                 flushed_words = 0;

  always @(posedge clk_i) begin
    cycle++;
    if (!rst_ni) begin
      `TB_CHECK(!in_ready && !out_valid && count == '0, "FIFO not empty and closed in reset")
      model.delete();
      pushed_at.delete();
      live = 1'b0;
      stream_cycles = 0;
    end else begin
      // state checks against the model
      `TB_CHECK(32'(count) == model.size(), $sformatf("count %0d, model %0d", count, model.size()))
      `TB_CHECK(in_ready == (live && model.size() < Depth), "in_ready_o differs from the model")
      if (out_valid) begin
        if (model.size() == 0) begin
          `TB_CHECK(1'b0, "out_valid_o with nothing stored")
        end else begin
          `TB_CHECK(out_data == model[0], $sformatf("data %h, expected %h", out_data, model[0]))
        end
      end else if (model.size() != 0) begin
        `TB_CHECK(cycle - pushed_at[0] < longint'(FallThrough), "head word not shown in time")
      end

      // throughput while both sides stream
      if (stream_i && FullRate) begin
        stream_cycles++;
        if (stream_cycles > FallThrough + 2) begin
          `TB_CHECK(in_valid && in_ready && out_valid && out_ready, "stream below one word a cycle")
          full_rate_cycles++;
        end
      end else begin
        stream_cycles = 0;
      end

      // A flush empties the FIFO and drops the push and pop of its cycle.
      if (flush) begin
        flushes++;
        flushed_words += model.size();
        model.delete();
        pushed_at.delete();
      end else if (out_valid && out_ready && model.size() != 0) begin
        void'(model.pop_front());
        void'(pushed_at.pop_front());
        transfers++;
      end
      if (in_valid && in_ready && !flush) begin
        model.push_back(in_data);
        pushed_at.push_back(cycle);
      end
      if (model.size() == Depth) begin
        full_cycles++;
      end
      live = 1'b1;
    end

    // next drive, with the push and pop rates moving between phases
    if (cycle % 500 == 0) begin
      in_percent    = pick(10, 100);
      out_percent   = pick(10, 100);
      flush_percent = chance(50) ? 0 : pick(1, 5);
    end
    flush     <= !stream_i && chance(flush_percent);
    in_valid  <= stream_i || chance(in_percent);
    in_data   <= random_word();
    out_ready <= stream_i || chance(out_percent);
  end

  task automatic finish();
    `TB_CHECK(transfers > 2000, $sformatf("only %0d transfers", transfers))
    `TB_CHECK(full_cycles > 10, "FIFO never full")
    `TB_CHECK(flushes > 20 && flushed_words > 20, $sformatf("%0d flushes of %0d words", flushes,
                                                            flushed_words))
    if (FullRate) begin
      `TB_CHECK(full_rate_cycles > 100, "no full-rate stream checked")
    end
  endtask

endmodule
