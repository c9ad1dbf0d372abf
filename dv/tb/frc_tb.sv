// ============================================================================
// frc_tb.sv : top-level testbench
// ============================================================================

`ifndef FRC_TB_DUT
`define FRC_TB_DUT frc_top
`endif

module frc_tb;

  import frc_pkg::*;
  import frc_mem_pkg::*;
  import frc_reg_pkg::*;
  import frc_tb_pkg::*;

  import "DPI-C" function int frc_tb_reg_addr(input string name);
  import "DPI-C" function int frc_tb_reg_count();
  import "DPI-C" function string frc_tb_reg_name(input int index);
  import "DPI-C" function void frc_tb_exit(input int code);

  // ==========================================================================
  // Clocks
  // ==========================================================================
  localparam real ClkInMhz = IsGaming ? 297.0 : 148.5;
  localparam real ClkCoreMhz = 400.0;
  localparam real ClkOutMhz = 297.0;

  // A positive offset in ppm makes the clock faster.
  function automatic real period_ps(real mhz, real ppm);
    return 1.0e6 / (mhz * (1.0 + ppm * 1.0e-6));
  endfunction

  real clk_in_ps = period_ps(ClkInMhz, frc_tb_arg_real("+PPM_IN", 0.0));
  real clk_core_ps = period_ps(ClkCoreMhz, frc_tb_arg_real("+PPM_CORE", 0.0));
  real clk_out_ps = period_ps(ClkOutMhz, frc_tb_arg_real("+PPM_OUT", 0.0));
  logic clk_in = 1'b0;
  logic clk_core = 1'b0;
  logic clk_out = 1'b0;

  // The clocks start at unrelated phases, so no two edges meet at time 0.
  realtime clk_in_first_ps = clk_in_ps / 2.0;
  realtime clk_core_first_ps = clk_in_ps / 3.0 + clk_core_ps / 2.0;
  realtime clk_out_first_ps = clk_in_ps / 7.0 + clk_out_ps / 2.0;

  initial begin
    fork
      forever #(clk_in_ps / 2.0) clk_in = !clk_in;
      begin
        #(clk_in_ps / 3.0);
        forever #(clk_core_ps / 2.0) clk_core = !clk_core;
      end
      begin
        #(clk_in_ps / 7.0);
        forever #(clk_out_ps / 2.0) clk_out = !clk_out;
      end
    join_none
  end

  // ==========================================================================
  // Resets
  // ==========================================================================
  // Resets start high and fall just after time zero, so every
  // asynchronous reset sees an edge.
  logic rst_in_n = 1'b1;
  logic rst_core_n = 1'b1;
  logic rst_out_n = 1'b1;

  initial begin
    #1;
    rst_in_n   = 1'b0;
    rst_core_n = 1'b0;
    rst_out_n  = 1'b0;
  end

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic                   s_axis_tvalid;
  logic                   s_axis_tready;
  logic [  GroupBits-1:0] s_axis_tdata;
  logic [            0:0] s_axis_tuser;
  logic                   s_axis_tlast;
  logic                   vid_de;
  logic                   vid_hsync;
  logic                   vid_vsync;
  logic [  GroupBits-1:0] vid_data;
  logic [  AxiIdBits-1:0] awid;
  logic [AxiAddrBits-1:0] awaddr;
  logic [ AxiLenBits-1:0] awlen;
  logic [            2:0] awsize;
  logic [            1:0] awburst;
  logic                   awlock;
  logic [            3:0] awcache;
  logic [            2:0] awprot;
  logic [            3:0] awqos;
  logic                   awvalid;
  logic                   awready;
  logic [AxiDataBits-1:0] wdata;
  logic [AxiStrbBits-1:0] wstrb;
  logic                   wlast;
  logic                   wvalid;
  logic                   wready;
  logic [  AxiIdBits-1:0] bid;
  logic [            1:0] bresp;
  logic                   bvalid;
  logic                   bready;
  logic [  AxiIdBits-1:0] arid;
  logic [AxiAddrBits-1:0] araddr;
  logic [ AxiLenBits-1:0] arlen;
  logic [            2:0] arsize;
  logic [            1:0] arburst;
  logic                   arlock;
  logic [            3:0] arcache;
  logic [            2:0] arprot;
  logic [            3:0] arqos;
  logic                   arvalid;
  logic                   arready;
  logic [  AxiIdBits-1:0] rid;
  logic [AxiDataBits-1:0] rdata;
  logic [            1:0] rresp;
  logic                   rlast;
  logic                   rvalid;
  logic                   rready;
  logic                   psel;
  logic                   penable;
  logic                   pwrite;
  logic [RegAddrBits-1:0] paddr;
  logic [           31:0] pwdata;
  logic [            3:0] pstrb;
  logic [            2:0] pprot;
  logic [           31:0] prdata;
  logic                   pready;
  logic                   pslverr;
  logic                   irq;

  `FRC_TB_DUT u_dut (
      .clk_in_i       (clk_in),
      .rst_in_ni      (rst_in_n),
      .clk_core_i     (clk_core),
      .rst_core_ni    (rst_core_n),
      .clk_out_i      (clk_out),
      .rst_out_ni     (rst_out_n),
      .s_axis_tvalid_i(s_axis_tvalid),
      .s_axis_tready_o(s_axis_tready),
      .s_axis_tdata_i (s_axis_tdata),
      .s_axis_tuser_i (s_axis_tuser),
      .s_axis_tlast_i (s_axis_tlast),
      .vid_de_o       (vid_de),
      .vid_hsync_o    (vid_hsync),
      .vid_vsync_o    (vid_vsync),
      .vid_data_o     (vid_data),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_awlock_o (awlock),
      .m_axi_awcache_o(awcache),
      .m_axi_awprot_o (awprot),
      .m_axi_awqos_o  (awqos),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(awready),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (wready),
      .m_axi_bid_i    (bid),
      .m_axi_bresp_i  (bresp),
      .m_axi_bvalid_i (bvalid),
      .m_axi_bready_o (bready),
      .m_axi_arid_o   (arid),
      .m_axi_araddr_o (araddr),
      .m_axi_arlen_o  (arlen),
      .m_axi_arsize_o (arsize),
      .m_axi_arburst_o(arburst),
      .m_axi_arlock_o (arlock),
      .m_axi_arcache_o(arcache),
      .m_axi_arprot_o (arprot),
      .m_axi_arqos_o  (arqos),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(arready),
      .m_axi_rid_i    (rid),
      .m_axi_rdata_i  (rdata),
      .m_axi_rresp_i  (rresp),
      .m_axi_rlast_i  (rlast),
      .m_axi_rvalid_i (rvalid),
      .m_axi_rready_o (rready),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (pprot),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .irq_o          (irq)
  );

  // ==========================================================================
  // Models
  // ==========================================================================
  frc_tb_src_model u_src (
      .clk_i   (clk_in),
      .tvalid_o(s_axis_tvalid),
      .tready_i(s_axis_tready),
      .tdata_o (s_axis_tdata),
      .tuser_o (s_axis_tuser),
      .tlast_o (s_axis_tlast)
  );

  frc_tb_panel_model u_panel (
      .clk_i  (clk_out),
      .rst_ni (rst_out_n),
      .de_i   (vid_de),
      .hsync_i(vid_hsync),
      .vsync_i(vid_vsync),
      .data_i (vid_data)
  );

  frc_tb_axi_dram u_dram (
      .clk_i    (clk_core),
      .rst_ni   (rst_core_n),
      .awid_i   (awid),
      .awaddr_i (awaddr),
      .awlen_i  (awlen),
      .awsize_i (awsize),
      .awburst_i(awburst),
      .awlock_i (awlock),
      .awcache_i(awcache),
      .awprot_i (awprot),
      .awqos_i  (awqos),
      .awvalid_i(awvalid),
      .awready_o(awready),
      .wdata_i  (wdata),
      .wstrb_i  (wstrb),
      .wlast_i  (wlast),
      .wvalid_i (wvalid),
      .wready_o (wready),
      .bid_o    (bid),
      .bresp_o  (bresp),
      .bvalid_o (bvalid),
      .bready_i (bready),
      .arid_i   (arid),
      .araddr_i (araddr),
      .arlen_i  (arlen),
      .arsize_i (arsize),
      .arburst_i(arburst),
      .arlock_i (arlock),
      .arcache_i(arcache),
      .arprot_i (arprot),
      .arqos_i  (arqos),
      .arvalid_i(arvalid),
      .arready_o(arready),
      .rid_o    (rid),
      .rdata_o  (rdata),
      .rresp_o  (rresp),
      .rlast_o  (rlast),
      .rvalid_o (rvalid),
      .rready_i (rready)
  );

  frc_tb_apb_driver u_apb (
      .clk_i    (clk_core),
      .rst_ni   (rst_core_n),
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .paddr_o  (paddr),
      .pwdata_o (pwdata),
      .pstrb_o  (pstrb),
      .pprot_o  (pprot),
      .prdata_i (prdata),
      .pready_i (pready),
      .pslverr_i(pslverr)
  );

  // ==========================================================================
  // Results
  // ==========================================================================
  string           test_name;
  string           out_dir;
  int unsigned     seed;
  int unsigned     passed = 0;
  int unsigned     failed = 0;
  int              info_fd = 0;
  longint unsigned core_cycles = 0;
  longint unsigned max_cycles;
  int unsigned     port_errors = 0;
  frc_tb_rng       rng;

  function automatic void check(bit condition, string message);
    if (condition) passed++;
    else begin
      failed++;
      $display("ERROR: check failed at %0t: %s", $realtime, message);
    end
  endfunction

  function automatic void info(string key, string value);
    if (info_fd != 0) $fwrite(info_fd, "%s %s\n", key, value);
  endfunction

  function automatic string out_path(string name);
    return {out_dir, "/", name};
  endfunction

  // Model totals, printed summary and exit code
  task automatic finish_test(string reason = "");
    u_panel.flush();
    check(u_src.errors == 0, $sformatf("source model: %0d errors", u_src.errors));
    check(u_panel.errors == 0, $sformatf("panel model: %0d timing errors", u_panel.errors));
    check(u_dram.errors == 0, $sformatf("DRAM model: %0d protocol errors", u_dram.errors));
    check(u_apb.errors == 0, $sformatf("APB driver: %0d errors", u_apb.errors));
    check(port_errors == 0, $sformatf("%0d transfers offered by a port in reset", port_errors));
    if (reason != "") check(1'b0, reason);
    $display("source: %0d frames sent, %0d intact, %0d beats lost", u_src.frames_sent,
             u_src.frames_intact, u_src.beats_lost);
    $display("panel: %0d frames captured, %0d complete, %0d checks", u_panel.frames,
             u_panel.complete_frames, u_panel.checks);
    $display("dram: %0d writes, %0d reads, peak %0d reads outstanding, %0d core cycles",
             u_dram.writes_done, u_dram.reads_done, u_dram.reads_peak, core_cycles);
    info("tb_passed", $sformatf("%0d", passed));
    info("tb_failed", $sformatf("%0d", failed));
    u_src.close_log();
    u_panel.close_files();
    u_dram.close_logs();
    u_apb.close_desc_log();
    if (info_fd != 0) $fclose(info_fd);
    $display("%0d passed, %0d failed", passed, failed);
    frc_tb_exit(failed == 0 ? 0 : 1);
  endtask

  // ==========================================================================
  // Cycle watchdog
  // ==========================================================================
  always @(posedge clk_core) begin
    core_cycles <= core_cycles + 1;
    if (core_cycles == max_cycles)
      finish_test($sformatf(
                  "watchdog: test %s exceeded its budget of %0d core cycles", test_name, max_cycles
                  ));
  end

  // ==========================================================================
  // Port checks during reset
  // ==========================================================================
  // AXI masters keep every VALID low while ARESETn is low, and the stream
  // input must not accept a beat while its domain is in reset.

  // Each check starts one edge into the reset, so the edge that meets the
  // assertion itself is not judged.
  logic rst_in_q = 1'b1;
  logic rst_core_q = 1'b1;
  logic rst_out_q = 1'b1;

  always @(posedge clk_in) rst_in_q <= rst_in_n;
  always @(posedge clk_core) rst_core_q <= rst_core_n;
  always @(posedge clk_out) rst_out_q <= rst_out_n;

  always @(posedge clk_core) begin
    if (!rst_core_n && !rst_core_q && (awvalid || wvalid || arvalid)) begin
      port_errors++;
      if (port_errors <= 10) $display("ERROR: AXI VALID asserted during core reset");
    end
  end

  always @(posedge clk_in) begin
    if (!rst_in_n && !rst_in_q && s_axis_tready) begin
      port_errors++;
      if (port_errors <= 10) $display("ERROR: TREADY asserted during input reset");
    end
  end

  // Every reset after the first release goes into run_info.txt as
  // reset_<domain> <asserted ps> <released ps>.
  realtime in_reset_ps;
  realtime core_reset_ps;
  realtime out_reset_ps;
  bit      resets_released = 1'b0;

  always @(negedge rst_in_n) in_reset_ps = $realtime;
  always @(negedge rst_core_n) core_reset_ps = $realtime;
  always @(negedge rst_out_n) out_reset_ps = $realtime;

  always @(posedge rst_in_n)
    if (resets_released)
      info("reset_in", $sformatf("%0.0f %0.0f", in_reset_ps, $realtime));
  always @(posedge rst_core_n)
    if (resets_released)
      info("reset_core", $sformatf("%0.0f %0.0f", core_reset_ps, $realtime));
  always @(posedge rst_out_n)
    if (resets_released)
      info("reset_out", $sformatf("%0.0f %0.0f", out_reset_ps, $realtime));

  // The core timebase holds zero in the cycle that follows the second core
  // clock edge after the release, and PREADY rises at the third edge.
  longint unsigned timebase_zero = 0;
  bit              pready_at_zero;
  bit              pready_after_zero;
  realtime         core_edge_time = 0;

  always @(posedge clk_core) core_edge_time = $realtime;

  initial begin
    forever begin
      @(posedge rst_core_n);
      @(posedge clk_core);
      @(posedge clk_core);
      #1;
      timebase_zero  = core_cycles;
      pready_at_zero = pready;
      @(posedge clk_core);
      #1;
      pready_after_zero = pready;
      info("timebase_zero", $sformatf("%0d", timebase_zero));
    end
  end

  // ==========================================================================
  // Common steps
  // ==========================================================================
  // The header and the package must name the same registers at the same
  // offsets.
  function automatic void check_register_header();
    frc_reg_e name;
    int       count;
    int       mismatches;
    mismatches = 0;
    name       = name.first();
    forever begin
      int offset;
      offset = frc_tb_reg_addr(name.name());
      if (offset != int'(name)) begin
        mismatches++;
        $display("ERROR: %s is %h in the package and %0d in the header", name.name(), name, offset);
      end
      if (name == name.last()) break;
      name = name.next();
    end
    count = frc_tb_reg_count();
    for (int i = 0; i < count; i++) begin
      bit found;
      found = 1'b0;
      name  = name.first();
      forever begin
        if (name.name() == frc_tb_reg_name(i)) found = 1'b1;
        if (name == name.last()) break;
        name = name.next();
      end
      if (!found) begin
        mismatches++;
        $display("ERROR: %s is in the header but not in the package", frc_tb_reg_name(i));
      end
    end
    check(mismatches == 0, "register header matches the register package");
  endfunction

  task automatic wait_core(int unsigned cycles);
    repeat (cycles) @(posedge clk_core);
  endtask

  task automatic wait_out_frames(int unsigned count);
    int unsigned target;
    target = u_panel.frames + count;
    while (u_panel.frames < target) @(u_panel.frame_captured);
  endtask

  task automatic wait_src_frames(int unsigned count);
    int unsigned target;
    target = u_src.frames_sent + count;
    while (u_src.frames_sent < target) @(u_src.frame_done);
  endtask

  // Drives one raw reset low for a number of its own clock cycles. The
  // release comes shortly after a rising edge.
  task automatic pulse_reset(string domain, int unsigned cycles);
    case (domain)
      "in": begin
        #(clk_in_ps / 3.0);
        rst_in_n = 1'b0;
        repeat (cycles) @(posedge clk_in);
        #(clk_in_ps / 4.0) rst_in_n = 1'b1;
      end
      "core": begin
        #(clk_core_ps / 3.0);
        rst_core_n = 1'b0;
        repeat (cycles) @(posedge clk_core);
        #(clk_core_ps / 4.0) rst_core_n = 1'b1;
      end
      default: begin
        #(clk_out_ps / 3.0);
        rst_out_n = 1'b0;
        repeat (cycles) @(posedge clk_out);
        #(clk_out_ps / 4.0) rst_out_n = 1'b1;
      end
    endcase
  endtask

  task automatic release_all_resets();
    repeat (16) @(posedge clk_in);
    #(clk_in_ps * 0.3);
    rst_in_n = 1'b1;
    repeat (8) @(posedge clk_core);
    #(clk_core_ps * 0.7);
    rst_core_n = 1'b1;
    repeat (8) @(posedge clk_out);
    #(clk_out_ps * 0.1);
    rst_out_n = 1'b1;
    wait_core(8);
    resets_released = 1'b1;
  endtask

  function automatic void open_outputs();
    u_src.open_log(out_path("src_frames.log"));
    u_panel.open_files(out_path("out_frames.yuv"), out_path("out_frames.log"));
    u_dram.open_logs(out_path("axi_wr.log"), out_path("axi_rd.log"));
    u_apb.open_desc_log(out_path("desc.log"));
  endfunction

  // Tags each captured frame with the descriptor shown when it started
  initial begin
    forever begin
      @(u_apb.desc_changed);
      u_panel.tag = int'(u_apb.desc_seq);
    end
  end

  // ==========================================================================
  // Monitors
  // ==========================================================================
`ifndef FRC_TB_SELFTEST
  frc_tb_trace u_trace (.clk_i(clk_core));
  frc_tb_drain_log u_drain_log (.clk_i(clk_core));
`endif

  // ==========================================================================
  // Scenarios
  // ==========================================================================
  `include "frc_tb_scenarios.svh"
`ifdef FRC_TB_SELFTEST
  `include "frc_tb_selftest.svh"
`endif

  // ==========================================================================
  // Test selection
  // ==========================================================================
  initial begin
    bit known;
    test_name  = frc_tb_arg_str("+TEST", "");
    out_dir    = frc_tb_arg_str("+OUTDIR", ".");
    seed       = frc_tb_arg_int("+SEED", 1);
    max_cycles = longint'(frc_tb_arg_int("+MAX_CYCLES", 2000000));
    rng        = new(seed, 32'h5445_5354);
    info_fd    = $fopen(out_path("run_info.txt"), "w");
    check(info_fd != 0, $sformatf("run_info.txt can be written in %s", out_dir));
    info("test", test_name);
    info("seed", $sformatf("%0d", seed));
    info("clk_in_ps", $sformatf("%0.6f", clk_in_ps));
    info("clk_core_ps", $sformatf("%0.6f", clk_core_ps));
    info("clk_out_ps", $sformatf("%0.6f", clk_out_ps));
    info("clk_in_first_edge_ps", $sformatf("%0.6f", clk_in_first_ps));
    info("clk_core_first_edge_ps", $sformatf("%0.6f", clk_core_first_ps));
    info("clk_out_first_edge_ps", $sformatf("%0.6f", clk_out_first_ps));
    $display("test %s, seed %0d, budget %0d core cycles", test_name, seed, max_cycles);
    check_register_header();
    open_outputs();
`ifdef FRC_TB_SELFTEST
    if (test_name.substr(0, 8) == "selftest_") run_selftest_scenario(test_name, known);
    else run_scenario(test_name, known);
`else
    run_scenario(test_name, known);
`endif
    if (!known) check(1'b0, $sformatf("unknown test '%s'", test_name));
    finish_test();
  end

endmodule
