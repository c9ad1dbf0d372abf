// ============================================================================
// frc_fifo.sv : first-word fall-through synchronous FIFO
// ============================================================================

`include "frc_assert.svh"

module frc_fifo #(
    parameter  int unsigned Width     = 1,
    parameter  int unsigned Depth     = 2,
    localparam int unsigned CountBits = $clog2(Depth + 1)
) (
    input  logic                 clk_i,
    // Assertions sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                 rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Empties the FIFO. Words pushed or popped in the same cycle are dropped.
    input  logic                 flush_i = 1'b0,
    input  logic                 in_valid_i,
    output logic                 in_ready_o,
    input  logic [    Width-1:0] in_data_i,
    output logic                 out_valid_o,
    input  logic                 out_ready_i,
    output logic [    Width-1:0] out_data_o,
    output logic [CountBits-1:0] count_o
);

  localparam int unsigned FlopBits = 4096;
  localparam int unsigned AddrBits = Depth > 1 ? $clog2(Depth) : 1;
  localparam bit UseRam = Width * Depth > FlopBits;

  typedef logic [AddrBits-1:0] addr_t;
  typedef logic [CountBits-1:0] count_t;

  if (Depth < 1) begin : gen_bad_depth
    $error("frc_fifo depth must be at least 1");
  end

  function automatic addr_t next_addr(addr_t addr);
    return (addr == addr_t'(Depth - 1)) ? '0 : addr + addr_t'(1);
  endfunction

  logic   live_q;
  logic   push;
  logic   pop;
  count_t count_q;

  assign push       = in_valid_i && in_ready_o && !flush_i;
  assign pop        = out_valid_o && out_ready_i && !flush_i;
  assign in_ready_o = live_q && count_q != count_t'(Depth);
  assign count_o    = count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q  <= 1'b0;
      count_q <= '0;
    end else begin
      live_q  <= 1'b1;
      count_q <= flush_i ? '0 : count_q + count_t'(push) - count_t'(pop);
    end
  end

  addr_t wr_addr_q;
  addr_t rd_addr_q;

  if (!UseRam) begin : gen_flops

    // ========================================================================
    // Flop storage
    // ========================================================================
    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk_i) begin
      if (push) begin
        mem_q[wr_addr_q] <= in_data_i;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_addr_q <= '0;
        rd_addr_q <= '0;
      end else if (flush_i) begin
        wr_addr_q <= '0;
        rd_addr_q <= '0;
      end else begin
        if (push) begin
          wr_addr_q <= next_addr(wr_addr_q);
        end
        if (pop) begin
          rd_addr_q <= next_addr(rd_addr_q);
        end
      end
    end

    assign out_valid_o = count_q != '0;
    assign out_data_o  = mem_q[rd_addr_q];

  end else begin : gen_ram

    // ========================================================================
    // RAM storage
    // ========================================================================
    // Reads run ahead into a three-entry output queue. Three entries cover
    // the RAM latency, so the queue refills every cycle from registered
    // state only and never needs out_ready_i.
    localparam int unsigned OutDepth = 3;

    typedef logic [1:0] slot_t;
    typedef logic [2:0] fill_t;

    logic   [Width-1:0] ram_data;
    count_t             ram_count_q;
    logic               read;
    logic               pending_q;
    logic   [Width-1:0] out_q       [OutDepth];
    slot_t              out_wr_q;
    slot_t              out_rd_q;
    slot_t              out_count_q;

    function automatic slot_t next_slot(slot_t slot);
      return (slot == slot_t'(OutDepth - 1)) ? '0 : slot + slot_t'(1);
    endfunction

    assign read = (ram_count_q != '0) && (fill_t'(out_count_q) + fill_t'(pending_q) < fill_t'(OutDepth));

    frc_ram_1r1w #(
        .Width(Width),
        .Depth(Depth)
    ) u_ram (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .wr_en_i  (push),
        .wr_addr_i(wr_addr_q),
        .wr_data_i(in_data_i),
        .rd_en_i  (read),
        .rd_addr_i(rd_addr_q),
        .rd_data_o(ram_data)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_addr_q   <= '0;
        rd_addr_q   <= '0;
        ram_count_q <= '0;
        pending_q   <= 1'b0;
        out_wr_q    <= '0;
        out_rd_q    <= '0;
        out_count_q <= '0;
      end else if (flush_i) begin
        wr_addr_q   <= '0;
        rd_addr_q   <= '0;
        ram_count_q <= '0;
        pending_q   <= 1'b0;
        out_wr_q    <= '0;
        out_rd_q    <= '0;
        out_count_q <= '0;
      end else begin
        if (push) begin
          wr_addr_q <= next_addr(wr_addr_q);
        end
        if (read) begin
          rd_addr_q <= next_addr(rd_addr_q);
        end
        ram_count_q <= ram_count_q + count_t'(push) - count_t'(read);
        pending_q   <= read;
        if (pending_q) begin
          out_wr_q <= next_slot(out_wr_q);
        end
        if (pop) begin
          out_rd_q <= next_slot(out_rd_q);
        end
        out_count_q <= out_count_q + slot_t'(pending_q) - slot_t'(pop);
      end
    end

    always_ff @(posedge clk_i) begin
      if (pending_q) begin
        out_q[out_wr_q] <= ram_data;
      end
    end

    assign out_valid_o = out_count_q != '0;
    assign out_data_o  = out_q[out_rd_q];

    `FRC_ASSERT(RamCountBound, ram_count_q <= count_q)
    `FRC_ASSERT(OutCountBound, fill_t'(out_count_q) + fill_t'(pending_q) <= fill_t'(OutDepth))
    `FRC_ASSERT(CountSum, count_q == ram_count_q + count_t'(pending_q) + count_t'(out_count_q))

  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `FRC_ASSERT(CountBound, 32'(count_q) <= Depth)
  `FRC_ASSERT(OutStable, out_valid_o && !out_ready_i && !flush_i |=> out_valid_o && $stable
                         (out_data_o))
  `FRC_COVER(Full, count_q == count_t'(Depth))

endmodule
