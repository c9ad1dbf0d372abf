// ============================================================================
// frc_buf_pages.sv : captured layout pages of each frame buffer
// ============================================================================

`include "frc_assert.svh"

module frc_buf_pages
  import frc_pkg::*;
  import frc_mem_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // capture, once per taken buffer
    input logic           write_i,
    input frc_buf_t       write_buf_i,
    input frc_buf_pages_t write_pages_i,

    // readers
    output frc_buf_pages_t [MaxBuffers-1:0] pages_o,
    output logic           [MaxBuffers-1:0] written_o
);

  localparam int unsigned BufSelBits = $clog2(MaxBuffers);

  frc_buf_pages_t [MaxBuffers-1:0] pages_q;
  logic           [MaxBuffers-1:0] written_q;

  // Page table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pages_q   <= '0;
      written_q <= '0;
    end else if (write_i) begin
      pages_q[BufSelBits'(write_buf_i)]   <= write_pages_i;
      written_q[BufSelBits'(write_buf_i)] <= 1'b1;
    end
  end

  assign pages_o   = pages_q;
  assign written_o = written_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `FRC_ASSERT(WriteBufInRange, write_i |-> 32'(write_buf_i) < MaxBuffers)
  `FRC_ASSERT_KNOWN(WriteKnown, write_i ? {write_buf_i, write_pages_i} : '0)
  `FRC_ASSERT(WrittenNeverClears, ($past(written_q) & ~written_q) == '0)
  `FRC_ASSERT(EntryChangesOnWrite, !$past(write_i) |-> $stable(pages_q))

endmodule
