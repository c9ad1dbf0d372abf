// ============================================================================
// frc_median_queue.sv : flop FIFO with flush for the motion outputs
// ============================================================================

`include "frc_assert.svh"

module frc_median_queue #(
    parameter  int unsigned Width     = 8,
    parameter  int unsigned Depth     = 8,
    localparam int unsigned CountBits = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input logic             in_valid_i,
    input logic [Width-1:0] in_data_i,

    output logic                 out_valid_o,
    input  logic                 out_ready_i,
    output logic [    Width-1:0] out_data_o,
    output logic [CountBits-1:0] count_o
);

  localparam int unsigned AddrBits = Depth > 1 ? $clog2(Depth) : 1;

  typedef logic [AddrBits-1:0] addr_t;
  typedef logic [CountBits-1:0] count_t;

  function automatic addr_t next_addr(addr_t addr);
    return (addr == addr_t'(Depth - 1)) ? '0 : addr + addr_t'(1);
  endfunction

  logic               push;
  logic               pop;
  count_t             count_q;
  addr_t              wr_addr_q;
  addr_t              rd_addr_q;
  logic   [Width-1:0] mem_q     [Depth];

  // The writer reserves room before it issues, so a push never meets a full
  // queue and in_valid_i has no ready.
  assign push = in_valid_i && !flush_i;
  assign pop  = out_valid_o && out_ready_i && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q   <= '0;
      wr_addr_q <= '0;
      rd_addr_q <= '0;
    end else if (flush_i) begin
      count_q   <= '0;
      wr_addr_q <= '0;
      rd_addr_q <= '0;
    end else begin
      count_q <= count_q + count_t'(push) - count_t'(pop);
      if (push) begin
        wr_addr_q <= next_addr(wr_addr_q);
      end
      if (pop) begin
        rd_addr_q <= next_addr(rd_addr_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wr_addr_q] <= in_data_i;
    end
  end

  assign out_valid_o = count_q != '0;
  assign out_data_o  = mem_q[rd_addr_q];
  assign count_o     = count_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `FRC_ASSERT(NoOverflow, in_valid_i |-> (count_q != count_t'(Depth)) || pop)
  `FRC_ASSERT(CountBound, 32'(count_q) <= Depth)
  `FRC_ASSERT(OutHeld, out_valid_o && !out_ready_i && !flush_i |=> out_valid_o && $stable
                       (out_data_o))
  `FRC_COVER(Full, count_q == count_t'(Depth))

endmodule
