// ============================================================================
// frc_capture.sv : input stream capture into tiled frame buffers
// ============================================================================

`include "frc_assert.svh"

module frc_capture
  import frc_pkg::*;
  import frc_mem_pkg::*;
  import frc_reg_pkg::*;
  import frc_cap_pkg::*;
(
    input logic      clk_in_i,
    // Assertions sample both resets in their conditions.
    /* verilator lint_off SYNCASYNCNET */
    input logic      rst_in_ni,
    input logic      clk_i,
    input logic      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Capture reads the enable, the picture size and the frame memory bases.
    /* verilator lint_off UNUSEDSIGNAL */
    input frc_cfg_t  cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input frc_time_t now_i,

    // AXI4-Stream video in, clk_in
    input  logic       s_tvalid_i,
    output logic       s_tready_o,
    input  frc_group_t s_tdata_i,
    input  logic       s_tuser_i,
    input  logic       s_tlast_i,

    // buffers
    input  logic        free_valid_i,
    input  frc_buf_t    free_buf_i,
    output logic        free_take_o,
    output logic        src_valid_o,
    input  logic        src_ready_i,
    output logic        src_discard_o,
    output frc_source_t src_o,

    // pages of each taken buffer
    output logic           pages_valid_o,
    output frc_buf_t       pages_buf_o,
    output frc_buf_pages_t pages_o,

    // memory port write client
    output logic         wr_req_valid_o,
    input  logic         wr_req_ready_i,
    output frc_mem_req_t wr_req_o,
    output logic         wr_data_valid_o,
    input  logic         wr_data_ready_i,
    output frc_wr_data_t wr_data_o,
    input  logic         wr_rsp_valid_i,
    input  frc_wr_rsp_t  wr_rsp_i,

    output frc_events_t events_o,
    output logic        idle_o
);

  localparam int unsigned FifoDepth = 16;

  // ==========================================================================
  // Picture setup to clk_in
  // ==========================================================================
  // The setup is offered whenever the crossing is free, so it is resent
  // after either side leaves reset and follows every change.
  frc_cap_setup_t setup_core;
  frc_cap_setup_t setup_in;
  logic           setup_ready;
  logic           setup_arrived;

  assign setup_core.live   = 1'b1;
  assign setup_core.enable = cfg_i.enable && !cfg_i.stop;
  assign setup_core.width  = cfg_i.width;
  assign setup_core.height = cfg_i.height;

  frc_reqack_sync #(
      .Width($bits(frc_cap_setup_t))
  ) u_setup_sync (
      .src_clk_i  (clk_i),
      .src_rst_ni (rst_ni),
      .src_valid_i(setup_ready),
      .src_ready_o(setup_ready),
      .src_data_i (setup_core),
      .dst_clk_i  (clk_in_i),
      .dst_rst_ni (rst_in_ni),
      .dst_valid_o(setup_arrived),
      .dst_data_o (setup_in)
  );

  // ==========================================================================
  // Stream checks, clk_in
  // ==========================================================================
  logic           push_valid;
  logic           push_ready;
  frc_cap_entry_t push_entry;

  frc_cap_stream u_stream (
      .clk_i       (clk_in_i),
      .rst_ni      (rst_in_ni),
      .setup_i     (setup_in),
      .s_tvalid_i  (s_tvalid_i),
      .s_tready_o  (s_tready_o),
      .s_tdata_i   (s_tdata_i),
      .s_tuser_i   (s_tuser_i),
      .s_tlast_i   (s_tlast_i),
      .push_valid_o(push_valid),
      .push_ready_i(push_ready),
      .push_entry_o(push_entry)
  );

  // ==========================================================================
  // Capture FIFO and input reset
  // ==========================================================================
  // The core reads the FIFO in every cycle, so it fills only if clk_in runs
  // faster than the core. An input reset reaches the core as the fall of the
  // read half's live level, on a core edge and after the last entry that the
  // half hands out.
  logic           entry_valid;
  frc_cap_entry_t entry;
  logic           in_live_core;

  frc_async_fifo #(
      .Width($bits(frc_cap_entry_t)),
      .Depth(FifoDepth)
  ) u_fifo (
      .wr_clk_i  (clk_in_i),
      .wr_rst_ni (rst_in_ni),
      .wr_valid_i(push_valid),
      .wr_ready_o(push_ready),
      .wr_data_i (push_entry),
      /* verilator lint_off PINCONNECTEMPTY */
      // TREADY never waits on the FIFO level, and the input side sees its
      // own reset through the setup crossing.
      .wr_count_o(),
      .wr_live_o (),
      /* verilator lint_on PINCONNECTEMPTY */
      .rd_clk_i  (clk_i),
      .rd_rst_ni (rst_ni),
      .rd_valid_o(entry_valid),
      .rd_ready_i(1'b1),
      .rd_data_o (entry),
      .rd_live_o (in_live_core)
  );

  // ==========================================================================
  // Frame control
  // ==========================================================================
  logic                               beat_valid;
  frc_cap_beat_t                      beat;
  frc_cap_layout_t  [  SlotCount-1:0] layout;
  logic             [  SlotCount-1:0] killed;
  frc_cap_slot_ev_t                   band_overflow;
  frc_cap_slot_ev_t                   qtr_overflow;
  frc_cap_slot_ev_t                   band_push;
  frc_cap_slot_ev_t                   qtr_push;
  frc_cap_slot_ev_t                   tile_done;
  frc_cap_slot_ev_t                   qtr_done;
  frc_cap_slot_ev_t                   grant;
  frc_cap_rsp_ev_t                    rsp;
  frc_cap_slot_ev_t                   diff_valid;
  logic             [DiffSumBits-1:0] diff;

  frc_cap_frame u_frame (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .fb_base_i      (cfg_i.fb_base),
      .fb_stride_i    (cfg_i.fb_stride),
      .qtr_base_i     (cfg_i.qtr_base),
      .qtr_stride_i   (cfg_i.qtr_stride),
      .now_i          (now_i),
      .in_live_i      (in_live_core),
      .entry_valid_i  (entry_valid),
      .entry_i        (entry),
      .free_valid_i   (free_valid_i),
      .free_buf_i     (free_buf_i),
      .free_take_o    (free_take_o),
      .src_valid_o    (src_valid_o),
      .src_ready_i    (src_ready_i),
      .src_discard_o  (src_discard_o),
      .src_o          (src_o),
      .pages_valid_o  (pages_valid_o),
      .pages_buf_o    (pages_buf_o),
      .pages_o        (pages_o),
      .beat_valid_o   (beat_valid),
      .beat_o         (beat),
      .layout_o       (layout),
      .killed_o       (killed),
      .band_overflow_i(band_overflow),
      .qtr_overflow_i (qtr_overflow),
      .band_job_i     (band_push),
      .qtr_job_i      (qtr_push),
      .tile_done_i    (tile_done),
      .qtr_done_i     (qtr_done),
      .grant_i        (grant),
      .rsp_i          (rsp),
      .diff_valid_i   (diff_valid),
      .diff_i         (diff),
      .events_o       (events_o),
      .quiet_o        (idle_o)
  );

  // ==========================================================================
  // Band buffer and tiles
  // ==========================================================================
  logic              band_job_valid;
  logic              band_job_ready;
  frc_cap_band_job_t band_job;
  logic              tile_done_half;
  logic              band_rd_en;
  logic              band_rd_half;
  frc_band_addr_t    band_rd_addr;
  frc_band_word_t    band_rd_data;

  frc_cap_band u_band (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .beat_valid_i   (beat_valid),
      .beat_i         (beat),
      .overflow_o     (band_overflow),
      .job_valid_o    (band_job_valid),
      .job_ready_i    (band_job_ready),
      .job_o          (band_job),
      .job_push_o     (band_push),
      .job_done_i     (tile_done.valid),
      .job_done_half_i(tile_done_half),
      .rd_en_i        (band_rd_en),
      .rd_half_i      (band_rd_half),
      .rd_addr_i      (band_rd_addr),
      .rd_data_o      (band_rd_data)
  );

  localparam int unsigned SrcTiles = 0;
  localparam int unsigned SrcQuarter = 1;
  localparam int unsigned NumSources = 2;

  logic           [NumSources-1:0] req_valid;
  logic           [NumSources-1:0] req_ready;
  frc_cap_burst_t [NumSources-1:0] req;
  logic           [NumSources-1:0] data_valid;
  logic           [NumSources-1:0] data_ready;
  frc_cap_wbeat_t [NumSources-1:0] data;

  frc_cap_tiles u_tiles (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .job_valid_i    (band_job_valid),
      .job_ready_o    (band_job_ready),
      .job_i          (band_job),
      .job_done_o     (tile_done),
      .job_done_half_o(tile_done_half),
      .layout_i       (layout),
      .killed_i       (killed),
      .rd_en_o        (band_rd_en),
      .rd_half_o      (band_rd_half),
      .rd_addr_o      (band_rd_addr),
      .rd_data_i      (band_rd_data),
      .req_valid_o    (req_valid[SrcTiles]),
      .req_ready_i    (req_ready[SrcTiles]),
      .req_o          (req[SrcTiles]),
      .data_valid_o   (data_valid[SrcTiles]),
      .data_ready_i   (data_ready[SrcTiles]),
      .data_o         (data[SrcTiles])
  );

  // ==========================================================================
  // Quarter copy and signatures
  // ==========================================================================
  logic           qbeat_valid;
  frc_cap_qbeat_t qbeat;

  frc_cap_quarter u_quarter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .beat_valid_i (beat_valid),
      .beat_i       (beat),
      .overflow_o   (qtr_overflow),
      .qbeat_valid_o(qbeat_valid),
      .qbeat_o      (qbeat),
      .job_push_o   (qtr_push),
      .job_done_o   (qtr_done),
      .layout_i     (layout),
      .killed_i     (killed),
      .req_valid_o  (req_valid[SrcQuarter]),
      .req_ready_i  (req_ready[SrcQuarter]),
      .req_o        (req[SrcQuarter]),
      .data_valid_o (data_valid[SrcQuarter]),
      .data_ready_i (data_ready[SrcQuarter]),
      .data_o       (data[SrcQuarter])
  );

  frc_cap_signature u_signature (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .qbeat_valid_i(qbeat_valid),
      .qbeat_i      (qbeat),
      .diff_valid_o (diff_valid),
      .diff_o       (diff)
  );

  // ==========================================================================
  // Write client
  // ==========================================================================
  frc_cap_writer #(
      .NumSources(NumSources)
  ) u_writer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_valid_i    (req_valid),
      .req_ready_o    (req_ready),
      .req_i          (req),
      .data_valid_i   (data_valid),
      .data_ready_o   (data_ready),
      .data_i         (data),
      .grant_o        (grant),
      .rsp_o          (rsp),
      .wr_req_valid_o (wr_req_valid_o),
      .wr_req_ready_i (wr_req_ready_i),
      .wr_req_o       (wr_req_o),
      .wr_data_valid_o(wr_data_valid_o),
      .wr_data_ready_i(wr_data_ready_i),
      .wr_data_o      (wr_data_o),
      .wr_rsp_valid_i (wr_rsp_valid_i),
      .wr_rsp_i       (wr_rsp_i)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
  int unsigned burst_end;

  assign burst_end = 32'(wr_req_o.addr[PageBits-1:0]) + (32'(wr_req_o.len) + 1) * AxiBeatBytes;

  // The setup crossing takes a core reset into clk_in on the third edge.
  `FRC_ASSERT_CLK(ReadyOnlyOutOfReset, !rst_ni [* 4] |-> !s_tready_o, clk_in_i, rst_in_ni)
  `FRC_ASSERT_STABLE(WrReqStable, wr_req_valid_o, wr_req_ready_i, wr_req_o)
  `FRC_ASSERT_STABLE(WrDataStable, wr_data_valid_o, wr_data_ready_i, wr_data_o)
  `FRC_ASSERT_STABLE(SrcStable, src_valid_o, src_ready_i, {src_o, src_discard_o})
  `FRC_ASSERT(TakeOnlyOffered, free_take_o |-> free_valid_i)
  `FRC_ASSERT(CaptureTags, wr_req_valid_o |-> wr_req_o.tag < frc_tag_t'(CapTags))
  `FRC_ASSERT(BurstInPage, wr_req_valid_o |-> burst_end <= PageBytes)
  `FRC_COVER(SetupArrived, setup_arrived)

endmodule
