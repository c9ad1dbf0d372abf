// ============================================================================
// frc_cache_tb.sv : reference cache unit testbench
// ============================================================================

module frc_cache_tb;

  import frc_pkg::*;
  import frc_mem_pkg::*;
  import frc_reg_pkg::*;
  import frc_cache_tb_pkg::*;

  localparam int NumPorts = 2;
  localparam int NumTilePorts = 2;
  localparam int TileBeat = 20;
  localparam int ErrorBeat = 7;
  localparam int MaxPinsPerTile = 7;
  localparam int MaxPinnedLines = 3;

  // ==========================================================================
  // Clock, reset and results
  // ==========================================================================
  logic        clk;
  logic        rst_n;
  longint      cycle;
  int          passed;
  int          failed;
  layout_t     layout;
  int unsigned gen    [16];

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL [cycle %0d] %s", cycle, what);
    end
  endfunction

  // ==========================================================================
  // Device under test
  // ==========================================================================
  frc_cfg_t                         cfg;
  logic                             frame_start;
  frc_desc_t                        desc;
  frc_desc_t                        next_desc;
  logic                             next_desc_valid;
  logic           [ MaxBuffers-1:0] buf_bank;
  frc_buf_pages_t [ MaxBuffers-1:0] buf_pages;
  logic           [   NumPorts-1:0] win_req_valid;
  logic           [   NumPorts-1:0] win_req_ready;
  frc_win_req_t   [   NumPorts-1:0] win_req;
  logic           [   NumPorts-1:0] win_rsp_valid;
  frc_win_rsp_t   [   NumPorts-1:0] win_rsp;
  logic           [NumTilePorts-1:0] tile_req_valid;
  logic           [NumTilePorts-1:0] tile_req_ready;
  frc_tile_req_t  [NumTilePorts-1:0] tile_req;
  logic           [NumTilePorts-1:0] tile_rsp_valid;
  frc_tile_rsp_t  [NumTilePorts-1:0] tile_rsp;
  logic           [TileRowBits-1:0] consume_row;
  logic                             refine_busy;
  logic                             motion_start;
  logic                             cvec_req_valid;
  logic                             cvec_req_next;
  frc_tile_row_t                    cvec_req_row;
  frc_block_col_t                   cvec_req_col;
  logic                             cvec_rsp_valid;
  frc_cvec_t                        cvec_rsp;
  logic                             inval_valid;
  frc_buf_t                         inval_buf;
  logic                             inval_ready;
  logic                             rd_req_valid;
  logic                             rd_req_ready;
  frc_mem_req_t                     rd_req;
  logic                             rd_rsp_valid;
  frc_rd_rsp_t                      rd_rsp;
  frc_events_t                      events;

  frc_cache #(
      .NumPorts(NumPorts)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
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
      .rd_req_valid_o   (rd_req_valid),
      .rd_req_ready_i   (rd_req_ready),
      .rd_req_o         (rd_req),
      .rd_rsp_valid_i   (rd_rsp_valid),
      .rd_rsp_i         (rd_rsp),
      .events_o         (events)
  );

  // ==========================================================================
  // Event counters
  // ==========================================================================
  longint ev[NumEvents];

  always @(posedge clk) begin
    for (int i = 0; i < NumEvents; i++) begin
      if (!rst_n) begin
        ev[i] = 0;
      end else begin
        ev[i] += longint'(events[i]);
      end
    end
  end

  // ==========================================================================
  // Memory model
  // ==========================================================================
  // Reads wait a latency, then their beats come back one per cycle, with
  // the burst of each beat drawn at random among those due, so beats of
  // different tags interleave. The memory resets with the core.
  typedef struct {
    frc_tag_t        tag;
    longint unsigned addr;
    int              beat;
    longint          due;
    int unsigned     gen;
  } burst_t;

  burst_t bursts           [ $];
  int     mem_latency;
  int     mem_jitter;
  int     mem_limit;
  int     mem_ready_pct;
  bit     mem_newest_first;
  bit     err_tiles        [longint unsigned];
  bit     slow_tiles       [longint unsigned];
  int     slow_latency;
  longint mem_accepts;
  longint mem_errors;
  longint refetch_model;
  longint tile_fills       [longint unsigned];
  longint tile_done        [longint unsigned];
  bit     frame_filled     [longint unsigned];
  int     issue_order      [ $];
  int     done_order       [ $];
  bit     tag_out          [32];
  int     eligible         [ $];
  int     peak_bursts;
  bit     mem_stop;
  bit     freed            [16];

  function automatic int outstanding_of(int buf_idx);
    int count;
    count = 0;
    foreach (bursts[i]) begin
      if (buffer_of(layout, bursts[i].addr) == buf_idx) begin
        count++;
      end
    end
    return count;
  endfunction

  // A or B of the frame being shown
  function automatic bit own_buffer(int buf_idx);
    return desc.has_a && (buf_idx == int'(desc.buf_a)
                          || (desc.has_b && buf_idx == int'(desc.buf_b)));
  endfunction

  function automatic void mem_accept(frc_mem_req_t req);
    burst_t burst;
    int     buf_idx;
    check(!tag_out[req.tag], $sformatf("read tag %0d issued while outstanding", req.tag));
    check(req.len == 8'(TileBeat - 1), "read of one tile");
    check((req.addr & 40'hFFF) + 640 <= 4096, "read within a page");
    buf_idx          = buffer_of(layout, req.addr);
    check(!freed[buf_idx], $sformatf("read of buffer %0d after its invalidation", buf_idx));
    tag_out[req.tag] = 1'b1;
    burst.tag        = req.tag;
    burst.addr       = req.addr;
    burst.beat       = 0;
    burst.gen        = gen[buf_idx];
    if (slow_tiles.exists(req.addr)) begin
      burst.due = cycle + slow_latency;
    end else begin
      burst.due = cycle + mem_latency + (mem_jitter > 0 ? $urandom_range(mem_jitter) : 0);
    end
    bursts.push_back(burst);
    mem_accepts++;
    tile_fills[req.addr] = tile_fills.exists(req.addr) ? tile_fills[req.addr] + 1 : 1;
    if (!own_buffer(buf_idx)) begin
      // fills for other buffers are not checked for refetches
    end else if (frame_filled.exists(req.addr)) begin
      refetch_model++;
    end else begin
      frame_filled[req.addr] = 1'b1;
    end
    issue_order.push_back(int'(req.tag));
    if (tile_verbose) begin
      $display("read %0d: buffer %0d address %h", cycle, buf_idx, req.addr);
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      bursts.delete();
      frame_filled.delete();
      foreach (tag_out[i]) tag_out[i] = 1'b0;
      mem_accepts   = 0;
      mem_errors    = 0;
      peak_bursts   = 0;
      refetch_model = 0;
      rd_rsp_valid <= 1'b0;
      rd_req_ready <= 1'b0;
    end else begin
      int pick;

      // a frame begins with its frame start cycle
      if (frame_start) begin
        frame_filled.delete();
      end

      if (rd_req_valid && rd_req_ready) begin
        mem_accept(rd_req);
      end

      eligible.delete();
      foreach (bursts[i]) begin
        if (bursts[i].due <= cycle) begin
          eligible.push_back(i);
        end
      end
      if (eligible.size() == 0) begin
        rd_rsp_valid <= 1'b0;
      end else begin
        frc_rd_rsp_t beat;
        pick = mem_newest_first ? eligible[$] : eligible[$urandom_range(eligible.size()-1)];
        for (int word = 0; word < 8; word++) begin
          beat.data[32*word+:32] = mem_word(
              bursts[pick].addr + longint'(32 * bursts[pick].beat + 4 * word), bursts[pick].gen);
        end
        beat.tag  = bursts[pick].tag;
        beat.last = bursts[pick].beat == TileBeat - 1;
        beat.resp = FRC_RESP_OKAY;
        if (err_tiles.exists(bursts[pick].addr) && bursts[pick].beat == ErrorBeat) begin
          beat.resp = FRC_RESP_SLVERR;
          mem_errors++;
        end
        rd_rsp       <= beat;
        rd_rsp_valid <= 1'b1;
        bursts[pick].beat++;
        if (bursts[pick].beat == TileBeat) begin
          tag_out[bursts[pick].tag]    = 1'b0;
          tile_done[bursts[pick].addr] = cycle;
          done_order.push_back(int'(bursts[pick].tag));
          bursts.delete(pick);
        end
      end

      if (bursts.size() > peak_bursts) begin
        peak_bursts = bursts.size();
      end
      rd_req_ready <= !mem_stop && bursts.size() < mem_limit && $urandom_range(99) < mem_ready_pct;
    end
  end

  // ==========================================================================
  // Coarse vectors
  // ==========================================================================
  // Answers come in order after a random latency. Rows at or above the hold
  // row wait until the scenario lets them go.
  typedef struct {
    int     row;
    int     col;
    longint due;
  } cvec_job_t;

  typedef enum {
    CvecZero,
    CvecRandom,
    CvecDirected,
    CvecUniform
  } cvec_mode_e;

  cvec_job_t  cvec_jobs        [$];
  cvec_mode_e cvec_mode;
  longint     next_asks;
  int         cvec_max_latency;
  int         cvec_hold_row;
  longint     cvec_last_due;
  int         uniform_x;
  int         uniform_y;
  int         directed_row;
  int         directed_col     [$];
  int         directed_dy      [$];

  function automatic frc_cvec_t cvec_value(int row, int col);
    frc_cvec_t   value;
    int unsigned hash;
    value = '0;
    value.reliable = 1'b1;
    if (cvec_mode == CvecRandom) begin
      hash           = mix(32'(row * 1000 + col) ^ 32'h5bd1_e995);
      value.x        = 8'(int'(hash[7:0]) - 128);
      value.y        = 7'(int'(hash[14:8]) - 64);
      value.reliable = hash[20];
    end else if (cvec_mode == CvecUniform) begin
      value.x = 8'(uniform_x);
      value.y = 7'(uniform_y);
    end else if (cvec_mode == CvecDirected && row == directed_row) begin
      foreach (directed_col[i]) begin
        if (directed_col[i] == col) begin
          value.y = 7'(directed_dy[i]);
        end
      end
    end
    return value;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      cvec_jobs.delete();
      cvec_last_due = 0;
      next_asks     = 0;
      cvec_rsp_valid <= 1'b0;
    end else begin
      if (cvec_req_valid) begin
        cvec_job_t job;
        // A frame without A walks nothing of its own
        check(cvec_req_next || desc.has_a || frame_start,
              "coarse vector asked for a frame without A");
        next_asks += longint'(cvec_req_next);
        job.row = int'(cvec_req_row);
        job.col = int'(cvec_req_col);
        job.due = cycle + (cvec_max_latency > 0 ? $urandom_range(cvec_max_latency) : 0);
        if (job.due < cvec_last_due) begin
          job.due = cvec_last_due;
        end
        cvec_last_due = job.due;
        cvec_jobs.push_back(job);
      end
      if (cvec_jobs.size() > 0 && cvec_jobs[0].due <= cycle
          && (cvec_hold_row < 0 || cvec_jobs[0].row < cvec_hold_row)) begin
        cvec_rsp_valid <= 1'b1;
        cvec_rsp       <= cvec_value(cvec_jobs[0].row, cvec_jobs[0].col);
        void'(cvec_jobs.pop_front());
      end else begin
        cvec_rsp_valid <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Frame schedule
  // ==========================================================================
  // Frames are planned ahead and started in order. As in the sequencer, the
  // frame scheduled next is shown a few cycles after each frame start and
  // held until the next one. With nothing planned it is black. A scenario
  // can hold it back, for example until the buffers it names are written.
  frc_desc_t plan        [$];
  int        next_delay;
  bit        hold_next;
  bit        withdraw_next;
  int        since_start;

  function automatic frc_desc_t make_desc(bit has_a, bit has_b, int k, int buf_a, int buf_b);
    frc_desc_t value;
    value       = '0;
    value.has_a = has_a;
    value.has_b = has_b;
    value.copy  = k == 0;
    value.k     = frc_phase_t'(k);
    value.buf_a = frc_buf_t'(buf_a);
    value.buf_b = frc_buf_t'(buf_b);
    return value;
  endfunction

  function automatic void plan_frame(bit has_a, bit has_b, int k, int buf_a, int buf_b);
    plan.push_back(make_desc(has_a, has_b, k, buf_a, buf_b));
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      since_start = 0;
      next_desc_valid <= 1'b0;
    end else if (frame_start) begin
      since_start = 0;
      next_desc_valid <= 1'b0;
    end else if (since_start >= 0) begin
      since_start++;
      if (withdraw_next) begin
        next_desc_valid <= 1'b0;
      end else if (since_start >= next_delay && !hold_next && !next_desc_valid) begin
        next_desc       <= plan.size() > 0 ? plan[0] : make_desc(1'b0, 1'b0, 0, 0, 0);
        next_desc_valid <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Window ports and checker
  // ==========================================================================
  // Expected windows come straight from the memory image through the
  // specification's tile formula.
  typedef struct {
    frc_win_req_t req;
    int unsigned  gen;
    longint       cycle;
  } expect_t;

  bit           present_in_reset;
  frc_win_req_t port_queue       [NumPorts] [$];
  int           port_line        [NumPorts] [$];
  expect_t      port_expect      [NumPorts] [$];
  int           port_valid_pct;
  int           port_credit;
  bit           track_row;
  longint       port_accepts     [NumPorts];
  longint       port_first       [NumPorts];
  longint       port_last        [NumPorts];
  longint       port_rsp_max     [NumPorts];
  longint       port_rsp_last    [NumPorts];

  function automatic bit window_err(frc_win_req_t req);
    bit err;
    err = 1'b0;
    for (int ty = int'(req.y) / 8; ty <= (int'(req.y) + 1) / 8; ty++) begin
      for (int tx = int'(req.x) / 32; tx <= (int'(req.x) + 7) / 32; tx++) begin
        err |= err_tiles.exists(tile_addr(layout, int'(req.buf_idx), tx, ty));
      end
    end
    return err;
  endfunction

  function automatic void check_response(int port);
    expect_t expected;
    bit      want_err;
    bit      ok;
    if (port_expect[port].size() == 0) begin
      check(1'b0, $sformatf("port %0d response without a request", port));
      return;
    end
    expected = port_expect[port].pop_front();
    want_err = window_err(expected.req);
    ok       = win_rsp[port].err == want_err;
    if (!want_err) begin
      for (int row = 0; row < WinHeight; row++) begin
        for (int col = 0; col < WinWidth; col++) begin
          ok &= win_rsp[port].pix[row][col] == frc_pix_t'(pixel(
              layout,
              int'(expected.req.buf_idx),
              int'(expected.req.x) + col,
              int'(expected.req.y) + row,
              expected.gen
          ));
        end
      end
    end
    if (!ok && failed < 4) begin
      for (int row = 0; row < WinHeight; row++) begin
        for (int col = 0; col < WinWidth; col++) begin
          $display("  pixel (%0d, %0d) got %05h want %05h", col, row, win_rsp[port].pix[row][col],
                   pixel(layout, int'(expected.req.buf_idx), int'(expected.req.x) + col,
                         int'(expected.req.y) + row, expected.gen));
        end
      end
    end
    check(ok, $sformatf(
          "port %0d window buffer %0d x %0d y %0d err %0d",
          port,
          expected.req.buf_idx,
          expected.req.x,
          expected.req.y,
          win_rsp[port].err
          ));
    if (cycle - expected.cycle > port_rsp_max[port]) begin
      port_rsp_max[port] = cycle - expected.cycle;
    end
    port_rsp_last[port] = cycle;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      if (!present_in_reset) begin
        win_req_valid <= '0;
      end
      for (int port = 0; port < NumPorts; port++) begin
        port_expect[port].delete();
      end
      if (win_req_ready != '0) begin
        check(1'b0, "window port ready in reset");
      end
    end else begin
      for (int port = 0; port < NumPorts; port++) begin
        if (win_rsp_valid[port]) begin
          check_response(port);
        end

        if (win_req_valid[port] && win_req_ready[port]) begin
          expect_t entry;
          entry.req   = win_req[port];
          entry.gen   = gen[win_req[port].buf_idx];
          entry.cycle = cycle;
          port_expect[port].push_back(entry);
          void'(port_queue[port].pop_front());
          if (track_row && port == 0) begin
            consume_row <= TileRowBits'(port_line[port].pop_front() >> 3);
          end
          if (port_accepts[port] == 0) begin
            port_first[port] = cycle;
          end
          port_accepts[port]++;
          port_last[port] = cycle;
        end

        if (win_req_valid[port] && !win_req_ready[port]) begin
          // held until accepted
        end else if (port_queue[port].size() > 0 && port_expect[port].size() < port_credit
                     && $urandom_range(
                99
            ) < port_valid_pct) begin
          win_req_valid[port] <= 1'b1;
          win_req[port]       <= port_queue[port][0];
        end else begin
          win_req_valid[port] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Tile ports and checker
  // ==========================================================================
  // A request takes a random free tag. Expected luma and err come from the
  // memory image, and each answer must carry a tag that was accepted in an
  // earlier cycle and not yet answered. A touch answer opens a pin, and takes
  // go out for the pins of a port in the order of their touches.
  typedef struct {
    frc_tile_op_e op;
    int           buf_idx;
    int           tx;
    int           ty;
    int           rank;
    int           way;
  } tile_ask_t;

  typedef struct {
    tile_ask_t   ask;
    int unsigned gen;
    longint      cycle;
    longint      seq;
  } tile_open_t;

  // A pin lives from its touch's acceptance until its take is accepted.
  typedef struct {
    tile_ask_t   ask;
    int unsigned gen;
    longint      seq;
    bit          answered;
    int          way;
    longint      answer_cycle;
  } pin_t;

  tile_ask_t  tile_queue     [NumTilePorts] [$];
  tile_open_t tile_open      [NumTilePorts] [int];
  pin_t       pins           [NumTilePorts] [$];
  int         tile_valid_pct;
  int         tile_credit;
  bit         auto_take;
  int         take_delay;
  bit         hold_takes;
  longint     tile_accepts   [NumTilePorts];
  longint     tile_answers   [NumTilePorts];
  longint     tile_seq       [NumTilePorts];
  longint     tile_lat_min   [NumTilePorts];
  longint     tile_lat_max   [NumTilePorts];
  longint     tile_lat_sum   [NumTilePorts];
  longint     tile_overtakes [NumTilePorts];
  longint     tile_first     [NumTilePorts];
  longint     tile_last      [NumTilePorts];
  longint     tile_round     [NumTilePorts];
  longint     tile_answer_at [NumTilePorts] [$];
  longint     lookup_accepts [NumTilePorts];
  longint     touch_accepts  [NumTilePorts];
  longint     touch_answers  [NumTilePorts];
  longint     touch_dropped  [NumTilePorts];
  longint     take_accepts   [NumTilePorts];
  longint     take_answers   [NumTilePorts];
  longint     touch_lat_min  [NumTilePorts];
  longint     touch_lat_max  [NumTilePorts];
  longint     take_lat_max   [NumTilePorts];
  longint     last_touch_at  [NumTilePorts];
  int         last_touch_way [NumTilePorts];
  bit         tile_in_reset;
  bit         tile_verbose;

  function automatic bit tile_err(tile_ask_t ask);
    return err_tiles.exists(tile_addr(layout, ask.buf_idx, ask.tx, ask.ty));
  endfunction

  function automatic bit same_tile(tile_ask_t first, tile_ask_t second);
    return first.buf_idx == second.buf_idx && first.tx == second.tx && first.ty == second.ty;
  endfunction

  function automatic bit tile_luma_ok(int port, tile_ask_t ask, int unsigned gen);
    bit ok;
    ok = 1'b1;
    for (int row = 0; row < TileHeight; row++) begin
      for (int col = 0; col < TileWidth; col++) begin
        logic [19:0] value;
        value = pixel(layout, ask.buf_idx, 32 * ask.tx + col, 8 * ask.ty + row, gen);
        ok &= tile_rsp[port].luma[row][col] == value[9:0];
      end
    end
    return ok;
  endfunction

  // Touch answers carry the way of a valid line, so the tile has landed and
  // every other answered pin of it names the same way.
  function automatic void check_touch(int port, tile_open_t entry);
    longint unsigned addr;
    int              way;
    int              lines;
    int              key;
    bit              found;
    addr = tile_addr(layout, entry.ask.buf_idx, entry.ask.tx, entry.ask.ty);
    way  = int'(tile_rsp[port].way);
    check(tile_done.exists(addr) && tile_done[addr] < cycle, $sformatf(
          "tile port %0d touch of tile (%0d, %0d) answered once its line is valid", port,
          entry.ask.tx, entry.ask.ty));
    foreach (pins[port][i]) begin
      if (pins[port][i].answered && same_tile(pins[port][i].ask, entry.ask)) begin
        check(pins[port][i].way == way, $sformatf(
              "tile port %0d tile (%0d, %0d) pinned in way %0d and way %0d", port,
              entry.ask.tx, entry.ask.ty, pins[port][i].way, way));
      end
    end
    lines = 0;
    key   = set_key(entry.ask.buf_idx, entry.ask.tx, entry.ask.ty);
    foreach (pins[port][i]) begin
      if (pins[port][i].answered && set_key(pins[port][i].ask.buf_idx, pins[port][i].ask.tx,
                                            pins[port][i].ask.ty) == key) begin
        bit seen;
        seen = same_tile(pins[port][i].ask, entry.ask);
        for (int j = 0; j < i; j++) begin
          seen |= pins[port][j].answered && same_tile(pins[port][j].ask, pins[port][i].ask);
        end
        if (!seen) lines++;
      end
    end
    check(lines < MaxPinnedLines, $sformatf(
          "tile port %0d touch of tile (%0d, %0d) pins at most three lines of its set", port,
          entry.ask.tx, entry.ask.ty));
    found = 1'b0;
    foreach (pins[port][i]) begin
      if (pins[port][i].seq == entry.seq) begin
        pins[port][i].answered     = 1'b1;
        pins[port][i].way          = way;
        pins[port][i].answer_cycle = cycle;
        found                      = 1'b1;
      end
    end
    check(found, $sformatf("tile port %0d touch answer finds its pin", port));
    if (cycle - entry.cycle < touch_lat_min[port]) touch_lat_min[port] = cycle - entry.cycle;
    if (cycle - entry.cycle > touch_lat_max[port]) touch_lat_max[port] = cycle - entry.cycle;
    last_touch_at[port]  = cycle;
    last_touch_way[port] = way;
    touch_answers[port]++;
    if (tile_verbose) begin
      $display("tile port %0d seq %0d touch of tile (%0d, %0d) answered with way %0d after %0d cycles at %0d",
               port, entry.seq, entry.ask.tx, entry.ask.ty, way, cycle - entry.cycle, cycle);
    end
  endfunction

  function automatic void check_tile(int port);
    tile_open_t entry;
    bit         ok;
    bit         want_err;
    int         tag;
    tag = int'(tile_rsp[port].tag);
    if (!tile_open[port].exists(tag)) begin
      check(1'b0, $sformatf("tile port %0d answer with tag %0d not outstanding", port, tag));
      return;
    end
    entry    = tile_open[port][tag];
    want_err = tile_err(entry.ask);
    ok       = tile_rsp[port].err == want_err && tile_rsp[port].op == entry.ask.op;
    if (entry.ask.op == TileTouch) begin
      check(ok, $sformatf("tile port %0d tag %0d touch of buffer %0d tile (%0d, %0d) err %0d op %0d",
                          port, tag, entry.ask.buf_idx, entry.ask.tx, entry.ask.ty,
                          tile_rsp[port].err, tile_rsp[port].op));
      check_touch(port, entry);
      tile_open[port].delete(tag);
      return;
    end
    if (!want_err) begin
      ok &= tile_luma_ok(port, entry.ask, entry.gen);
    end
    check(ok, $sformatf("tile port %0d tag %0d %s of buffer %0d tile (%0d, %0d) err %0d op %0d",
                        port, tag, entry.ask.op == TileTake ? "take" : "read", entry.ask.buf_idx,
                        entry.ask.tx, entry.ask.ty, tile_rsp[port].err, tile_rsp[port].op));
    foreach (tile_open[port][other]) begin
      if (tile_open[port][other].seq < entry.seq) begin
        tile_overtakes[port]++;
        break;
      end
    end
    if (entry.ask.op == TileTake) begin
      take_answers[port]++;
      if (cycle - entry.cycle > take_lat_max[port]) take_lat_max[port] = cycle - entry.cycle;
    end
    if (cycle - entry.cycle < tile_lat_min[port]) tile_lat_min[port] = cycle - entry.cycle;
    if (cycle - entry.cycle > tile_lat_max[port]) tile_lat_max[port] = cycle - entry.cycle;
    tile_lat_sum[port] += cycle - entry.cycle;
    tile_answers[port]++;
    if (tile_round[port] == 0) begin
      tile_first[port] = cycle;
    end
    tile_round[port]++;
    tile_last[port] = cycle;
    tile_answer_at[port].push_back(entry.seq);
    if (tile_verbose) begin
      $display("tile port %0d seq %0d tile (%0d, %0d) answered after %0d cycles at %0d", port,
               entry.seq, entry.ask.tx, entry.ask.ty, cycle - entry.cycle, cycle);
    end
    tile_open[port].delete(tag);
  endfunction

  function automatic int free_tag(int port);
    int choices[$];
    for (int tag = 0; tag < TileTags; tag++) begin
      if (!tile_open[port].exists(tag)
          && !(tile_req_valid[port] && int'(tile_req[port].tag) == tag)) begin
        choices.push_back(tag);
      end
    end
    return choices.size() == 0 ? -1 : choices[$urandom_range(choices.size() - 1)];
  endfunction

  function automatic int pins_of(int port, tile_ask_t ask);
    int count;
    count = 0;
    foreach (pins[port][i]) begin
      if (same_tile(pins[port][i].ask, ask)) count++;
    end
    return count;
  endfunction

  // The oldest pin is taken once answered, which is the order in which the
  // window fill reads its steps. With take_shuffle any answered pin may go.
  bit     take_shuffle;
  longint take_only;
  longint take_seq     [NumTilePorts];

  function automatic int take_choice(int port);
    int ready[$];
    if (!auto_take || hold_takes) begin
      return -1;
    end
    foreach (pins[port][i]) begin
      if (take_only >= 0 && pins[port][i].seq != take_only) continue;
      if (pins[port][i].answered && cycle >= pins[port][i].answer_cycle + take_delay) begin
        ready.push_back(i);
      end
      if (!take_shuffle) break;
    end
    return ready.size() == 0 ? -1 : ready[$urandom_range(ready.size() - 1)];
  endfunction

  function automatic int pin_index(int port, longint seq);
    foreach (pins[port][i]) begin
      if (pins[port][i].seq == seq) return i;
    end
    return -1;
  endfunction

  function automatic void drive_tile(int port, tile_ask_t ask, int tag);
    tile_req_valid[port]           <= 1'b1;
    tile_req[port].tag             <= frc_tile_tag_t'(tag);
    tile_req[port].op              <= ask.op;
    tile_req[port].rank            <= frc_tile_row_t'(ask.rank);
    tile_req[port].way             <= frc_tile_way_t'(ask.way);
    tile_req[port].tile.buf_idx    <= frc_buf_t'(ask.buf_idx);
    tile_req[port].tile.col        <= frc_tile_col_t'(ask.tx);
    tile_req[port].tile.row        <= frc_tile_row_t'(ask.ty);
  endfunction

  function automatic tile_ask_t ask_of(frc_tile_req_t req);
    tile_ask_t ask;
    ask.op      = req.op;
    ask.buf_idx = int'(req.tile.buf_idx);
    ask.tx      = int'(req.tile.col);
    ask.ty      = int'(req.tile.row);
    ask.rank    = int'(req.rank);
    ask.way     = int'(req.way);
    return ask;
  endfunction

  // A frame start of the motion path drops every unanswered touch and every
  // pin. Reads and takes accepted before it are still answered.
  function automatic void drop_touches();
    for (int port = 0; port < NumTilePorts; port++) begin
      int tags[$];
      foreach (tile_open[port][tag]) begin
        if (tile_open[port][tag].ask.op == TileTouch) tags.push_back(tag);
      end
      foreach (tags[i]) begin
        tile_open[port].delete(tags[i]);
        touch_dropped[port]++;
      end
      pins[port].delete();
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      if (!tile_in_reset) begin
        tile_req_valid <= '0;
      end
      for (int port = 0; port < NumTilePorts; port++) begin
        tile_open[port].delete();
        pins[port].delete();
        tile_accepts[port]   = 0;
        tile_answers[port]   = 0;
        lookup_accepts[port] = 0;
        touch_accepts[port]  = 0;
        touch_answers[port]  = 0;
        touch_dropped[port]  = 0;
        take_accepts[port]   = 0;
        take_answers[port]   = 0;
      end
      if (tile_req_ready != '0) begin
        check(1'b0, "tile port ready in reset");
      end
    end else begin
      for (int port = 0; port < NumTilePorts; port++) begin
        if (tile_rsp_valid[port]) begin
          check_tile(port);
        end

        if (tile_req_valid[port] && tile_req_ready[port]) begin
          tile_open_t entry;
          entry.ask   = ask_of(tile_req[port]);
          entry.gen   = gen[entry.ask.buf_idx];
          entry.cycle = cycle;
          entry.seq   = tile_seq[port]++;
          if (entry.ask.op == TileTake) begin
            int index;
            // the take reads the tile and data generation of its pin
            index = pin_index(port, take_seq[port]);
            check(index >= 0 && pins[port][index].way == entry.ask.way,
                  "take names an answered pin");
            if (index >= 0) begin
              entry.gen = pins[port][index].gen;
              pins[port].delete(index);
            end
            take_accepts[port]++;
          end else begin
            void'(tile_queue[port].pop_front());
            lookup_accepts[port]++;
          end
          if (entry.ask.op == TileTouch) begin
            pin_t pin;
            pin.ask      = entry.ask;
            pin.gen      = entry.gen;
            pin.seq      = entry.seq;
            pin.answered = 1'b0;
            pin.way      = -1;
            check(pins_of(port, entry.ask) < MaxPinsPerTile, "at most seven pins of one tile");
            pins[port].push_back(pin);
            touch_accepts[port]++;
          end
          tile_open[port][int'(tile_req[port].tag)] = entry;
          tile_accepts[port]++;
        end
      end

      // a touch accepted in the cycle of a frame start is dropped with it
      if (motion_start) begin
        drop_touches();
      end

      for (int port = 0; port < NumTilePorts; port++) begin
        int index;
        index = take_choice(port);
        if (tile_req_valid[port] && !tile_req_ready[port]) begin
          // held until accepted
        end else if (index >= 0) begin
          int        tag;
          tile_ask_t ask;
          tag     = free_tag(port);
          ask     = pins[port][index].ask;
          ask.op  = TileTake;
          ask.way = pins[port][index].way;
          if (tag >= 0) begin
            take_seq[port] = pins[port][index].seq;
            drive_tile(port, ask, tag);
          end else begin
            tile_req_valid[port] <= 1'b0;
          end
        end else if (tile_queue[port].size() > 0 && tile_open[port].size() < tile_credit
                     && (tile_queue[port][0].op != TileTouch || pins[port].size() < TilePinCredit)
                     && $urandom_range(99) < tile_valid_pct) begin
          int tag;
          tag = free_tag(port);
          if (tag >= 0) begin
            drive_tile(port, tile_queue[port][0], tag);
          end else begin
            tile_req_valid[port] <= 1'b0;
          end
        end else begin
          tile_req_valid[port] <= 1'b0;
        end
      end
    end
  end

  function automatic void push_ask(int port, frc_tile_op_e op, int buf_idx, int tx, int ty,
                                   int rank);
    tile_ask_t ask;
    ask.op      = op;
    ask.buf_idx = buf_idx;
    ask.tx      = tx;
    ask.ty      = ty;
    ask.rank    = rank;
    ask.way     = 0;
    tile_queue[port].push_back(ask);
  endfunction

  function automatic void push_tile(int port, int buf_idx, int tx, int ty);
    push_ask(port, TileRead, buf_idx, tx, ty, 0);
  endfunction

  function automatic void push_touch(int port, int buf_idx, int tx, int ty, int rank);
    push_ask(port, TileTouch, buf_idx, tx, ty, rank);
  endfunction

  function automatic bit tiles_idle();
    for (int port = 0; port < NumTilePorts; port++) begin
      if (tile_queue[port].size() != 0 || tile_open[port].size() != 0 || tile_req_valid[port]) begin
        return 1'b0;
      end
      if (auto_take && pins[port].size() != 0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic wait_tiles(int limit);
    int waited;
    waited = 0;
    while (!tiles_idle() && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(tiles_idle(), "tile traffic drained");
  endtask

  function automatic void clear_tiles();
    for (int port = 0; port < NumTilePorts; port++) begin
      tile_queue[port].delete();
      tile_round[port]     = 0;
      tile_lat_min[port]   = 1 << 30;
      tile_lat_max[port]   = 0;
      tile_lat_sum[port]   = 0;
      tile_overtakes[port] = 0;
      touch_lat_min[port]  = 1 << 30;
      touch_lat_max[port]  = 0;
      take_lat_max[port]   = 0;
      tile_answer_at[port].delete();
    end
  endfunction

  // Reads and touches look their tile up, and takes do not.
  function automatic void check_tile_counters();
    longint lookups;
    longint accepts;
    longint answers;
    lookups = lookup_accepts[0] + lookup_accepts[1];
    accepts = tile_accepts[0] + tile_accepts[1] - touch_dropped[0] - touch_dropped[1];
    answers = tile_answers[0] + tile_answers[1] + touch_answers[0] + touch_answers[1];
    check(ev[FRC_EV_TILE_HIT] + ev[FRC_EV_TILE_MISS] == lookups, $sformatf(
          "tile hits %0d and misses %0d add up to %0d lookups", ev[FRC_EV_TILE_HIT],
          ev[FRC_EV_TILE_MISS], lookups));
    check(answers == accepts, $sformatf(
          "%0d tile answers for %0d requests not dropped", answers, accepts));
  endfunction

  // Invalidation must wait for every read of its buffer, and for every
  // request of it that waits, so no read of the buffer follows until a new
  // request or descriptor names it.
  function automatic bit names_buffer(frc_desc_t value, int buf_idx);
    return value.has_a && (int'(value.buf_a) == buf_idx
                           || (value.has_b && int'(value.buf_b) == buf_idx));
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (freed[i]) freed[i] = 1'b0;
    end else begin
      if (inval_valid && inval_ready) begin
        check(outstanding_of(int'(inval_buf)) == 0, $sformatf(
              "invalidation of buffer %0d done with reads outstanding", inval_buf));
        freed[int'(inval_buf)] = 1'b1;
      end
      foreach (freed[i]) begin
        if (names_buffer(desc, i) || (next_desc_valid && names_buffer(next_desc, i))) begin
          freed[i] = 1'b0;
        end
      end
      for (int port = 0; port < NumPorts; port++) begin
        if (win_req_valid[port] && win_req_ready[port]) freed[int'(win_req[port].buf_idx)] = 1'b0;
      end
      for (int port = 0; port < NumTilePorts; port++) begin
        if (tile_req_valid[port] && tile_req_ready[port]) begin
          freed[int'(tile_req[port].tile.buf_idx)] = 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Scenario helpers
  // ==========================================================================
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic apply_reset();
    @(posedge clk);
    rst_n <= 1'b0;
    wait_cycles(4);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  function automatic void set_layout(int width, int height);
    layout.width     = width;
    layout.height    = height;
    layout.fb_base   = 'h100;
    layout.fb_stride = buffer_pages(layout) + 3;
    cfg              = '0;
    cfg.enable       = 1'b1;
    cfg.width        = frc_coord_t'(width);
    cfg.height       = frc_coord_t'(height);
    cfg.num_buffers  = 5'd4;
    cfg.limit_cache  = 6'd20;

    // Pages of each buffer from the test's own layout
    buf_pages        = '0;
    for (int b = 0; b < MaxBuffers; b++) begin
      buf_pages[b].fb_page = frc_page_t'(tile_addr(layout, b, 0, 0) >> 12);
    end
  endfunction

  function automatic void set_memory(int latency, int jitter, int limit, int ready_pct,
                                     bit newest_first);
    mem_latency      = latency;
    mem_jitter       = jitter;
    mem_limit        = limit;
    mem_ready_pct    = ready_pct;
    mem_newest_first = newest_first;
  endfunction

  // The frame started must be the one planned, and the one announced when
  // an announcement is out.
  task automatic start_frame(bit has_a, bit has_b, int k, int buf_a, int buf_b);
    frc_desc_t value;
    value      = make_desc(has_a, has_b, k, buf_a, buf_b);
    hold_takes = 1'b1;
    @(posedge clk);
    frame_start  <= 1'b1;
    motion_start <= 1'b1;
    @(posedge clk);
    hold_takes = 1'b0;
    check(plan.size() > 0 && plan[0] == value, "frame started as planned");
    if (next_desc_valid) begin
      check(next_desc == value, "frame started as announced");
    end
    if (plan.size() > 0) begin
      void'(plan.pop_front());
    end
    frame_start  <= 1'b0;
    motion_start <= 1'b0;
    desc         <= value;
    consume_row  <= '0;
  endtask

  function automatic void push_window(int port, int buf_idx, int x, int y);
    frc_win_req_t req;
    req.buf_idx = frc_buf_t'(buf_idx);
    req.x       = frc_coord_t'(x);
    req.y       = frc_coord_t'(y);
    port_queue[port].push_back(req);
  endfunction

  function automatic bit ports_idle();
    for (int port = 0; port < NumPorts; port++) begin
      if (port_queue[port].size() != 0 || port_expect[port].size() != 0) begin
        return 1'b0;
      end
      if (win_req_valid[port]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic wait_ports(int limit);
    int waited;
    waited = 0;
    while (!ports_idle() && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(ports_idle(), "window traffic drained");
  endtask

  // Waits until no read has been outstanding or requested for a while.
  task automatic wait_memory(int quiet, int limit);
    int still;
    int waited;
    still  = 0;
    waited = 0;
    while (still < quiet && waited < limit) begin
      @(posedge clk);
      waited++;
      still = (bursts.size() == 0 && !rd_req_valid) ? still + 1 : 0;
    end
    check(still >= quiet, "memory traffic settled");
  endtask

  task automatic invalidate(int buf_idx, int limit, output longint taken);
    longint start;
    start = cycle;
    @(posedge clk);
    inval_valid <= 1'b1;
    inval_buf   <= frc_buf_t'(buf_idx);
    @(posedge clk);
    while (!(inval_valid && inval_ready) && cycle - start < limit) begin
      @(posedge clk);
    end
    check(inval_ready, $sformatf("invalidation of buffer %0d acknowledged", buf_idx));
    taken = cycle - start;

    // An unanswered request stays held, as the handshake requires.
    if (inval_ready) begin
      inval_valid <= 1'b0;
    end else begin
      taken = -1;
    end
  endtask

  // The windows the interpolator asks for a four-pixel group at phase 1/2
  // under a uniform even vector (dx, dy), kept inside the picture
  function automatic int clamp_to(int value, int high);
    return value < 0 ? 0 : (value > high ? high : value);
  endfunction

  function automatic void push_raster(int buf_a, int buf_b, bit use_b, int dx = 0, int dy = 0,
                                      int first_line = 0, int end_line = -1);
    if (end_line < 0) begin
      end_line = layout.height;
    end
    for (int y = first_line; y < end_line; y++) begin
      for (int group = 0; group < layout.width / 4; group++) begin
        push_window(0, buf_a, clamp_to(group * 4 - dx / 2, layout.width - 8), clamp_to(
                    y - dy / 2, layout.height - 2));
        port_line[0].push_back(y);
        if (use_b) begin
          push_window(1, buf_b, clamp_to(group * 4 + dx / 2, layout.width - 8), clamp_to(
                      y + dy / 2, layout.height - 2));
        end
      end
    end
  endfunction

  function automatic longint fills_of(int buf_idx, int tx, int ty);
    longint unsigned addr;
    addr = tile_addr(layout, buf_idx, tx, ty);
    return tile_fills.exists(addr) ? tile_fills[addr] : 0;
  endfunction

  function automatic void clear_ports();
    for (int port = 0; port < NumPorts; port++) begin
      port_queue[port].delete();
      port_line[port].delete();
      port_accepts[port]  = 0;
      port_rsp_max[port]  = 0;
      port_rsp_last[port] = 0;
    end
  endfunction

  function automatic void check_counters(longint accepts);
    check(ev[FRC_EV_CACHE_HIT] + ev[FRC_EV_CACHE_MISS] == accepts, $sformatf(
          "hits %0d and misses %0d add up to %0d windows",
          ev[FRC_EV_CACHE_HIT],
          ev[FRC_EV_CACHE_MISS],
          accepts
          ));
    check(ev[FRC_EV_CACHE_FILL] == mem_accepts, $sformatf(
          "fills %0d match reads seen %0d", ev[FRC_EV_CACHE_FILL], mem_accepts));
    check(ev[FRC_EV_CACHE_REFETCH] == refetch_model, $sformatf(
          "refetches %0d match the model %0d", ev[FRC_EV_CACHE_REFETCH], refetch_model));
    check(ev[FRC_EV_CACHE_RRESP_ERR] == mem_errors, $sformatf(
          "fill errors %0d match errors sent %0d", ev[FRC_EV_CACHE_RRESP_ERR], mem_errors));
    check(ev[FRC_EV_CACHE_PREFETCH] <= ev[FRC_EV_CACHE_FILL], "prefetches are fills");
  endfunction

  // ==========================================================================
  // Random traffic
  // ==========================================================================
  // Windows cluster around the row being consumed, with a share anywhere in
  // the picture. The pair changes between frames, dropped buffers are
  // invalidated while prefetches may still be in flight, and come back with
  // new contents.
  bit traffic_stop;

  task automatic random_rows(int buf_a, int buf_b, int per_row);
    int rows;
    rows = layout.height / 8;
    for (int row = 0; row < rows && !traffic_stop; row++) begin
      @(posedge clk);
      consume_row <= TileRowBits'(row);
      for (int n = 0; n < per_row && !traffic_stop; n++) begin
        for (int port = 0; port < NumPorts; port++) begin
          int buf_idx;
          int x;
          int y;
          buf_idx = port == 0 ? buf_a : ($urandom_range(9) == 0 ? buf_a : buf_b);
          if ($urandom_range(4) == 0) begin
            y = $urandom_range(layout.height - 2);
          end else begin
            y = row * 8 + $urandom_range(32) - 12;
            y = y < 0 ? 0 : (y > layout.height - 2 ? layout.height - 2 : y);
          end
          x = 2 * $urandom_range((layout.width - 8) / 2);
          push_window(port, buf_idx, x, y);
        end
      end
      while ((port_queue[0].size() > 8 || port_queue[1].size() > 8) && !traffic_stop) begin
        @(posedge clk);
      end
    end
  endtask

  task automatic test_random();
    int     pairs   [6] [2] = '{'{0, 1}, '{0, 1}, '{2, 3}, '{2, 3}, '{0, 1}, '{2, 1}};
    int     phases  [6];
    longint taken;
    longint accepts;

    set_layout(1536, 256);
    set_memory(250, 100, 20, 80, 1'b0);
    err_tiles[tile_addr(layout, 1, 5, 7)]   = 1'b1;
    err_tiles[tile_addr(layout, 2, 40, 20)] = 1'b1;
    cvec_mode                               = CvecRandom;
    cvec_max_latency                        = 6;
    port_valid_pct                          = 70;
    port_credit                             = 16;
    apply_reset();
    for (int phase = 0; phase < 6; phase++) begin
      phases[phase] = 1 + $urandom_range(14);
      plan_frame(1'b1, 1'b1, phases[phase], pairs[phase][0], pairs[phase][1]);
    end

    // the next pair is announced once the buffers it reuses hold new frames
    for (int phase = 0; phase < 6; phase++) begin
      int buf_a;
      int buf_b;
      buf_a = pairs[phase][0];
      buf_b = pairs[phase][1];
      wait_ports(200000);
      hold_next = 1'b1;
      start_frame(1'b1, 1'b1, phases[phase], buf_a, buf_b);
      if (phase > 0) begin
        for (int side = 0; side < 2; side++) begin
          int old;
          old = pairs[phase-1][side];
          if (old != buf_a && old != buf_b) begin
            invalidate(old, 20000, taken);
            gen[old]++;
          end
        end
      end
      hold_next = 1'b0;
      random_rows(buf_a, buf_b, 40);
    end
    wait_ports(200000);
    wait_memory(400, 50000);

    accepts = port_accepts[0] + port_accepts[1];
    check_counters(accepts);
    check(ev[FRC_EV_CACHE_PREFETCH] > 0, "prefetches issued");
    check(ev[FRC_EV_CACHE_STALL] > 0, "stalls counted");
    check(ev[FRC_EV_CACHE_RRESP_ERR] > 0, "read errors seen");
    $display("random: %0d windows, %0d hits, %0d misses, %0d fills (%0d prefetch), %0d refetch",
             accepts, ev[FRC_EV_CACHE_HIT], ev[FRC_EV_CACHE_MISS], ev[FRC_EV_CACHE_FILL],
             ev[FRC_EV_CACHE_PREFETCH], ev[FRC_EV_CACHE_REFETCH]);
  endtask

  // ==========================================================================
  // Out-of-order fills
  // ==========================================================================
  task automatic test_ooo();
    int inversions;

    set_layout(512, 64);
    set_memory(250, 0, 32, 100, 1'b1);
    cvec_mode      = CvecZero;
    port_valid_pct = 100;
    port_credit    = 64;
    apply_reset();

    // distinct tiles, then windows across four tiles each
    for (int i = 0; i < 24; i++) begin
      int tile;
      tile = (i * 37) % 128;
      push_window(0, 0, (tile % 16) * 32 + 4, (tile / 16) * 8 + 2);
      push_window(1, 1, (tile % 16) * 32 + 4, (tile / 16) * 8 + 2);
    end
    for (int i = 0; i < 6; i++) begin
      push_window(0, 0, (2 * i + 1) * 32 - 4, (i + 1) * 8 - 1);
      push_window(1, 1, (2 * i + 2) * 32 - 6, (i + 1) * 8 - 1);
    end
    wait_ports(20000);
    wait_memory(100, 20000);

    inversions = 0;
    for (int i = 0; i + 1 < done_order.size(); i++) begin
      int first;
      int second;
      first  = -1;
      second = -1;
      foreach (issue_order[j]) begin
        if (issue_order[j] == done_order[i] && first < 0) first = j;
        if (issue_order[j] == done_order[i+1] && second < 0) second = j;
      end
      if (second < first) inversions++;
    end
    check(mem_accepts >= 48, $sformatf("every tile filled (%0d reads)", mem_accepts));
    check(inversions > 0, $sformatf("fills completed out of order (%0d inversions)", inversions));
    check_counters(port_accepts[0] + port_accepts[1]);
  endtask

  // ==========================================================================
  // Demand miss against ways reserved for a later row
  // ==========================================================================
  // At 3840 pixels the tiles (2 + 8m, 4 + 2m) of one buffer share a set.
  // Coarse vectors of block row 3 point blocks in tile columns 10, 18 and 26
  // down by 2, 4 and 6 tile rows, so the prefetch for row 3 reserves all four
  // ways with tiles (2, 4), (10, 6), (18, 8) and (26, 10). Tile (34, 12) is
  // the demand miss of row 2. The tile row 0 line of the set, (114, 0), is
  // consumed by then.
  localparam int ReservedCols[4] = '{2, 10, 18, 26};
  localparam int ReservedRows[4] = '{4, 6, 8, 10};
  localparam int CurrentCols[4] = '{34, 42, 50, 58};
  localparam int CurrentRows[4] = '{12, 14, 16, 18};

  task automatic dr02_setup(bit hold_row3);
    set_layout(3840, 256);
    set_memory(250, 0, 20, 100, 1'b0);
    cvec_mode        = CvecDirected;
    cvec_max_latency = 2;
    cvec_hold_row    = hold_row3 ? 3 : -1;
    directed_row     = 3;
    directed_col     = {4 * 10 + 1, 4 * 18 + 1, 4 * 26 + 1};
    directed_dy      = {-16, -32, -48};
    port_valid_pct   = 100;
    port_credit      = 16;
    apply_reset();
    plan_frame(1'b1, 1'b1, 8, 0, 1);
    start_frame(1'b1, 1'b1, 8, 0, 1);
    for (int row = 0; row <= 2; row++) begin
      @(posedge clk);
      consume_row <= TileRowBits'(row);
      if (!(hold_row3 && row == 2)) begin
        wait_memory(300, 100000);
      end
    end
  endtask

  task automatic test_dr02_valid();
    longint earlier[4];
    longint refetched;

    dr02_setup(1'b0);
    for (int m = 0; m < 4; m++) begin
      check(fills_of(0, ReservedCols[m], ReservedRows[m]) == 1, $sformatf(
            "tile (%0d, %0d) reserved by the prefetch", ReservedCols[m], ReservedRows[m]));
      earlier[m] = fills_of(0, ReservedCols[m], ReservedRows[m]);
    end

    // the demand miss takes a reserved way at once
    push_window(0, 0, 34 * 32, 12 * 8);
    wait_ports(5000);
    check(fills_of(0, 34, 12) == 1, "demand tile filled once");
    check(port_rsp_max[0] < 400, $sformatf(
          "demand served without waiting on a reservation (%0d)", port_rsp_max[0]));

    // exactly one reservation was given up
    @(posedge clk);
    consume_row <= 3;
    for (int m = 0; m < 4; m++) begin
      push_window(0, 0, ReservedCols[m] * 32, ReservedRows[m] * 8);
    end
    wait_ports(5000);
    wait_memory(300, 100000);
    refetched = 0;
    for (int m = 0; m < 4; m++) begin
      refetched += fills_of(0, ReservedCols[m], ReservedRows[m]) - earlier[m];
    end
    check(refetched == 1, $sformatf("one reserved way taken (%0d refetched)", refetched));
    check_counters(port_accepts[0] + port_accepts[1]);
  endtask

  task automatic test_dr02_pending();
    longint first_done;

    // the four reservations stay pending far longer than the demand fill
    set_layout(3840, 256);
    for (int m = 0; m < 4; m++) begin
      slow_tiles[tile_addr(layout, 0, ReservedCols[m], ReservedRows[m])] = 1'b1;
    end
    slow_latency = 3000;
    dr02_setup(1'b0);
    check(fills_of(0, ReservedCols[0], ReservedRows[0]) == 1, "reservations in memory");

    push_window(0, 0, 34 * 32, 12 * 8);
    wait_ports(20000);
    first_done = -1;
    for (int m = 0; m < 4; m++) begin
      longint unsigned addr;
      addr = tile_addr(layout, 0, ReservedCols[m], ReservedRows[m]);
      if (tile_done.exists(addr) && (first_done < 0 || tile_done[addr] < first_done)) begin
        first_done = tile_done[addr];
      end
    end
    check(first_done >= 0 && port_rsp_last[0] > first_done,
          "demand waited for a pending reservation to land");
    check(fills_of(0, 34, 12) == 1, "demand tile filled once");
    check(ev[FRC_EV_CACHE_STALL] > 0, "stall cycles counted");
    wait_memory(300, 100000);
    check_counters(port_accepts[0] + port_accepts[1]);
  endtask

  task automatic test_dr02_current();
    // four current-row lines fill the set before the prefetch of row 3
    dr02_setup(1'b1);
    for (int m = 0; m < 4; m++) begin
      push_window(0, 0, CurrentCols[m] * 32, CurrentRows[m] * 8);
    end
    wait_ports(20000);
    for (int m = 0; m < 4; m++) begin
      check(fills_of(0, CurrentCols[m], CurrentRows[m]) == 1, "current-row tile filled");
    end

    cvec_hold_row = -1;
    wait_memory(300, 100000);
    check(fills_of(0, 4, 4) == 1, "prefetch of row 3 ran");
    check(fills_of(0, 2, 4) == 0, "prefetch did not take a current-row way");

    for (int m = 0; m < 4; m++) begin
      push_window(0, 0, CurrentCols[m] * 32, CurrentRows[m] * 8);
    end
    wait_ports(20000);
    for (int m = 0; m < 4; m++) begin
      check(fills_of(0, CurrentCols[m], CurrentRows[m]) == 1, "current-row tile still held");
    end
    check_counters(port_accepts[0] + port_accepts[1]);
  endtask

  // ==========================================================================
  // Invalidation with fills in flight
  // ==========================================================================
  task automatic test_inval();
    longint taken;
    longint fills_before;

    set_layout(256, 64);
    set_memory(400, 0, 20, 100, 1'b0);
    cvec_mode      = CvecZero;
    port_valid_pct = 100;
    port_credit    = 32;
    apply_reset();
    plan_frame(1'b1, 1'b0, 0, 2, 3);
    plan_frame(1'b0, 1'b0, 0, 0, 0);

    // buffer 0 lines that must survive
    for (int i = 0; i < 16; i++) begin
      push_window(0, 0, (i % 8) * 32, (i / 8) * 8);
    end
    wait_ports(20000);

    // prefetches of buffer 2 are in flight when the frame moves on
    start_frame(1'b1, 1'b0, 0, 2, 3);
    while (outstanding_of(2) < 4) @(posedge clk);
    start_frame(1'b0, 1'b0, 0, 0, 0);
    check(outstanding_of(2) > 0, "fills of buffer 2 in flight at invalidation");
    invalidate(2, 20000, taken);
    check(outstanding_of(2) == 0, "no fill of buffer 2 left");
    gen[2]++;

    // buffer 2 now holds a new frame, buffer 0 keeps its lines
    fills_before = mem_accepts;
    for (int i = 0; i < 16; i++) begin
      push_window(0, 0, (i % 8) * 32, (i / 8) * 8);
    end
    wait_ports(20000);
    check(mem_accepts == fills_before, "buffer 0 lines kept");
    for (int i = 0; i < 16; i++) begin
      push_window(1, 2, (i % 8) * 32 + 8, (i / 8) * 8 + 3);
    end
    wait_ports(20000);
    check(mem_accepts > fills_before, "buffer 2 read again");

    // with nothing pending the sweep alone sets the time
    invalidate(3, 1000, taken);
    $display("inval: idle invalidation acknowledged %0d cycles after the request", taken);
    check(taken < 200, $sformatf("idle invalidation takes %0d cycles", taken));
    wait_memory(100, 20000);
    check_counters(port_accepts[0] + port_accepts[1]);
  endtask

  // ==========================================================================
  // Consecutive frames of one pair
  // ==========================================================================
  task automatic test_frames();
    longint fills;
    longint misses;
    longint hits;
    longint accepts;

    set_layout(256, 64);
    set_memory(250, 20, 20, 100, 1'b0);
    cvec_mode        = CvecZero;
    cvec_max_latency = 3;
    port_valid_pct   = 100;
    port_credit      = 64;
    apply_reset();
    track_row = 1'b1;
    plan_frame(1'b1, 1'b1, 8, 0, 1);
    plan_frame(1'b1, 1'b1, 8, 0, 1);

    for (int frame = 0; frame < 2; frame++) begin
      start_frame(1'b1, 1'b1, 8, 0, 1);
      wait_cycles(3000);
      fills   = ev[FRC_EV_CACHE_FILL];
      misses  = ev[FRC_EV_CACHE_MISS];
      hits    = ev[FRC_EV_CACHE_HIT];
      accepts = port_accepts[0] + port_accepts[1];
      port_rsp_max[0] = 0;
      port_rsp_max[1] = 0;
      push_raster(0, 1, 1'b1);
      wait_ports(100000);
      wait_memory(100, 20000);
      if (frame == 1) begin
        $display("frames: second frame, longest response %0d and %0d cycles after acceptance",
                 port_rsp_max[0], port_rsp_max[1]);
        // the whole pair fits, so the second frame neither misses nor fills
        check(ev[FRC_EV_CACHE_FILL] == fills, "no fill in the second frame");
        check(ev[FRC_EV_CACHE_MISS] == misses, "no miss in the second frame");
        check(ev[FRC_EV_CACHE_HIT] - hits == port_accepts[0] + port_accepts[1] - accepts,
              "every window of the second frame hits");
      end
    end
    track_row = 1'b0;
    check(ev[FRC_EV_CACHE_REFETCH] == 0, "no refetch");
    check_counters(port_accepts[0] + port_accepts[1]);
  endtask

  // ==========================================================================
  // Next frame prefetched before its start
  // ==========================================================================
  // Frame 1 takes a new A and a new B, and its first line follows its frame
  // start after a blanking far shorter than the fills of rows 0 and 1. Those
  // rows are fetched while frame 0 ends, so frame 1 starts with them present.
  // Windows come at the pace of a 256-pixel line in 100 cycles, and the
  // blanking is 5 such lines.
  localparam int AheadTileRows = 3;

  task automatic test_ahead();
    int     blanking;
    int     early_lines;
    longint misses;
    longint stalls;
    longint fills_before;
    longint accepts;

    set_layout(256, 128);
    set_memory(250, 20, 20, 100, 1'b0);
    cvec_mode        = CvecZero;
    cvec_max_latency = 3;
    port_valid_pct   = 64;
    port_credit      = 64;
    blanking         = 500;
    early_lines      = 16;
    apply_reset();
    plan_frame(1'b1, 1'b1, 8, 0, 1);
    plan_frame(1'b1, 1'b1, 8, 2, 3);

    start_frame(1'b1, 1'b1, 8, 0, 1);
    wait_cycles(blanking);
    track_row = 1'b1;
    push_raster(0, 1, 1'b1);
    wait_ports(100000);

    // every tile of rows 0 and 1 in memory at the frame start, the tiles
    // below them at least requested
    start_frame(1'b1, 1'b1, 8, 2, 3);
    for (int buf_idx = 2; buf_idx <= 3; buf_idx++) begin
      for (int ty = 0; ty < AheadTileRows; ty++) begin
        for (int tx = 0; tx < layout.width / 32; tx++) begin
          longint unsigned addr;
          addr = tile_addr(layout, buf_idx, tx, ty);
          check(fills_of(buf_idx, tx, ty) == 1, $sformatf(
                "buffer %0d tile (%0d, %0d) fetched before its frame", buf_idx, tx, ty));
          if (ty < 2) begin
            check(tile_done.exists(addr), $sformatf(
                  "buffer %0d tile (%0d, %0d) landed before its frame", buf_idx, tx, ty));
          end
        end
      end
    end
    fills_before = ev[FRC_EV_CACHE_FILL];
    misses       = ev[FRC_EV_CACHE_MISS];
    stalls       = ev[FRC_EV_CACHE_STALL];
    accepts      = port_accepts[0] + port_accepts[1];
    wait_cycles(blanking);
    push_raster(2, 3, 1'b1, 0, 0, 0, early_lines);
    wait_ports(100000);
    $display("ahead: %0d windows of rows 0 and 1, %0d misses, %0d fills since the frame start",
             port_accepts[0] + port_accepts[1] - accepts, ev[FRC_EV_CACHE_MISS] - misses,
             ev[FRC_EV_CACHE_FILL] - fills_before);
    check(ev[FRC_EV_CACHE_MISS] == misses, "no miss in rows 0 and 1");
    check(ev[FRC_EV_CACHE_STALL] == stalls, "no stall in rows 0 and 1");
    for (int buf_idx = 2; buf_idx <= 3; buf_idx++) begin
      for (int ty = 0; ty < AheadTileRows; ty++) begin
        for (int tx = 0; tx < layout.width / 32; tx++) begin
          check(fills_of(buf_idx, tx, ty) == 1, $sformatf(
                "buffer %0d tile (%0d, %0d) not fetched again", buf_idx, tx, ty));
        end
      end
    end

    push_raster(2, 3, 1'b1, 0, 0, early_lines);
    wait_ports(100000);
    track_row = 1'b0;
    wait_memory(100, 20000);
    check_counters(port_accepts[0] + port_accepts[1]);
  endtask

  // The walk of pair (2, 3) is withdrawn with its schedule, either with its
  // fills landed or with its requests waiting for fill tags, and the next
  // schedule follows. Its walk asks for rows 0 and 1 again, so they are
  // present at its frame start as above. In pair (3, 4) buffer 3 becomes A
  // and buffer 4 takes its place as B, at the same tile positions.
  task automatic test_ahead_withdrawn(bit same_pair);
    string  name;
    int     buf_a;
    int     buf_b;
    int     blanking;
    int     early_lines;
    longint asks;
    longint misses;
    longint stalls;
    longint fills_before;

    set_layout(128, 64);
    set_memory(250, 20, 20, 100, 1'b0);
    cvec_mode        = CvecZero;
    cvec_max_latency = 3;
    port_valid_pct   = 64;
    port_credit      = 64;
    blanking         = 500;
    early_lines      = 16;
    name             = "ahead_withdrawn";
    buf_a            = 3;
    buf_b            = 4;
    if (same_pair) begin
      name  = "ahead_withdrawn_same";
      buf_a = 2;
      buf_b = 3;
    end
    apply_reset();
    plan_frame(1'b1, 1'b1, 8, 0, 1);
    plan_frame(1'b1, 1'b1, 8, 2, 3);

    // frame 0 shown whole
    hold_next = same_pair;
    start_frame(1'b1, 1'b1, 8, 0, 1);
    wait_cycles(blanking);
    track_row = 1'b1;
    push_raster(0, 1, 1'b1);
    wait_ports(100000);
    wait_memory(100, 20000);

    // the walk either done or waiting, as reads of buffer 6 hold all but
    // four fill tags
    if (same_pair) begin
      mem_stop = 1'b1;
      for (int i = 0; i < 28; i++) begin
        push_tile(0, 6, i % 4, i / 4);
      end
      wait_cycles(200);
      hold_next = 1'b0;
      wait_cycles(300);
      check(next_asks > 0, "walk of pair (2, 3) began");
    end else begin
      check(next_asks == 2 * layout.width / 8, $sformatf(
            "walk of pair (2, 3) asked for rows 0 and 1 (%0d coarse vectors)", next_asks));
    end
    for (int buf_idx = 2; buf_idx <= 3; buf_idx++) begin
      for (int ty = 0; ty < AheadTileRows; ty++) begin
        for (int tx = 0; tx < layout.width / 32; tx++) begin
          check(fills_of(buf_idx, tx, ty) == (same_pair ? 0 : 1), $sformatf(
                "buffer %0d tile (%0d, %0d) fetched %0d times before the withdrawal", buf_idx,
                tx, ty, fills_of(buf_idx, tx, ty)));
        end
      end
    end

    // withdrawn, and the next schedule shown 20 cycles later
    hold_next     = 1'b1;
    withdraw_next = 1'b1;
    wait_cycles(2);
    withdraw_next = 1'b0;
    plan.delete();
    plan_frame(1'b1, 1'b1, 8, buf_a, buf_b);
    wait_cycles(20);
    asks      = next_asks;
    mem_stop  = 1'b0;
    hold_next = 1'b0;
    wait_cycles(100);
    wait_tiles(20000);
    wait_memory(300, 50000);
    check(next_asks - asks == 2 * layout.width / 8, $sformatf(
          "new walk asked for rows 0 and 1 again (%0d coarse vectors)", next_asks - asks));

    // every tile of rows 0 and 1 in memory at the frame start, the tiles
    // below them at least requested
    start_frame(1'b1, 1'b1, 8, buf_a, buf_b);
    for (int buf_idx = buf_a; buf_idx <= buf_b; buf_idx++) begin
      for (int ty = 0; ty < AheadTileRows; ty++) begin
        for (int tx = 0; tx < layout.width / 32; tx++) begin
          check(fills_of(buf_idx, tx, ty) == 1, $sformatf(
                "buffer %0d tile (%0d, %0d) fetched once before its frame (%0d)", buf_idx, tx, ty,
                fills_of(buf_idx, tx, ty)));
          if (ty < 2) begin
            check(tile_done.exists(tile_addr(layout, buf_idx, tx, ty)), $sformatf(
                  "buffer %0d tile (%0d, %0d) landed before its frame", buf_idx, tx, ty));
          end
        end
      end
    end

    fills_before = ev[FRC_EV_CACHE_FILL];
    misses       = ev[FRC_EV_CACHE_MISS];
    stalls       = ev[FRC_EV_CACHE_STALL];
    wait_cycles(blanking);
    push_raster(buf_a, buf_b, 1'b1, 0, 0, 0, early_lines);
    wait_ports(100000);
    $display("%s: pair (%0d, %0d), %0d vectors asked again, %0d misses and %0d fills in rows 0 and 1",
             name, buf_a, buf_b, next_asks - asks, ev[FRC_EV_CACHE_MISS] - misses,
             ev[FRC_EV_CACHE_FILL] - fills_before);
    check(ev[FRC_EV_CACHE_MISS] == misses, "no miss in rows 0 and 1");
    check(ev[FRC_EV_CACHE_STALL] == stalls, "no stall in rows 0 and 1");
    for (int buf_idx = buf_a; buf_idx <= buf_b; buf_idx++) begin
      for (int ty = 0; ty < AheadTileRows; ty++) begin
        for (int tx = 0; tx < layout.width / 32; tx++) begin
          check(fills_of(buf_idx, tx, ty) == 1, $sformatf(
                "buffer %0d tile (%0d, %0d) not fetched again", buf_idx, tx, ty));
        end
      end
    end

    push_raster(buf_a, buf_b, 1'b1, 0, 0, early_lines);
    wait_ports(100000);
    track_row = 1'b0;
    wait_memory(100, 20000);
    check_counters(port_accepts[0] + port_accepts[1]);
    check_tile_counters();
  endtask

  // ==========================================================================
  // Read response error
  // ==========================================================================
  task automatic test_rresp();
    set_layout(256, 64);
    set_memory(250, 50, 20, 100, 1'b0);
    err_tiles[tile_addr(layout, 0, 3, 2)] = 1'b1;
    cvec_mode                             = CvecZero;
    port_valid_pct                        = 90;
    port_credit                           = 32;
    apply_reset();

    for (int y = 0; y <= layout.height - 2; y += 3) begin
      for (int x = 0; x <= layout.width - 8; x += 6) begin
        push_window(0, 0, x, y);
        push_window(1, 1, x, y);
      end
    end
    wait_ports(200000);
    wait_memory(100, 20000);
    check(ev[FRC_EV_CACHE_RRESP_ERR] == 1, "one fill with an error");
    check_counters(port_accepts[0] + port_accepts[1]);
  endtask

  // ==========================================================================
  // Sustained windows per cycle
  // ==========================================================================
  // A zero-vector raster, or a pan whose coarse vector (in quarter-resolution
  // pixels) is half the full-resolution one
  task automatic run_raster(int width, int height, int dx, int dy, int blanking);
    real    rate     [NumPorts];
    real    hit_rate;
    longint hits;
    longint misses;
    longint stalls;

    set_layout(width, height);
    set_memory(250, 0, 20, 100, 1'b0);
    cvec_mode        = CvecUniform;
    uniform_x        = dx / 2;
    uniform_y        = dy / 2;
    cvec_max_latency = 2;
    port_valid_pct   = 100;
    port_credit      = 64;
    apply_reset();

    plan_frame(1'b1, 1'b1, 8, 0, 1);
    start_frame(1'b1, 1'b1, 8, 0, 1);
    // vertical blanking, in which rows 0 and 1 are prefetched
    wait_cycles(blanking);
    hits      = ev[FRC_EV_CACHE_HIT];
    misses    = ev[FRC_EV_CACHE_MISS];
    stalls    = ev[FRC_EV_CACHE_STALL];
    track_row = 1'b1;
    push_raster(0, 1, 1'b1, dx, dy);
    wait_ports(1000000);
    track_row = 1'b0;
    wait_memory(100, 20000);

    hits     = ev[FRC_EV_CACHE_HIT] - hits;
    misses   = ev[FRC_EV_CACHE_MISS] - misses;
    stalls   = ev[FRC_EV_CACHE_STALL] - stalls;
    hit_rate = real'(hits) / real'(hits + misses);
    for (int port = 0; port < NumPorts; port++) begin
      rate[port] = real'(port_accepts[port]) / real'(port_last[port] - port_first[port] + 1);
      check(rate[port] >= 0.8, $sformatf(
            "port %0d sustains %0.3f windows per cycle", port, rate[port]));
    end
    $display(
        "perf: %0d x %0d, vector (%0d, %0d): %0.3f and %0.3f windows per cycle, hit rate %0.4f",
        layout.width, layout.height, dx, dy, rate[0], rate[1], hit_rate);
    $display("perf: %0d stall cycles, %0d fills, %0d refetches, peak %0d reads in flight", stalls,
             ev[FRC_EV_CACHE_FILL], ev[FRC_EV_CACHE_REFETCH], peak_bursts);
    check_counters(port_accepts[0] + port_accepts[1]);
  endtask

  // ==========================================================================
  // Reset in mid-traffic
  // ==========================================================================
  task automatic test_reset();
    set_layout(512, 128);
    set_memory(120, 40, 20, 90, 1'b0);
    cvec_mode        = CvecRandom;
    cvec_max_latency = 4;
    port_valid_pct   = 80;
    port_credit      = 16;
    apply_reset();

    plan_frame(1'b1, 1'b1, 5, 0, 1);
    plan_frame(1'b1, 1'b1, 11, 0, 1);
    start_frame(1'b1, 1'b1, 5, 0, 1);
    traffic_stop = 1'b0;
    fork
      random_rows(0, 1, 30);
    join_none
    wait_cycles(3000);
    check(bursts.size() > 0 && port_expect[0].size() > 0, "traffic in flight at reset");

    // reset with reads and windows outstanding, and a request presented in
    // the first cycle after it
    traffic_stop = 1'b1;
    @(posedge clk);
    rst_n <= 1'b0;
    wait_cycles(1);
    clear_ports();
    wait_cycles(3);
    present_in_reset = 1'b1;
    push_window(0, 0, 64, 16);
    rst_n            <= 1'b1;
    win_req_valid[0] <= 1'b1;
    win_req[0]       <= port_queue[0][0];
    @(posedge clk);
    present_in_reset = 1'b0;
    check(win_req_valid[0], "request presented in the first cycle after reset");
    wait_ports(20000);
    check(port_accepts[0] == 1, "request after reset answered");
    traffic_stop = 1'b0;

    start_frame(1'b1, 1'b1, 11, 0, 1);
    random_rows(0, 1, 20);
    wait_ports(200000);
    wait_memory(300, 50000);
    check_counters(port_accepts[0] + port_accepts[1]);
  endtask

  // ==========================================================================
  // Tile ports
  // ==========================================================================
  // Without a frame start the prefetcher stays idle, so every fill below
  // comes from a tile or window request.
  localparam int TileHitLatency = 5;
  localparam int TouchHitLatency = 4;
  localparam real TileRateTarget = 0.8;

  task automatic tile_setup(int width, int height, int latency);
    set_layout(width, height);
    set_memory(latency, 0, 32, 100, 1'b0);
    cvec_mode      = CvecZero;
    port_valid_pct = 100;
    port_credit    = 64;
    tile_valid_pct = 100;
    tile_credit    = 16;
    apply_reset();
    clear_tiles();
  endtask

  // answers per cycle from the first answer of a round to its last
  function automatic real tile_rate(int port);
    return real'(tile_round[port]) / real'(tile_last[port] - tile_first[port] + 1);
  endfunction

  // Misses on both ports, then the same tiles three times over as hits
  task automatic test_tile_hits();
    longint fills;

    tile_setup(256, 64, 250);
    for (int port = 0; port < NumTilePorts; port++) begin
      for (int i = 0; i < 16; i++) begin
        push_tile(port, port, (i * 3) % 8, 3 * (i / 8) + 1);
      end
    end
    wait_tiles(20000);
    check(ev[FRC_EV_TILE_MISS] == 32 && ev[FRC_EV_TILE_HIT] == 0, $sformatf(
          "first requests miss (%0d misses, %0d hits)", ev[FRC_EV_TILE_MISS], ev[FRC_EV_TILE_HIT]));
    check(mem_accepts == 32, $sformatf("one fill per tile (%0d)", mem_accepts));
    check_tile_counters();

    fills = mem_accepts;
    clear_tiles();
    for (int round = 0; round < 3; round++) begin
      for (int port = 0; port < NumTilePorts; port++) begin
        for (int i = 0; i < 16; i++) begin
          push_tile(port, port, (i * 3) % 8, 3 * (i / 8) + 1);
        end
      end
    end
    wait_tiles(20000);
    check(mem_accepts == fills, "hits fill nothing");
    check(ev[FRC_EV_TILE_HIT] == 96, $sformatf("96 hits counted (%0d)", ev[FRC_EV_TILE_HIT]));
    for (int port = 0; port < NumTilePorts; port++) begin
      $display("tile_hits: port %0d latency %0d to %0d cycles, %0.3f answers per cycle", port,
               tile_lat_min[port], tile_lat_max[port], tile_rate(port));
      check(tile_lat_min[port] == TileHitLatency && tile_lat_max[port] == TileHitLatency,
            $sformatf("port %0d hit latency %0d to %0d", port, tile_lat_min[port],
                      tile_lat_max[port]));
      check(tile_rate(port) >= 0.95, $sformatf("port %0d answers %0.3f tiles per cycle", port,
                                               tile_rate(port)));
    end
    check_tile_counters();
  endtask

  // Hits queued behind misses leave first, several misses are filled at
  // once, and a tile asked twice while missing is filled once.
  task automatic test_tile_miss();
    longint fills;
    int     first_miss_answer;
    longint base              [NumTilePorts];

    tile_setup(512, 64, 300);
    for (int i = 0; i < 8; i++) begin
      push_tile(0, 0, i, 0);
      push_tile(1, 1, i, 0);
    end
    wait_tiles(20000);
    fills = mem_accepts;
    clear_tiles();

    for (int port = 0; port < NumTilePorts; port++) begin
      base[port] = tile_seq[port];
      for (int i = 0; i < 4; i++) push_tile(port, port, 8 + i, 3);
      for (int i = 0; i < 8; i++) push_tile(port, port, i, 0);
      for (int i = 0; i < 3; i++) push_tile(port, port, 12 + i, 5);
      push_tile(port, port, 8, 3);
    end
    wait_tiles(20000);

    check(mem_accepts - fills == 14, $sformatf("seven fills per port (%0d)", mem_accepts - fills));
    check(peak_bursts >= 14, $sformatf("every miss in flight at once (%0d)", peak_bursts));
    for (int port = 0; port < NumTilePorts; port++) begin
      first_miss_answer = -1;
      foreach (tile_answer_at[port][i]) begin
        if (tile_answer_at[port][i] - base[port] < 4 && first_miss_answer < 0) begin
          first_miss_answer = i;
        end
      end
      $display("tile_miss: port %0d first miss answered as answer %0d, longest %0d cycles", port,
               first_miss_answer, tile_lat_max[port]);
      check(first_miss_answer >= 8, $sformatf("port %0d hits answered before the misses", port));
      check(tile_overtakes[port] >= 8, $sformatf("port %0d answers out of order (%0d)", port,
                                                 tile_overtakes[port]));
    end
    check(ev[FRC_EV_TILE_MISS] == 16 + 16, $sformatf("misses counted (%0d)", ev[FRC_EV_TILE_MISS]));
    check_tile_counters();
  endtask

  // Windows of a raster hold banks of each side, while fills write rows.
  // The tile ports take the rows left free and the window ports keep their
  // rate. Port 0 hits, port 1 misses at first.
  task automatic test_tile_pressure(int window_pct);
    real    rate;
    longint slow;

    tile_setup(512, 64, 200);
    for (int ty = 0; ty < 8; ty++) begin
      for (int tx = 0; tx < 16; tx++) begin
        push_tile(0, 0, tx, ty);
      end
    end
    wait_tiles(50000);
    clear_tiles();

    track_row      = 1'b0;
    port_valid_pct = window_pct;
    push_raster(0, 1, 1'b1, 0, 0, 0, 24);
    wait_cycles(40);
    for (int round = 0; round < 6; round++) begin
      for (int i = 0; i < 48; i++) begin
        push_tile(0, 0, (i * 7 + round) % 16, (i * 3 + round) % 8);
        push_tile(1, 1, (i * 5 + round) % 16, (i + round) % 8);
      end
    end
    wait_ports(100000);
    wait_tiles(100000);
    wait_memory(100, 20000);

    rate = real'(port_accepts[0]) / real'(port_last[0] - port_first[0] + 1);
    slow = tile_lat_max[0];
    $display("tile_pressure: windows offered in %0d%% of cycles, window rate %0.3f, tile port 0 latency %0d to %0d cycles, %0.3f and %0.3f tiles per cycle",
             window_pct, rate, tile_lat_min[0], slow, tile_rate(0), tile_rate(1));
    check(rate >= 0.95 * window_pct / 100.0, $sformatf("window port keeps %0.3f windows per cycle",
                                                       rate));
    check(slow > TileHitLatency, "some tiles assembled over several cycles");
    check(ev[FRC_EV_TILE_HIT] > 0 && ev[FRC_EV_TILE_MISS] > 0, "hits and misses under pressure");
    check_tile_counters();
    check_counters(port_accepts[0] + port_accepts[1]);
  endtask

  // A fill with an error gives err on every tile answer that uses it.
  task automatic test_tile_rresp();
    tile_setup(256, 64, 250);
    err_tiles[tile_addr(layout, 0, 3, 2)] = 1'b1;
    err_tiles[tile_addr(layout, 1, 6, 5)] = 1'b1;
    for (int round = 0; round < 2; round++) begin
      for (int tx = 0; tx < 8; tx++) begin
        push_tile(0, 0, tx, 2);
        push_tile(1, 1, tx, 5);
      end
    end
    wait_tiles(20000);
    push_window(0, 0, 3 * 32 + 4, 2 * 8 + 3);
    wait_ports(20000);
    wait_memory(100, 20000);
    check(ev[FRC_EV_CACHE_RRESP_ERR] == 2, $sformatf("two fills with an error (%0d)",
                                                     ev[FRC_EV_CACHE_RRESP_ERR]));
    check(mem_errors == 2, "two errors sent");
    check_tile_counters();
  endtask

  // Requests outstanding at a frame start are still answered.
  task automatic test_tile_frame();
    tile_setup(256, 64, 400);
    plan_frame(1'b1, 1'b1, 8, 0, 1);
    plan_frame(1'b1, 1'b1, 4, 2, 3);
    for (int i = 0; i < 12; i++) begin
      push_tile(0, 0, i % 8, 4 + i / 8);
      push_tile(1, 1, (i + 3) % 8, 6 + i / 8);
    end
    while (tile_open[0].size() + tile_open[1].size() < 20) @(posedge clk);
    start_frame(1'b1, 1'b1, 8, 0, 1);
    check(tile_open[0].size() + tile_open[1].size() > 0, "requests outstanding at the frame start");
    wait_cycles(50);
    start_frame(1'b1, 1'b1, 4, 2, 3);
    wait_tiles(20000);
    check(tile_accepts[0] + tile_accepts[1] == 24, "every request accepted");
    wait_memory(100, 20000);
    check_tile_counters();
  endtask

  // Reads of the old A stay outstanding across a frame start into a pair
  // whose B shares A's old bank bit. Their lookups after each fill meet
  // port 1's lookups of the new B on one tag bank, and both ports must
  // still be answered with the right tiles.
  task automatic test_tile_clash();
    tile_setup(512, 64, 150);
    slow_latency = 1200;
    plan_frame(1'b1, 1'b1, 8, 0, 1);
    plan_frame(1'b1, 1'b1, 8, 1, 2);
    start_frame(1'b1, 1'b1, 8, 0, 1);
    check(buf_bank[0] == buf_bank[2] && buf_bank[1] != buf_bank[2],
          "old A and new B share a bank bit");
    for (int i = 0; i < 12; i++) begin
      slow_tiles[tile_addr(layout, 0, 2 * (i % 8), 2 * (i / 8) + 4)] = 1'b1;
      push_tile(0, 0, 2 * (i % 8), 2 * (i / 8) + 4);
    end
    while (tile_accepts[0] < 12) @(posedge clk);
    start_frame(1'b1, 1'b1, 8, 1, 2);
    check(tile_open[0].size() == 12, "reads of the old A outstanding at the frame start");

    for (int i = 0; i < 1600; i++) begin
      push_tile(1, 2, 2 * (i % 4), 2 * ((i / 4) % 2));
    end
    wait_tiles(20000);
    check(tile_answers[0] == 12 && tile_answers[1] == 1600, $sformatf(
          "both ports answered (%0d and %0d)", tile_answers[0], tile_answers[1]));
    check(fills_of(2, 0, 0) == 1 && fills_of(2, 6, 2) == 1, "tiles of the new B filled once");
    wait_memory(100, 20000);
    check_tile_counters();
  endtask

  // Five reads of one set leave the last to find every way pending. It is
  // handed over again until a fill lands and is then filled once.
  task automatic test_tile_pending();
    int mate_tx[$];
    int mate_ty[$];

    tile_setup(512, 768, 400);
    set_mates(0, 2, 2, 5, mate_tx, mate_ty);
    check(mate_tx.size() == 5, "five tiles share a set");
    for (int m = 0; m < 5; m++) begin
      push_tile(0, 0, mate_tx[m], mate_ty[m]);
    end
    wait_tiles(20000);
    wait_memory(100, 20000);
    check(tile_answers[0] == 5, $sformatf("every read answered (%0d)", tile_answers[0]));
    check(fills_of(0, mate_tx[4], mate_ty[4]) == 1, "the read behind four fills filled once");
    check_tile_counters();
    check_counters(0);
  endtask

  // A read of buffer 0 left from an earlier frame finds no fill tag, because
  // the memory holds every tag with reads of buffer 6. The invalidation of
  // buffer 0 must wait for that read, and once it is acknowledged no line of
  // buffer 0 may outlive the sweep.
  task automatic test_tile_inval();
    longint taken;
    bit     acked;

    tile_setup(512, 64, 300);
    tile_credit = TileTags;

    // every fill tag held by reads of buffer 6
    mem_stop = 1'b1;
    for (int i = 0; i < CacheTags; i++) begin
      push_tile(0, 6, i % 16, i / 16);
    end
    wait_cycles(200);
    check(tile_open[0].size() == CacheTags, "reads of buffer 6 waiting");

    push_tile(1, 0, 3, 5);
    wait_cycles(200);
    check(tile_open[1].size() == 1, "read of buffer 0 waits for a fill tag");

    acked = 1'b0;
    fork
      begin
        invalidate(0, 20000, taken);
        acked = 1'b1;
      end
      begin
        wait_cycles(500);
        check(!acked, "buffer 0 waits for its read");
        mem_stop = 1'b0;
      end
    join
    $display("tile_inval: buffer 0 invalidated %0d cycles after the request", taken);
    check(taken > 500, $sformatf("buffer 0 freed after its read was answered (%0d)", taken));
    wait_tiles(20000);
    wait_memory(100, 20000);

    // buffer 0 is written again, then a later frame reads the same tile
    gen[0]++;
    push_tile(1, 0, 3, 5);
    wait_tiles(20000);
    wait_memory(100, 20000);
    check(tile_answers[1] == 2, $sformatf("both reads of buffer 0 answered (%0d)", tile_answers[1]));
    check(fills_of(0, 3, 5) == 2, $sformatf("tile of buffer 0 filled again after the sweep (%0d)",
                                            fills_of(0, 3, 5)));
    check_tile_counters();
  endtask

  // Reset with tiles in flight, and a request presented in the first cycle
  // after it, which must wait for ready.
  task automatic test_tile_reset();
    tile_setup(512, 64, 150);
    for (int i = 0; i < 200; i++) begin
      push_tile(0, 0, $urandom_range(15), $urandom_range(7));
      push_tile(1, 1, $urandom_range(15), $urandom_range(7));
    end
    push_raster(0, 1, 1'b1, 0, 0, 0, 8);
    wait_cycles(300);
    check(bursts.size() > 0 && tile_open[0].size() > 0, "tile traffic in flight at reset");

    @(posedge clk);
    rst_n <= 1'b0;
    wait_cycles(1);
    clear_tiles();
    clear_ports();
    wait_cycles(3);
    tile_in_reset = 1'b1;
    push_tile(0, 0, 5, 3);
    rst_n                  <= 1'b1;
    tile_req_valid[0]      <= 1'b1;
    tile_req[0].tag        <= 4'd9;
    tile_req[0].tile.buf_idx <= 4'd0;
    tile_req[0].tile.col   <= 7'd5;
    tile_req[0].tile.row   <= 9'd3;
    @(posedge clk);
    tile_in_reset = 1'b0;
    check(tile_req_valid[0] && !tile_req_ready[0], "request waits in the first cycle after reset");
    @(posedge clk);
    check(tile_req_ready[0], "ready in the second cycle after reset");
    wait_tiles(20000);
    check(tile_accepts[0] == 1 && tile_answers[0] == 1, "request after reset answered");

    for (int i = 0; i < 64; i++) begin
      push_tile(0, 0, $urandom_range(15), $urandom_range(7));
      push_tile(1, 1, $urandom_range(15), $urandom_range(7));
    end
    wait_tiles(50000);
    wait_memory(100, 20000);
    check_tile_counters();
  endtask

  // The prefetch of block row r + 1 covers the refinement's reach there, so
  // every tile of that reach hits once the walk of the row has settled. The
  // reach is formed here from the refinement's box C +/- 8 with its patch
  // margin, for both lane groups.
  function automatic int phase_floor(int k, int u);
    return (k * u) >>> 4;
  endfunction

  function automatic void push_reach(int row, int k, int cx, int cy, int buf_a, int buf_b);
    bit seen_a[int];
    bit seen_b[int];
    for (int block = 0; block < layout.width / 8; block++) begin
      int x0;
      int y0;
      int ax[2];
      int ay[2];
      int bx[2];
      int by[2];
      x0 = 8 * block;
      y0 = 8 * row;
      ax = '{x0 - phase_floor(k, cx + 8) - 3, x0 + 10 - phase_floor(k, cx - 8)};
      ay = '{y0 - phase_floor(k, cy + 8) - 2, y0 + 9 - phase_floor(k, cy - 8)};
      bx = '{x0 + (cx - 8 - phase_floor(k, cx - 8)) - 3, x0 + 10 + (cx + 8 - phase_floor(k, cx + 8))};
      by = '{y0 + (cy - 8 - phase_floor(k, cy - 8)) - 2, y0 + 9 + (cy + 8 - phase_floor(k, cy + 8))};
      for (int ty = clamp_to(ay[0], layout.height - 1) / 8;
           ty <= clamp_to(ay[1], layout.height - 1) / 8; ty++) begin
        for (int tx = clamp_to(ax[0], layout.width - 1) / 32;
             tx <= clamp_to(ax[1], layout.width - 1) / 32; tx++) begin
          if (!seen_a.exists(ty * 1000 + tx)) begin
            seen_a[ty*1000+tx] = 1'b1;
            push_tile(0, buf_a, tx, ty);
          end
        end
      end
      for (int ty = clamp_to(by[0], layout.height - 1) / 8;
           ty <= clamp_to(by[1], layout.height - 1) / 8; ty++) begin
        for (int tx = clamp_to(bx[0], layout.width - 1) / 32;
             tx <= clamp_to(bx[1], layout.width - 1) / 32; tx++) begin
          if (!seen_b.exists(ty * 1000 + tx)) begin
            seen_b[ty*1000+tx] = 1'b1;
            push_tile(1, buf_b, tx, ty);
          end
        end
      end
    end
  endfunction

  task automatic test_tile_reach(int k, int dx, int dy);
    longint misses;
    int     rows;

    set_layout(1024, 128);
    set_memory(250, 0, 20, 100, 1'b0);
    cvec_mode        = CvecUniform;
    uniform_x        = dx / 2;
    uniform_y        = dy / 2;
    cvec_max_latency = 2;
    tile_valid_pct   = 100;
    tile_credit      = 16;
    apply_reset();
    clear_tiles();
    rows = layout.height / 8;
    plan_frame(1'b1, 1'b1, k, 0, 1);
    start_frame(1'b1, 1'b1, k, 0, 1);
    wait_memory(300, 100000);

    misses = 0;
    for (int row = 0; row < rows; row++) begin
      if (row > 0) begin
        @(posedge clk);
        consume_row <= TileRowBits'(row - 1);
        wait_memory(300, 100000);
      end
      misses = ev[FRC_EV_TILE_MISS];
      push_reach(row, k, dx, dy, 0, 1);
      wait_tiles(100000);
      check(ev[FRC_EV_TILE_MISS] == misses, $sformatf(
            "reach of block row %0d prefetched (%0d misses)", row, ev[FRC_EV_TILE_MISS] - misses));
    end
    $display("tile_reach: k %0d vector (%0d, %0d): %0d tiles, %0d hits, %0d misses, %0d fills",
             k, dx, dy, tile_accepts[0] + tile_accepts[1], ev[FRC_EV_TILE_HIT],
             ev[FRC_EV_TILE_MISS], ev[FRC_EV_CACHE_FILL]);
    check(ev[FRC_EV_TILE_HIT] > 0, "reach tiles hit");
    check_tile_counters();
  endtask

  // Random tiles on both ports beside random windows, with frames changing
  // pairs and buffers invalidated and rewritten between them
  task automatic test_tile_random();
    int     pairs [4] [2] = '{'{0, 1}, '{2, 3}, '{2, 1}, '{0, 3}};
    longint taken;

    set_layout(1024, 128);
    set_memory(250, 100, 20, 80, 1'b0);
    err_tiles[tile_addr(layout, 1, 5, 7)] = 1'b1;
    cvec_mode        = CvecRandom;
    cvec_max_latency = 6;
    port_valid_pct   = 70;
    port_credit      = 16;
    tile_valid_pct   = 60;
    tile_credit      = 12;
    apply_reset();
    clear_tiles();
    for (int phase = 0; phase < 4; phase++) begin
      plan_frame(1'b1, 1'b1, 3 + 4 * phase, pairs[phase][0], pairs[phase][1]);
    end
    for (int phase = 0; phase < 4; phase++) begin
      int buf_a;
      int buf_b;
      buf_a = pairs[phase][0];
      buf_b = pairs[phase][1];
      wait_ports(200000);
      wait_tiles(200000);
      hold_next = 1'b1;
      start_frame(1'b1, 1'b1, 3 + 4 * phase, buf_a, buf_b);
      if (phase > 0) begin
        for (int side = 0; side < 2; side++) begin
          int old;
          old = pairs[phase-1][side];
          if (old != buf_a && old != buf_b) begin
            invalidate(old, 20000, taken);
            gen[old]++;
          end
        end
      end
      hold_next = 1'b0;
      for (int row = 0; row < layout.height / 8; row++) begin
        for (int n = 0; n < 24; n++) begin
          int ty;
          ty = row + $urandom_range(3) - 1;
          ty = ty < 0 ? 0 : (ty > layout.height / 8 - 1 ? layout.height / 8 - 1 : ty);
          push_tile(0, buf_a, $urandom_range(layout.width / 32 - 1), ty);
          push_tile(1, buf_b, $urandom_range(layout.width / 32 - 1), ty);
        end
      end
      random_rows(buf_a, buf_b, 24);
    end
    wait_ports(200000);
    wait_tiles(200000);
    wait_memory(400, 50000);
    $display("tile_random: %0d tiles, %0d hits, %0d misses, longest %0d and %0d cycles",
             tile_accepts[0] + tile_accepts[1], ev[FRC_EV_TILE_HIT], ev[FRC_EV_TILE_MISS],
             tile_lat_max[0], tile_lat_max[1]);
    check_tile_counters();
    check_counters(port_accepts[0] + port_accepts[1]);
  endtask

  // ==========================================================================
  // Touches and takes
  // ==========================================================================
  // Tiles of one side share a set when they agree in column parity, row
  // parity and the set formula of the specification.
  function automatic int set_key(int buf_idx, int tx, int ty);
    int side;
    int set;
    side = int'(buf_bank[buf_idx]);
    set  = (tx / 2 + (ty / 2) * (layout.width / 64)) % 64;
    return ((side * 2 + tx % 2) * 2 + ty % 2) * 64 + set;
  endfunction

  // The first count tiles of a buffer, in raster order from tile row ty0,
  // that share the set of tile (tx0, ty0)
  function automatic void set_mates(int buf_idx, int tx0, int ty0, int count,
                                    ref int mate_tx[$], ref int mate_ty[$]);
    int key;
    key = set_key(buf_idx, tx0, ty0);
    mate_tx.delete();
    mate_ty.delete();
    for (int ty = ty0; ty < layout.height / 8 && mate_tx.size() < count; ty++) begin
      for (int tx = 0; tx < layout.width / 32 && mate_tx.size() < count; tx++) begin
        if (set_key(buf_idx, tx, ty) == key) begin
          mate_tx.push_back(tx);
          mate_ty.push_back(ty);
        end
      end
    end
  endfunction

  // The prefetcher stays idle: its coarse vectors are held.
  task automatic touch_setup(int width, int height, int latency);
    tile_setup(width, height, latency);
    cvec_hold_row = 0;
    auto_take     = 1'b1;
    take_delay    = 0;
    take_shuffle  = 1'b0;
    tile_credit   = TileTags;
    plan_frame(1'b1, 1'b1, 8, 0, 1);
    start_frame(1'b1, 1'b1, 8, 0, 1);
  endtask

  function automatic void report_touches(string name);
    for (int port = 0; port < NumTilePorts; port++) begin
      $display("%s: port %0d %0d touches, %0d takes, touch answer within %0d cycles, take within %0d",
               name, port, touch_answers[port], take_answers[port], touch_lat_max[port],
               take_lat_max[port]);
    end
  endfunction

  // A touch of a valid line pins it and its take reads it, with no fill. A
  // touch that leaves the reservation as it is is answered in 4 cycles.
  task automatic test_touch_hit();
    longint fills;
    longint hits;

    touch_setup(256, 64, 250);
    for (int port = 0; port < NumTilePorts; port++) begin
      for (int i = 0; i < 16; i++) begin
        push_tile(port, port, (i * 3) % 8, i / 2);
      end
    end
    wait_tiles(20000);
    fills = mem_accepts;
    hits  = ev[FRC_EV_TILE_HIT];
    clear_tiles();

    // the reads reserved their lines for row 0, so rank 0 raises nothing
    auto_take = 1'b0;
    for (int port = 0; port < NumTilePorts; port++) begin
      for (int i = 0; i < 16; i++) begin
        push_touch(port, port, (i * 3) % 8, i / 2, 0);
      end
    end
    while (touch_answers[0] + touch_answers[1] < 32 && cycle < 20000) @(posedge clk);
    for (int port = 0; port < NumTilePorts; port++) begin
      check(touch_lat_min[port] == TouchHitLatency && touch_lat_max[port] == TouchHitLatency,
            $sformatf("port %0d touch hit answered after %0d to %0d cycles", port,
                      touch_lat_min[port], touch_lat_max[port]));
    end
    report_touches("touch_hit");
    auto_take = 1'b1;
    wait_tiles(20000);

    // touches that raise the reservation, twice over
    for (int round = 0; round < 2; round++) begin
      for (int port = 0; port < NumTilePorts; port++) begin
        for (int i = 0; i < 16; i++) begin
          push_touch(port, port, (i * 3) % 8, i / 2, 1 + i / 2);
        end
      end
    end
    wait_tiles(20000);
    check(mem_accepts == fills, $sformatf("touch hits fill nothing (%0d reads)",
                                          mem_accepts - fills));
    check(ev[FRC_EV_TILE_HIT] - hits == 96, $sformatf("96 touch hits counted (%0d)",
                                                      ev[FRC_EV_TILE_HIT] - hits));
    for (int port = 0; port < NumTilePorts; port++) begin
      check(touch_answers[port] == 48 && take_answers[port] == 48, $sformatf(
            "port %0d answers every touch and take (%0d, %0d)", port, touch_answers[port],
            take_answers[port]));
    end
    report_touches("touch_hit");
    check_tile_counters();
  endtask

  // Touches of absent tiles fill each tile once, two touches of one tile
  // share its line, and a read of the tile meanwhile fills nothing more.
  task automatic test_touch_miss();
    touch_setup(512, 64, 300);
    for (int port = 0; port < NumTilePorts; port++) begin
      for (int i = 0; i < 12; i++) begin
        push_touch(port, port, i, 2 + i % 3, 2);
      end
      push_touch(port, port, 4, 3, 3);
      push_tile(port, port, 4, 3);
      push_touch(port, port, 7, 3, 3);
    end
    wait_tiles(20000);
    wait_memory(100, 20000);
    for (int port = 0; port < NumTilePorts; port++) begin
      for (int i = 0; i < 12; i++) begin
        check(fills_of(port, i, 2 + i % 3) == 1, $sformatf(
              "port %0d tile (%0d, %0d) filled once (%0d)", port, i, 2 + i % 3,
              fills_of(port, i, 2 + i % 3)));
      end
      check(touch_answers[port] == 14 && take_answers[port] == 14, $sformatf(
            "port %0d answers every touch and take (%0d, %0d)", port, touch_answers[port],
            take_answers[port]));
    end
    check(mem_accepts == 24, $sformatf("24 fills for 24 tiles (%0d)", mem_accepts));
    report_touches("touch_miss");
    check_tile_counters();
  endtask

  // A window miss and a touch of the same tile, a few cycles apart either
  // way, share one fill.
  task automatic test_touch_window();
    touch_setup(512, 64, 250);
    for (int offset = -3; offset <= 3; offset++) begin
      int tx;
      int ty;
      tx = offset + 3;
      ty = 1 + (offset + 3) % 5;
      if (offset < 0) begin
        push_touch(0, 0, tx, ty, ty);
        wait_cycles(-offset);
        push_window(0, 0, tx * 32 + 8, ty * 8 + 2);
      end else begin
        push_window(0, 0, tx * 32 + 8, ty * 8 + 2);
        wait_cycles(offset);
        push_touch(0, 0, tx, ty, ty);
      end
      wait_ports(20000);
      wait_tiles(20000);
      check(fills_of(0, tx, ty) == 1, $sformatf(
            "window and touch %0d cycles apart fill tile (%0d, %0d) once (%0d)", offset, tx, ty,
            fills_of(0, tx, ty)));
    end
    wait_memory(100, 20000);
    report_touches("touch_window");
    check_tile_counters();
    check_counters(port_accepts[0] + port_accepts[1]);
  endtask

  // The walk of block rows 0 and 1 at a frame start reads tiles that are
  // touched while their fills are in flight.
  task automatic test_touch_prefetch();
    int     caught;
    longint deadline;

    tile_setup(256, 64, 400);
    auto_take     = 1'b1;
    tile_credit   = TileTags;
    cvec_mode     = CvecZero;
    cvec_hold_row = -1;
    plan_frame(1'b1, 1'b1, 8, 0, 1);
    start_frame(1'b1, 1'b1, 8, 0, 1);

    caught   = 0;
    deadline = cycle + 5000;
    for (int ty = 0; ty < 2; ty++) begin
      for (int tx = 0; tx < layout.width / 32; tx++) begin
        while (fills_of(0, tx, ty) == 0 && cycle < deadline) @(posedge clk);
        if (!tile_done.exists(tile_addr(layout, 0, tx, ty))) begin
          caught++;
        end
        push_touch(0, 0, tx, ty, ty);
        push_touch(1, 1, tx, ty, ty);
      end
    end
    wait_tiles(20000);
    wait_memory(200, 20000);
    check(caught >= 8, $sformatf("touches met prefetch fills in flight (%0d)", caught));
    for (int buf_idx = 0; buf_idx < 2; buf_idx++) begin
      for (int ty = 0; ty < 2; ty++) begin
        for (int tx = 0; tx < layout.width / 32; tx++) begin
          check(fills_of(buf_idx, tx, ty) == 1, $sformatf(
                "buffer %0d tile (%0d, %0d) filled once (%0d)", buf_idx, tx, ty,
                fills_of(buf_idx, tx, ty)));
        end
      end
    end
    $display("touch_prefetch: %0d of %0d touches of A met a fill in flight", caught,
             2 * layout.width / 32);
    report_touches("touch_prefetch");
    check_tile_counters();
  endtask

  // ==========================================================================
  // Touch victims
  // ==========================================================================
  typedef enum {
    LineShown,
    LineNext,
    LineOther
  } line_frame_e;

  typedef struct {
    int          buf_idx;
    int          tx;
    int          ty;
    line_frame_e frame;
    int          row;
    bit          pinned;
  } set_line_t;

  function automatic int lead_of(int row, int current_row);
    return ((row - current_row) % 16 + 16) % 16;
  endfunction

  // The line that a touch of the given rank replaces in a full set: a
  // consumed line, then a line of a row after the rank or of the next frame's
  // walk, then the unread line reserved for the lowest row, counted from the
  // current row modulo 16. A class with two candidates, or two unread lines
  // of the lowest row, leaves the choice to the way numbers, which the
  // testbench does not follow, and -1 is returned.
  function automatic int touch_victim(set_line_t lines[$], int current_row, int rank);
    int order [$];
    int best;
    int count;
    int low;

    foreach (lines[m]) begin
      if (lines[m].pinned) begin
        order.push_back(3);
      end else if (lines[m].frame == LineOther
                   || (lines[m].frame == LineShown && lines[m].row < current_row)) begin
        order.push_back(0);
      end else if (lines[m].frame == LineNext
                   || (lines[m].row > current_row && lines[m].row > rank)) begin
        order.push_back(1);
      end else begin
        order.push_back(2);
      end
    end

    best = 3;
    foreach (order[m]) begin
      if (order[m] < best) best = order[m];
    end
    if (best == 3) return -1;

    low   = -1;
    count = 0;
    foreach (lines[m]) begin
      if (order[m] != best) continue;
      if (low < 0 || (best == 2 && lead_of(lines[m].row, current_row) <
                                   lead_of(lines[low].row, current_row))) begin
        low   = m;
        count = 1;
      end else if (best < 2 || lead_of(lines[m].row, current_row) ==
                                   lead_of(lines[low].row, current_row)) begin
        count++;
      end
    end
    return count == 1 ? low : -1;
  endfunction

  // Lines are placed one at a time in list order, pinned ones last. An
  // unpinned line reserved for window_row is read by a window, the others
  // are touched at their row.
  task automatic place_lines(set_line_t lines[$], int window_row);
    longint want;

    auto_take = 1'b1;
    foreach (lines[m]) begin
      if (lines[m].pinned) continue;
      if (lines[m].row == window_row) begin
        push_window(0, lines[m].buf_idx, lines[m].tx * 32 + 4, lines[m].ty * 8 + 2);
        wait_ports(20000);
      end else begin
        push_touch(0, lines[m].buf_idx, lines[m].tx, lines[m].ty, lines[m].row);
        wait_tiles(20000);
      end
    end
    wait_memory(50, 20000);

    auto_take = 1'b0;
    want = touch_answers[0];
    foreach (lines[m]) begin
      if (lines[m].pinned) begin
        push_touch(0, lines[m].buf_idx, lines[m].tx, lines[m].ty, lines[m].row);
        want++;
      end
    end
    while (touch_answers[0] < want && cycle < 100000) @(posedge clk);
    check(touch_answers[0] == want, "every line placed");
  endtask

  // A touch of a further tile of the full set is answered without a read of
  // the set. Reads then find every line except the one the reference names.
  task automatic touch_replaces(string name, set_line_t lines[$], int current_row, int buf_idx,
                                int tx, int ty, int rank);
    int     victim;
    longint answers;
    longint issued;
    longint fills;

    victim = touch_victim(lines, current_row, rank);
    check(lines.size() == 4 && victim >= 0, $sformatf("%s: the rule names one line of a full set",
                                                      name));

    answers = touch_answers[0];
    issued  = cycle;
    push_touch(0, buf_idx, tx, ty, rank);
    while (touch_answers[0] == answers && cycle < issued + 3 * 250 + 200) @(posedge clk);
    check(touch_answers[0] == answers + 1, $sformatf(
          "%s: touch answered within %0d cycles", name, 3 * 250 + 200));
    check(fills_of(buf_idx, tx, ty) == 1, $sformatf("%s: touched tile filled once", name));
    $display("%s: touch answered %0d cycles after it was queued", name, last_touch_at[0] - issued);
    auto_take = 1'b1;
    wait_tiles(20000);

    foreach (lines[m]) begin
      if (m == victim) continue;
      fills = fills_of(lines[m].buf_idx, lines[m].tx, lines[m].ty);
      push_tile(0, lines[m].buf_idx, lines[m].tx, lines[m].ty);
      wait_tiles(20000);
      check(fills_of(lines[m].buf_idx, lines[m].tx, lines[m].ty) == fills, $sformatf(
            "%s: line of buffer %0d tile (%0d, %0d) reserved for row %0d kept", name,
            lines[m].buf_idx, lines[m].tx, lines[m].ty, lines[m].row));
    end
    if (victim >= 0) begin
      fills = fills_of(lines[victim].buf_idx, lines[victim].tx, lines[victim].ty);
      push_tile(0, lines[victim].buf_idx, lines[victim].tx, lines[victim].ty);
      wait_tiles(20000);
      check(fills_of(lines[victim].buf_idx, lines[victim].tx, lines[victim].ty) == fills + 1,
            $sformatf("%s: line of buffer %0d tile (%0d, %0d) reserved for row %0d replaced", name,
                      lines[victim].buf_idx, lines[victim].tx, lines[victim].ty,
                      lines[victim].row));
      $display("%s: the touch replaced the line of buffer %0d tile (%0d, %0d), row %0d", name,
               lines[victim].buf_idx, lines[victim].tx, lines[victim].ty, lines[victim].row);
    end
    wait_memory(50, 20000);
    check_tile_counters();
  endtask

  // Four unpinned lines of buffer 0 in one set, reserved for the given rows,
  // and a touch of a fifth tile of the set
  task automatic touch_case(string name, int current_row, int rank, int rows[4], bit held[4]);
    int        mate_tx[$];
    int        mate_ty[$];
    set_line_t lines  [$];

    touch_setup(512, 768, 250);
    set_mates(0, 2, 2, 5, mate_tx, mate_ty);
    check(mate_tx.size() == 5, "five tiles share a set");
    @(posedge clk);
    consume_row <= TileRowBits'(current_row);
    @(posedge clk);
    for (int m = 0; m < 4; m++) begin
      lines.push_back('{0, mate_tx[m], mate_ty[m], LineShown, rows[m], held[m]});
    end
    place_lines(lines, current_row);
    touch_replaces(name, lines, current_row, 0, mate_tx[4], mate_ty[4], rank);
    check_counters(port_accepts[0] + port_accepts[1]);
  endtask

  // Every line is one the interpolator has yet to read, and the one of the
  // current row, read by a window, goes first.
  task automatic test_touch_unread();
    touch_case("touch_unread", 4, 7, '{6, 4, 7, 5}, '{0, 0, 0, 0});
  endtask

  // The one line of a row after the rank goes before the unread lines.
  task automatic test_touch_later();
    touch_case("touch_later", 4, 5, '{5, 7, 4, 5}, '{0, 0, 0, 0});
  endtask

  // A pinned line of a later row and a pinned line of the current row stay,
  // and of the two unpinned unread lines the lower row goes.
  task automatic test_touch_oldest();
    touch_case("touch_oldest", 4, 7, '{9, 6, 5, 4}, '{1, 0, 0, 1});
  endtask

  // A line of the next frame's walk goes before unread lines of the frame
  // being shown.
  task automatic test_touch_ahead();
    int        mate_tx [$];
    int        mate_ty [$];
    set_line_t lines   [$];
    longint    deadline;

    touch_setup(512, 768, 250);
    hold_next = 1'b1;
    plan.delete();
    plan_frame(1'b0, 1'b0, 0, 0, 0);
    start_frame(1'b0, 1'b0, 0, 0, 0);
    plan_frame(1'b1, 1'b1, 8, 2, 3);
    cvec_hold_row = -1;
    cvec_mode     = CvecZero;
    check(set_key(2, 0, 0) == set_key(0, 0, 16), "buffers 0 and 2 share the set");

    hold_next = 1'b0;
    deadline  = cycle + 20000;
    while (!tile_done.exists(tile_addr(layout, 2, 0, 0)) && cycle < deadline) @(posedge clk);
    wait_memory(100, 20000);
    check(fills_of(2, 0, 0) == 1, "walk of the next frame holds tile (0, 0) of buffer 2");

    @(posedge clk);
    consume_row <= 4;
    @(posedge clk);
    set_mates(0, 0, 16, 4, mate_tx, mate_ty);
    check(mate_tx.size() == 4, "four tiles of buffer 0 share the set");
    lines.push_back('{2, 0, 0, LineNext, 0, 1'b0});
    for (int m = 0; m < 3; m++) begin
      lines.push_back('{0, mate_tx[m], mate_ty[m], LineShown, 4 + m, 1'b0});
    end
    place_lines(lines.find(line) with (line.buf_idx == 0), -1);
    touch_replaces("touch_ahead", lines, 4, 0, mate_tx[3], mate_ty[3], 6);
  endtask

  // Pins on three lines of a set: a touch that would pin a fourth waits for a
  // take, while a read of another tile of the set takes the unpinned way and
  // other tiles of the port are answered.
  task automatic test_touch_pinned();
    int mate_tx   [$];
    int mate_ty   [$];
    int held_ways [$];
    int reads;

    touch_setup(512, 768, 250);
    auto_take = 1'b0;
    set_mates(0, 3, 1, 5, mate_tx, mate_ty);
    check(mate_tx.size() == 5, "five tiles share a set");
    for (int m = 0; m < MaxPinnedLines; m++) begin
      push_touch(0, 0, mate_tx[m], mate_ty[m], 1);
    end
    while (touch_answers[0] < MaxPinnedLines && cycle < 20000) @(posedge clk);
    check(touch_answers[0] == MaxPinnedLines, "three lines pinned");

    push_touch(0, 0, mate_tx[3], mate_ty[3], 1);
    push_tile(0, 0, mate_tx[4], mate_ty[4]);
    push_tile(0, 0, 0, 0);
    push_tile(0, 0, 1, 0);
    wait_cycles(2000);
    check(touch_answers[0] == MaxPinnedLines, "touch of a fourth line waits");
    check(tile_answers[0] == 3, $sformatf("reads answered behind it (%0d)", tile_answers[0]));
    check(fills_of(0, mate_tx[3], mate_ty[3]) == 0, "no fill for the waiting touch");
    check(fills_of(0, mate_tx[4], mate_ty[4]) == 1, "read took the unpinned way");

    // release the pin of the second touch
    take_only = pins[0][1].seq;
    held_ways = '{pins[0][0].way, pins[0][2].way};
    reads     = tile_answers[0];
    auto_take = 1'b1;
    while (take_accepts[0] == 0) @(posedge clk);
    auto_take = 1'b0;
    take_only = -1;
    while (touch_answers[0] < MaxPinnedLines + 1 && cycle < 40000) @(posedge clk);
    check(touch_answers[0] == MaxPinnedLines + 1, "touch answered once a pin was released");
    check(last_touch_way[0] != held_ways[0] && last_touch_way[0] != held_ways[1], $sformatf(
          "touch took no pinned way (%0d)", last_touch_way[0]));
    check(fills_of(0, mate_tx[3], mate_ty[3]) == 1, "touched tile filled once");
    auto_take = 1'b1;
    wait_tiles(20000);
    check(take_answers[0] == MaxPinnedLines + 1, "every pin taken");
    wait_memory(50, 20000);
    check_tile_counters();
  endtask

  // Touches of four tiles in each of several sets, taken in random order,
  // each returning the luma of the line its way names.
  task automatic test_touch_take();
    int mate_tx[$];
    int mate_ty[$];

    touch_setup(512, 768, 200);
    take_shuffle = 1'b1;
    take_delay   = 20;
    for (int set = 0; set < 6; set++) begin
      for (int port = 0; port < NumTilePorts; port++) begin
        set_mates(port, set, set % 2, 4, mate_tx, mate_ty);
        foreach (mate_tx[m]) begin
          push_touch(port, port, mate_tx[m], mate_ty[m], 0);
          if (m % 2 == 0) begin
            push_touch(port, port, mate_tx[m], mate_ty[m], 0);
          end
        end
      end
    end
    wait_tiles(50000);
    for (int port = 0; port < NumTilePorts; port++) begin
      check(take_answers[port] == 36, $sformatf("port %0d 36 takes answered (%0d)", port,
                                                take_answers[port]));
    end
    check(mem_accepts == 48, $sformatf("48 tiles filled once each (%0d reads)", mem_accepts));
    report_touches("touch_take");
    check_tile_counters();
  endtask

  // A fill with a read error marks the touch answer and the take.
  task automatic test_touch_rresp();
    touch_setup(256, 64, 250);
    err_tiles[tile_addr(layout, 0, 3, 2)] = 1'b1;
    err_tiles[tile_addr(layout, 1, 6, 5)] = 1'b1;
    for (int round = 0; round < 2; round++) begin
      for (int tx = 0; tx < 8; tx++) begin
        push_touch(0, 0, tx, 2, 2);
        push_touch(1, 1, tx, 5, 5);
      end
    end
    wait_tiles(20000);
    wait_memory(100, 20000);
    check(ev[FRC_EV_CACHE_RRESP_ERR] == 2, $sformatf("two fills with an error (%0d)",
                                                     ev[FRC_EV_CACHE_RRESP_ERR]));
    check(take_answers[0] == 16 && take_answers[1] == 16, "every take answered");
    check_tile_counters();
  endtask

  // The memory grants no read while stopped. Touches whose fills were
  // issued are answered, the others wait, and all are answered once reads
  // are granted again, each tile filled once.
  task automatic test_touch_stop();
    longint answered;
    longint accepted;

    touch_setup(512, 64, 300);
    for (int i = 0; i < 24; i++) begin
      push_touch(0, 0, i % 16, i / 16, 0);
      push_touch(1, 1, i % 16, 2 + i / 16, 2);
    end
    while (mem_accepts < 10) @(posedge clk);
    mem_stop = 1'b1;
    @(posedge clk);
    @(posedge clk);
    accepted = mem_accepts;
    check(bursts.size() > 0, "fills in flight when the memory stops");
    wait_cycles(2000);
    answered = touch_answers[0] + touch_answers[1];
    check(mem_accepts == accepted, "no read granted while stopped");
    check(answered == accepted, $sformatf(
          "touches of the %0d issued fills answered (%0d)", accepted, answered));
    check(bursts.size() == 0, "issued fills landed");

    mem_stop = 1'b0;
    wait_tiles(20000);
    wait_memory(100, 20000);
    check(mem_accepts == 48, $sformatf("48 fills in all (%0d)", mem_accepts));
    check(take_answers[0] == 24 && take_answers[1] == 24, "every take answered");
    check_tile_counters();
  endtask

  // A frame start of the motion path, or the replay after an output reset,
  // drops touches not yet answered and every pin. A take accepted before it
  // is still answered.
  task automatic replay_motion();
    hold_takes = 1'b1;
    @(posedge clk);
    motion_start <= 1'b1;
    @(posedge clk);
    hold_takes = 1'b0;
    motion_start <= 1'b0;
  endtask

  task automatic test_touch_frame(bit replay);
    int mate_tx[$];
    int mate_ty[$];

    touch_setup(512, 768, 800);
    plan_frame(1'b1, 1'b1, 8, 0, 1);
    set_mates(0, 5, 0, 5, mate_tx, mate_ty);

    // pins on three lines of one set, and a touch waiting to pin a fourth
    auto_take = 1'b0;
    for (int m = 0; m < MaxPinnedLines; m++) begin
      push_touch(0, 0, mate_tx[m], mate_ty[m], 0);
    end
    while (touch_answers[0] < MaxPinnedLines && cycle < 20000) @(posedge clk);
    push_touch(0, 0, mate_tx[3], mate_ty[3], 0);

    // touches whose fills are still in flight
    for (int i = 0; i < 8; i++) begin
      push_touch(1, 1, i, 3, 3);
    end
    while (tile_open[1].size() < 8) @(posedge clk);
    wait_cycles(100);

    // a take accepted right before the frame start
    auto_take = 1'b1;
    while (take_accepts[0] == 0) @(posedge clk);
    auto_take = 1'b0;
    if (replay) begin
      replay_motion();
    end else begin
      start_frame(1'b1, 1'b1, 8, 0, 1);
    end
    @(posedge clk);
    check(tile_open[0].size() > 0, "take outstanding at the frame start");
    check(touch_dropped[0] == 1, "waiting touch dropped");
    check(touch_dropped[1] == 8, $sformatf("eight touches dropped (%0d)", touch_dropped[1]));
    wait_cycles(20);
    check(take_answers[0] == take_accepts[0], "take accepted before the frame start answered");
    check(pins[0].size() == 0, "no pin left");

    // the set is free of pins, so touches there are answered without a take
    push_touch(0, 0, mate_tx[3], mate_ty[3], 0);
    push_touch(0, 0, mate_tx[4], mate_ty[4], 0);
    wait_cycles(2000);
    check(touch_answers[0] == MaxPinnedLines + 2, "touches of a formerly pinned set answered");
    check(fills_of(0, mate_tx[3], mate_ty[3]) == 1, "dropped waiting touch left no fill behind");
    wait_memory(100, 20000);
    check(bursts.size() == 0, "dropped touches left no read behind");
    for (int i = 0; i < 8; i++) begin
      check(fills_of(1, i, 3) <= 1, $sformatf("tile (%0d, 3) filled at most once", i));
    end
    auto_take = 1'b1;
    wait_tiles(20000);
    check_tile_counters();
  endtask

  // A request of the walk of the next frame waits, first on pinned ways and
  // then for a fifth free fill tag. It survives the frame start, a touch of
  // the new frame allocates its tile, and the walk then finds the tile on its
  // own compare, so the tile is read once and held in one way.
  task automatic test_touch_walk();
    int mate_tx[$];
    int mate_ty[$];
    int filler;

    touch_setup(512, 768, 300);
    auto_take = 1'b0;
    hold_next = 1'b1;
    plan.delete();
    plan_frame(1'b0, 1'b0, 0, 0, 0);
    start_frame(1'b0, 1'b0, 0, 0, 0);
    plan_frame(1'b1, 1'b1, 8, 2, 3);
    cvec_hold_row = -1;
    cvec_mode     = CvecZero;
    refine_busy   = 1'b0;

    // tile (0, 0) of buffer 2 shares its set with three pinned tiles of
    // buffer 0, which sits on the same side, and one read for the current row
    check(set_key(2, 0, 0) == set_key(0, 0, 16), "buffers 0 and 2 share the set");
    set_mates(0, 0, 16, 4, mate_tx, mate_ty);
    for (int m = 0; m < MaxPinnedLines; m++) begin
      push_touch(0, 0, mate_tx[m], mate_ty[m], 0);
    end
    push_tile(0, 0, mate_tx[3], mate_ty[3]);
    while ((touch_answers[0] < MaxPinnedLines || tile_answers[0] < 1) && cycle < 20000) begin
      @(posedge clk);
    end

    // reads of buffer 4 hold all but four fill tags
    mem_stop = 1'b1;
    filler   = 0;
    for (int ty = 8; ty < 12; ty++) begin
      for (int tx = 0; tx < 16 && filler < 28; tx++) begin
        push_tile(0, 4, tx, ty);
        filler++;
      end
    end
    wait_cycles(200);

    // the walk begins and waits
    hold_next = 1'b0;
    wait_cycles(300);
    check(fills_of(2, 0, 0) == 0, "walk request waits");
    start_frame(1'b1, 1'b1, 8, 2, 3);
    wait_cycles(4);
    push_touch(0, 2, 0, 0, 0);
    wait_cycles(300);
    mem_stop = 1'b0;
    auto_take = 1'b1;
    wait_tiles(20000);
    wait_memory(300, 50000);

    check(fills_of(2, 0, 0) == 1, $sformatf("tile (0, 0) of buffer 2 read once (%0d)",
                                            fills_of(2, 0, 0)));
    for (int buf_idx = 2; buf_idx <= 3; buf_idx++) begin
      for (int ty = 0; ty < 2; ty++) begin
        for (int tx = 0; tx < layout.width / 32; tx++) begin
          check(fills_of(buf_idx, tx, ty) <= 1, $sformatf(
                "buffer %0d tile (%0d, %0d) read at most once (%0d)", buf_idx, tx, ty,
                fills_of(buf_idx, tx, ty)));
        end
      end
    end
    check(fills_of(2, 1, 0) == 1 && fills_of(3, 0, 0) == 1, "walk went on after the frame start");

    // three pins on the tile at once name one way
    auto_take = 1'b0;
    for (int m = 0; m < 3; m++) begin
      push_touch(0, 2, 0, 0, 0);
    end
    while (touch_answers[0] < 7 && cycle < 200000) @(posedge clk);
    check(touch_answers[0] == 7, "three more touches of the tile answered");
    auto_take = 1'b1;
    wait_tiles(20000);
    check(fills_of(2, 0, 0) == 1, "tile still held in one line");
    check_tile_counters();
  endtask

  // A buffer is invalidated only once no request for it waits or is in
  // flight. Touches dropped at a frame start, a walk dropped with its
  // withdrawn schedule and fills held by a stopped memory are each met by an
  // invalidation, and no read of the buffer follows its acknowledgement.
  task automatic test_touch_inval();
    int     mate_tx [$];
    int     mate_ty [$];
    longint taken;
    longint start;

    touch_setup(512, 768, 300);
    auto_take = 1'b0;
    plan_frame(1'b0, 1'b0, 0, 0, 0);
    set_mates(0, 2, 0, 4, mate_tx, mate_ty);
    for (int m = 0; m < MaxPinnedLines; m++) begin
      push_touch(0, 0, mate_tx[m], mate_ty[m], 0);
    end
    while (touch_answers[0] < MaxPinnedLines && cycle < 20000) @(posedge clk);
    push_touch(0, 0, mate_tx[3], mate_ty[3], 0);

    // fills of buffer 1 held at the memory
    mem_stop = 1'b1;
    for (int i = 0; i < 6; i++) begin
      push_touch(1, 1, i, 5, 5);
    end
    wait_cycles(200);
    check(tile_open[0].size() == 1 && tile_open[1].size() == 6, "touches waiting");

    // the next frame names neither buffer and has no A, so its walk is idle
    hold_next = 1'b1;
    start_frame(1'b0, 1'b0, 0, 0, 0);
    invalidate(0, 2000, taken);
    $display("touch_inval: buffer 0 invalidated %0d cycles after the request", taken);
    check(taken >= 0 && taken < 200, $sformatf(
          "buffer 0 with its touches dropped freed at once (%0d)", taken));
    if (taken < 0) return;

    start = cycle;
    fork
      invalidate(1, 20000, taken);
      begin
        wait_cycles(500);
        check(!inval_ready && cycle - start >= 500, "buffer 1 waits for its fills");
        mem_stop = 1'b0;
      end
    join
    check(taken > 500, $sformatf("buffer 1 freed after its fills landed (%0d)", taken));
    if (taken < 0) return;
    gen[0]++;
    gen[1]++;

    // a walk of buffers 4 and 5 waits for fill tags held by reads of
    // buffer 6, and is dropped when the schedule is withdrawn
    mem_stop = 1'b1;
    for (int i = 0; i < 28; i++) begin
      push_tile(0, 6, i % 16, 8 + i / 16);
    end
    wait_cycles(200);
    plan.delete();
    plan_frame(1'b1, 1'b1, 8, 4, 5);
    cvec_hold_row = -1;
    hold_next     = 1'b0;
    wait_cycles(300);
    check(fills_of(4, 0, 0) == 0, "walk request waits");
    hold_next     = 1'b1;
    withdraw_next = 1'b1;
    wait_cycles(2);
    withdraw_next = 1'b0;
    invalidate(4, 2000, taken);
    if (taken < 0) return;
    invalidate(5, 2000, taken);
    if (taken < 0) return;
    mem_stop = 1'b0;
    wait_tiles(20000);
    wait_memory(300, 50000);
    check(fills_of(4, 0, 0) == 0 && fills_of(5, 0, 0) == 0, "dropped walk read nothing");
    check_tile_counters();
  endtask

  // Three lines of a set are pinned and a read of the fourth is held in
  // assembly, because port 1's windows keep the banks of its rows 0 and 1.
  // A read miss of a fifth tile of the set, right behind it, takes that line,
  // so the held read is looked up again, misses and is filled again before
  // it is answered. A window of the fifth tile would share the tag lookups
  // of port 1's side and halve its windows, which frees the banks.
  task automatic test_touch_claimed();
    int mate_tx[$];
    int mate_ty[$];
    int block_tx;
    int block_ty;
    longint answers;

    touch_setup(512, 768, 250);
    auto_take = 1'b0;
    set_mates(0, 2, 2, 5, mate_tx, mate_ty);
    check(mate_tx.size() == 5, "five tiles share a set");
    for (int m = 0; m < MaxPinnedLines; m++) begin
      push_touch(0, 0, mate_tx[m], mate_ty[m], 0);
    end
    while (touch_answers[0] < MaxPinnedLines && cycle < 20000) @(posedge clk);
    push_tile(0, 0, mate_tx[3], mate_ty[3]);
    block_tx = mate_tx[3] ^ 2;
    block_ty = mate_ty[3];
    push_window(1, 0, block_tx * 32 + 4, block_ty * 8);
    wait_tiles(20000);
    wait_ports(20000);
    wait_memory(50, 20000);
    check(fills_of(0, mate_tx[3], mate_ty[3]) == 1, "fourth line filled");

    // windows on rows 0 and 1 of the same side and column parity
    for (int i = 0; i < 600; i++) begin
      push_window(1, 0, block_tx * 32 + 4, block_ty * 8);
    end
    wait_cycles(20);
    answers = tile_answers[0];
    push_tile(0, 0, mate_tx[3], mate_ty[3]);
    push_tile(0, 0, mate_tx[4], mate_ty[4]);

    // The pins go once the fifth tile has its line, so the read that lost
    // its line finds a way of its own.
    while (fills_of(0, mate_tx[4], mate_ty[4]) == 0 && cycle < 20000) @(posedge clk);
    auto_take = 1'b1;
    wait_ports(20000);
    wait_tiles(20000);
    wait_memory(50, 20000);
    check(tile_answers[0] - take_answers[0] == answers + 2, "both reads answered");
    check(take_answers[0] == MaxPinnedLines, "every pin taken");
    check(fills_of(0, mate_tx[3], mate_ty[3]) >= 2, $sformatf(
          "claimed line read again for the held read (%0d fills)",
          fills_of(0, mate_tx[3], mate_ty[3])));
    wait_memory(50, 20000);
    check_tile_counters();
    check_counters(port_accepts[0] + port_accepts[1]);
  endtask

  // As touch_claimed, but six held reads of other sets fill every assembly
  // slot first, so the read of the fourth line waits for a slot when the
  // miss of the fifth tile claims its line.
  task automatic test_read_claimed();
    int mate_tx[$];
    int mate_ty[$];
    int block_tx[$];
    int block_ty[$];
    int window_tx;
    int window_ty;
    int key;
    longint answers;

    touch_setup(512, 768, 250);
    auto_take = 1'b0;
    set_mates(0, 2, 2, 5, mate_tx, mate_ty);
    check(mate_tx.size() == 5, "five tiles share a set");
    key = set_key(0, mate_tx[0], mate_ty[0]);
    for (int ty = 0; ty < 8 && block_tx.size() < frc_cache_pkg::AsmSlots; ty++) begin
      for (int tx = mate_tx[3] % 2; tx < 16 && block_tx.size() < frc_cache_pkg::AsmSlots; tx += 2) begin
        if (set_key(0, tx, ty) != key) begin
          block_tx.push_back(tx);
          block_ty.push_back(ty);
        end
      end
    end
    for (int m = 0; m < MaxPinnedLines; m++) begin
      push_touch(0, 0, mate_tx[m], mate_ty[m], 0);
    end
    while (touch_answers[0] < MaxPinnedLines && cycle < 20000) @(posedge clk);
    push_tile(0, 0, mate_tx[3], mate_ty[3]);
    foreach (block_tx[i]) push_tile(0, 0, block_tx[i], block_ty[i]);
    window_tx = mate_tx[3] ^ 2;
    window_ty = mate_ty[3];
    push_window(1, 0, window_tx * 32 + 4, window_ty * 8);
    wait_tiles(20000);
    wait_ports(20000);
    wait_memory(50, 20000);
    check(fills_of(0, mate_tx[3], mate_ty[3]) == 1, "fourth line filled");

    // held reads in every slot, then the fourth line and the fifth tile
    for (int i = 0; i < 600; i++) begin
      push_window(1, 0, window_tx * 32 + 4, window_ty * 8);
    end
    wait_cycles(20);
    answers = tile_answers[0];
    foreach (block_tx[i]) push_tile(0, 0, block_tx[i], block_ty[i]);
    push_tile(0, 0, mate_tx[3], mate_ty[3]);
    push_tile(0, 0, mate_tx[4], mate_ty[4]);

    while (fills_of(0, mate_tx[4], mate_ty[4]) == 0 && cycle < 20000) @(posedge clk);
    auto_take = 1'b1;
    wait_ports(20000);
    wait_tiles(20000);
    wait_memory(50, 20000);
    check(tile_answers[0] - take_answers[0] == answers + frc_cache_pkg::AsmSlots + 2, "every read answered");
    check(take_answers[0] == MaxPinnedLines, "every pin taken");
    check(fills_of(0, mate_tx[3], mate_ty[3]) >= 2, $sformatf(
          "claimed line read again for the waiting read (%0d fills)",
          fills_of(0, mate_tx[3], mate_ty[3])));
    wait_memory(50, 20000);
    check_tile_counters();
    check_counters(port_accepts[0] + port_accepts[1]);
  endtask

  // A core reset with a touch waiting on pinned lines and fills in flight.
  // No old touch is answered, and a touch presented in the first cycle after
  // the reset waits for ready and is then served.
  task automatic test_touch_reset();
    int mate_tx[$];
    int mate_ty[$];

    touch_setup(512, 768, 300);
    auto_take = 1'b0;
    set_mates(0, 1, 1, 5, mate_tx, mate_ty);
    for (int m = 0; m < MaxPinnedLines; m++) begin
      push_touch(0, 0, mate_tx[m], mate_ty[m], 1);
    end
    while (touch_answers[0] < MaxPinnedLines && cycle < 20000) @(posedge clk);
    push_touch(0, 0, mate_tx[3], mate_ty[3], 1);
    for (int i = 0; i < 12; i++) begin
      push_touch(1, 1, i, 4, 4);
    end
    wait_cycles(150);
    check(bursts.size() > 0 && tile_open[1].size() > 0, "touches in flight at reset");
    check(tile_open[0].size() == 1, "a touch waits on pinned lines at reset");

    @(posedge clk);
    rst_n <= 1'b0;
    wait_cycles(1);
    clear_tiles();
    wait_cycles(3);
    tile_in_reset = 1'b1;
    push_touch(0, 0, 5, 3, 3);
    rst_n <= 1'b1;
    drive_tile(0, tile_queue[0][0], 17);
    @(posedge clk);
    tile_in_reset = 1'b0;
    check(tile_req_valid[0] && !tile_req_ready[0], "touch waits in the first cycle after reset");
    @(posedge clk);
    check(tile_req_ready[0], "ready in the second cycle after reset");
    auto_take = 1'b1;
    wait_tiles(20000);
    check(touch_answers[0] == 1 && take_answers[0] == 1, "touch after reset answered and taken");

    // the set that was pinned takes all five tiles again
    for (int m = 0; m < 5; m++) begin
      push_touch(0, 0, mate_tx[m], mate_ty[m], 1);
    end
    wait_tiles(20000);
    check(take_answers[0] == 6, "touches after reset answered");
    wait_memory(100, 20000);
    check_tile_counters();
  endtask

  // Under the interpolator's windows in every cycle the tile port must still
  // deliver TileRateTarget tiles per cycle.
  task automatic test_tile_rate();
    test_tile_pressure(100);
    check(tile_rate(0) >= TileRateTarget, $sformatf(
          "tile port 0 delivers %0.3f tiles per cycle under full window load", tile_rate(0)));
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    string test;
    int    seed;

    if (!$value$plusargs("TEST=%s", test)) begin
      test = "random";
    end
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));

    rst_n            = 1'b0;
    frame_start      = 1'b0;
    motion_start     = 1'b0;
    desc             = '0;
    next_desc        = '0;
    next_delay       = 20;
    hold_next        = 1'b0;
    withdraw_next    = 1'b0;
    buf_bank         = MaxBuffers'(16'hAAAA);
    win_req_valid    = '0;
    win_req          = '0;
    tile_req_valid   = '0;
    tile_req         = '0;
    tile_valid_pct   = 100;
    tile_credit      = 16;
    tile_in_reset    = 1'b0;
    tile_verbose     = $test$plusargs("VERBOSE");
    auto_take        = 1'b0;
    take_delay       = 0;
    hold_takes       = 1'b0;
    take_shuffle     = 1'b0;
    take_only        = -1;
    mem_stop         = 1'b0;
    refine_busy      = 1'b0;
    consume_row      = '0;
    inval_valid      = 1'b0;
    inval_buf        = '0;
    cvec_hold_row    = -1;
    cvec_max_latency = 0;
    track_row        = 1'b0;
    present_in_reset = 1'b0;
    traffic_stop     = 1'b0;
    slow_latency     = 0;
    passed           = 0;
    failed           = 0;
    foreach (gen[i]) gen[i] = i;
    clear_ports();
    clear_tiles();
    set_layout(256, 64);
    set_memory(250, 0, 20, 100, 1'b0);

    case (test)
      "random":       test_random();
      "ooo":          test_ooo();
      "dr02_valid":   test_dr02_valid();
      "dr02_pending": test_dr02_pending();
      "dr02_current": test_dr02_current();
      "inval":        test_inval();
      "frames":       test_frames();
      "ahead":        test_ahead();
      "ahead_withdrawn": test_ahead_withdrawn(1'b0);
      "ahead_withdrawn_same": test_ahead_withdrawn(1'b1);
      "rresp":        test_rresp();
      "perf":         run_raster(1920, 64, 0, 0, 9000);
      "perf4k":       run_raster(3840, 64, 0, 0, 16000);
      "pan":          run_raster(1920, 128, 128, 64, 16000);
      "pan4k":        run_raster(3840, 128, 128, 64, 30000);
      "reset":        test_reset();
      "tile_hits":    test_tile_hits();
      "tile_miss":    test_tile_miss();
      "tile_pressure": test_tile_pressure(100);
      "tile_pressure_80": test_tile_pressure(80);
      "tile_rresp":   test_tile_rresp();
      "tile_frame":   test_tile_frame();
      "tile_reset":   test_tile_reset();
      "tile_clash":   test_tile_clash();
      "tile_pending": test_tile_pending();
      "tile_inval":   test_tile_inval();
      "tile_random":  test_tile_random();
      "tile_reach":   test_tile_reach(5, 40, 24);
      "tile_reach_k15": test_tile_reach(15, -128, -64);
      "tile_rate":    test_tile_rate();
      "touch_hit":    test_touch_hit();
      "touch_miss":   test_touch_miss();
      "touch_window": test_touch_window();
      "touch_prefetch": test_touch_prefetch();
      "touch_unread": test_touch_unread();
      "touch_later":  test_touch_later();
      "touch_oldest": test_touch_oldest();
      "touch_ahead":  test_touch_ahead();
      "touch_pinned": test_touch_pinned();
      "touch_take":   test_touch_take();
      "touch_rresp":  test_touch_rresp();
      "touch_stop":   test_touch_stop();
      "touch_frame":  test_touch_frame(1'b0);
      "touch_replay": test_touch_frame(1'b1);
      "touch_walk":   test_touch_walk();
      "touch_inval":  test_touch_inval();
      "touch_claimed": test_touch_claimed();
      "read_claimed": test_read_claimed();
      "touch_reset":  test_touch_reset();
      default:        check(1'b0, $sformatf("unknown test %s", test));
    endcase

    wait_cycles(10);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "test %s failed", test);
    end
    $finish;
  end

  // watchdog
  initial begin
    longint limit;
    if (!$value$plusargs("MAX_CYCLES=%d", limit)) begin
      limit = 3_000_000;
    end
    wait (cycle >= limit);
    $display("FAIL watchdog at %0d cycles", cycle);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

endmodule
