// ============================================================================
// frc_memport_tb.sv : memory port against an AXI4 slave model
// ============================================================================

`include "frc_tb_check.svh"
`include "frc_tb_rand.svh"

module frc_memport_tb;

  import frc_pkg::*;
  import frc_mem_pkg::*;
  import frc_reg_pkg::*;
  import frc_memport_tb_pkg::*;

  int passes = 0;
  int fails = 0;
  int unsigned rng_state = 32'h1234_5678;
  `TB_RAND_FUNCTIONS

  localparam int unsigned Cache = FRC_RD_CACHE;
  localparam int unsigned Rescue = FRC_RD_RESCUE;
  localparam int unsigned Coarse = FRC_RD_COARSE;
  localparam int unsigned Capture = FRC_WR_CAPTURE;
  localparam int unsigned CoarseWr = FRC_WR_COARSE;
  localparam int unsigned NumIds = 1 << AxiIdBits;
  localparam int unsigned BeatsPerPage = 4096 / AxiBeatBytes;

  // ==========================================================================
  // Memory layout and injected errors
  // ==========================================================================
  // Reads of the initial region return a pattern, capture writes fresh pages,
  // and the coarse client writes and reads back a few field pages.
  localparam logic [27:0] InitBase = 28'h801_2345;
  localparam int unsigned InitPages = 64;
  localparam logic [27:0] CapBase = 28'h020_0000;
  localparam int unsigned CapPages = 1 << 16;
  localparam logic [27:0] FieldBase = 28'h030_0000;
  localparam int unsigned FieldPages = 6;

  function automatic frc_resp_e resp_of(frc_addr_t addr);
    logic [27:0] page;
    page = addr[AxiAddrBits-1:12];
    if (page >= CapBase && page < CapBase + CapPages && (page - CapBase) % 11 == 3) begin
      return FRC_RESP_SLVERR;
    end
    if (page >= InitBase && page < InitBase + InitPages && (page - InitBase) % 13 == 7) begin
      return FRC_RESP_DECERR;
    end
    return FRC_RESP_OKAY;
  endfunction

  function automatic frc_data_t init_beat(beat_addr_t beat);
    frc_data_t data;
    for (int w = 0; w < 8; w++) begin
      data[32*w+:32] = (32'(beat) * 32'h9E37_79B1) ^ (32'(w + 1) * 32'h85EB_CA77) ^ 32'(beat >> 24);
    end
    return data;
  endfunction

  function automatic frc_data_t merge(frc_data_t old, frc_data_t data,
                                      logic [AxiStrbBits-1:0] strb);
    for (int i = 0; i < AxiStrbBits; i++) begin
      if (strb[i]) begin
        old[8*i+:8] = data[8*i+:8];
      end
    end
    return old;
  endfunction

  function automatic logic [27:0] page_of(frc_addr_t addr);
    return addr[AxiAddrBits-1:12];
  endfunction

  function automatic frc_data_t random_data();
    frc_data_t data;
    for (int w = 0; w < 8; w++) begin
      data[32*w+:32] = rnd();
    end
    return data;
  endfunction

  // The slave holds what was written, the reference holds what each client
  // expects to read back.
  frc_data_t slave_mem  [beat_addr_t];
  frc_data_t ref_mem    [beat_addr_t];
  bit        ref_unknown[beat_addr_t];

  function automatic frc_data_t slave_read(beat_addr_t beat);
    return slave_mem.exists(beat) ? slave_mem[beat] : init_beat(beat);
  endfunction

  function automatic frc_data_t ref_read(beat_addr_t beat);
    return ref_mem.exists(beat) ? ref_mem[beat] : init_beat(beat);
  endfunction

  // ==========================================================================
  // Clock, reset and the port
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1.25 clk = ~clk;

  frc_cfg_t                        cfg = '0;
  // QoS and limits as the port holds them, one cycle behind cfg
  frc_cfg_t                        cfg_held = '0;
  logic         [NumRdClients-1:0] rd_req_valid = '0;
  logic         [NumRdClients-1:0] rd_req_ready;
  frc_mem_req_t [NumRdClients-1:0] rd_req = '0;
  logic         [NumRdClients-1:0] rd_rsp_valid;
  frc_rd_rsp_t                     rd_rsp;
  logic                            rescue_first = 1'b0;
  logic         [NumWrClients-1:0] wr_req_valid = '0;
  logic         [NumWrClients-1:0] wr_req_ready;
  frc_mem_req_t [NumWrClients-1:0] wr_req = '0;
  logic         [NumWrClients-1:0] wr_data_valid = '0;
  logic         [NumWrClients-1:0] wr_data_ready;
  frc_wr_data_t [NumWrClients-1:0] wr_data = '0;
  logic         [NumWrClients-1:0] wr_rsp_valid;
  frc_wr_rsp_t                     wr_rsp;
  logic                            aw_valid;
  logic                            aw_ready = 1'b0;
  frc_axi_ax_t                     aw;
  logic                            w_valid;
  logic                            w_ready = 1'b0;
  frc_axi_w_t                      w;
  logic                            b_valid = 1'b0;
  logic                            b_ready;
  frc_axi_b_t                      b = '0;
  logic                            ar_valid;
  logic                            ar_ready = 1'b0;
  frc_axi_ax_t                     ar;
  logic                            r_valid = 1'b0;
  logic                            r_ready;
  frc_axi_r_t                      r = '0;
  logic                            idle;
  frc_events_t                     events;

  frc_memport u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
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
      .aw_valid_o     (aw_valid),
      .aw_ready_i     (aw_ready),
      .aw_o           (aw),
      .w_valid_o      (w_valid),
      .w_ready_i      (w_ready),
      .w_o            (w),
      .b_valid_i      (b_valid),
      .b_ready_o      (b_ready),
      .b_i            (b),
      .ar_valid_o     (ar_valid),
      .ar_ready_i     (ar_ready),
      .ar_o           (ar),
      .r_valid_i      (r_valid),
      .r_ready_o      (r_ready),
      .r_i            (r),
      .idle_o         (idle),
      .events_o       (events)
  );

  // ==========================================================================
  // Knobs set by the sequence
  // ==========================================================================
  int unsigned rd_rate[NumRdClients] = '{60, 40, 30};
  int unsigned cap_rate = 30;
  int unsigned coarse_wr_rate = 20;
  int unsigned req_rate[NumWrClients] = '{70, 70};
  int unsigned data_rate[NumWrClients] = '{70, 70};
  int unsigned ar_ready_rate = 70;
  int unsigned aw_ready_rate = 70;
  int unsigned w_ready_rate = 70;
  int unsigned r_rate = 90;
  int unsigned b_rate = 80;
  int unsigned latency = 250;
  bit gen_reads = 1'b1;
  bit gen_writes = 1'b1;

  // ==========================================================================
  // Test state
  // ==========================================================================
  longint cycle = 0;
  longint since_reset = 0;
  longint last_progress = 0;
  bit in_reset = 1'b0;

  // read clients
  rd_txn rd_cur[NumRdClients];
  rd_txn rd_pend[NumRdClients][CacheTags][$];
  rd_txn ar_expect[$];
  int rd_count[NumRdClients];
  int rd_total = 0;
  int max_count[NumRdClients];
  int max_total = 0;
  bit coarse_waited = 1'b0;
  int first_holds = 0;
  int first_grants = 0;

  // write clients
  wr_burst wr_req_q[NumWrClients][$];
  wr_burst wr_data_q[NumWrClients][$];
  wr_burst issued_q[NumWrClients][$];
  wr_burst b_wait[NumWrClients][OtherTags][$];
  wr_burst aw_issued_q[$];
  wr_burst w_expect[$];
  wr_burst coarse_active[$];
  wr_burst coarse_recent[$];
  bit req_drive[NumWrClients];
  bit data_drive[NumWrClients];
  bit req_taken[NumWrClients];
  bit data_taken[NumWrClients];
  int req_acc_n[NumWrClients];
  int data_done_n[NumWrClients];
  int aw_n[NumWrClients];
  int cap_inflight = 0;
  int coarse_inflight = 0;
  int wr_open = 0;
  int unsigned cap_next_page = 0;
  frc_addr_t cap_pool_addr[$];
  int unsigned cap_pool_len[$];
  logic [27:0] last_coarse_page = '0;
  bit last_coarse_valid = 1'b0;

  // previous-cycle views
  bit prev_aw_valid = 1'b0;
  bit prev_aw_hs = 1'b0;
  bit snap_wr_ready[NumWrClients];
  bit snap_stop = 1'b0;
  logic [3:0] snap_wr_qos[NumWrClients];
  logic [NumWrClients-1:0] wbeat_prev = '0;
  bit prev_ar_wait = 1'b0;
  frc_axi_ax_t prev_ar = '0;
  bit prev_aw_wait = 1'b0;
  frc_axi_ax_t prev_aw = '0;
  bit prev_w_wait = 1'b0;
  frc_axi_w_t prev_w = '0;
  bit r_prev_valid = 1'b0;
  int unsigned r_prev_client = 0;
  frc_rd_rsp_t r_prev_rsp = '0;
  bit b_prev_valid = 1'b0;
  wr_burst b_prev_burst;
  int rr_wait_rd[NumRdClients];
  int rr_wait_wr[NumWrClients];

  // slave model
  ar_entry rd_q[NumIds][$];
  b_entry b_q[NumIds][$];
  ar_entry r_cur;
  b_entry b_cur;
  frc_axi_id_t last_r_id = '0;
  bit last_r_open = 1'b0;

  // coverage of the checks
  int qos_checks_rd = 0;
  int qos_checks_wr = 0;
  int rr_checks_rd = 0;
  int rr_checks_wr = 0;
  int raw_holds = 0;
  int raw_grants = 0;
  int tag_stalls = 0;
  int rd_slverr = 0;
  int rd_decerr = 0;
  int wr_slverr = 0;
  int data_first = 0;
  int req_first = 0;
  int stop_idle = 0;
  int stop_blocked = 0;
  int stop_drains = 0;
  int stop_queued = 0;
  int interleaves = 0;
  int after_reset_grants = 0;
  int resets = 0;
  int rd_beats_checked = 0;
  int w_beats_checked = 0;

  // ==========================================================================
  // Client generators
  // ==========================================================================
  function automatic rd_txn make_read(int unsigned client);
    rd_txn              txn;
    logic        [27:0] page;
    int unsigned        index;
    txn = new();
    txn.client = client;
    if (client == Cache) begin
      if (cap_pool_addr.size() != 0 && chance(50)) begin
        index    = pick(0, cap_pool_addr.size() - 1);
        txn.addr = cap_pool_addr[index];
        txn.len  = cap_pool_len[index];
      end else begin
        page     = InitBase + 28'(pick(0, InitPages - 1));
        txn.addr = {page, 12'(pick(0, 5) * 640)};
        txn.len  = 19;
      end
      txn.tag = pick(0, CacheTags - 1);
    end else begin
      if (client == Coarse) begin
        page = (last_coarse_valid && chance(70)) ? last_coarse_page :
            FieldBase + 28'(pick(0, FieldPages - 1));
        txn.len = pick(0, 31);
        txn.addr = {page, 12'(pick(0, BeatsPerPage - 1 - txn.len) * AxiBeatBytes)};
      end else if (cap_pool_addr.size() != 0 && chance(50)) begin
        // inside one finished capture burst, as its neighbours may be in flight
        index = pick(0, cap_pool_addr.size() - 1);
        txn.len = pick(0, 7);
        txn.addr = cap_pool_addr[index] +
            AxiAddrBits'(pick(0, cap_pool_len[index] - txn.len) * AxiBeatBytes);
      end else begin
        page = InitBase + 28'(pick(0, InitPages - 1));
        txn.len = pick(0, 7);
        txn.addr = {page, 12'(pick(0, BeatsPerPage - 1 - txn.len) * AxiBeatBytes)};
      end
      txn.tag = pick(0, OtherTags - 1);
    end
    txn.resp = resp_of(txn.addr);
    return txn;
  endfunction

  function automatic wr_burst make_burst(int unsigned client, frc_addr_t addr, int unsigned len,
                                         int unsigned tag, bit full_strobes);
    wr_burst burst;
    burst        = new();
    burst.client = client;
    burst.addr   = addr;
    burst.len    = len;
    burst.tag    = tag;
    burst.resp   = resp_of(addr);
    burst.data   = new[len + 1];
    burst.strb   = new[len + 1];
    for (int i = 0; i <= int'(len); i++) begin
      burst.data[i] = random_data();
      burst.strb[i] = full_strobes ? '1 : AxiStrbBits'(rnd()) | AxiStrbBits'(1);
    end
    wr_req_q[client].push_back(burst);
    wr_data_q[client].push_back(burst);
    return burst;
  endfunction

  task automatic gen_capture_page();
    wr_burst        burst;
    logic    [27:0] page;
    bit             strobes;
    page = CapBase + 28'(cap_next_page);
    cap_next_page++;
    strobes = chance(80);
    if (chance(60)) begin
      for (int slot = 0; slot < 6; slot++) begin
        burst = make_burst(Capture, {page, 12'(slot * 640)}, 19, pick(0, 15), strobes);
        cap_inflight++;
      end
    end else begin
      for (int half = 0; half < 2; half++) begin
        burst = make_burst(Capture, {page, 12'(half * 2048)}, 63, pick(0, 15), strobes);
        cap_inflight++;
      end
    end
  endtask

  task automatic gen_coarse_write();
    wr_burst            burst;
    logic        [27:0] page;
    bit                 page_busy [FieldPages];
    bit                 tag_busy  [ OtherTags];
    int unsigned        free_pages[         $];
    int unsigned        free_tags [         $];
    int unsigned        busy_tags [         $];
    int unsigned        tag;
    int unsigned        len;
    foreach (coarse_active[i]) begin
      page_busy[page_of(coarse_active[i].addr)-FieldBase] = 1'b1;
      tag_busy[coarse_active[i].tag] = 1'b1;
    end
    for (int p = 0; p < FieldPages; p++) begin
      if (!page_busy[p]) begin
        free_pages.push_back(p);
      end
    end
    for (int t = 0; t < OtherTags; t++) begin
      if (tag_busy[t]) begin
        busy_tags.push_back(t);
      end else begin
        free_tags.push_back(t);
      end
    end
    if (free_pages.size() == 0) begin
      return;
    end
    // A tag still in use now and then, so the port must hold the request.
    if (busy_tags.size() != 0 && (free_tags.size() == 0 || chance(15))) begin
      tag = busy_tags[pick(0, busy_tags.size()-1)];
    end else begin
      tag = free_tags[pick(0, free_tags.size()-1)];
    end
    page = FieldBase + 28'(free_pages[pick(0, free_pages.size()-1)]);
    len = pick(0, 31);
    burst = make_burst(CoarseWr, {page, 12'(pick(0, BeatsPerPage - 1 - len) * AxiBeatBytes)}, len,
                       tag, 1'b1);
    coarse_active.push_back(burst);
    coarse_inflight++;
  endtask

  // ==========================================================================
  // Reset
  // ==========================================================================
  task automatic clear_models();
    // Coarse writes that never got their response may or may not be in
    // memory, so their beats are not checked until written again.
    foreach (coarse_active[i]) begin
      if (coarse_active[i].req_cycle >= 0 && coarse_active[i].b_cycle < 0) begin
        for (int k = 0; k <= int'(coarse_active[i].len); k++) begin
          ref_unknown[beat_addr_t'(coarse_active[i].addr>>5)+beat_addr_t'(k)] = 1'b1;
        end
      end
    end
    for (int c = 0; c < NumRdClients; c++) begin
      rd_cur[c]     = null;
      rd_count[c]   = 0;
      rr_wait_rd[c] = 0;
      for (int t = 0; t < CacheTags; t++) begin
        rd_pend[c][t].delete();
      end
    end
    for (int c = 0; c < NumWrClients; c++) begin
      wr_req_q[c].delete();
      wr_data_q[c].delete();
      issued_q[c].delete();
      for (int t = 0; t < OtherTags; t++) begin
        b_wait[c][t].delete();
      end
      req_drive[c]     = 1'b0;
      data_drive[c]    = 1'b0;
      req_acc_n[c]     = 0;
      data_done_n[c]   = 0;
      aw_n[c]          = 0;
      rr_wait_wr[c]    = 0;
      snap_wr_ready[c] = 1'b0;
    end
    for (int i = 0; i < NumIds; i++) begin
      rd_q[i].delete();
      b_q[i].delete();
    end
    ar_expect.delete();
    aw_issued_q.delete();
    w_expect.delete();
    coarse_active.delete();
    coarse_recent.delete();
    rd_total        = 0;
    wr_open         = 0;
    cap_inflight    = 0;
    coarse_inflight = 0;
    prev_aw_valid   = 1'b0;
    prev_aw_hs      = 1'b0;
    prev_ar_wait    = 1'b0;
    prev_aw_wait    = 1'b0;
    prev_w_wait     = 1'b0;
    r_prev_valid    = 1'b0;
    b_prev_valid    = 1'b0;
    wbeat_prev      = '0;
    coarse_waited   = 1'b0;
    last_r_open     = 1'b0;
    r_cur           = null;
    b_cur           = null;
  endtask

  task automatic reset_cycle();
    `TB_CHECK(rd_req_ready == '0 && wr_req_ready == '0 && wr_data_ready == '0,
              "a client port is ready during reset")
    `TB_CHECK(!ar_valid && !aw_valid && !w_valid && !r_ready && !b_ready,
              "the AXI port is active during reset")
    `TB_CHECK(rd_rsp_valid == '0 && wr_rsp_valid == '0, "a response during reset")
    `TB_CHECK(idle, "idle_o low during reset")
    if (!in_reset) begin
      in_reset = 1'b1;
      resets++;
      clear_models();
    end
    since_reset = 0;
    r_valid  <= 1'b0;
    b_valid  <= 1'b0;
    ar_ready <= chance(50);
    aw_ready <= chance(50);
    w_ready  <= chance(50);
    // clients keep offering work, which must wait for the reset to end
    drive_clients();
  endtask

  // ==========================================================================
  // Idle, responses and events
  // ==========================================================================
  task automatic check_idle();
    bit expected;
    expected = rd_total == 0 && wr_open == 0;
    `TB_CHECK(idle == expected, $sformatf("idle_o %b, expected %b (reads %0d, writes %0d)", idle,
                                          expected, rd_total, wr_open))
    if (idle && cfg.stop && rd_req_valid != '0) begin
      stop_idle++;
    end
  endtask

  task automatic observe_read_rsp();
    int unsigned c;
    int unsigned tag;
    rd_txn       txn;
    if (rd_rsp_valid == '0) begin
      `TB_CHECK(!r_prev_valid, "an R beat was not passed to its client")
      return;
    end
    `TB_CHECK($onehot(rd_rsp_valid), "rd_rsp_valid_o is not one-hot")
    c = 0;
    for (int i = 0; i < NumRdClients; i++) begin
      if (rd_rsp_valid[i]) begin
        c = i;
      end
    end

    // routing of the R beat taken in the previous cycle
    `TB_CHECK(r_prev_valid, "read response without an R beat")
    if (r_prev_valid) begin
      `TB_CHECK(c == r_prev_client, $sformatf("R beat routed to client %0d, expected %0d", c,
                                              r_prev_client))
      `TB_CHECK(rd_rsp == r_prev_rsp, "read response differs from its R beat")
    end

    // end to end against the granted read
    tag = rd_rsp.tag;
    if (rd_pend[c][tag].size() == 0) begin
      `TB_CHECK(1'b0, $sformatf("response to client %0d tag %0d with no read outstanding", c, tag))
      return;
    end
    txn = rd_pend[c][tag][0];
    `TB_CHECK(rd_rsp.resp == txn.resp, $sformatf("read resp %0d, expected %0d", rd_rsp.resp,
                                                 txn.resp))
    if (txn.resp == FRC_RESP_OKAY && txn.known[txn.beat]) begin
      `TB_CHECK(rd_rsp.data == txn.data[txn.beat],
                $sformatf("read data client %0d addr %h beat %0d", c, txn.addr, txn.beat))
      rd_beats_checked++;
    end
    `TB_CHECK(rd_rsp.last == (txn.beat == txn.len), "read last on the wrong beat")
    if (txn.resp == FRC_RESP_SLVERR) begin
      rd_slverr++;
    end
    if (txn.resp == FRC_RESP_DECERR) begin
      rd_decerr++;
    end
    txn.beat++;
    if (rd_rsp.last) begin
      void'(rd_pend[c][tag].pop_front());
      rd_count[c]--;
      rd_total--;
    end
    last_progress = cycle;
  endtask

  task automatic observe_write_rsp();
    int unsigned c;
    int unsigned tag;
    wr_burst     burst;
    beat_addr_t  beat;
    if (wr_rsp_valid == '0) begin
      `TB_CHECK(!b_prev_valid, "a B response was not passed to its client")
      return;
    end
    `TB_CHECK($onehot(wr_rsp_valid), "wr_rsp_valid_o is not one-hot")
    c = wr_rsp_valid[CoarseWr] ? CoarseWr : Capture;

    `TB_CHECK(b_prev_valid, "write response without a B")
    if (b_prev_valid) begin
      `TB_CHECK(
          c == b_prev_burst.client && wr_rsp.tag == TagBits'(b_prev_burst.tag) && wr_rsp.resp == b_prev_burst.resp,
          "write response differs from its B")
    end

    tag = wr_rsp.tag;
    if (tag >= OtherTags || b_wait[c][tag].size() == 0) begin
      `TB_CHECK(1'b0, $sformatf("response to client %0d tag %0d with no write outstanding", c, tag))
      return;
    end
    burst = b_wait[c][tag].pop_front();
    `TB_CHECK(burst.b_cycle == cycle - 1, "write response out of order for its ID")
    `TB_CHECK(wr_rsp.resp == resp_of(burst.addr), "write resp differs from the slave's")
    if (wr_rsp.resp == FRC_RESP_SLVERR) begin
      wr_slverr++;
    end
    if (c == Capture) begin
      if (burst.resp == FRC_RESP_OKAY) begin
        for (int k = 0; k <= int'(burst.len); k++) begin
          beat = beat_addr_t'(burst.addr >> 5) + beat_addr_t'(k);
          ref_mem[beat] = merge(ref_read(beat), burst.data[k], burst.strb[k]);
        end
      end
      cap_pool_addr.push_back(burst.addr);
      cap_pool_len.push_back(burst.len);
      if (cap_pool_addr.size() > 64) begin
        void'(cap_pool_addr.pop_front());
        void'(cap_pool_len.pop_front());
      end
      cap_inflight--;
    end else begin
      foreach (coarse_active[i]) begin
        if (coarse_active[i] == burst) begin
          coarse_active.delete(i);
          break;
        end
      end
      coarse_recent.push_back(burst);
      coarse_inflight--;
    end
    wr_open--;
    last_progress = cycle;
  endtask

  task automatic check_events();
    int unsigned expected;
    for (int i = 0; i < NumEvents; i++) begin
      expected = 0;
      case (i)
        FRC_EV_RD_BEATS_CACHE:   expected = rd_rsp_valid[Cache];
        FRC_EV_RD_BEATS_RESCUE:  expected = rd_rsp_valid[Rescue];
        FRC_EV_RD_BEATS_COARSE:  expected = rd_rsp_valid[Coarse];
        FRC_EV_WR_BEATS_CAPTURE: expected = wbeat_prev[Capture];
        FRC_EV_WR_BEATS_COARSE:  expected = wbeat_prev[CoarseWr];
        default:                 expected = 0;
      endcase
      if (32'(events[i]) != expected) begin
        `TB_CHECK(1'b0, $sformatf("event %0d is %0d, expected %0d", i, events[i], expected))
      end
    end
    passes++;
  endtask

  // ==========================================================================
  // Write address issue
  // ==========================================================================
  // An AW that appears in this cycle was granted in the previous one, so it
  // is judged against the previous cycle's view of the clients.
  task automatic observe_new_aw();
    int unsigned g;
    int unsigned o;
    wr_burst     burst;
    if (!(aw_valid && (!prev_aw_valid || prev_aw_hs))) begin
      return;
    end
    g = aw.id[5:4];
    `TB_CHECK(g < NumWrClients, $sformatf("AWID %h names no client", aw.id))
    if (g >= NumWrClients) begin
      return;
    end
    `TB_CHECK(snap_wr_ready[g], "AW issued before its request and all its data were taken")
    if (snap_stop) begin
      stop_drains++;
    end

    o = 1 - g;
    if (snap_wr_ready[o]) begin
      `TB_CHECK(snap_wr_qos[o] <= snap_wr_qos[g], "a write with lower QoS went first")
      qos_checks_wr++;
      if (snap_wr_qos[o] == snap_wr_qos[g]) begin
        rr_wait_wr[o]++;
        `TB_CHECK(rr_wait_wr[o] <= 1, "write round robin passed over a waiting client")
        rr_checks_wr++;
      end else begin
        rr_wait_wr[o] = 0;
      end
    end else begin
      rr_wait_wr[o] = 0;
    end
    rr_wait_wr[g] = 0;

    if (issued_q[g].size() == 0) begin
      `TB_CHECK(1'b0, "AW with no request behind it")
      return;
    end
    burst = issued_q[g].pop_front();
    `TB_CHECK(
        aw.id == {2'(g), 4'(burst.tag)} && aw.addr == burst.addr && aw.len == AxiLenBits'(burst.len),
        $sformatf("AW id %h addr %h len %0d, expected client %0d tag %0d addr %h len %0d", aw.id,
                  aw.addr, aw.len, g, burst.tag, burst.addr, burst.len))
    `TB_CHECK(aw.qos == snap_wr_qos[g], "AWQOS is not the client's QoS")
    `TB_CHECK(
        aw.size == 3'd5 && aw.burst == 2'b01 && aw.cache == 4'b0011 && aw.prot == 3'b000 && aw.lock == 1'b0,
        "AW attributes")
    burst.aw_cycle = cycle;
    aw_issued_q.push_back(burst);
    aw_n[g]++;
  endtask

  task automatic snapshot_writes();
    for (int c = 0; c < NumWrClients; c++) begin
      snap_wr_ready[c] = aw_n[c] < req_acc_n[c] && aw_n[c] < data_done_n[c];
    end
    snap_stop = cfg.stop;
    snap_wr_qos[Capture] = cfg_held.qos_capture;
    snap_wr_qos[CoarseWr] = cfg_held.qos_coarse_wr;
  endtask

  // ==========================================================================
  // Read grants
  // ==========================================================================
  // Writes answered in the last few cycles still count, as the port sees
  // their responses with a delay.
  function automatic bit coarse_maybe_blocked(rd_txn txn);
    while (coarse_recent.size() != 0 && coarse_recent[0].b_cycle < cycle - 8) begin
      void'(coarse_recent.pop_front());
    end
    foreach (coarse_active[i]) begin
      if (page_of(
              coarse_active[i].addr
          ) == page_of(
              txn.addr
          ) && coarse_active[i].req_cycle >= 0) begin
        return 1'b1;
      end
    end
    foreach (coarse_recent[i]) begin
      if (page_of(
              coarse_recent[i].addr
          ) == page_of(
              txn.addr
          ) && coarse_recent[i].b_cycle >= cycle - 3) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic observe_rd_grants();
    logic        [3:0] qos     [NumRdClients];
    int unsigned       limit   [NumRdClients];
    bit                eligible[NumRdClients];
    int unsigned       g;
    rd_txn             txn;
    beat_addr_t        beat;

    qos[Cache]    = cfg_held.qos_cache;
    qos[Rescue]   = cfg_held.qos_rescue;
    qos[Coarse]   = cfg_held.qos_coarse_rd;
    limit[Cache]  = cfg_held.limit_cache;
    limit[Rescue] = cfg_held.limit_rescue;
    limit[Coarse] = cfg_held.limit_coarse;

    `TB_CHECK((rd_req_ready & ~rd_req_valid) == '0 && $onehot0(rd_req_ready),
              "rd_req_ready_o without a request or to two clients")
    if (cfg.stop && rd_req_valid != '0) begin
      `TB_CHECK(rd_req_ready == '0, "read granted while stopped")
      stop_blocked++;
    end

    // eligibility as the port must see it, conservative for the coarse client
    for (int c = 0; c < NumRdClients; c++) begin
      eligible[c] = rd_req_valid[c] && rd_count[c] < int'(limit[c]) && rd_total < MaxReadsOut &&
          !cfg.stop && since_reset > 2;
    end
    // a first-band rescue read on its way holds the cache to a few reads
    if (rescue_first && rd_count[Cache] >= int'(RescueCacheReads)) begin
      eligible[Cache] = 1'b0;
      if (rd_req_valid[Cache]) begin
        first_holds++;
      end
    end
    if (rd_cur[Coarse] != null) begin
      eligible[Coarse] = eligible[Coarse] && coarse_waited && !coarse_maybe_blocked(rd_cur[Coarse]);
      if (rd_req_valid[Coarse] && coarse_maybe_blocked(rd_cur[Coarse])) begin
        raw_holds++;
      end
    end

    if (rd_req_ready == '0) begin
      coarse_waited = rd_req_valid[Coarse];
      return;
    end
    g = 0;
    for (int c = 0; c < NumRdClients; c++) begin
      if (rd_req_ready[c]) begin
        g = c;
      end
    end
    txn = rd_cur[g];
    if (txn == null) begin
      return;
    end

    `TB_CHECK(rd_count[g] < int'(limit[g]), $sformatf("client %0d above its limit %0d", g,
                                                      limit[g]))
    `TB_CHECK(rd_total < MaxReadsOut, "more than 32 reads outstanding")
    if (g == Cache && rescue_first) begin
      `TB_CHECK(rd_count[Cache] < int'(RescueCacheReads), $sformatf(
                "cache granted with %0d reads outstanding during a first-band rescue read",
                rd_count[Cache]))
      first_grants++;
    end

    // priority and round robin
    for (int o = 0; o < NumRdClients; o++) begin
      if (o == int'(g)) begin
        continue;
      end
      if (eligible[o]) begin
        `TB_CHECK(qos[o] <= qos[g], $sformatf("read client %0d (QoS %0d) went before %0d (QoS %0d)",
                                              g, qos[g], o, qos[o]))
        qos_checks_rd++;
        if (qos[o] == qos[g]) begin
          rr_wait_rd[o]++;
          `TB_CHECK(rr_wait_rd[o] <= NumRdClients - 1, "read round robin passed over a client")
          rr_checks_rd++;
        end else begin
          rr_wait_rd[o] = 0;
        end
      end else begin
        rr_wait_rd[o] = 0;
      end
    end
    rr_wait_rd[g] = 0;

    // a coarse read waits for the responses of earlier coarse writes to its page
    if (g == Coarse) begin
      foreach (coarse_active[i]) begin
        if (page_of(
                coarse_active[i].addr
            ) == page_of(
                txn.addr
            ) && coarse_active[i].req_cycle >= 0 && coarse_active[i].req_cycle < cycle) begin
          `TB_CHECK(coarse_active[i].b_cycle >= 0 && coarse_active[i].b_cycle < cycle,
                    $sformatf("coarse read of page %h before the write response", page_of(txn.addr
                              )))
        end
      end
      if (coarse_waited) begin
        raw_grants++;
      end
    end

    if (since_reset <= 3) begin
      after_reset_grants++;
    end

    txn.grant_cycle = cycle;
    txn.qos = qos[g];
    txn.data = new[txn.len + 1];
    txn.known = new[txn.len + 1];
    for (int k = 0; k <= int'(txn.len); k++) begin
      beat = beat_addr_t'(txn.addr >> 5) + beat_addr_t'(k);
      txn.data[k] = ref_read(beat);
      txn.known[k] = !ref_unknown.exists(beat);
    end
    rd_pend[g][txn.tag].push_back(txn);
    ar_expect.push_back(txn);
    rd_count[g]++;
    rd_total++;
    rd_cur[g] = null;
    coarse_waited = rd_req_valid[Coarse] && g != Coarse;
    last_progress = cycle;
  endtask

  // ==========================================================================
  // Write clients
  // ==========================================================================
  function automatic void mark_overlap(rd_txn txn, wr_burst burst);
    beat_addr_t read_beat;
    beat_addr_t first;
    first = beat_addr_t'(burst.addr >> 5);
    for (int k = 0; k <= int'(txn.len); k++) begin
      read_beat = beat_addr_t'(txn.addr >> 5) + beat_addr_t'(k);
      if (read_beat >= first && read_beat <= first + beat_addr_t'(burst.len)) begin
        txn.known[k] = 1'b0;
      end
    end
  endfunction

  task automatic observe_wr_clients();
    wr_burst    burst;
    beat_addr_t beat;
    for (int c = 0; c < NumWrClients; c++) begin
      req_taken[c]  = 1'b0;
      data_taken[c] = 1'b0;

      if (wr_req_valid[c] && wr_req_ready[c]) begin
        burst = wr_req_q[c].pop_front();
        req_taken[c] = 1'b1;
        if (c == CoarseWr) begin
          foreach (coarse_active[i]) begin
            if (coarse_active[i] != burst && coarse_active[i].tag == burst.tag &&
                coarse_active[i].req_cycle >= 0 &&
                (coarse_active[i].b_cycle < 0 || coarse_active[i].b_cycle >= cycle)) begin
              `TB_CHECK(1'b0, "coarse tag taken again before its response")
            end
          end
          for (int k = 0; k <= int'(burst.len); k++) begin
            beat = beat_addr_t'(burst.addr >> 5) + beat_addr_t'(k);
            ref_mem[beat] = merge(ref_read(beat), burst.data[k], burst.strb[k]);
            ref_unknown.delete(beat);
          end
          // A coarse read granted earlier races this write, so its beats
          // in the written range may return either value.
          for (int t = 0; t < OtherTags; t++) begin
            foreach (rd_pend[Coarse][t][j]) begin
              mark_overlap(rd_pend[Coarse][t][j], burst);
            end
          end
          last_coarse_page  = page_of(burst.addr);
          last_coarse_valid = 1'b1;
        end
        burst.req_cycle = cycle;
        if (cfg.stop && c == CoarseWr) begin
          stop_queued++;
        end
        req_acc_n[c]++;
        issued_q[c].push_back(burst);
        b_wait[c][burst.tag].push_back(burst);
        if (!burst.touched) begin
          burst.touched = 1'b1;
          wr_open++;
          req_first++;
        end
        last_progress = cycle;
      end else if (c == CoarseWr && wr_req_valid[c] && wr_req_q[c].size() != 0) begin
        foreach (coarse_active[i]) begin
          if (coarse_active[i] != wr_req_q[c][0] && coarse_active[i].tag == wr_req_q[c][0].tag &&
              coarse_active[i].req_cycle >= 0 && coarse_active[i].b_cycle < 0) begin
            tag_stalls++;
            break;
          end
        end
      end

      if (wr_data_valid[c] && wr_data_ready[c]) begin
        burst = wr_data_q[c][0];
        data_taken[c] = 1'b1;
        if (!burst.touched) begin
          burst.touched = 1'b1;
          wr_open++;
        end
        if (burst.first_data_cycle < 0) begin
          burst.first_data_cycle = cycle;
        end
        burst.data_beat++;
        if (burst.data_beat == burst.len + 1) begin
          burst.data_cycle = cycle;
          data_done_n[c]++;
          void'(wr_data_q[c].pop_front());
          if (burst.req_cycle < 0) begin
            data_first++;
          end
        end
        last_progress = cycle;
      end
    end
  endtask

  // ==========================================================================
  // Slave side: handshakes
  // ==========================================================================
  task automatic observe_axi();
    rd_txn                          txn;
    ar_entry                        entry;
    wr_burst                        burst;
    b_entry                         response;
    logic        [NumWrClients-1:0] wbeat_now;
    frc_axi_id_t                    id;
    beat_addr_t                     beat;

    // held until taken
    if (prev_ar_wait) begin
      `TB_CHECK(ar_valid && ar == prev_ar, "AR changed before ARREADY")
    end
    if (prev_aw_wait) begin
      `TB_CHECK(aw_valid && aw == prev_aw, "AW changed before AWREADY")
    end
    if (prev_w_wait) begin
      `TB_CHECK(w_valid && w == prev_w, "W changed before WREADY")
    end
    `TB_CHECK(r_ready == (since_reset > 1) && b_ready == (since_reset > 1),
              "RREADY or BREADY low out of reset")

    // AR
    if (ar_valid && ar_ready) begin
      if (ar_expect.size() == 0) begin
        `TB_CHECK(1'b0, "AR with no grant behind it")
      end else begin
        txn = ar_expect.pop_front();
        if (txn.client == Cache) begin
          id = {1'b0, 5'(txn.tag)};
        end else begin
          id = {1'b1, txn.client == Rescue, 4'(txn.tag)};
        end
        `TB_CHECK(ar.id == id && ar.addr == txn.addr && ar.len == AxiLenBits'(txn.len), $sformatf(
                  "AR id %h addr %h len %0d, expected id %h addr %h len %0d",
                  ar.id,
                  ar.addr,
                  ar.len,
                  id,
                  txn.addr,
                  txn.len
                  ))
        `TB_CHECK(ar.qos == txn.qos, "ARQOS is not the client's QoS")
        `TB_CHECK(
            ar.size == 3'd5 && ar.burst == 2'b01 && ar.cache == 4'b0011 &&
                  ar.prot == 3'b000 && ar.lock == 1'b0,
            "AR attributes")
        `TB_CHECK(32'(ar.addr[11:0]) + (32'(ar.len) + 1) * 32 <= 4096, "AR crosses a 4 KiB page")
        entry = new();
        entry.id = ar.id;
        entry.addr = ar.addr;
        entry.len = ar.len;
        entry.beat = 0;
        entry.ready = cycle + latency + pick(0, 16);
        rd_q[ar.id].push_back(entry);
      end
    end

    // AW
    if (aw_valid && aw_ready) begin
      if (aw_issued_q.size() == 0) begin
        `TB_CHECK(1'b0, "AW handshake with nothing issued")
      end else begin
        burst = aw_issued_q.pop_front();
        burst.aw_hs_cycle = cycle;
        w_expect.push_back(burst);
        `TB_CHECK(32'(aw.addr[11:0]) + (32'(aw.len) + 1) * 32 <= 4096, "AW crosses a 4 KiB page")
      end
    end

    // W, in AW order and only after the AW handshake
    wbeat_now = '0;
    if (w_valid && w_ready) begin
      if (w_expect.size() == 0) begin
        `TB_CHECK(1'b0, "W beat before its AW")
      end else begin
        burst = w_expect[0];
        `TB_CHECK(burst.aw_hs_cycle < cycle, "W beat in the cycle of its AW")
        `TB_CHECK(w.data == burst.data[burst.w_beat] && w.strb == burst.strb[burst.w_beat],
                  $sformatf(
                  "W data of client %0d addr %h beat %0d", burst.client, burst.addr, burst.w_beat))
        `TB_CHECK(w.last == (burst.w_beat == burst.len), "WLAST on the wrong beat")
        w_beats_checked++;
        wbeat_now[burst.client] = 1'b1;
        burst.w_beat++;
        if (burst.w_beat == burst.len + 1) begin
          void'(w_expect.pop_front());
          response = new();
          response.id = {2'(burst.client), 4'(burst.tag)};
          response.burst = burst;
          response.ready = cycle + pick(10, 200);
          b_q[response.id].push_back(response);
        end
      end
    end
    wbeat_prev   = wbeat_now;

    // R
    r_prev_valid = 1'b0;
    if (r_valid && r_ready) begin
      entry = r_cur;
      r_prev_valid = 1'b1;
      r_prev_client = !r.id[5] ? Cache : (r.id[4] ? Rescue : Coarse);
      r_prev_rsp.tag = !r.id[5] ? r.id[4:0] : {1'b0, r.id[3:0]};
      r_prev_rsp.data = r.data;
      r_prev_rsp.resp = r.resp;
      r_prev_rsp.last = r.last;
      if (last_r_open && last_r_id != r.id) begin
        interleaves++;
      end
      last_r_id   = r.id;
      last_r_open = !r.last;
      entry.beat++;
      if (r.last) begin
        void'(rd_q[entry.id].pop_front());
      end
      r_cur = null;
    end

    // B, with the write becoming visible as its response is sent
    b_prev_valid = 1'b0;
    if (b_valid && b_ready) begin
      response = b_cur;
      burst = response.burst;
      burst.b_cycle = cycle;
      if (burst.resp == FRC_RESP_OKAY) begin
        for (int k = 0; k <= int'(burst.len); k++) begin
          beat = beat_addr_t'(burst.addr >> 5) + beat_addr_t'(k);
          slave_mem[beat] = merge(slave_read(beat), burst.data[k], burst.strb[k]);
        end
      end
      void'(b_q[response.id].pop_front());
      b_prev_valid = 1'b1;
      b_prev_burst = burst;
      b_cur = null;
    end

    prev_ar_wait = ar_valid && !ar_ready;
    prev_ar = ar;
    prev_aw_wait = aw_valid && !aw_ready;
    prev_aw = aw;
    prev_w_wait = w_valid && !w_ready;
    prev_w = w;
    prev_aw_hs = aw_valid && aw_ready;
    prev_aw_valid = aw_valid;
  endtask

  // ==========================================================================
  // Slave side: next outputs
  // ==========================================================================
  task automatic drive_slave();
    int unsigned candidates[$];
    int unsigned id;
    ar_entry     entry;
    b_entry      response;
    beat_addr_t  beat;
    frc_axi_r_t  beat_out;

    ar_ready <= chance(ar_ready_rate);
    aw_ready <= chance(aw_ready_rate);
    w_ready  <= chance(w_ready_rate);

    // R beats of any ready ID, so bursts of different IDs interleave
    if (r_cur == null) begin
      candidates.delete();
      for (int i = 0; i < NumIds; i++) begin
        if (rd_q[i].size() != 0 && rd_q[i][0].ready <= cycle) begin
          candidates.push_back(i);
        end
      end
      if (candidates.size() != 0 && chance(r_rate)) begin
        id = candidates[pick(0, candidates.size()-1)];
        entry = rd_q[id][0];
        beat = beat_addr_t'(entry.addr >> 5) + beat_addr_t'(entry.beat);
        beat_out.id = AxiIdBits'(id);
        beat_out.resp = resp_of(entry.addr);
        beat_out.data = beat_out.resp == FRC_RESP_DECERR ? '0 : slave_read(beat);
        beat_out.last = entry.beat == entry.len;
        r <= beat_out;
        r_valid <= 1'b1;
        r_cur = entry;
      end else begin
        r_valid <= 1'b0;
      end
    end

    // B responses out of order across IDs
    if (b_cur == null) begin
      candidates.delete();
      for (int i = 0; i < NumIds; i++) begin
        if (b_q[i].size() != 0 && b_q[i][0].ready <= cycle) begin
          candidates.push_back(i);
        end
      end
      if (candidates.size() != 0 && chance(b_rate)) begin
        id = candidates[pick(0, candidates.size()-1)];
        response = b_q[id][0];
        b.id <= AxiIdBits'(id);
        b.resp <= response.burst.resp;
        b_valid <= 1'b1;
        b_cur = response;
      end else begin
        b_valid <= 1'b0;
      end
    end
  endtask

  // ==========================================================================
  // Client side: next requests
  // ==========================================================================
  task automatic drive_clients();
    wr_burst      burst;
    frc_wr_data_t beat;

    for (int c = 0; c < NumRdClients; c++) begin
      if (rd_cur[c] == null && gen_reads && chance(rd_rate[c])) begin
        rd_cur[c] = make_read(c);
      end
      rd_req_valid[c] <= rd_cur[c] != null;
      if (rd_cur[c] != null) begin
        rd_req[c].addr <= rd_cur[c].addr;
        rd_req[c].len  <= AxiLenBits'(rd_cur[c].len);
        rd_req[c].tag  <= TagBits'(rd_cur[c].tag);
      end
    end

    if (gen_writes) begin
      if (cap_inflight < 12 && chance(cap_rate)) begin
        gen_capture_page();
      end
      if (coarse_inflight < 6 && chance(coarse_wr_rate)) begin
        gen_coarse_write();
      end
    end

    for (int c = 0; c < NumWrClients; c++) begin
      // a request or a beat on offer stays until taken
      if (!(req_drive[c] && !req_taken[c])) begin
        req_drive[c] = wr_req_q[c].size() != 0 && chance(req_rate[c]);
        wr_req_valid[c] <= req_drive[c];
        if (req_drive[c]) begin
          burst = wr_req_q[c][0];
          wr_req[c].addr <= burst.addr;
          wr_req[c].len  <= AxiLenBits'(burst.len);
          wr_req[c].tag  <= TagBits'(burst.tag);
        end
      end
      if (!(data_drive[c] && !data_taken[c])) begin
        data_drive[c] = wr_data_q[c].size() != 0 && chance(data_rate[c]);
        wr_data_valid[c] <= data_drive[c];
        if (data_drive[c]) begin
          burst = wr_data_q[c][0];
          beat.data = burst.data[burst.data_beat];
          beat.strb = burst.strb[burst.data_beat];
          beat.last = burst.data_beat == burst.len;
          wr_data[c] <= beat;
        end
      end
    end
  endtask

  // ==========================================================================
  // Cycle
  // ==========================================================================
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      reset_cycle();
    end else begin
      in_reset = 1'b0;
      since_reset++;
      check_idle();
      observe_read_rsp();
      observe_write_rsp();
      check_events();
      observe_new_aw();
      snapshot_writes();
      observe_rd_grants();
      observe_wr_clients();
      observe_axi();
      for (int c = 0; c < NumRdClients; c++) begin
        `TB_CHECK(rd_count[c] <= MaxReadsOut && rd_total <= MaxReadsOut, "read count out of range")
        if (rd_count[c] > max_count[c]) begin
          max_count[c] = rd_count[c];
        end
      end
      if (rd_total > max_total) begin
        max_total = rd_total;
      end
      if ((rd_total != 0 || wr_open != 0) && !cfg.stop && cycle - last_progress > 4000) begin
        `TB_CHECK(1'b0, "no progress for 4000 cycles")
        last_progress = cycle;
      end
      drive_slave();
      drive_clients();
    end
    cfg_held = cfg;
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  task automatic wait_cycles(int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  task automatic set_default_cfg();
    cfg.stop          = 1'b0;
    cfg.qos_capture   = 4'hF;
    cfg.qos_cache     = 4'h8;
    cfg.qos_rescue    = 4'hE;
    cfg.qos_coarse_rd = 4'h4;
    cfg.qos_coarse_wr = 4'h4;
    cfg.limit_cache   = 6'd20;
    cfg.limit_rescue  = 6'd8;
    cfg.limit_coarse  = 6'd4;
  endtask

  task automatic clear_max();
    for (int c = 0; c < NumRdClients; c++) begin
      max_count[c] = 0;
    end
    max_total = 0;
  endtask

  // Core reset in mid-traffic. The slave model resets its side with it.
  task automatic core_reset(int unsigned hold);
    @(posedge clk);
    #0.37;
    rst_n = 1'b0;
    wait_cycles(hold);
    @(posedge clk);
    #0.1;
    rst_n = 1'b1;
  endtask

  task automatic wait_drained(int unsigned budget, string what, bit reads);
    int unsigned waited;
    waited = 0;
    while (((reads && rd_total != 0) || wr_open != 0 || wr_req_q[0].size() != 0 ||
            wr_req_q[1].size() != 0 || wr_data_q[0].size() != 0 || wr_data_q[1].size() != 0) &&
           waited < budget) begin
      @(negedge clk);
      waited++;
    end
    `TB_CHECK(waited < budget, $sformatf("%s did not drain in %0d cycles", what, budget))
  endtask

  initial begin
    int unsigned seed;
    int          stop_idle_before;
    int          stop_queued_before;
    int unsigned waited;
    if ($value$plusargs("SEED=%d", seed)) begin
      rng_state = seed == 0 ? 1 : seed;
    end
    set_default_cfg();
    #0.6;
    rst_n = 1'b0;
    wait_cycles(10);
    rst_n = 1'b1;

    // all clients at once with the reset values of QoS and limits
    wait_cycles(12000);

    // equal QoS, short latency, little backpressure
    cfg.qos_capture = 4'h5;
    cfg.qos_cache = 4'h5;
    cfg.qos_rescue = 4'h5;
    cfg.qos_coarse_rd = 4'h5;
    cfg.qos_coarse_wr = 4'h5;
    latency = 20;
    cfg.limit_cache = 6'd30;
    cfg.limit_rescue = 6'd30;
    cfg.limit_coarse = 6'd30;
    ar_ready_rate = 40;
    aw_ready_rate = 95;
    w_ready_rate = 95;
    rd_rate = '{90, 90, 90};
    cap_rate = 60;
    coarse_wr_rate = 60;
    wait_cycles(8000);

    // random QoS now and then
    for (int i = 0; i < 4; i++) begin
      cfg.qos_capture = 4'(rnd());
      cfg.qos_cache = 4'(rnd());
      cfg.qos_rescue = 4'(rnd());
      cfg.qos_coarse_rd = 4'(rnd());
      cfg.qos_coarse_wr = cfg.qos_capture ^ 4'(pick(0, 1));
      wait_cycles(2000);
    end

    // limits above 32 in sum, at long latency
    set_default_cfg();
    latency = 250;
    ar_ready_rate = 70;
    aw_ready_rate = 70;
    w_ready_rate = 70;
    rd_rate = '{100, 100, 100};
    cap_rate = 10;
    coarse_wr_rate = 5;
    cfg.limit_cache = 6'd24;
    cfg.limit_rescue = 6'd16;
    cfg.limit_coarse = 6'd12;
    clear_max();
    wait_cycles(6000);
    `TB_CHECK(max_total == MaxReadsOut, $sformatf(
              "at most %0d reads outstanding, 32 expected", max_total))

    // small limits, each reached, with no coarse writes to hold coarse reads
    coarse_wr_rate   = 0;
    cfg.limit_cache  = 6'd3;
    cfg.limit_rescue = 6'd5;
    cfg.limit_coarse = 6'd2;
    wait_cycles(2000);
    clear_max();
    wait_cycles(5000);
    `TB_CHECK(max_count[Cache] == 3 && max_count[Rescue] == 5 && max_count[Coarse] == 2, $sformatf(
              "limits reached %0d %0d %0d, expected 3 5 2",
              max_count[Cache],
              max_count[Rescue],
              max_count[Coarse]
              ))

    // first-band rescue reads, the cache held to its few reads
    set_default_cfg();
    latency = 250;
    rd_rate = '{100, 100, 100};
    coarse_wr_rate = 0;
    cfg.limit_rescue = 6'd16;
    wait_cycles(2000);
    rescue_first = 1'b1;
    wait_cycles(1500);
    clear_max();
    wait_cycles(3000);
    `TB_CHECK(max_count[Cache] == int'(RescueCacheReads) && max_count[Rescue] == 16, $sformatf(
              "cache and rescue reached %0d and %0d during first-band reads, expected %0d and 16",
              max_count[Cache],
              max_count[Rescue],
              RescueCacheReads
              ))
    rescue_first = 1'b0;
    wait_cycles(1500);
    clear_max();
    wait_cycles(2000);
    `TB_CHECK(max_count[Cache] > int'(RescueCacheReads), $sformatf(
              "cache held to %0d reads after the first band", max_count[Cache]))

    // stop in mid-traffic, then go on
    set_default_cfg();
    rd_rate = '{60, 40, 30};
    cap_rate = 30;
    coarse_wr_rate = 20;
    wait_cycles(3000);
    cfg.stop = 1'b1;
    wait_cycles(3000);
    cfg.stop = 1'b0;
    wait_cycles(2000);

    // stop with no writes buffered, so the port goes idle while reads wait
    gen_writes = 1'b0;
    wait_drained(20000, "writes before stop", 1'b0);
    stop_idle_before = stop_idle;
    cfg.stop = 1'b1;
    wait_cycles(2500);
    `TB_CHECK(stop_idle > stop_idle_before, "idle_o never rose while stopped")
    cfg.stop  = 1'b0;

    // field write queued under stop, idle reached, then a core reset
    wait_drained(20000, "writes before the stopped field write", 1'b0);
    cfg.stop = 1'b1;
    wait_cycles(3);
    stop_queued_before = stop_queued;
    data_rate = '{30, 30};
    gen_coarse_write();
    waited = 0;
    while (!(idle && wr_open == 0 && wr_req_q[CoarseWr].size() == 0 &&
             wr_data_q[CoarseWr].size() == 0 && rd_total == 0) && waited < 6000) begin
      @(negedge clk);
      waited++;
    end
    `TB_CHECK(stop_queued > stop_queued_before, "no field write was queued while stopped")
    `TB_CHECK(waited < 6000, "idle_o never rose after a field write queued while stopped")
    `TB_CHECK(rd_req_valid != '0, "no read waited on the stop")
    wait_cycles(200);
    `TB_CHECK(idle && rd_total == 0 && wr_open == 0, "work started while stopped and idle")
    `TB_CHECK(!ar_valid && !aw_valid && !w_valid, "AXI request presented while stopped and idle")
    core_reset(4);
    wait_cycles(5);
    cfg.stop  = 1'b0;
    data_rate = '{70, 70};

    // on a quiet port, buffered data alone and a request alone keep it busy
    gen_reads = 1'b0;
    wait (rd_cur[Cache] == null && rd_cur[Rescue] == null && rd_cur[Coarse] == null);
    wait_drained(5000, "reads before the quiet test", 1'b1);
    req_rate  = '{0, 0};
    data_rate = '{100, 100};
    gen_capture_page();
    gen_coarse_write();
    wait_cycles(150);
    `TB_CHECK(!idle && wr_req_q[Capture].size() != 0 && wr_data_q[Capture].size() == 0,
              "idle_o high with write data buffered")
    req_rate = '{100, 100};
    wait_drained(5000, "data-first writes", 1'b0);
    data_rate = '{0, 0};
    gen_coarse_write();
    wait_cycles(150);
    `TB_CHECK(!idle && wr_req_q[CoarseWr].size() == 0 && wr_data_q[CoarseWr].size() != 0,
              "idle_o high with a write request buffered")
    data_rate = '{70, 70};
    req_rate  = '{70, 70};
    wait_drained(5000, "request-first writes", 1'b0);
    gen_reads  = 1'b1;
    gen_writes = 1'b1;
    wait_cycles(3000);

    // core resets in mid-traffic
    core_reset(7);
    wait_cycles(3000);
    cap_rate  = 80;
    data_rate = '{95, 95};
    wait_cycles(400);
    core_reset(3);
    wait_cycles(4000);

    // drain
    gen_reads  = 1'b0;
    gen_writes = 1'b0;
    for (int c = 0; c < NumRdClients; c++) begin
      wait (rd_cur[c] == null || cycle > 200000);
    end
    wait_drained(30000, "final traffic", 1'b1);
    wait_cycles(10);
    `TB_CHECK(idle, "idle_o low after the drain")

    // every check above must have had work to do
    `TB_CHECK(resets == 4, $sformatf("%0d resets", resets))
    `TB_CHECK(qos_checks_rd > 100 && qos_checks_wr > 20, $sformatf(
              "QoS checks %0d read, %0d write", qos_checks_rd, qos_checks_wr))
    `TB_CHECK(rr_checks_rd > 100 && rr_checks_wr > 20, $sformatf(
              "round robin checks %0d read, %0d write", rr_checks_rd, rr_checks_wr))
    `TB_CHECK(raw_holds > 100 && raw_grants > 10, $sformatf(
              "coarse read-after-write holds %0d, grants after a wait %0d", raw_holds, raw_grants))
    `TB_CHECK(tag_stalls > 10, $sformatf("coarse tag stalls %0d", tag_stalls))
    `TB_CHECK(rd_slverr > 0 && rd_decerr > 0 && wr_slverr > 0, "error responses missing")
    `TB_CHECK(data_first > 20 && req_first > 20, $sformatf(
              "data first %0d, request first %0d", data_first, req_first))
    `TB_CHECK(stop_blocked > 100, "stop never held a read")
    `TB_CHECK(stop_drains > 10, $sformatf("%0d write bursts drained while stopped", stop_drains))
    `TB_CHECK(interleaves > 100, "R bursts never interleaved")
    `TB_CHECK(after_reset_grants > 0, "no read granted right after a reset")
    `TB_CHECK(first_holds > 100 && first_grants > 10, $sformatf(
              "cache holds %0d and grants %0d during first-band reads", first_holds, first_grants))
    `TB_CHECK(rd_beats_checked > 10000 && w_beats_checked > 10000, $sformatf(
              "data beats checked %0d read, %0d write", rd_beats_checked, w_beats_checked))

    $display("%0d passed, %0d failed", passes, fails);
    if (fails != 0) begin
      $fatal(1, "frc_memport_tb failed");
    end
    $finish;
  end

  // Hard limit on the run
  initial begin
    #2ms;
    $display("frc_memport_tb: cycle budget exceeded");
    $display("%0d passed, %0d failed", passes, fails + 1);
    $fatal(1, "frc_memport_tb timed out");
  end

endmodule
