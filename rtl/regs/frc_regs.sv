// ============================================================================
// frc_regs.sv : APB4 register block with shadowed configuration
// ============================================================================

`include "frc_assert.svh"

module frc_regs
  import frc_pkg::*;
  import frc_reg_pkg::*;
(
    input logic clk_i,
    // Assertions sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // APB4 slave
    input  logic                   psel_i,
    input  logic                   penable_i,
    input  logic                   pwrite_i,
    input  logic [RegAddrBits-1:0] paddr_i,
    input  logic [           31:0] pwdata_i,
    input  logic [            3:0] pstrb_i,
    // The block makes no use of the protection attributes.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [            2:0] pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [           31:0] prdata_o,
    output logic                   pready_o,
    output logic                   pslverr_o,

    // units
    input  logic        frame_apply_i,
    input  frc_desc_t   desc_i,
    input  frc_status_t status_i,
    input  frc_events_t events_i,
    output frc_cfg_t    cfg_o,
    output logic        irq_o
);

  typedef logic [31:0] word_t;

  localparam int unsigned StatIndexBits = $clog2(NumEvents);

  // ==========================================================================
  // APB handshake
  // ==========================================================================
  // Read data and the error flag are taken in the cycle before the transfer
  // completes, which APB4 allows because the address is held from the setup
  // phase on. This keeps the read multiplexer off the output pins.
  logic  ready_q;
  logic  access;
  logic  capture;
  logic  write;
  word_t rdata_q;
  logic  error_q;
  word_t read_word;
  logic  mapped;
  logic  read_only;
  word_t write_word;

  assign access  = psel_i && penable_i && ready_q;
  assign capture = psel_i && !access;
  assign write   = access && pwrite_i && !error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      rdata_q <= '0;
      error_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
      if (capture) begin
        rdata_q <= read_word;
        error_q <= !mapped || (pwrite_i && read_only);
      end
    end
  end

  assign pready_o  = ready_q;
  assign prdata_o  = rdata_q;
  assign pslverr_o = access && error_q;

  // ==========================================================================
  // Address decode
  // ==========================================================================
  frc_reg_shadow_t               shadow;
  frc_reg_mem_t                  mem;
  logic                          stop;
  logic                          hold;
  logic            [NumIrqs-1:0] irq_raw;
  logic            [NumIrqs-1:0] irq_enable;
  word_t                         stat_count;
  word_t                         frame_unrel;
  word_t                         frame_prev;
  word_t                         frame_next;
  word_t                         frame_fade;

  frc_regs_bus u_bus (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .addr_i       (paddr_i),
      .wdata_i      (pwdata_i),
      .strb_i       (pstrb_i),
      .shadow_i     (shadow),
      .mem_i        (mem),
      .stop_i       (stop),
      .hold_i       (hold),
      .irq_raw_i    (irq_raw),
      .irq_enable_i (irq_enable),
      .desc_i       (desc_i),
      .status_i     (status_i),
      .stat_count_i (stat_count),
      .frame_unrel_i(frame_unrel),
      .frame_prev_i (frame_prev),
      .frame_next_i (frame_next),
      .frame_fade_i (frame_fade),
      .read_word_o  (read_word),
      .mapped_o     (mapped),
      .read_only_o  (read_only),
      .write_word_o (write_word)
  );

  // ==========================================================================
  // Shadow and active copies
  // ==========================================================================
  frc_regs_shadow u_shadow (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .write_i      (write),
      .addr_i       (paddr_i),
      .write_word_i (write_word),
      .frame_apply_i(frame_apply_i),
      .shadow_o     (shadow),
      .mem_o        (mem),
      .stop_o       (stop),
      .hold_o       (hold),
      .cfg_o        (cfg_o)
  );

  // ==========================================================================
  // Interrupts
  // ==========================================================================
  frc_regs_irq u_irq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_i     (write),
      .addr_i      (paddr_i),
      .write_bits_i(write_word[NumIrqs-1:0]),
      .events_i    (events_i),
      .idle_i      (status_i.mem_idle),
      .stop_i      (stop),
      .irq_raw_o   (irq_raw),
      .irq_enable_o(irq_enable),
      .irq_o       (irq_o)
  );

  // ==========================================================================
  // Statistics
  // ==========================================================================
  logic stat_clear;

  assign stat_clear = write && (paddr_i == FRC_REG_STAT_CLEAR) && pstrb_i[0] && pwdata_i[0];

  frc_regs_stat u_stat (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .events_i     (events_i),
      .clear_i      (stat_clear),
      .index_i      (paddr_i[2+:StatIndexBits]),
      .count_o      (stat_count),
      .apply_i      (frame_apply_i),
      .frame_unrel_o(frame_unrel),
      .frame_prev_o (frame_prev),
      .frame_next_o (frame_next),
      .frame_fade_o (frame_fade)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `FRC_ASSERT(ApbEnableNeedsSelect, penable_i |-> psel_i)
  `FRC_ASSERT(ApbSetupThenAccess, psel_i && !penable_i |=> psel_i && penable_i)
  `FRC_ASSERT(ApbRequestStable, capture |=> $stable(paddr_i) && $stable(pwrite_i) && $stable
                                (pwdata_i) && $stable(pstrb_i))
  `FRC_ASSERT(ErrorOnlyInAccess, pslverr_o |-> access)
  `FRC_COVER(WriteReadOnly, access && pwrite_i && mapped && read_only)

endmodule
