// ============================================================================
// frc_top.sv : Bingol-FRC frame-rate converter top level
// ============================================================================

`include "frc_assert.svh"

module frc_top
  import frc_pkg::*;
  import frc_mem_pkg::*;
  import frc_reg_pkg::*;
(
    // clocks and resets
    input logic clk_in_i,
    input logic rst_in_ni,
    input logic clk_core_i,
    input logic rst_core_ni,
    input logic clk_out_i,
    input logic rst_out_ni,

    // AXI4-Stream video in, clk_in
    input  logic                 s_axis_tvalid_i,
    output logic                 s_axis_tready_o,
    input  logic [GroupBits-1:0] s_axis_tdata_i,
    input  logic [          0:0] s_axis_tuser_i,
    input  logic                 s_axis_tlast_i,

    // raster out, clk_out
    output logic                 vid_de_o,
    output logic                 vid_hsync_o,
    output logic                 vid_vsync_o,
    output logic [GroupBits-1:0] vid_data_o,

    // AXI4 master, clk_core
    output logic [  AxiIdBits-1:0] m_axi_awid_o,
    output logic [AxiAddrBits-1:0] m_axi_awaddr_o,
    output logic [ AxiLenBits-1:0] m_axi_awlen_o,
    output logic [            2:0] m_axi_awsize_o,
    output logic [            1:0] m_axi_awburst_o,
    output logic                   m_axi_awlock_o,
    output logic [            3:0] m_axi_awcache_o,
    output logic [            2:0] m_axi_awprot_o,
    output logic [            3:0] m_axi_awqos_o,
    output logic                   m_axi_awvalid_o,
    input  logic                   m_axi_awready_i,
    output logic [AxiDataBits-1:0] m_axi_wdata_o,
    output logic [AxiStrbBits-1:0] m_axi_wstrb_o,
    output logic                   m_axi_wlast_o,
    output logic                   m_axi_wvalid_o,
    input  logic                   m_axi_wready_i,
    input  logic [  AxiIdBits-1:0] m_axi_bid_i,
    input  logic [            1:0] m_axi_bresp_i,
    input  logic                   m_axi_bvalid_i,
    output logic                   m_axi_bready_o,
    output logic [  AxiIdBits-1:0] m_axi_arid_o,
    output logic [AxiAddrBits-1:0] m_axi_araddr_o,
    output logic [ AxiLenBits-1:0] m_axi_arlen_o,
    output logic [            2:0] m_axi_arsize_o,
    output logic [            1:0] m_axi_arburst_o,
    output logic                   m_axi_arlock_o,
    output logic [            3:0] m_axi_arcache_o,
    output logic [            2:0] m_axi_arprot_o,
    output logic [            3:0] m_axi_arqos_o,
    output logic                   m_axi_arvalid_o,
    input  logic                   m_axi_arready_i,
    input  logic [  AxiIdBits-1:0] m_axi_rid_i,
    input  logic [AxiDataBits-1:0] m_axi_rdata_i,
    input  logic [            1:0] m_axi_rresp_i,
    input  logic                   m_axi_rlast_i,
    input  logic                   m_axi_rvalid_i,
    output logic                   m_axi_rready_o,

    // APB4 slave, clk_core
    input  logic                   psel_i,
    input  logic                   penable_i,
    input  logic                   pwrite_i,
    input  logic [RegAddrBits-1:0] paddr_i,
    input  logic [           31:0] pwdata_i,
    input  logic [            3:0] pstrb_i,
    input  logic [            2:0] pprot_i,
    output logic [           31:0] prdata_o,
    output logic                   pready_o,
    output logic                   pslverr_o,

    output logic irq_o
);

  // ==========================================================================
  // Reset synchronizers
  // ==========================================================================
  logic rst_in_n;
  logic rst_core_n;
  logic rst_out_n;

  frc_reset_sync u_rst_in (
      .clk_i (clk_in_i),
      .rst_ni(rst_in_ni),
      .rst_no(rst_in_n)
  );

  frc_reset_sync u_rst_core (
      .clk_i (clk_core_i),
      .rst_ni(rst_core_ni),
      .rst_no(rst_core_n)
  );

  frc_reset_sync u_rst_out (
      .clk_i (clk_out_i),
      .rst_ni(rst_out_ni),
      .rst_no(rst_out_n)
  );

  // ==========================================================================
  // Unit interconnect
  // ==========================================================================
  frc_cfg_t cfg;
  frc_status_t status;
  frc_events_t ev_capture;
  frc_events_t ev_sequencer;
  frc_events_t ev_output;
  frc_events_t ev_cache;
  frc_events_t ev_interp;
  frc_events_t ev_memport;
  frc_events_t ev_cadence;
  frc_events_t ev_coarse;
  frc_events_t ev_refine;
  frc_events_t ev_occlusion;
  frc_events_t events;

  // frame timing
  frc_time_t now;
  logic frame_apply;
  logic frame_start;
  logic frame_restart;
  frc_time_t frame_stamp;
  frc_time_t frame_length;

  // buffer ownership
  logic free_valid;
  frc_buf_t free_buf;
  logic free_take;
  logic src_valid;
  logic src_ready;
  logic src_discard;
  frc_source_t src;
  logic cap_valid;
  logic cap_idle;
  logic mem_idle;
  logic cap_ready;
  logic cap_discard;
  frc_source_t cap_src;
  logic in_frame_valid;
  logic retire;
  logic inval_valid;
  logic inval_ready;
  frc_buf_t inval_buf;
  logic [MaxBuffers-1:0] buf_bank;

  // captured layout of each buffer
  localparam int unsigned BufSelBits = $clog2(MaxBuffers);
  logic pages_valid;
  frc_buf_t pages_buf;
  frc_buf_pages_t pages_new;
  frc_buf_pages_t [MaxBuffers-1:0] buf_pages;
  logic [MaxBuffers-1:0] pages_written;

  // descriptors
  frc_desc_t desc;

  frc_desc_t next_desc;
  logic next_desc_valid;

  logic [NumRdClients-1:0] rd_req_ready;
  logic [NumRdClients-1:0] rd_rsp_valid;
  logic [NumWrClients-1:0] wr_req_ready;
  logic [NumWrClients-1:0] wr_data_ready;
  logic [NumWrClients-1:0] wr_rsp_valid;
  logic cvec_req_valid;
  logic cvec_req_next;
  frc_tile_row_t cvec_req_row;
  frc_block_col_t cvec_req_col;

  // coarse vector field
  logic field_ready;
  frc_vec_t global_vec;
  logic rf_cvec_req_valid;
  frc_tile_row_t rf_cvec_req_row;
  frc_block_col_t rf_cvec_req_col;
  logic rf_cvec_rsp_valid;
  frc_cvec_t rf_cvec_rsp;

  // cache windows of the interpolator and tiles of the refinement, 0 for A
  // and 1 for B
  localparam int unsigned NumWinPorts = 2;
  logic [NumWinPorts-1:0] win_req_valid;
  logic [NumWinPorts-1:0] win_req_ready;
  frc_win_req_t [NumWinPorts-1:0] win_req;
  logic [NumWinPorts-1:0] win_rsp_valid;
  frc_win_rsp_t [NumWinPorts-1:0] win_rsp;
  logic [1:0] tile_req_valid;
  logic [1:0] tile_req_ready;
  frc_tile_req_t [1:0] tile_req;
  logic [1:0] tile_rsp_valid;
  frc_tile_rsp_t [1:0] tile_rsp;

  // prefetch guidance
  logic [TileRowBits-1:0] consume_row;
  logic cvec_rsp_valid;
  frc_cvec_t cvec_rsp;

  // motion path
  logic motion_replay;
  logic motion_start;
  logic refine_busy;
  logic refine_valid;
  logic refine_ready;
  frc_refine_out_t refine_out;
  logic median_valid;
  logic median_ready;
  frc_vec_group_t median_out;
  logic motion_valid;
  logic motion_ready;
  frc_group_motion_t motion;

  // output words to clk_out
  logic out_valid;
  logic out_ready;
  logic out_low;
  logic out_live;
  logic active_soon;
  logic active_near;
  frc_out_word_t out_word;

  // memory clients
  logic [NumRdClients-1:0] rd_req_valid;
  frc_mem_req_t [NumRdClients-1:0] rd_req;
  frc_rd_rsp_t rd_rsp;
  logic rescue_first;
  logic [NumWrClients-1:0] wr_req_valid;
  frc_mem_req_t [NumWrClients-1:0] wr_req;
  logic [NumWrClients-1:0] wr_data_valid;
  frc_wr_data_t [NumWrClients-1:0] wr_data;
  frc_wr_rsp_t wr_rsp;

  // ==========================================================================
  // Capture
  // ==========================================================================
  frc_capture u_capture (
      .clk_in_i       (clk_in_i),
      .rst_in_ni      (rst_in_n),
      .clk_i          (clk_core_i),
      .rst_ni         (rst_core_n),
      .cfg_i          (cfg),
      .now_i          (now),
      .s_tvalid_i     (s_axis_tvalid_i),
      .s_tready_o     (s_axis_tready_o),
      .s_tdata_i      (frc_group_t'(s_axis_tdata_i)),
      .s_tuser_i      (s_axis_tuser_i[0]),
      .s_tlast_i      (s_axis_tlast_i),
      .free_valid_i   (free_valid),
      .free_buf_i     (free_buf),
      .free_take_o    (free_take),
      .src_valid_o    (cap_valid),
      .src_ready_i    (cap_ready),
      .src_discard_o  (cap_discard),
      .src_o          (cap_src),
      .pages_valid_o  (pages_valid),
      .pages_buf_o    (pages_buf),
      .pages_o        (pages_new),
      .wr_req_valid_o (wr_req_valid[FRC_WR_CAPTURE]),
      .wr_req_ready_i (wr_req_ready[FRC_WR_CAPTURE]),
      .wr_req_o       (wr_req[FRC_WR_CAPTURE]),
      .wr_data_valid_o(wr_data_valid[FRC_WR_CAPTURE]),
      .wr_data_ready_i(wr_data_ready[FRC_WR_CAPTURE]),
      .wr_data_o      (wr_data[FRC_WR_CAPTURE]),
      .wr_rsp_valid_i (wr_rsp_valid[FRC_WR_CAPTURE]),
      .wr_rsp_i       (wr_rsp),
      .events_o       (ev_capture),
      .idle_o         (cap_idle)
  );

  // ==========================================================================
  // Cadence detector
  // ==========================================================================
  if (IsGaming) begin : gen_no_cadence
    assign src_valid      = cap_valid;
    assign cap_ready      = src_ready;
    assign src_discard    = cap_discard;
    assign src            = cap_src;
    assign status.cadence = '0;
    assign ev_cadence     = '0;
  end else begin : gen_cadence
    frc_cadence u_cadence (
        .clk_i        (clk_core_i),
        .rst_ni       (rst_core_n),
        .cfg_i        (cfg),
        .src_valid_i  (cap_valid),
        .src_ready_o  (cap_ready),
        .src_discard_i(cap_discard),
        .src_i        (cap_src),
        .src_valid_o  (src_valid),
        .src_ready_i  (src_ready),
        .src_discard_o(src_discard),
        .src_o        (src),
        .status_o     (status.cadence),
        .events_o     (ev_cadence)
    );
  end

  // Every frame that capture lists, before the cadence detector, times the
  // output servo and variable refresh.
  assign in_frame_valid = cap_valid && cap_ready && !cap_discard;

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  frc_sequencer u_sequencer (
      .clk_i            (clk_core_i),
      .rst_ni           (rst_core_n),
      .cfg_i            (cfg),
      .frame_start_i    (frame_start),
      .frame_restart_i  (frame_restart),
      .frame_stamp_i    (frame_stamp),
      .frame_length_i   (frame_length),
      .free_valid_o     (free_valid),
      .free_buf_o       (free_buf),
      .free_take_i      (free_take),
      .src_valid_i      (src_valid),
      .src_ready_o      (src_ready),
      .src_discard_i    (src_discard),
      .src_i            (src),
      .field_ready_i    (field_ready),
      .desc_o           (desc),
      .next_desc_o      (next_desc),
      .next_desc_valid_o(next_desc_valid),
      .retire_i         (retire),
      .inval_valid_o    (inval_valid),
      .inval_buf_o      (inval_buf),
      .inval_ready_i    (inval_ready),
      .buf_bank_o       (buf_bank),
      .events_o         (ev_sequencer)
  );

  // Every reader addresses a buffer through the pages it was captured with.
  frc_buf_pages u_buf_pages (
      .clk_i        (clk_core_i),
      .rst_ni       (rst_core_n),
      .write_i      (pages_valid),
      .write_buf_i  (pages_buf),
      .write_pages_i(pages_new),
      .pages_o      (buf_pages),
      .written_o    (pages_written)
  );

  // ==========================================================================
  // Output timing
  // ==========================================================================
  frc_output u_output (
      .clk_i           (clk_core_i),
      .rst_ni          (rst_core_n),
      .clk_out_i       (clk_out_i),
      .rst_out_ni      (rst_out_n),
      .cfg_i           (cfg),
      .in_frame_valid_i(in_frame_valid),
      .in_frame_stamp_i(cap_src.stamp),
      .now_o           (now),
      .frame_apply_o   (frame_apply),
      .frame_start_o   (frame_start),
      .frame_restart_o (frame_restart),
      .frame_stamp_o   (frame_stamp),
      .frame_length_o  (frame_length),
      .word_valid_i    (out_valid),
      .word_ready_o    (out_ready),
      .word_i          (out_word),
      .word_low_o      (out_low),
      .word_live_o     (out_live),
      .active_soon_o   (active_soon),
      .active_near_o   (active_near),
      .vid_de_o        (vid_de_o),
      .vid_hsync_o     (vid_hsync_o),
      .vid_vsync_o     (vid_vsync_o),
      .vid_data_o      (vid_data_o),
      .lock_status_o   (status.lock),
      .events_o        (ev_output)
  );

  // ==========================================================================
  // Reference cache
  // ==========================================================================
  frc_cache #(
      .NumPorts(NumWinPorts)
  ) u_cache (
      .clk_i            (clk_core_i),
      .rst_ni           (rst_core_n),
      .cfg_i            (cfg),
      .frame_start_i    (frame_start),
      .desc_i           (desc),
      .next_desc_i      (next_desc),
      .next_desc_valid_i(next_desc_valid),
      .buf_bank_i       (buf_bank),
      .buf_pages_i      (buf_pages),
      .motion_start_i   (motion_start),
      .refine_busy_i    (refine_busy),
      .win_req_valid_i  (win_req_valid),
      .win_req_ready_o  (win_req_ready),
      .win_req_i        (win_req),
      .win_rsp_valid_o  (win_rsp_valid),
      .win_rsp_o        (win_rsp),
      .tile_req_valid_i (tile_req_valid),
      .tile_req_ready_o (tile_req_ready),
      .tile_req_i       (tile_req),
      .tile_rsp_valid_o (tile_rsp_valid),
      .tile_rsp_o       (tile_rsp),
      .consume_row_i    (consume_row),
      .cvec_req_valid_o (cvec_req_valid),
      .cvec_req_next_o  (cvec_req_next),
      .cvec_req_row_o   (cvec_req_row),
      .cvec_req_col_o   (cvec_req_col),
      .cvec_rsp_valid_i (cvec_rsp_valid),
      .cvec_rsp_i       (cvec_rsp),
      .inval_valid_i    (inval_valid),
      .inval_buf_i      (inval_buf),
      .inval_ready_o    (inval_ready),
      .rd_req_valid_o   (rd_req_valid[FRC_RD_CACHE]),
      .rd_req_ready_i   (rd_req_ready[FRC_RD_CACHE]),
      .rd_req_o         (rd_req[FRC_RD_CACHE]),
      .rd_rsp_valid_i   (rd_rsp_valid[FRC_RD_CACHE]),
      .rd_rsp_i         (rd_rsp),
      .events_o         (ev_cache)
  );

  // ==========================================================================
  // Coarse estimator
  // ==========================================================================
  frc_coarse u_coarse (
      .clk_i            (clk_core_i),
      .rst_ni           (rst_core_n),
      .cfg_i            (cfg),
      .frame_start_i    (frame_start),
      .next_desc_i      (next_desc),
      .next_desc_valid_i(next_desc_valid),
      .buf_pages_i      (buf_pages),
      .field_ready_o    (field_ready),
      .global_vec_o     (global_vec),
      .pf_req_valid_i   (cvec_req_valid),
      .pf_req_next_i    (cvec_req_next),
      .pf_req_row_i     (cvec_req_row),
      .pf_req_col_i     (cvec_req_col),
      .pf_rsp_valid_o   (cvec_rsp_valid),
      .pf_rsp_o         (cvec_rsp),
      .rf_req_valid_i   (rf_cvec_req_valid),
      .rf_req_row_i     (rf_cvec_req_row),
      .rf_req_col_i     (rf_cvec_req_col),
      .rf_rsp_valid_o   (rf_cvec_rsp_valid),
      .rf_rsp_o         (rf_cvec_rsp),
      .rd_req_valid_o   (rd_req_valid[FRC_RD_COARSE]),
      .rd_req_ready_i   (rd_req_ready[FRC_RD_COARSE]),
      .rd_req_o         (rd_req[FRC_RD_COARSE]),
      .rd_rsp_valid_i   (rd_rsp_valid[FRC_RD_COARSE]),
      .rd_rsp_i         (rd_rsp),
      .wr_req_valid_o   (wr_req_valid[FRC_WR_COARSE]),
      .wr_req_ready_i   (wr_req_ready[FRC_WR_COARSE]),
      .wr_req_o         (wr_req[FRC_WR_COARSE]),
      .wr_data_valid_o  (wr_data_valid[FRC_WR_COARSE]),
      .wr_data_ready_i  (wr_data_ready[FRC_WR_COARSE]),
      .wr_data_o        (wr_data[FRC_WR_COARSE]),
      .wr_rsp_valid_i   (wr_rsp_valid[FRC_WR_COARSE]),
      .wr_rsp_i         (wr_rsp),
      .events_o         (ev_coarse)
  );

  // ==========================================================================
  // Refinement, vector median and occlusion
  // ==========================================================================
  // After an output reset the interpolator replays the frame it shows, with
  // the same descriptor, and the motion of that frame starts again with it.
  assign motion_start = frame_start || motion_replay;

  frc_refine u_refine (
      .clk_i           (clk_core_i),
      .rst_ni          (rst_core_n),
      .cfg_i           (cfg),
      .frame_start_i   (motion_start),
      .desc_i          (desc),
      .cvec_req_valid_o(rf_cvec_req_valid),
      .cvec_req_row_o  (rf_cvec_req_row),
      .cvec_req_col_o  (rf_cvec_req_col),
      .cvec_rsp_valid_i(rf_cvec_rsp_valid),
      .cvec_rsp_i      (rf_cvec_rsp),
      .tile_req_valid_o(tile_req_valid),
      .tile_req_ready_i(tile_req_ready),
      .tile_req_o      (tile_req),
      .tile_rsp_valid_i(tile_rsp_valid),
      .tile_rsp_i      (tile_rsp),
      .out_valid_o     (refine_valid),
      .out_ready_i     (refine_ready),
      .out_o           (refine_out),
      .refine_busy_o   (refine_busy),
      .events_o        (ev_refine)
  );

  frc_median u_median (
      .clk_i        (clk_core_i),
      .rst_ni       (rst_core_n),
      .cfg_i        (cfg),
      .frame_start_i(motion_start),
      .desc_i       (desc),
      .in_valid_i   (refine_valid),
      .in_ready_o   (refine_ready),
      .in_i         (refine_out),
      .out_valid_o  (median_valid),
      .out_ready_i  (median_ready),
      .out_o        (median_out)
  );

  frc_occlusion u_occlusion (
      .clk_i         (clk_core_i),
      .rst_ni        (rst_core_n),
      .cfg_i         (cfg),
      .frame_start_i (motion_start),
      .desc_i        (desc),
      .in_valid_i    (median_valid),
      .in_ready_o    (median_ready),
      .in_i          (median_out),
      .motion_valid_o(motion_valid),
      .motion_ready_i(motion_ready),
      .motion_o      (motion),
      .events_o      (ev_occlusion)
  );

  // ==========================================================================
  // Interpolator
  // ==========================================================================
  frc_interp u_interp (
      .clk_i          (clk_core_i),
      .rst_ni         (rst_core_n),
      .cfg_i          (cfg),
      .frame_start_i  (frame_start),
      .desc_i         (desc),
      .buf_pages_i    (buf_pages),
      .motion_valid_i (motion_valid),
      .motion_ready_o (motion_ready),
      .motion_i       (motion),
      .win_req_valid_o(win_req_valid[1:0]),
      .win_req_ready_i(win_req_ready[1:0]),
      .win_req_o      (win_req[1:0]),
      .win_rsp_valid_i(win_rsp_valid[1:0]),
      .win_rsp_i      (win_rsp[1:0]),
      .consume_row_o  (consume_row),
      .rd_req_valid_o (rd_req_valid[FRC_RD_RESCUE]),
      .rd_req_ready_i (rd_req_ready[FRC_RD_RESCUE]),
      .rd_req_o       (rd_req[FRC_RD_RESCUE]),
      .rd_rsp_valid_i (rd_rsp_valid[FRC_RD_RESCUE]),
      .rd_rsp_i       (rd_rsp),
      .rescue_first_o (rescue_first),
      .out_valid_o    (out_valid),
      .out_ready_i    (out_ready),
      .out_low_i      (out_low),
      .out_live_i     (out_live),
      .active_soon_i  (active_soon),
      .active_near_i  (active_near),
      .out_o          (out_word),
      .retire_o       (retire),
      .replay_o       (motion_replay),
      .events_o       (ev_interp)
  );


  // ==========================================================================
  // Memory port
  // ==========================================================================
  frc_axi_ax_t axi_aw;
  frc_axi_w_t  axi_w;
  frc_axi_b_t  axi_b;
  frc_axi_ax_t axi_ar;
  frc_axi_r_t  axi_r;

  frc_memport u_memport (
      .clk_i          (clk_core_i),
      .rst_ni         (rst_core_n),
      .cfg_i          (cfg),
      .rd_req_valid_i (rd_req_valid),
      .rd_req_ready_o (rd_req_ready),
      .rd_req_i       (rd_req),
      .rd_rsp_valid_o (rd_rsp_valid),
      .rd_rsp_o       (rd_rsp),
      .rescue_first_i (rescue_first),
      .wr_req_valid_i (wr_req_valid),
      .wr_req_ready_o (wr_req_ready),
      .wr_req_i       (wr_req),
      .wr_data_valid_i(wr_data_valid),
      .wr_data_ready_o(wr_data_ready),
      .wr_data_i      (wr_data),
      .wr_rsp_valid_o (wr_rsp_valid),
      .wr_rsp_o       (wr_rsp),
      .aw_valid_o     (m_axi_awvalid_o),
      .aw_ready_i     (m_axi_awready_i),
      .aw_o           (axi_aw),
      .w_valid_o      (m_axi_wvalid_o),
      .w_ready_i      (m_axi_wready_i),
      .w_o            (axi_w),
      .b_valid_i      (m_axi_bvalid_i),
      .b_ready_o      (m_axi_bready_o),
      .b_i            (axi_b),
      .ar_valid_o     (m_axi_arvalid_o),
      .ar_ready_i     (m_axi_arready_i),
      .ar_o           (axi_ar),
      .r_valid_i      (m_axi_rvalid_i),
      .r_ready_o      (m_axi_rready_o),
      .r_i            (axi_r),
      .idle_o         (mem_idle),
      .events_o       (ev_memport)
  );

  assign m_axi_awid_o = axi_aw.id;
  assign m_axi_awaddr_o = axi_aw.addr;
  assign m_axi_awlen_o = axi_aw.len;
  assign m_axi_awsize_o = axi_aw.size;
  assign m_axi_awburst_o = axi_aw.burst;
  assign m_axi_awlock_o = axi_aw.lock;
  assign m_axi_awcache_o = axi_aw.cache;
  assign m_axi_awprot_o = axi_aw.prot;
  assign m_axi_awqos_o = axi_aw.qos;
  assign m_axi_wdata_o = axi_w.data;
  assign m_axi_wstrb_o = axi_w.strb;
  assign m_axi_wlast_o = axi_w.last;
  assign axi_b.id = m_axi_bid_i;
  assign axi_b.resp = frc_resp_e'(m_axi_bresp_i);
  assign m_axi_arid_o = axi_ar.id;
  assign m_axi_araddr_o = axi_ar.addr;
  assign m_axi_arlen_o = axi_ar.len;
  assign m_axi_arsize_o = axi_ar.size;
  assign m_axi_arburst_o = axi_ar.burst;
  assign m_axi_arlock_o = axi_ar.lock;
  assign m_axi_arcache_o = axi_ar.cache;
  assign m_axi_arprot_o = axi_ar.prot;
  assign m_axi_arqos_o = axi_ar.qos;
  assign axi_r.id = m_axi_rid_i;
  assign axi_r.data = m_axi_rdata_i;
  assign axi_r.resp = frc_resp_e'(m_axi_rresp_i);
  assign axi_r.last = m_axi_rlast_i;

  // ==========================================================================
  // Registers
  // ==========================================================================
  // Each event index is driven by exactly one unit, so an OR merges them.
  assign events = ev_capture | ev_sequencer | ev_output | ev_cache | ev_interp | ev_memport |
      ev_cadence | ev_coarse | ev_refine | ev_occlusion;
  assign status.mem_idle = mem_idle && cap_idle;
  assign status.running = cfg.enable;
  assign status.global_vec = global_vec;

  frc_regs u_regs (
      .clk_i        (clk_core_i),
      .rst_ni       (rst_core_n),
      .psel_i       (psel_i),
      .penable_i    (penable_i),
      .pwrite_i     (pwrite_i),
      .paddr_i      (paddr_i),
      .pwdata_i     (pwdata_i),
      .pstrb_i      (pstrb_i),
      .pprot_i      (pprot_i),
      .prdata_o     (prdata_o),
      .pready_o     (pready_o),
      .pslverr_o    (pslverr_o),
      .frame_apply_i(frame_apply),
      .desc_i       (desc),
      .status_i     (status),
      .events_i     (events),
      .cfg_o        (cfg),
      .irq_o        (irq_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
  logic shown_pages_known;
  logic scheduled_pages_known;

  assign shown_pages_known = (!desc.has_a || pages_written[BufSelBits'(desc.buf_a)]) &&
      (!desc.has_b || pages_written[BufSelBits'(desc.buf_b)]);
  assign scheduled_pages_known =
      (!next_desc.has_a || pages_written[BufSelBits'(next_desc.buf_a)]) &&
      (!next_desc.has_b || pages_written[BufSelBits'(next_desc.buf_b)]);

  `FRC_ASSERT_CLK(ShownBuffersHavePages, shown_pages_known, clk_core_i, rst_core_n)
  `FRC_ASSERT_CLK(ScheduledBuffersHavePages, !next_desc_valid || scheduled_pages_known, clk_core_i,
                  rst_core_n)

endmodule
