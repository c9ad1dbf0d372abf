// ============================================================================
// frc_tb_axi_dram.sv : AXI4 DRAM slave model with protocol checks
// ============================================================================

module frc_tb_axi_dram
  import frc_mem_pkg::*;
  import frc_tb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic [  AxiIdBits-1:0] awid_i,
    input  logic [AxiAddrBits-1:0] awaddr_i,
    input  logic [ AxiLenBits-1:0] awlen_i,
    input  logic [            2:0] awsize_i,
    input  logic [            1:0] awburst_i,
    input  logic                   awlock_i,
    input  logic [            3:0] awcache_i,
    input  logic [            2:0] awprot_i,
    input  logic [            3:0] awqos_i,
    input  logic                   awvalid_i,
    output logic                   awready_o,
    input  logic [AxiDataBits-1:0] wdata_i,
    input  logic [AxiStrbBits-1:0] wstrb_i,
    input  logic                   wlast_i,
    input  logic                   wvalid_i,
    output logic                   wready_o,
    output logic [  AxiIdBits-1:0] bid_o,
    output logic [            1:0] bresp_o,
    output logic                   bvalid_o,
    input  logic                   bready_i,
    input  logic [  AxiIdBits-1:0] arid_i,
    input  logic [AxiAddrBits-1:0] araddr_i,
    input  logic [ AxiLenBits-1:0] arlen_i,
    input  logic [            2:0] arsize_i,
    input  logic [            1:0] arburst_i,
    input  logic                   arlock_i,
    input  logic [            3:0] arcache_i,
    input  logic [            2:0] arprot_i,
    input  logic [            3:0] arqos_i,
    input  logic                   arvalid_i,
    output logic                   arready_o,
    output logic [  AxiIdBits-1:0] rid_o,
    output logic [AxiDataBits-1:0] rdata_o,
    output logic [            1:0] rresp_o,
    output logic                   rlast_o,
    output logic                   rvalid_o,
    input  logic                   rready_i
);

  localparam int unsigned BurstInc = 2'b01;
  localparam int unsigned PageBytes = 4096;

  // ==========================================================================
  // Burst records
  // ==========================================================================
  class frc_tb_burst;
    int unsigned                       id;
    longint unsigned                   addr;
    int unsigned                       len;
    int unsigned                       size;
    int unsigned                       beats;
    int unsigned                       sent;
    longint unsigned                   order;
    longint unsigned                   ready_cycle;
    frc_resp_e                         resp;
    frc_data_t                         data        [$];
    logic            [AxiStrbBits-1:0] strb        [$];

    function longint unsigned beat_addr(int unsigned beat);
      return addr + longint'(beat) * (longint'(1) << size);
    endfunction
  endclass

  // An error range with a count of zero applies to every burst it meets.
  // It applies only to IDs that equal id_match under id_mask.
  typedef struct {
    longint unsigned low;
    longint unsigned high;
    frc_resp_e       resp;
    int unsigned     count;
    logic [5:0]      id_mask;
    logic [5:0]      id_match;
  } frc_tb_err_range_t;

  typedef struct {
    longint unsigned low;
    longint unsigned high;
    int              owner;
  } frc_tb_owned_t;

  // ==========================================================================
  // Configuration
  // ==========================================================================
  int unsigned                         read_latency = 250;
  int unsigned                         read_jitter = 32;
  int unsigned                         write_latency = 20;
  int unsigned                         write_jitter = 16;
  int unsigned                         aw_stall_permille = 0;
  int unsigned                         w_stall_permille = 0;
  int unsigned                         ar_stall_permille = 0;
  int unsigned                         werr_permille = 0;
  int unsigned                         rerr_permille = 0;
  int unsigned                         max_reads = MaxReadsOut;
  bit                                  unique_read_ids = 1'b1;
  logic              [            5:0] unique_id_mask = 6'h20;
  logic              [            5:0] unique_id_match = 6'h00;
  bit                                  full_beats = 1'b1;
  bit                                  w_before_aw_ok = 1'b0;
  bit                                  interleave = 1'b1;
  bit                                  aw_hold = 1'b0;
  int                                  expect_cache = -1;
  int                                  expect_prot = -1;
  bit                                  check_clients = 1'b0;
  logic              [           31:0] mem_qos = 32'h0004_4E8F;
  int unsigned                         max_writes = 32;
  int unsigned                         coarse_slow = 0;
  longint unsigned                     slow_period = 0;
  longint unsigned                     slow_length = 0;
  frc_tb_err_range_t                   werr_ranges             [$];
  frc_tb_err_range_t                   rerr_ranges             [$];

  // ==========================================================================
  // State
  // ==========================================================================
  frc_data_t                           mem                     [longint unsigned];
  frc_tb_burst                         aw_q                    [$];
  frc_tb_burst                         b_q                     [$];
  frc_tb_burst                         r_q                     [$];
  frc_tb_burst                         r_current;
  frc_tb_burst                         b_current;
  frc_data_t                           early_w_data            [$];
  logic              [AxiStrbBits-1:0] early_w_strb            [$];
  bit                                  early_w_last            [$];
  frc_tb_owned_t                       owned                   [$];
  frc_tb_rng                           rng;
  longint unsigned                     cycle_q = 0;
  longint unsigned                     order_q = 0;
  int                                  wr_fd = 0;
  int                                  rd_fd = 0;
  int unsigned                         errors = 0;
  int unsigned                         checks = 0;
  int unsigned                         max_messages = 20;
  int unsigned                         reads_done = 0;
  int unsigned                         writes_done = 0;
  int unsigned                         read_errors_sent = 0;
  int unsigned                         write_errors_sent = 0;
  int unsigned                         ownership_errors = 0;
  int unsigned                         resets_seen = 0;
  int unsigned                         reads_peak = 0;
  int unsigned                         aw_accepted = 0;
  int unsigned                         ar_accepted = 0;
  int unsigned                         coarse_reads = 0;
  int unsigned                         raw_hazards = 0;

  // Pending handshakes, checked for stability at the next edge
  bit                                  aw_wait = 1'b0;
  bit                                  w_wait_reported = 1'b0;
  bit                                  in_reset = 1'b0;
  bit                                  released = 1'b0;
  bit                                  w_wait = 1'b0;
  bit                                  ar_wait = 1'b0;
  frc_axi_ax_t                         aw_held;
  frc_axi_w_t                          w_held;
  frc_axi_ax_t                         ar_held;

  initial begin
    rng       = new(frc_tb_arg_int("+SEED", 1), 32'h4452_414D);
    awready_o = 1'b0;
    wready_o  = 1'b0;
    arready_o = 1'b0;
    bvalid_o  = 1'b0;
    bid_o     = '0;
    bresp_o   = '0;
    rvalid_o  = 1'b0;
    rid_o     = '0;
    rdata_o   = '0;
    rresp_o   = '0;
    rlast_o   = 1'b0;
    configure();
  end

  function automatic void configure();
    read_latency      = frc_tb_arg_int("+DRAM_LATENCY", read_latency);
    read_jitter       = frc_tb_arg_int("+DRAM_RD_JITTER", read_jitter);
    write_latency     = frc_tb_arg_int("+DRAM_WR_LATENCY", write_latency);
    write_jitter      = frc_tb_arg_int("+DRAM_WR_JITTER", write_jitter);
    aw_stall_permille = frc_tb_arg_int("+DRAM_AW_STALL", aw_stall_permille);
    w_stall_permille  = frc_tb_arg_int("+DRAM_W_STALL", w_stall_permille);
    ar_stall_permille = frc_tb_arg_int("+DRAM_AR_STALL", ar_stall_permille);
    werr_permille     = frc_tb_arg_int("+DRAM_WERR", werr_permille);
    rerr_permille     = frc_tb_arg_int("+DRAM_RERR", rerr_permille);
    max_reads         = frc_tb_arg_int("+DRAM_MAX_READS", max_reads);
    unique_read_ids   = frc_tb_arg_int("+DRAM_UNIQUE_RID", unique_read_ids);
    interleave        = frc_tb_arg_int("+DRAM_INTERLEAVE", interleave);
    w_before_aw_ok    = frc_tb_arg_int("+DRAM_W_BEFORE_AW", w_before_aw_ok);
    coarse_slow       = frc_tb_arg_int("+DRAM_COARSE_SLOW", coarse_slow);
    slow_period       = frc_tb_arg_int("+DRAM_SLOW_PERIOD", 0);
    slow_length       = frc_tb_arg_int("+DRAM_SLOW_LENGTH", 0);
    if ($test$plusargs("DRAM_STALL=")) begin
      aw_stall_permille = frc_tb_arg_int("+DRAM_STALL", 0);
      w_stall_permille  = aw_stall_permille;
      ar_stall_permille = aw_stall_permille;
    end
  endfunction

  // ==========================================================================
  // Read data hold
  // ==========================================================================
  // From model cycle r_hold_at on, for r_hold_cycles cycles, no R beat is
  // sent. AR is still accepted, and the held reads then return in full.
  longint unsigned r_hold_at = frc_tb_arg_int("+DRAM_R_HOLD_AT", 0);
  longint unsigned r_hold_cycles = frc_tb_arg_int("+DRAM_R_HOLD", 0);

  function automatic void hold_reads(longint unsigned at, longint unsigned cycles);
    r_hold_at     = at;
    r_hold_cycles = cycles;
  endfunction

  function automatic bit reads_held();
    return cycle_q >= r_hold_at && cycle_q < r_hold_at + r_hold_cycles;
  endfunction

  // ==========================================================================
  // Scenario hooks
  // ==========================================================================
  function automatic void open_logs(string wr_path, string rd_path);
    wr_fd = $fopen(wr_path, "w");
    rd_fd = $fopen(rd_path, "w");
    if (wr_fd == 0 || rd_fd == 0) fail($sformatf("cannot open %s or %s", wr_path, rd_path));
  endfunction

  function automatic void close_logs();
    if (wr_fd != 0) $fclose(wr_fd);
    if (rd_fd != 0) $fclose(rd_fd);
    wr_fd = 0;
    rd_fd = 0;
  endfunction

  function automatic void add_error_range(bit is_write, longint unsigned low, longint unsigned high,
                                          frc_resp_e resp, int unsigned count = 0,
                                          logic [5:0] id_mask = '0, logic [5:0] id_match = '0);
    frc_tb_err_range_t range_entry;
    range_entry.low      = low;
    range_entry.high     = high;
    range_entry.resp     = resp;
    range_entry.count    = count;
    range_entry.id_mask  = id_mask;
    range_entry.id_match = id_match & id_mask;
    if (is_write) werr_ranges.push_back(range_entry);
    else rerr_ranges.push_back(range_entry);
  endfunction

  function automatic void clear_error_ranges();
    werr_ranges.delete();
    rerr_ranges.delete();
  endfunction

  // Marks [low, high] in use by an output frame, so a write into it fails
  function automatic void mark(longint unsigned low, longint unsigned high, int owner);
    frc_tb_owned_t entry;
    entry.low   = low;
    entry.high  = high;
    entry.owner = owner;
    owned.push_back(entry);
  endfunction

  function automatic void unmark(int owner);
    for (int i = owned.size() - 1; i >= 0; i--) if (owned[i].owner == owner) owned.delete(i);
  endfunction

  function automatic void unmark_all();
    owned.delete();
  endfunction

  // Backdoor access for scenarios and the self-test
  function automatic frc_data_t peek(longint unsigned addr);
    longint unsigned key;
    key = addr >> 5;
    if (mem.exists(key)) return mem[key];
    return fill_pattern(addr);
  endfunction

  function automatic void poke(longint unsigned addr, frc_data_t data);
    mem[addr>>5] = data;
  endfunction

  function automatic int unsigned coarse_reads_outstanding();
    int unsigned count;
    count = (r_current != null && r_current.id[5:4] == 2'b10);
    foreach (r_q[i]) count += (r_q[i].id[5:4] == 2'b10);
    return count;
  endfunction

  function automatic int unsigned cache_reads_outstanding();
    int unsigned count;
    count = (r_current != null && r_current.id[5] == 1'b0);
    foreach (r_q[i]) count += (r_q[i].id[5] == 1'b0);
    return count;
  endfunction

  function automatic int unsigned reads_outstanding();
    int unsigned count;
    count = r_q.size();
    if (r_current != null) count++;
    return count;
  endfunction

  // Read beats not yet sent, over every outstanding read
  function automatic int unsigned beats_outstanding();
    int unsigned count;
    count = (r_current != null) ? r_current.beats - r_current.sent : 0;
    foreach (r_q[i]) count += r_q[i].beats - r_q[i].sent;
    return count;
  endfunction

  // Outstanding reads whose latency has passed
  function automatic int unsigned reads_ready();
    int unsigned count;
    count = (r_current != null);
    foreach (r_q[i]) count += (r_q[i].ready_cycle <= cycle_q);
    return count;
  endfunction

  function automatic bit idle();
    return aw_q.size() == 0 && b_q.size() == 0 && r_q.size() == 0 && r_current == null &&
        b_current == null && early_w_data.size() == 0;
  endfunction

  // ==========================================================================
  // Fill hold
  // ==========================================================================
  // A cache read accepted in [hold_from, hold_until) sends its first beat
  // no earlier than hold_until. Reads of other clients are not held.
  longint unsigned hold_from = 0;
  longint unsigned hold_until = 0;

  function automatic void hold_fills(longint unsigned from_cycle, longint unsigned until_cycle);
    hold_from  = from_cycle;
    hold_until = until_cycle;
  endfunction

  function automatic longint unsigned held_ready(logic [5:0] id, longint unsigned ready_cycle);
    if (id[5] || cycle_q < hold_from || cycle_q >= hold_until || ready_cycle >= hold_until)
      return ready_cycle;
    return hold_until;
  endfunction

  // ==========================================================================
  // Helpers
  // ==========================================================================
  // Unwritten memory reads as a function of its address, so a read of the
  // wrong place is visible.
  function automatic frc_data_t fill_pattern(longint unsigned addr);
    frc_data_t value;
    for (int i = 0; i < AxiDataBits / 64; i++)
    value[64*i+:64] = ((addr >> 5) * 64'h9E37_79B9_7F4A_7C15) ^ (64'(i) << 56) ^ 64'hA5A5_0000;
    return value;
  endfunction

  function automatic void fail(string message);
    errors++;
    if (errors <= max_messages) $display("ERROR: dram: cycle %0d: %s", cycle_q, message);
    else if (errors == max_messages + 1) $display("dram: further protocol errors not printed");
  endfunction

  function automatic frc_resp_e range_resp(bit is_write, longint unsigned low,
                                           longint unsigned high, logic [5:0] id);
    frc_resp_e resp;
    if (is_write) begin
      foreach (werr_ranges[i]) begin
        if (low <= werr_ranges[i].high && high >= werr_ranges[i].low &&
            (id & werr_ranges[i].id_mask) == werr_ranges[i].id_match) begin
          resp = werr_ranges[i].resp;
          if (werr_ranges[i].count == 1) werr_ranges.delete(i);
          else if (werr_ranges[i].count > 1) werr_ranges[i].count--;
          return resp;
        end
      end
    end else begin
      foreach (rerr_ranges[i]) begin
        if (low <= rerr_ranges[i].high && high >= rerr_ranges[i].low &&
            (id & rerr_ranges[i].id_mask) == rerr_ranges[i].id_match) begin
          resp = rerr_ranges[i].resp;
          if (rerr_ranges[i].count == 1) rerr_ranges.delete(i);
          else if (rerr_ranges[i].count > 1) rerr_ranges[i].count--;
          return resp;
        end
      end
    end
    if (rng.chance(is_write ? werr_permille : rerr_permille))
      return rng.chance(500) ? FRC_RESP_SLVERR : FRC_RESP_DECERR;
    return FRC_RESP_OKAY;
  endfunction

  // Address-phase rules shared by AW and AR
  function automatic void check_ax(string channel, frc_axi_ax_t ax);
    longint unsigned bytes;
    longint unsigned offset;
    checks++;
    bytes  = (longint'(ax.len) + 1) << ax.size;
    offset = longint'(ax.addr) % PageBytes;
    if (ax.burst != BurstInc) fail($sformatf("%s burst type %0d is not INCR", channel, ax.burst));
    if (ax.size > 3'd5) fail($sformatf("%s size %0d wider than the bus", channel, ax.size));
    if (full_beats && ax.size != 3'd5)
      fail($sformatf("%s size %0d is not a full beat", channel, ax.size));
    if ((longint'(ax.addr) & ((longint'(1) << ax.size) - 1)) != 0)
      fail($sformatf("%s address %h not aligned to size %0d", channel, ax.addr, ax.size));
    if (offset + bytes > PageBytes)
      fail($sformatf("%s burst at %h of %0d bytes crosses 4 KiB", channel, ax.addr, bytes));
    if (ax.lock) fail($sformatf("%s exclusive access", channel));
    if (expect_cache >= 0 && ax.cache != 4'(expect_cache))
      fail($sformatf("%s AxCACHE %h, expected %h", channel, ax.cache, expect_cache));
    if (expect_prot >= 0 && ax.prot != 3'(expect_prot))
      fail($sformatf("%s AxPROT %h, expected %h", channel, ax.prot, expect_prot));
  endfunction

  // Oldest burst of each ID whose time has come
  function automatic int pick_ready(ref frc_tb_burst queue[$]);
    int candidates[$];
    foreach (queue[i]) begin
      bit oldest;
      if (queue[i].ready_cycle > cycle_q) continue;
      oldest = 1'b1;
      foreach (queue[j])
      if (queue[j].id == queue[i].id && queue[j].order < queue[i].order) oldest = 1'b0;
      if (oldest) candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    return candidates[rng.range(0, candidates.size()-1)];
  endfunction

  // ==========================================================================
  // Client rules of the memory port
  // ==========================================================================
  // AWID is {client, tag} with capture 00 and the coarse estimator 01. A
  // capture tag has one burst outstanding, with full strobes. AxQOS is the
  // client's field of MEM_QOS.
  function automatic void check_write_client(frc_axi_ax_t ax);
    logic [3:0] qos;
    if (ax.id[5]) fail($sformatf("AWID %h names no write client", ax.id));
    qos = ax.id[4] ? mem_qos[19:16] : mem_qos[3:0];
    if (ax.qos != qos) fail($sformatf("AWQOS %h for AWID %h, expected %h", ax.qos, ax.id, qos));
    foreach (aw_q[i])
    if (aw_q[i].id == ax.id && !ax.id[4])
      fail($sformatf("capture tag %h reused while outstanding", ax.id));
    foreach (b_q[i])
    if (b_q[i].id == ax.id && !ax.id[4])
      fail($sformatf("capture tag %h reused while outstanding", ax.id));
    if (b_current != null && b_current.id == ax.id && !ax.id[4])
      fail($sformatf("capture tag %h reused while outstanding", ax.id));
  endfunction

  // ARID is {0, tag} for the cache, {1, 1, tag} for the rescue reader and
  // {1, 0, tag} for the coarse estimator.
  function automatic void check_read_client(frc_axi_ax_t ax);
    logic [3:0] qos;
    if (!ax.id[5]) qos = mem_qos[7:4];
    else if (ax.id[4]) qos = mem_qos[11:8];
    else qos = mem_qos[15:12];
    if (ax.qos != qos) fail($sformatf("ARQOS %h for ARID %h, expected %h", ax.qos, ax.id, qos));
  endfunction

  // A coarse read of bytes that a write still waiting for its B response
  // covers would see the old contents, which the model returns.
  function automatic bit overlaps(frc_tb_burst burst, longint unsigned low,
                                  longint unsigned high);
    return burst != null && burst.addr <= high && burst.beat_addr(burst.beats) - 1 >= low;
  endfunction

  function automatic void check_coarse_order(frc_axi_ax_t ax);
    longint unsigned low;
    longint unsigned high;
    bit              early;
    low   = ax.addr;
    high  = ax.addr + ((longint'(ax.len) + 1) << ax.size) - 1;
    early = overlaps(b_current, low, high);
    foreach (aw_q[i]) early |= overlaps(aw_q[i], low, high);
    foreach (b_q[i]) early |= overlaps(b_q[i], low, high);
    coarse_reads++;
    if (early) begin
      raw_hazards++;
      fail($sformatf("coarse read at %h overtakes a write without its B response", ax.addr));
    end
  endfunction

  // ==========================================================================
  // Channel handling
  // ==========================================================================
  function automatic void accept_aw(frc_axi_ax_t ax);
    frc_tb_burst burst;
    longint unsigned last_byte;
    check_ax("AW", ax);
    aw_accepted++;
    burst       = new();
    burst.id    = ax.id;
    burst.addr  = ax.addr;
    burst.len   = ax.len;
    burst.size  = ax.size;
    burst.beats = ax.len + 1;
    burst.order = order_q++;
    last_byte   = burst.beat_addr(burst.beats) - 1;
    burst.resp  = range_resp(1'b1, burst.addr, last_byte, 6'(burst.id));
    foreach (owned[i]) begin
      if (burst.addr <= owned[i].high && last_byte >= owned[i].low) begin
        ownership_errors++;
        fail($sformatf(
             "write %h..%h into a buffer in use by output frame %0d",
             burst.addr,
             last_byte,
             owned[i].owner
             ));
      end
    end
    if (check_clients) check_write_client(ax);
    if (aw_q.size() + b_q.size() + (b_current != null) >= max_writes)
      fail($sformatf("more than %0d write bursts between AW and B", max_writes));
    aw_q.push_back(burst);
    take_early_w();
  endfunction

  function automatic void take_early_w();
    while (early_w_data.size() != 0 && aw_q.size() != 0) begin
      frc_data_t                   data;
      logic      [AxiStrbBits-1:0] strb;
      bit                          last;
      data = early_w_data.pop_front();
      strb = early_w_strb.pop_front();
      last = early_w_last.pop_front();
      add_w_beat(data, strb, last);
    end
  endfunction

  function automatic void add_w_beat(frc_data_t data, logic [AxiStrbBits-1:0] strb, bit last);
    frc_tb_burst burst;
    burst = aw_q[0];
    if (check_clients && strb != '1) fail($sformatf("WSTRB %h in a burst to %h", strb, burst.addr));
    burst.data.push_back(data);
    burst.strb.push_back(strb);
    checks++;
    if (last != (burst.data.size() == burst.beats))
      fail($sformatf(
           "WLAST %0d on beat %0d of a %0d-beat burst to %h",
           last,
           burst.data.size(),
           burst.beats,
           burst.addr
           ));
    if (burst.data.size() == burst.beats || last) begin
      void'(aw_q.pop_front());
      burst.ready_cycle = cycle_q + write_latency + rng.range(0, write_jitter);
      b_q.push_back(burst);
    end
  endfunction

  function automatic void accept_w(frc_axi_w_t w);
    if (aw_q.size() == 0) begin
      if (!w_before_aw_ok) fail("W beat accepted before its AW");
      early_w_data.push_back(w.data);
      early_w_strb.push_back(w.strb);
      early_w_last.push_back(w.last);
    end else add_w_beat(w.data, w.strb, w.last);
  endfunction

  function automatic void accept_ar(frc_axi_ax_t ax);
    frc_tb_burst burst;
    longint unsigned last_byte;
    check_ax("AR", ax);
    ar_accepted++;
    if (unique_read_ids && (ax.id & unique_id_mask) == unique_id_match) begin
      foreach (r_q[i])
      if (r_q[i].id == ax.id) fail($sformatf("ARID %h already outstanding", ax.id));
      if (r_current != null && r_current.id == ax.id)
        fail($sformatf("ARID %h already outstanding", ax.id));
    end
    if (check_clients) check_read_client(ax);
    if (ax.id[5:4] == 2'b10) check_coarse_order(ax);
    if (reads_outstanding() + 1 > max_reads)
      fail($sformatf("more than %0d reads outstanding", max_reads));
    burst             = new();
    burst.id          = ax.id;
    burst.addr        = ax.addr;
    burst.len         = ax.len;
    burst.size        = ax.size;
    burst.beats       = ax.len + 1;
    burst.order       = order_q++;
    burst.ready_cycle = cycle_q + read_latency + rng.range(0, read_jitter);
    // The slow window delays the estimator's own reads only. Tags 14 and 15
    // carry the rows of the coarse-vector ports, which serve the frame shown.
    if (ax.id[5:4] == 2'b10 && ax.id[3:0] < 4'd14 && slow_period != 0
        && cycle_q % slow_period < slow_length)
      burst.ready_cycle += coarse_slow;
    burst.ready_cycle = held_ready(6'(ax.id), burst.ready_cycle);
    last_byte  = burst.beat_addr(burst.beats) - 1;
    burst.resp = range_resp(1'b0, burst.addr, last_byte, 6'(burst.id));

    // Data is taken now, so a read that overtakes an unanswered write sees
    // the old contents.
    for (int unsigned beat = 0; beat < burst.beats; beat++)
    burst.data.push_back(burst.resp == FRC_RESP_OKAY ? peek(burst.beat_addr(beat)
                         ) : {(AxiDataBits / 32) {32'hDEAD_BEEF}});
    r_q.push_back(burst);
    if (reads_outstanding() > reads_peak) reads_peak = reads_outstanding();
  endfunction

  // Write data becomes visible when its response is sent.
  function automatic void commit_b(frc_tb_burst burst);
    if (burst.resp == FRC_RESP_OKAY) begin
      for (int unsigned beat = 0; beat < burst.beats; beat++) begin
        longint unsigned addr;
        frc_data_t       value;
        addr  = burst.beat_addr(beat);
        value = peek(addr);
        for (int b = 0; b < AxiStrbBits; b++)
        if (burst.strb[beat][b]) value[8*b+:8] = burst.data[beat][8*b+:8];
        mem[addr>>5] = value;
        if (wr_fd != 0)
          $fwrite(
              wr_fd,
              "W %0d %h %h %h %h\n",
              cycle_q,
              6'(burst.id),
              40'(addr),
              burst.strb[beat],
              burst.data[beat]
          );
      end
    end else write_errors_sent++;
    if (wr_fd != 0)
      $fwrite(wr_fd, "B %0d %h %h %0d\n", cycle_q, 6'(burst.id), 40'(burst.addr), burst.resp);
    writes_done++;
  endfunction

  // ==========================================================================
  // Clocked model
  // ==========================================================================
  always @(posedge clk_i) cycle_q <= cycle_q + 1;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      // Every core reset after the first release is marked in both logs.
      if (!in_reset && released) begin
        if (wr_fd != 0) $fwrite(wr_fd, "X %0d\n", cycle_q);
        if (rd_fd != 0) $fwrite(rd_fd, "X %0d\n", cycle_q);
      end
      in_reset = 1'b1;
      if (aw_q.size() != 0 || b_q.size() != 0 || r_q.size() != 0 || r_current != null ||
          b_current != null)
        resets_seen++;
      aw_q.delete();
      b_q.delete();
      r_q.delete();
      early_w_data.delete();
      early_w_strb.delete();
      early_w_last.delete();
      r_current = null;
      b_current = null;
      aw_wait   = 1'b0;
      w_wait    = 1'b0;
      ar_wait   = 1'b0;
      awready_o <= 1'b0;
      wready_o  <= 1'b0;
      arready_o <= 1'b0;
      bvalid_o  <= 1'b0;
      rvalid_o  <= 1'b0;
      rlast_o   <= 1'b0;
    end else begin
      automatic frc_axi_ax_t aw_now;
      automatic frc_axi_ax_t ar_now;
      automatic frc_axi_w_t  w_now;
      in_reset = 1'b0;
      released = 1'b1;
      aw_now = '{
          awid_i,
          awaddr_i,
          awlen_i,
          awsize_i,
          awburst_i,
          awlock_i,
          awcache_i,
          awprot_i,
          awqos_i
      };
      ar_now = '{
          arid_i,
          araddr_i,
          arlen_i,
          arsize_i,
          arburst_i,
          arlock_i,
          arcache_i,
          arprot_i,
          arqos_i
      };
      w_now = '{wdata_i, wstrb_i, wlast_i};

      // Valid must hold with a stable payload until accepted
      if (aw_wait && (!awvalid_i || aw_now != aw_held)) fail("AW changed before AWREADY");
      if (w_wait && (!wvalid_i || w_now != w_held)) fail("W changed before WREADY");
      if (ar_wait && (!arvalid_i || ar_now != ar_held)) fail("AR changed before ARREADY");
      aw_wait = awvalid_i && !awready_o;
      w_wait  = wvalid_i && !wready_o;
      ar_wait = arvalid_i && !arready_o;
      aw_held = aw_now;
      w_held  = w_now;
      ar_held = ar_now;

      // A W beat may be presented only after the cycle of its AW handshake.
      if (wvalid_i && aw_q.size() == 0 && !w_before_aw_ok && !w_wait_reported) begin
        fail("W presented before its AW was accepted");
        w_wait_reported = 1'b1;
      end
      if (!wvalid_i || aw_q.size() != 0) w_wait_reported = 1'b0;

      // Address and write data
      if (awvalid_i && awready_o) accept_aw(aw_now);
      if (wvalid_i && wready_o) accept_w(w_now);
      if (arvalid_i && arready_o) accept_ar(ar_now);

      // Write response
      if (bvalid_o && bready_i) begin
        commit_b(b_current);
        b_current = null;
      end
      if (b_current == null) begin
        automatic int pick = pick_ready(b_q);
        if (pick >= 0) begin
          b_current = b_q[pick];
          b_q.delete(pick);
          bid_o   <= 6'(b_current.id);
          bresp_o <= b_current.resp;
        end
      end
      bvalid_o <= (b_current != null);

      // Read data, one beat a cycle
      if (rvalid_o && rready_i) begin
        if (rd_fd != 0)
          $fwrite(
              rd_fd,
              "R %0d %h %h %0d %0d %h\n",
              cycle_q,
              6'(r_current.id),
              40'(r_current.beat_addr(
                  r_current.sent
              )),
              r_current.resp,
              r_current.sent + 1 == r_current.beats,
              r_current.data[r_current.sent]
          );
        r_current.sent++;
        if (r_current.resp != FRC_RESP_OKAY && r_current.sent == r_current.beats)
          read_errors_sent++;
        if (r_current.sent == r_current.beats) begin
          reads_done++;
          r_current = null;
        end else if (interleave || reads_held()) begin
          r_q.push_back(r_current);
          r_current = null;
        end
      end
      if (r_current == null || !rvalid_o) begin
        if (r_current == null && !reads_held()) begin
          automatic int pick = pick_ready(r_q);
          if (pick >= 0) begin
            r_current = r_q[pick];
            r_q.delete(pick);
          end
        end
      end
      if (r_current != null) begin
        rid_o   <= 6'(r_current.id);
        rdata_o <= r_current.data[r_current.sent];
        rresp_o <= r_current.resp;
        rlast_o <= (r_current.sent + 1 == r_current.beats);
      end
      rvalid_o  <= (r_current != null);

      // Backpressure
      awready_o <= !aw_hold && !rng.chance(aw_stall_permille);
      wready_o  <= !rng.chance(w_stall_permille);
      arready_o <= !rng.chance(ar_stall_permille);
    end
  end

endmodule
