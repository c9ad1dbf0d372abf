// ============================================================================
// frc_tb_cover.sv : top-level cover points of the test plan
// ============================================================================

`include "frc_assert.svh"

module frc_tb_cover
  import frc_pkg::*;
  import frc_reg_pkg::*;
(
    input logic clk_in_i,
    input logic clk_core_i,
    input logic clk_out_i,
    input logic rst_in_ni,
    input logic rst_core_ni,
    input logic rst_out_ni,
    input logic rst_core_n,

    input logic        frame_start_i,
    input frc_desc_t   desc_i,
    input frc_events_t events_i,

    input logic s_axis_tvalid_i,
    input logic s_axis_tready_i,
    input logic s_axis_tlast_i,
    input logic vid_de_i,
    input logic psel_i,
    input logic m_axi_arvalid_i,
    input logic m_axi_arready_i,
    input logic m_axi_rvalid_i,
    input logic m_axi_rready_i,
    input logic m_axi_rlast_i
);

  // ==========================================================================
  // Output frame descriptors
  // ==========================================================================
  logic started_q;

  always_ff @(posedge clk_core_i or negedge rst_core_n) begin
    if (!rst_core_n) started_q <= 1'b0;
    else started_q <= frame_start_i;
  end

  logic shown;
  logic moved;
  assign shown = started_q && desc_i.has_a;
  assign moved = shown && !desc_i.copy && desc_i.k != '0;

  `FRC_COVER_CLK(CopyFrame, shown && desc_i.copy && !desc_i.source_late && !desc_i.estimator_late,
                 clk_core_i, rst_core_n)
  `FRC_COVER_CLK(InterpolatedFrame, moved, clk_core_i, rst_core_n)
  `FRC_COVER_CLK(HalfPhase, moved && desc_i.k == frc_phase_t'(8), clk_core_i, rst_core_n)
  `FRC_COVER_CLK(QuarterPhase, moved && desc_i.k[2:0] == 3'b100, clk_core_i, rst_core_n)
  `FRC_COVER_CLK(EighthPhase, moved && desc_i.k[1:0] == 2'b10, clk_core_i, rst_core_n)
  `FRC_COVER_CLK(SixteenthPhase, moved && desc_i.k[0], clk_core_i, rst_core_n)
  `FRC_COVER_CLK(SourceLateCopy, shown && desc_i.source_late, clk_core_i, rst_core_n)
  `FRC_COVER_CLK(EstimatorLateFrame, shown && desc_i.estimator_late, clk_core_i, rst_core_n)
  `FRC_COVER_CLK(SceneCutCopy, shown && desc_i.scene_cut, clk_core_i, rst_core_n)

  // ==========================================================================
  // Events of the counters
  // ==========================================================================
  function automatic logic seen(frc_events_t events, frc_event_e kind);
    return events[kind] != '0;
  endfunction

  `FRC_COVER_CLK(FormatDrop, seen(events_i, FRC_EV_IN_DROP_FORMAT), clk_core_i, rst_core_n)
  `FRC_COVER_CLK(NoBufferDrop, seen(events_i, FRC_EV_IN_DROP_NOBUF), clk_core_i, rst_core_n)
  `FRC_COVER_CLK(WriteErrorDrop, seen(events_i, FRC_EV_IN_DROP_WRESP), clk_core_i, rst_core_n)
  `FRC_COVER_CLK(OutputUnderflow, seen(events_i, FRC_EV_UNDERFLOW), clk_core_i, rst_core_n)
  `FRC_COVER_CLK(LateWrite, seen(events_i, FRC_EV_LATE_WRITE), clk_core_i, rst_core_n)
  `FRC_COVER_CLK(CacheReadError, seen(events_i, FRC_EV_CACHE_RRESP_ERR), clk_core_i, rst_core_n)
  `FRC_COVER_CLK(RescueRead, seen(events_i, FRC_EV_RESCUE_READ), clk_core_i, rst_core_n)
  `FRC_COVER_CLK(CoarseReadError, seen(events_i, FRC_EV_COARSE_RRESP_ERR), clk_core_i, rst_core_n)
  `FRC_COVER_CLK(CoarseWriteError, seen(events_i, FRC_EV_COARSE_WRESP_ERR), clk_core_i, rst_core_n)
  `FRC_COVER_CLK(UnreliableBlock, seen(events_i, FRC_EV_COARSE_UNRELIABLE), clk_core_i, rst_core_n)
  `FRC_COVER_CLK(RefineReadError, seen(events_i, FRC_EV_REFINE_RRESP_ERR), clk_core_i, rst_core_n)
  `FRC_COVER_CLK(RefineWait, seen(events_i, FRC_EV_REFINE_WAIT), clk_core_i, rst_core_n)
  `FRC_COVER_CLK(OcclusionPrevious, seen(events_i, FRC_EV_OCC_PREV), clk_core_i, rst_core_n)
  `FRC_COVER_CLK(OcclusionNext, seen(events_i, FRC_EV_OCC_NEXT), clk_core_i, rst_core_n)
  `FRC_COVER_CLK(Fade, seen(events_i, FRC_EV_FADE), clk_core_i, rst_core_n)
  `FRC_COVER_CLK(CadenceLock, seen(events_i, FRC_EV_CADENCE_LOCK), clk_core_i, rst_core_n)
  `FRC_COVER_CLK(CadenceRelease, seen(events_i, FRC_EV_CADENCE_RELEASE), clk_core_i, rst_core_n)
  `FRC_COVER_CLK(CadenceRepeat, seen(events_i, FRC_EV_CADENCE_REPEAT), clk_core_i, rst_core_n)
  `FRC_COVER_CLK(ServoLock, seen(events_i, FRC_EV_SERVO_LOCK), clk_core_i, rst_core_n)
  `FRC_COVER_CLK(VrrInsert, seen(events_i, FRC_EV_VRR_INSERT), clk_core_i, rst_core_n)
  `FRC_COVER_CLK(CacheRefetch, seen(events_i, FRC_EV_CACHE_REFETCH), clk_core_i, rst_core_n)

  // ==========================================================================
  // Resets in mid-traffic
  // ==========================================================================
  // These trackers watch the ports across a reset, so they take no reset
  // and start from their declared values.
  localparam int unsigned RecentCycles = 8192;

  int unsigned reads_outstanding = 0;
  int unsigned since_active = RecentCycles;
  logic in_line = 1'b0;

  always @(posedge clk_core_i) begin
    if (!rst_core_ni) reads_outstanding <= 0;
    else
      reads_outstanding <= reads_outstanding + int'(m_axi_arvalid_i && m_axi_arready_i)
          - int'(m_axi_rvalid_i && m_axi_rready_i && m_axi_rlast_i);
  end

  always @(posedge clk_in_i) begin
    if (s_axis_tvalid_i && s_axis_tready_i) in_line <= !s_axis_tlast_i;
  end

  always @(posedge clk_out_i) begin
    if (vid_de_i) since_active <= 0;
    else if (since_active < RecentCycles) since_active <= since_active + 1;
  end

  `FRC_COVER_CLK(CoreResetWithReads, $fell(rst_core_ni)
                 && rst_in_ni && rst_out_ni && reads_outstanding != 0, clk_core_i, 1'b1)
  `FRC_COVER_CLK(InputResetInLine, $fell(rst_in_ni) && rst_core_ni && in_line, clk_in_i, 1'b1)
  `FRC_COVER_CLK(OutputResetInFrame, $fell(rst_out_ni)
                 && rst_core_ni && since_active < RecentCycles, clk_out_i, 1'b1)

  // ==========================================================================
  // First cycle after a reset
  // ==========================================================================
  // Each reset is sampled in clk_core only to find the first core edge after
  // its release. The other domains must be running, so the release of the
  // power-on reset does not count.
  logic in_q = 1'b1;
  logic core_q = 1'b1;
  logic out_q = 1'b1;

  always @(posedge clk_core_i) begin
    in_q   <= rst_in_ni;
    core_q <= rst_core_ni;
    out_q  <= rst_out_ni;
  end

  `FRC_COVER_CLK(AccessAfterInputReset, psel_i && rst_in_ni && !in_q && core_q, clk_core_i, 1'b1)
  `FRC_COVER_CLK(AccessAfterCoreReset, psel_i && rst_core_ni && !core_q && in_q && out_q,
                 clk_core_i, 1'b1)
  `FRC_COVER_CLK(AccessAfterOutputReset, psel_i && rst_out_ni && !out_q && core_q, clk_core_i, 1'b1)
  `FRC_COVER_CLK(BeatAfterInputReset, s_axis_tvalid_i && rst_in_ni && !$past(rst_in_ni)
                 && rst_core_ni, clk_in_i, 1'b1)

endmodule

bind frc_top frc_tb_cover u_tb_cover (
    .clk_in_i       (clk_in_i),
    .clk_core_i     (clk_core_i),
    .clk_out_i      (clk_out_i),
    .rst_in_ni      (rst_in_ni),
    .rst_core_ni    (rst_core_ni),
    .rst_out_ni     (rst_out_ni),
    .rst_core_n     (rst_core_n),
    .frame_start_i  (frame_start),
    .desc_i         (desc),
    .events_i       (events),
    .s_axis_tvalid_i(s_axis_tvalid_i),
    .s_axis_tready_i(s_axis_tready_o),
    .s_axis_tlast_i (s_axis_tlast_i),
    .vid_de_i       (vid_de_o),
    .psel_i         (psel_i),
    .m_axi_arvalid_i(m_axi_arvalid_o),
    .m_axi_arready_i(m_axi_arready_i),
    .m_axi_rvalid_i (m_axi_rvalid_i),
    .m_axi_rready_i (m_axi_rready_o),
    .m_axi_rlast_i  (m_axi_rlast_i)
);
