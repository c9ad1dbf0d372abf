// ============================================================================
// frc_async_fifo.sv : gray-pointer asynchronous FIFO in flops
// ============================================================================

`include "frc_assert.svh"

module frc_async_fifo #(
    parameter int unsigned Width = 1,
    parameter int unsigned Depth = 16
) (
    input  logic                   wr_clk_i,
    input  logic                   wr_rst_ni,
    input  logic                   wr_valid_i,
    output logic                   wr_ready_o,
    input  logic [      Width-1:0] wr_data_i,
    output logic [$clog2(Depth):0] wr_count_o,
    output logic                   wr_live_o,

    input  logic             rd_clk_i,
    input  logic             rd_rst_ni,
    output logic             rd_valid_o,
    input  logic             rd_ready_i,
    output logic [Width-1:0] rd_data_o,
    output logic             rd_live_o
);

  localparam int unsigned AddrBits = $clog2(Depth);
  localparam int unsigned PtrBits = AddrBits + 1;

  typedef logic [PtrBits-1:0] ptr_t;

  // Full when the write pointer leads by Depth, which in gray code is the
  // read pointer with its two top bits inverted.
  localparam ptr_t FullMask = ptr_t'(3) << (PtrBits - 2);

  if (Depth < 2 || (Depth & (Depth - 1)) != 0) begin : gen_bad_depth
    $error("frc_async_fifo depth must be a power of two, at least 2");
  end

  function automatic ptr_t bin_to_gray(ptr_t bin);
    return bin ^ (bin >> 1);
  endfunction

  function automatic ptr_t gray_to_bin(ptr_t gray);
    ptr_t bin;
    bin[PtrBits-1] = gray[PtrBits-1];
    for (int i = PtrBits - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  // ==========================================================================
  // Joint reset
  // ==========================================================================
  // Either reset flushes both halves, each on its own clock unless the reset
  // is its own. The pointers are emptied by the clears, so the half that is
  // still running never sees them jump. Both nets are sampled by the
  // assertions too.
  /* verilator lint_off SYNCASYNCNET */
  logic wr_rst_n;
  logic rd_rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic wr_clear;
  logic rd_clear;

  frc_joint_reset u_joint_rst (
      .src_clk_i  (wr_clk_i),
      .src_rst_ni (wr_rst_ni),
      .src_rst_no (wr_rst_n),
      .src_clear_o(wr_clear),
      .dst_clk_i  (rd_clk_i),
      .dst_rst_ni (rd_rst_ni),
      .dst_rst_no (rd_rst_n),
      .dst_clear_o(rd_clear)
  );

  // ==========================================================================
  // Storage
  // ==========================================================================
  logic [Width-1:0] mem_q[Depth];
  ptr_t wr_bin_q;
  ptr_t rd_bin_q;
  logic push;

  always_ff @(posedge wr_clk_i) begin
    if (push) begin
      mem_q[wr_bin_q[AddrBits-1:0]] <= wr_data_i;
    end
  end

  assign rd_data_o = mem_q[rd_bin_q[AddrBits-1:0]];

  // ==========================================================================
  // Write side
  // ==========================================================================
  logic wr_live_q;
  ptr_t wr_bin_d;
  ptr_t wr_gray_q;
  ptr_t rd_gray_q;
  ptr_t wr_rd_gray;
  logic full;

  frc_sync_2ff #(
      .Width(PtrBits)
  ) u_rd_ptr_sync (
      .clk_i (wr_clk_i),
      .rst_ni(wr_rst_n),
      .d_i   (rd_gray_q),
      .q_o   (wr_rd_gray)
  );

  // Entries seen from the write side. Pops reach it two read-side cycles
  // late, so it may overstate the level but never understates it. The level
  // reads zero while the half is flushed.
  assign wr_count_o = wr_live_q ? wr_bin_q - gray_to_bin(wr_rd_gray) : '0;
  assign full       = wr_gray_q == (wr_rd_gray ^ FullMask);
  assign wr_ready_o = wr_live_q && !full;
  assign wr_live_o  = wr_live_q;
  assign push       = wr_valid_i && wr_ready_o;
  assign wr_bin_d   = wr_bin_q + ptr_t'(push);

  always_ff @(posedge wr_clk_i or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_live_q <= 1'b0;
    end else begin
      wr_live_q <= 1'b1;
    end
  end

  always_ff @(posedge wr_clk_i) begin
    if (wr_clear) begin
      wr_bin_q  <= '0;
      wr_gray_q <= '0;
    end else begin
      wr_bin_q  <= wr_bin_d;
      wr_gray_q <= bin_to_gray(wr_bin_d);
    end
  end

  // ==========================================================================
  // Read side
  // ==========================================================================
  logic rd_live_q;
  ptr_t rd_bin_d;
  ptr_t rd_wr_gray;
  logic empty;
  logic pop;

  frc_sync_2ff #(
      .Width(PtrBits)
  ) u_wr_ptr_sync (
      .clk_i (rd_clk_i),
      .rst_ni(rd_rst_n),
      .d_i   (wr_gray_q),
      .q_o   (rd_wr_gray)
  );

  assign empty      = rd_gray_q == rd_wr_gray;
  assign rd_valid_o = rd_live_q && !empty;
  assign rd_live_o  = rd_live_q;
  assign pop        = rd_valid_o && rd_ready_i;
  assign rd_bin_d   = rd_bin_q + ptr_t'(pop);

  always_ff @(posedge rd_clk_i or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_live_q <= 1'b0;
    end else begin
      rd_live_q <= 1'b1;
    end
  end

  always_ff @(posedge rd_clk_i) begin
    if (rd_clear) begin
      rd_bin_q  <= '0;
      rd_gray_q <= '0;
    end else begin
      rd_bin_q  <= rd_bin_d;
      rd_gray_q <= bin_to_gray(rd_bin_d);
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  ptr_t rd_fill;

  assign rd_fill = gray_to_bin(rd_wr_gray) - rd_bin_q;

  `FRC_ASSERT_CLK(WrFillBound, wr_count_o <= ptr_t'(Depth), wr_clk_i, wr_rst_n)
  `FRC_ASSERT_CLK(RdFillBound, rd_fill <= ptr_t'(Depth), rd_clk_i, rd_rst_n)
  // The clear may fall on the edge that releases a half, before it is live.
  `FRC_ASSERT_CLK(WrGrayStep, wr_live_q |-> $countones(wr_gray_q ^ $past(wr_gray_q)) <= 1,
                  wr_clk_i, wr_rst_n)
  `FRC_ASSERT_CLK(RdGrayStep, rd_live_q |-> $countones(rd_gray_q ^ $past(rd_gray_q)) <= 1,
                  rd_clk_i, rd_rst_n)
  `FRC_ASSERT_STABLE_CLK(RdStable, rd_valid_o, rd_ready_i, rd_data_o, rd_clk_i, rd_rst_n)
  `FRC_COVER_CLK(WrFull, wr_live_q && full, wr_clk_i, wr_rst_n)

endmodule
