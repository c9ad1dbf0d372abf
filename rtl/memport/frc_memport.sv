// ============================================================================
// frc_memport.sv : AXI4 memory port for the read and write clients
// ============================================================================

`include "frc_assert.svh"

module frc_memport
  import frc_mem_pkg::*;
  import frc_reg_pkg::*;
(
    input logic clk_i,
    // Assertions sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the memory port fields of the configuration are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input frc_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic         [NumRdClients-1:0] rd_req_valid_i,
    output logic         [NumRdClients-1:0] rd_req_ready_o,
    input  frc_mem_req_t [NumRdClients-1:0] rd_req_i,
    output logic         [NumRdClients-1:0] rd_rsp_valid_o,
    output frc_rd_rsp_t                     rd_rsp_o,
    input  logic                            rescue_first_i,

    input  logic         [NumWrClients-1:0] wr_req_valid_i,
    output logic         [NumWrClients-1:0] wr_req_ready_o,
    input  frc_mem_req_t [NumWrClients-1:0] wr_req_i,
    input  logic         [NumWrClients-1:0] wr_data_valid_i,
    output logic         [NumWrClients-1:0] wr_data_ready_o,
    input  frc_wr_data_t [NumWrClients-1:0] wr_data_i,
    output logic         [NumWrClients-1:0] wr_rsp_valid_o,
    output frc_wr_rsp_t                     wr_rsp_o,

    output logic        aw_valid_o,
    input  logic        aw_ready_i,
    output frc_axi_ax_t aw_o,
    output logic        w_valid_o,
    input  logic        w_ready_i,
    output frc_axi_w_t  w_o,
    input  logic        b_valid_i,
    output logic        b_ready_o,
    input  frc_axi_b_t  b_i,
    output logic        ar_valid_o,
    input  logic        ar_ready_i,
    output frc_axi_ax_t ar_o,
    input  logic        r_valid_i,
    output logic        r_ready_o,
    input  frc_axi_r_t  r_i,

    output logic        idle_o,
    output frc_events_t events_o
);

  localparam int unsigned PageNumBits = AxiAddrBits - frc_pkg::PageBits;
  localparam int unsigned LimitBits = $clog2(MaxReadsOut + 1);

  // ==========================================================================
  // Programmed QoS and limits
  // ==========================================================================
  // QoS and limits are registered here, so a register write reaches the
  // arbiters one cycle later and the grant paths start at local flops.
  logic [NumRdClients-1:0][          3:0] rd_qos_q;
  logic [NumRdClients-1:0][LimitBits-1:0] rd_limit_q;
  logic [NumWrClients-1:0][          3:0] wr_qos_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_qos_q   <= '0;
      rd_limit_q <= '0;
      wr_qos_q   <= '0;
    end else begin
      rd_qos_q[FRC_RD_CACHE]    <= cfg_i.qos_cache;
      rd_qos_q[FRC_RD_RESCUE]   <= cfg_i.qos_rescue;
      rd_qos_q[FRC_RD_COARSE]   <= cfg_i.qos_coarse_rd;
      rd_limit_q[FRC_RD_CACHE]  <= LimitBits'(cfg_i.limit_cache);
      rd_limit_q[FRC_RD_RESCUE] <= LimitBits'(cfg_i.limit_rescue);
      rd_limit_q[FRC_RD_COARSE] <= LimitBits'(cfg_i.limit_coarse);
      wr_qos_q[FRC_WR_CAPTURE]  <= cfg_i.qos_capture;
      wr_qos_q[FRC_WR_COARSE]   <= cfg_i.qos_coarse_wr;
    end
  end

  // ==========================================================================
  // Read side
  // ==========================================================================
  logic [   OtherTags-1:0]                  page_valid;
  logic [   OtherTags-1:0][PageNumBits-1:0] page;
  logic                                     page_add;
  logic [ PageNumBits-1:0]                  page_add_page;
  logic                                     rd_busy;
  logic [NumRdClients-1:0]                  rd_beat;

  frc_memport_rd u_rd (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .stop_i         (cfg_i.stop),
      .qos_i          (rd_qos_q),
      .limit_i        (rd_limit_q),
      .rescue_first_i (rescue_first_i),
      .page_valid_i   (page_valid),
      .page_i         (page),
      .page_add_i     (page_add),
      .page_add_page_i(page_add_page),
      .rd_req_valid_i (rd_req_valid_i),
      .rd_req_ready_o (rd_req_ready_o),
      .rd_req_i       (rd_req_i),
      .rd_rsp_valid_o (rd_rsp_valid_o),
      .rd_rsp_o       (rd_rsp_o),
      .ar_valid_o     (ar_valid_o),
      .ar_ready_i     (ar_ready_i),
      .ar_o           (ar_o),
      .r_valid_i      (r_valid_i),
      .r_ready_o      (r_ready_o),
      .r_i            (r_i),
      .busy_o         (rd_busy),
      .beat_o         (rd_beat)
  );

  // ==========================================================================
  // Write side
  // ==========================================================================
  logic                    wr_busy;
  logic [NumWrClients-1:0] wr_beat;

  frc_memport_wr u_wr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .qos_i          (wr_qos_q),
      .wr_req_valid_i (wr_req_valid_i),
      .wr_req_ready_o (wr_req_ready_o),
      .wr_req_i       (wr_req_i),
      .wr_data_valid_i(wr_data_valid_i),
      .wr_data_ready_o(wr_data_ready_o),
      .wr_data_i      (wr_data_i),
      .wr_rsp_valid_o (wr_rsp_valid_o),
      .wr_rsp_o       (wr_rsp_o),
      .aw_valid_o     (aw_valid_o),
      .aw_ready_i     (aw_ready_i),
      .aw_o           (aw_o),
      .w_valid_o      (w_valid_o),
      .w_ready_i      (w_ready_i),
      .w_o            (w_o),
      .b_valid_i      (b_valid_i),
      .b_ready_o      (b_ready_o),
      .b_i            (b_i),
      .page_valid_o   (page_valid),
      .page_o         (page),
      .page_add_o     (page_add),
      .page_add_page_o(page_add_page),
      .busy_o         (wr_busy),
      .beat_o         (wr_beat)
  );

  // ==========================================================================
  // Idle and events
  // ==========================================================================
  assign idle_o = !rd_busy && !wr_busy;

  always_comb begin
    events_o                          = '0;
    events_o[FRC_EV_RD_BEATS_CACHE]   = EventIncBits'(rd_beat[FRC_RD_CACHE]);
    events_o[FRC_EV_RD_BEATS_RESCUE]  = EventIncBits'(rd_beat[FRC_RD_RESCUE]);
    events_o[FRC_EV_RD_BEATS_COARSE]  = EventIncBits'(rd_beat[FRC_RD_COARSE]);
    events_o[FRC_EV_WR_BEATS_CAPTURE] = EventIncBits'(wr_beat[FRC_WR_CAPTURE]);
    events_o[FRC_EV_WR_BEATS_COARSE]  = EventIncBits'(wr_beat[FRC_WR_COARSE]);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `FRC_ASSERT(RspOneHot, $onehot0(rd_rsp_valid_o))
  `FRC_ASSERT(WrRspOneHot, $onehot0(wr_rsp_valid_o))
  `FRC_ASSERT(IdleQuiet, idle_o |-> !ar_valid_o && !aw_valid_o && !w_valid_o)
  `FRC_ASSERT_KNOWN(AxiValidKnown, {ar_valid_o, aw_valid_o, w_valid_o, r_ready_o, b_ready_o})

endmodule
