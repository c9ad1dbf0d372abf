// ============================================================================
// tb_frc_capture.sv : capture unit testbench with reference model
// ============================================================================

`timescale 1ps / 1ps

module tb_frc_capture;

  import frc_pkg::*;
  import frc_mem_pkg::*;
  import frc_reg_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int unsigned CoreHalfPs = 1250;
  localparam int unsigned CorePs = 2 * CoreHalfPs;
  localparam int unsigned RingSize = 1 << 20;
  localparam int NumBufs = 6;
  localparam int TagCount = 16;
  localparam logic [27:0] FbBase = 28'h0100;
  localparam logic [19:0] FbStride = 20'h0100;
  localparam logic [27:0] QtrBase = 28'h8000;
  localparam logic [19:0] QtrStride = 20'h0040;
  localparam longint AllOnes = 64'hFFFF_FFFF;

  int unsigned in_half_ps;
  int unsigned latency;
  int unsigned seed;
  bit          dense;
  bit          dense_run;

  // ==========================================================================
  // Checks
  // ==========================================================================
  int unsigned passed = 0;
  int unsigned failed = 0;

  function automatic void check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("%0t FAIL: %s", $time, message);
    end
  endfunction

  // ==========================================================================
  // Seeded generator, xorshift64*
  // ==========================================================================
  longint unsigned rng_state;

  function automatic int unsigned rand32();
    rng_state = rng_state ^ (rng_state >> 12);
    rng_state = rng_state ^ (rng_state << 25);
    rng_state = rng_state ^ (rng_state >> 27);
    return 32'((rng_state * 64'h2545_F491_4F6C_DD1D) >> 32);
  endfunction

  function automatic int unsigned urange(int unsigned low, int unsigned high);
    return low + rand32() % (high - low + 1);
  endfunction

  // ==========================================================================
  // Clocks and resets
  // ==========================================================================
  logic clk_in = 1'b0;
  logic clk_core = 1'b0;
  logic rst_in_raw_n = 1'b0;
  logic rst_core_raw_n = 1'b0;
  logic rst_in_n;
  logic rst_core_n;

  initial begin
    if (!$value$plusargs("IN_HALF_PS=%d", in_half_ps)) in_half_ps = 3367;
    #(in_half_ps / 3);
    forever #(in_half_ps) clk_in = !clk_in;
  end

  int unsigned core_half_ps = CoreHalfPs;

  initial forever #(core_half_ps) clk_core = !clk_core;

  frc_reset_sync u_rst_in (
      .clk_i (clk_in),
      .rst_ni(rst_in_raw_n),
      .rst_no(rst_in_n)
  );

  frc_reset_sync u_rst_core (
      .clk_i (clk_core),
      .rst_ni(rst_core_raw_n),
      .rst_no(rst_core_n)
  );

  // Core timebase, and the time at which it took each recent value
  frc_time_t now_q;
  longint    now_time[RingSize];

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1;
      now_time[20'(now_q+1)] = $time;
    end
  end

  // ==========================================================================
  // Device under test
  // ==========================================================================
  frc_cfg_t       cfg;
  logic           tvalid = 1'b0;
  logic           tready;
  frc_group_t     tdata = '0;
  logic           tuser = 1'b0;
  logic           tlast = 1'b0;
  logic           free_valid;
  frc_buf_t       free_buf;
  logic           free_take;
  logic           src_valid;
  logic           src_ready;
  logic           src_discard;
  frc_source_t    src;
  logic           wr_req_valid;
  logic           wr_req_ready;
  frc_mem_req_t   wr_req;
  logic           wr_data_valid;
  logic           wr_data_ready;
  frc_wr_data_t   wr_data;
  logic           wr_rsp_valid;
  frc_wr_rsp_t    wr_rsp;
  frc_events_t    events;
  logic           idle;
  logic           pages_valid;
  frc_buf_t       pages_buf;
  frc_buf_pages_t pages;

  frc_capture u_dut (
      .clk_in_i       (clk_in),
      .rst_in_ni      (rst_in_n),
      .clk_i          (clk_core),
      .rst_ni         (rst_core_n),
      .cfg_i          (cfg),
      .now_i          (now_q),
      .s_tvalid_i     (tvalid),
      .s_tready_o     (tready),
      .s_tdata_i      (tdata),
      .s_tuser_i      (tuser),
      .s_tlast_i      (tlast),
      .free_valid_i   (free_valid),
      .free_buf_i     (free_buf),
      .free_take_o    (free_take),
      .src_valid_o    (src_valid),
      .src_ready_i    (src_ready),
      .src_discard_o  (src_discard),
      .src_o          (src),
      .pages_valid_o  (pages_valid),
      .pages_buf_o    (pages_buf),
      .pages_o        (pages),
      .wr_req_valid_o (wr_req_valid),
      .wr_req_ready_i (wr_req_ready),
      .wr_req_o       (wr_req),
      .wr_data_valid_o(wr_data_valid),
      .wr_data_ready_i(wr_data_ready),
      .wr_data_o      (wr_data),
      .wr_rsp_valid_i (wr_rsp_valid),
      .wr_rsp_i       (wr_rsp),
      .events_o       (events),
      .idle_o         (idle)
  );

  // ==========================================================================
  // Frames
  // ==========================================================================
  typedef enum int {
    FateNone,
    FateListed,
    FateDiscard
  } fate_e;

  class frame_rec;
    int          id;
    int unsigned width;
    int unsigned height;
    frc_pix_t    pix         [];
    bit          numbered;
    int          number;
    fate_e       expect_fate;
    fate_e       seen_fate;
    longint      accept_ps;

    function new(int frame_id, int unsigned frame_width, int unsigned frame_height);
      id     = frame_id;
      width  = frame_width;
      height = frame_height;
      pix    = new[frame_width * frame_height];
      number = -1;
    endfunction

    function frc_pix_t at(int unsigned x, int unsigned y);
      return pix[y*width+x];
    endfunction
  endclass

  frame_rec frames      [$];
  frame_rec by_number   [int];
  int       next_number;

  // A frame is a smooth ramp with noise, changed a little per frame so the
  // signature differences stay small but nonzero.
  function automatic frame_rec make_frame(int unsigned width, int unsigned height);
    frame_rec rec;
    int unsigned shift;
    rec   = new(frames.size(), width, height);
    shift = urange(0, 7);
    for (int unsigned y = 0; y < height; y++) begin
      for (int unsigned x = 0; x < width; x++) begin
        frc_pix_t pix;
        pix.y = 10'((x * 3 + y * 5 + shift * 7 + (rand32() % 64)) % 1024);
        pix.c = 10'(rand32() % 1024);
        rec.pix[y*width+x] = pix;
      end
    end
    frames.push_back(rec);
    return rec;
  endfunction

  // ==========================================================================
  // Stream driver
  // ==========================================================================
  typedef struct {
    frc_group_t data;
    bit         user;
    bit         last;
    int         frame_id;
    int         gap;
  } beat_t;

  beat_t beat_queue                [$];
  int    frame_of_held;
  int    gap_left = 0;
  bit    expect_first_ready = 1'b0;
  bit    flush = 1'b0;
  bit    ready_seen_q = 1'b0;

  function automatic frc_group_t group_of(frame_rec rec, int unsigned beat, int unsigned line);
    frc_group_t group;
    for (int unsigned p = 0; p < GroupPixels; p++) begin
      group[p] = rec.at(4 * beat + p, line);
    end
    return group;
  endfunction

  always @(posedge clk_in) begin
    bit held;
    held = tvalid && !tready;
    if (tvalid && tready) begin
      if (tuser) begin
        frame_rec rec;
        rec = frames[frame_of_held];
        if (expect_first_ready) begin
          check(!ready_seen_q, "start of frame taken in the first cycle of TREADY");
          expect_first_ready = 1'b0;
        end
        if (rec.numbered) begin
          rec.number             = next_number;
          rec.accept_ps          = $time;
          by_number[next_number] = rec;
          next_number            = (next_number + 1) % 65536;
        end
      end
    end
    ready_seen_q <= tready;
    if (flush) begin
      beat_queue.delete();
      gap_left = 0;
      tvalid <= 1'b0;
      flush = 1'b0;
    end else if (!held) begin
      if (gap_left > 0) begin
        gap_left--;
        tvalid <= 1'b0;
      end else if (beat_queue.size() > 0) begin
        beat_t beat;
        beat = beat_queue.pop_front();
        tvalid <= 1'b1;
        tdata  <= beat.data;
        tuser  <= beat.user;
        tlast  <= beat.last;
        frame_of_held = beat.frame_id;
        gap_left = beat.gap;
      end else begin
        tvalid <= 1'b0;
      end
    end
  end

  function automatic int beat_gap();
    if (dense) return 0;
    return (urange(0, 9) == 0) ? int'(urange(1, 3)) : 0;
  endfunction

  // Stream errors applied to one frame
  typedef enum int {
    ErrNone,
    ErrTruncate,
    ErrShortLine,
    ErrLongLine,
    ErrFirstLast
  } stream_err_e;

  function automatic void queue_frame(frame_rec rec, stream_err_e err, int unsigned err_line,
                                      int unsigned extra_beats, int unsigned blank);
    int unsigned beats;
    beats = rec.width / 4;
    for (int unsigned y = 0; y < rec.height; y++) begin
      for (int unsigned b = 0; b < beats; b++) begin
        beat_t beat;
        if (err == ErrTruncate && y == err_line && b == (y == 0 ? 1 : beats / 2)) return;
        beat.data     = group_of(rec, b, y);
        beat.user     = (y == 0 && b == 0);
        beat.last     = (b == beats - 1);
        beat.frame_id = rec.id;
        beat.gap      = beat_gap();
        if (err == ErrShortLine && y == err_line) beat.last = (b == beats - 2);
        if (err == ErrFirstLast && y == 0 && b == 0) beat.last = 1'b1;
        if (err == ErrLongLine && y == err_line && b == beats - 1) begin
          beat.last = 1'b0;
          beat_queue.push_back(beat);
          beat.last = 1'b1;
        end
        if (beat.last && !dense) beat.gap = int'(urange(4, 20));
        beat_queue.push_back(beat);
      end
    end
    for (int unsigned e = 0; e < extra_beats; e++) begin
      beat_t beat;
      beat.data     = '0;
      beat.user     = 1'b0;
      beat.last     = (e % (beats) == beats - 1);
      beat.frame_id = rec.id;
      beat.gap      = beat_gap();
      beat_queue.push_back(beat);
    end
    if (beat_queue.size() > 0) beat_queue[beat_queue.size()-1].gap = int'(blank);
  endfunction

  // ==========================================================================
  // Reference model
  // ==========================================================================
  function automatic longint tile_addr(int unsigned buf_idx, int unsigned width, int unsigned tx,
                                       int unsigned ty);
    longint      base;
    int unsigned row_pages;
    int unsigned page;
    int unsigned slot;
    row_pages = (width / 32 + 5) / 6;
    page      = ty * row_pages + tx / 6;
    slot      = tx % 6;
    base      = (longint'(FbBase) + longint'(buf_idx) * longint'(FbStride)) * 4096;
    return base + longint'(page) * 4096 + longint'(slot) * 640;
  endfunction

  function automatic longint qtr_addr(int unsigned buf_idx, int unsigned y);
    longint base;
    base = (longint'(QtrBase) + longint'(buf_idx) * longint'(QtrStride)) * 4096;
    return base + longint'(y) * 2048;
  endfunction

  function automatic int unsigned qtr_sample(frame_rec rec, int unsigned x, int unsigned y);
    int unsigned average;
    average = (int'(rec.at(2 * x, 2 * y).y) + int'(rec.at(2 * x + 1, 2 * y).y) +
               int'(rec.at(2 * x, 2 * y + 1).y) + int'(rec.at(2 * x + 1, 2 * y + 1).y) + 8) >> 4;
    return average > 255 ? 255 : average;
  endfunction

  // Tile bytes as one little-endian string, row after row
  function automatic logic [5119:0] tile_bits(frame_rec rec, int unsigned tx, int unsigned ty);
    logic [5119:0] bits;
    for (int unsigned r = 0; r < 8; r++) begin
      for (int unsigned p = 0; p < 32; p++) begin
        frc_pix_t pix;
        pix = rec.at(32 * tx + p, 8 * ty + r);
        bits[640*r+20*p+:20] = {pix.c, pix.y};
      end
    end
    return bits;
  endfunction

  function automatic void signatures(frame_rec rec, ref int unsigned sigs[]);
    int unsigned cols;
    int unsigned rows;
    cols = rec.width / 32;
    rows = rec.height / 8;
    sigs = new[cols * rows];
    for (int unsigned ty = 0; ty < rows; ty++) begin
      for (int unsigned tx = 0; tx < cols; tx++) begin
        int unsigned sum;
        sum = 0;
        for (int unsigned y = 0; y < 4; y++) begin
          for (int unsigned x = 0; x < 16; x++) begin
            sum += qtr_sample(rec, 16 * tx + x, 4 * ty + y);
          end
        end
        sigs[ty*cols+tx] = sum;
      end
    end
  endfunction

  int unsigned last_sigs        [];
  int          last_listed = -1;

  // ==========================================================================
  // Sequencer model
  // ==========================================================================
  typedef enum int {
    BufFree,
    BufWriting,
    BufHeld
  } buf_state_e;

  class session_t;
    int          buf_idx;
    int          legal_len[longint];
    int          burst_count[longint];
    frc_data_t   beats[longint];
    int unsigned bursts;
    int unsigned outstanding;
  endclass

  buf_state_e  buf_state          [NumBufs];
  session_t    sessions           [NumBufs];
  int          take_order         [      $];
  bit          hold_listed = 1'b0;
  int unsigned handoffs = 0;
  int unsigned cur_width;
  int unsigned cur_height;
  longint      stamp_min;
  longint      stamp_max;

  function automatic session_t open_session(int buf_idx);
    session_t session;
    session = new();
    session.buf_idx = buf_idx;
    for (int unsigned ty = 0; ty < cur_height / 8; ty++) begin
      for (int unsigned tx = 0; tx < cur_width / 32; tx++) begin
        session.legal_len[tile_addr(buf_idx, cur_width, tx, ty)] = 19;
      end
    end
    for (int unsigned y = 0; y < cur_height / 2; y++) begin
      session.legal_len[qtr_addr(buf_idx, y)] = int'(cur_width / 64) - 1;
    end
    return session;
  endfunction

  function automatic bit content_ok(frame_rec rec, session_t session, output string message);
    int unsigned cols;
    int unsigned rows;
    cols = rec.width / 32;
    rows = rec.height / 8;
    message = "";
    if (session.bursts != cols * rows + rec.height / 2) begin
      $sformat(message, "frame %0d: %0d bursts, expected %0d", rec.number, session.bursts,
               cols * rows + rec.height / 2);
      return 1'b0;
    end
    for (int unsigned ty = 0; ty < rows; ty++) begin
      for (int unsigned tx = 0; tx < cols; tx++) begin
        longint addr;
        logic [5119:0] bits;
        addr = tile_addr(session.buf_idx, rec.width, tx, ty);
        bits = tile_bits(rec, tx, ty);
        if (!session.burst_count.exists(addr) || session.burst_count[addr] != 1) begin
          $sformat(message, "frame %0d: tile %0d,%0d written %0d times", rec.number, tx, ty,
                   session.burst_count.exists(addr) ? session.burst_count[addr] : 0);
          return 1'b0;
        end
        for (int unsigned k = 0; k < 20; k++) begin
          if (session.beats[addr/32+longint'(k)] !== bits[256*k+:256]) begin
            $sformat(message, "frame %0d: tile %0d,%0d beat %0d differs", rec.number, tx, ty, k);
            return 1'b0;
          end
        end
      end
    end
    for (int unsigned y = 0; y < rec.height / 2; y++) begin
      longint addr;
      addr = qtr_addr(session.buf_idx, y);
      if (!session.burst_count.exists(addr) || session.burst_count[addr] != 1) begin
        $sformat(message, "frame %0d: quarter line %0d missing or repeated", rec.number, y);
        return 1'b0;
      end
      for (int unsigned k = 0; k < rec.width / 64; k++) begin
        frc_data_t expected;
        for (int unsigned b = 0; b < 32; b++) begin
          expected[8*b+:8] = 8'(qtr_sample(rec, 32 * k + b, y));
        end
        if (session.beats[addr/32+longint'(k)] !== expected) begin
          $sformat(message, "frame %0d: quarter line %0d beat %0d differs", rec.number, y, k);
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic void hand_off(frc_source_t source, bit discard);
    int          buf_idx;
    session_t    session;
    frame_rec    rec;
    string       message;
    int unsigned sigs          [];
    longint      expected_diff;
    longint      stamp_ps;
    int unsigned window_low;
    int unsigned window_high;

    handoffs++;
    check(take_order.size() > 0, "hand-off without a take");
    if (take_order.size() == 0) return;
    buf_idx = take_order.pop_front();
    check(buf_idx == int'(source.buf_idx), "hand-off names the buffer taken for the frame");
    session = sessions[buf_idx];
    check(session.outstanding == 0, "frame handed off before its last write response");
    check(by_number.exists(int'(source.frame_no)), "hand-off of a frame number that was sent");
    buf_state[buf_idx] = BufFree;
    if (!by_number.exists(int'(source.frame_no))) return;
    rec = by_number[int'(source.frame_no)];
    rec.seen_fate = discard ? FateDiscard : FateListed;
    if (discard) return;

    check(content_ok(rec, session, message), message);
    signatures(rec, sigs);
    expected_diff = AllOnes;
    if (last_listed >= 0 && (last_listed + 1) % 65536 == rec.number &&
        last_sigs.size() == sigs.size()) begin
      expected_diff = 0;
      foreach (sigs[i]) begin
        int unsigned distance;
        distance = (sigs[i] > last_sigs[i]) ? sigs[i] - last_sigs[i] : last_sigs[i] - sigs[i];
        expected_diff += longint'(distance);
      end
    end
    check(longint'(source.diff) == expected_diff, $sformatf(
          "frame %0d difference %0d, expected %0d", rec.number, source.diff, expected_diff));
    last_sigs = sigs;
    last_listed = rec.number;

    stamp_ps = now_time[20'(source.stamp)] - rec.accept_ps;
    if (stamp_ps < stamp_min) stamp_min = stamp_ps;
    if (stamp_ps > stamp_max) stamp_max = stamp_ps;
    window_low  = 2 * in_half_ps + CorePs;
    window_high = window_low + CorePs;
    check(stamp_ps > longint'(window_low) && stamp_ps <= longint'(window_high), $sformatf(
          "frame %0d stamp %0d ps after the start of frame", rec.number, stamp_ps));
    if (hold_listed) buf_state[buf_idx] = BufHeld;
  endfunction

  int unsigned src_ready_pct = 80;
  int          last_taken = -1;
  int unsigned handoffs_at_mark;

  always @(posedge clk_core) begin
    if (!rst_core_n) begin
      free_valid <= 1'b0;
      free_buf   <= '0;
      src_ready  <= 1'b0;
      take_order.delete();
      for (int b = 0; b < NumBufs; b++) buf_state[b] = BufFree;
    end else begin
      int lowest;
      if (free_take) begin
        int taken;
        taken = int'(free_buf);
        check(free_valid && taken < NumBufs && buf_state[taken] == BufFree,
              "take of an offered free buffer");
        buf_state[taken] = BufWriting;
        sessions[taken]  = open_session(taken);
        take_order.push_back(int'(free_buf));
        last_taken = taken;
      end
      if (pages_valid) begin
        check(int'(pages_buf) == last_taken, "pages published for the buffer just taken");
        check(longint'(pages.fb_page) == tile_addr(int'(pages_buf), 64, 0, 0) >> 12, $sformatf(
              "tile page 0x%0h of buffer %0d", pages.fb_page, pages_buf));
        check(longint'(pages.qtr_page) == qtr_addr(int'(pages_buf), 0) >> 12, $sformatf(
              "quarter page 0x%0h of buffer %0d", pages.qtr_page, pages_buf));
      end
      if (src_valid && src_ready) hand_off(src, src_discard);
      lowest = -1;
      for (int b = NumBufs - 1; b >= 0; b--) begin
        if (buf_state[b] == BufFree) lowest = b;
      end
      free_valid <= lowest >= 0;
      free_buf   <= frc_buf_t'(lowest < 0 ? 0 : lowest);
      src_ready  <= urange(1, 100) <= src_ready_pct;
    end
  end

  // ==========================================================================
  // Memory write port model
  // ==========================================================================
  typedef struct {
    longint    due;
    int        tag;
    frc_resp_e resp;
    int        buf_idx;
  } response_t;

  frc_mem_req_t req_queue              [       $];
  frc_wr_data_t data_queue             [       $];
  response_t    responses              [       $];
  bit           tag_busy               [TagCount];
  bit           stall = 1'b0;
  int           inject_in = -1;
  int unsigned  quarter_lines_seen = 0;
  longint       core_cycle = 0;

  function automatic void complete_burst();
    frc_mem_req_t req;
    int           owner;
    response_t    rsp;
    req   = req_queue.pop_front();
    owner = -1;
    check(int'(req.tag) < TagCount && !tag_busy[req.tag[3:0]], "write tag free and in range");
    for (int b = 0; b < NumBufs; b++) begin
      if (buf_state[b] == BufWriting && sessions[b].legal_len.exists(longint'(req.addr))) owner = b;
    end
    check(owner >= 0, $sformatf("burst at %h lies in a buffer being written", req.addr));
    if (owner >= 0) begin
      check(sessions[owner].legal_len[longint'(req.addr)] == int'(req.len),
            "burst length fits its tile or quarter line");
    end
    check(int'(req.addr[11:0]) + (int'(req.len) + 1) * 32 <= 4096, "burst stays in its page");
    for (int k = 0; k <= int'(req.len); k++) begin
      frc_wr_data_t beat;
      beat = data_queue.pop_front();
      if (beat.last != (k == int'(req.len)) || beat.strb != '1) begin
        check(1'b0, "write beat last and strobes");
      end
      if (owner >= 0) sessions[owner].beats[longint'(req.addr)/32+longint'(k)] = beat.data;
    end
    if (owner >= 0) begin
      if (!sessions[owner].burst_count.exists(longint'(req.addr))) begin
        sessions[owner].burst_count[longint'(req.addr)] = 0;
      end
      sessions[owner].burst_count[longint'(req.addr)]++;
      sessions[owner].bursts++;
      if (int'(req.len) != 19) quarter_lines_seen++;
      sessions[owner].outstanding++;
    end
    tag_busy[req.tag[3:0]] = 1'b1;
    rsp.due                = core_cycle + longint'(latency) + longint'(urange(0, 40)) - 20;
    rsp.tag                = int'(req.tag);
    rsp.resp               = (inject_in == 0) ? FRC_RESP_SLVERR : FRC_RESP_OKAY;
    rsp.buf_idx            = owner;
    if (inject_in >= 0) inject_in--;
    responses.push_back(rsp);
  endfunction

  always @(posedge clk_core) begin
    core_cycle++;
    if (!rst_core_n) begin
      wr_req_ready  <= 1'b0;
      wr_data_ready <= 1'b0;
      wr_rsp_valid  <= 1'b0;
      req_queue.delete();
      data_queue.delete();
      responses.delete();
      foreach (tag_busy[t]) tag_busy[t] = 1'b0;
    end else begin
      int pick;
      if (wr_req_valid && wr_req_ready) req_queue.push_back(wr_req);
      if (wr_data_valid && wr_data_ready) data_queue.push_back(wr_data);
      while (req_queue.size() > 0 && data_queue.size() > int'(req_queue[0].len)) complete_burst();

      pick = -1;
      foreach (responses[i]) begin
        if (responses[i].due <= core_cycle &&
            (pick < 0 || responses[i].due < responses[pick].due)) begin
          pick = i;
        end
      end
      wr_rsp_valid <= pick >= 0;
      if (pick >= 0) begin
        wr_rsp.tag  <= frc_tag_t'(responses[pick].tag);
        wr_rsp.resp <= responses[pick].resp;
        tag_busy[responses[pick].tag] = 1'b0;
        if (responses[pick].buf_idx >= 0) sessions[responses[pick].buf_idx].outstanding--;
        responses.delete(pick);
      end
      wr_req_ready  <= !stall && urange(1, 100) <= 90;
      wr_data_ready <= !stall && (dense || urange(1, 100) <= 85);
    end
  end

  // ==========================================================================
  // Events and TREADY
  // ==========================================================================
  localparam int unsigned NumCaptureEvents = 6;
  localparam frc_event_e CaptureEvents[NumCaptureEvents] = '{
      FRC_EV_IN_FRAME,
      FRC_EV_IN_DROP_FORMAT,
      FRC_EV_IN_DROP_NOBUF,
      FRC_EV_IN_DROP_OVERFLOW,
      FRC_EV_IN_DROP_WRESP,
      FRC_EV_IN_EXTRA_LINES
  };

  int unsigned event_count         [NumEvents];
  int unsigned event_expect        [NumEvents];
  bit          other_events = 1'b0;

  always @(posedge clk_core) begin
    if (!rst_core_n) begin
      foreach (event_count[i]) event_count[i] = 0;
    end else begin
      for (int unsigned i = 0; i < NumEvents; i++) begin
        event_count[i] += int'(events[i]);
        if (events[i] != 0 && !(i inside {0, 1, 2, 3, 4, 28})) other_events = 1'b1;
      end
    end
  end

  // TREADY is low in an input reset, and in a core reset from the third
  // clk_in edge on, and high a short while after both end. A core reset that
  // asserts on an edge is counted from that edge here, so one more is allowed.
  int unsigned both_live = 0;
  int unsigned core_reset_edges = 0;
  bit          ready_checked = 1'b1;
  bit          ready_fault = 1'b0;

  // Sampled just after the edge, since the resets may change on it.
  always @(posedge clk_in) begin
    #10;
    core_reset_edges = rst_core_raw_n ? 0 : core_reset_edges + 1;
    if (!rst_in_raw_n || !rst_core_raw_n) begin
      both_live = 0;
      if (!rst_in_raw_n || core_reset_edges > 3) begin
        if (tready && !ready_fault) $display("%0t TREADY high in reset", $time);
        if (tready) ready_fault = 1'b1;
      end
    end else begin
      both_live++;
      if (both_live > 30 && !tready && !ready_fault) $display("%0t TREADY low out of reset", $time);
      if (both_live > 30 && !tready) ready_fault = 1'b1;
    end
  end

  // ==========================================================================
  // Scenario helpers
  // ==========================================================================
  bit enabled = 1'b0;

  task automatic core_cycles(int unsigned count);
    repeat (count) @(posedge clk_core);
  endtask

  task automatic set_picture(int unsigned width, int unsigned height);
    cur_width  = width;
    cur_height = height;
    cfg.width  = frc_coord_t'(width);
    cfg.height = frc_coord_t'(height);
    core_cycles(100);
  endtask

  task automatic set_enable(bit value);
    enabled    = value;
    cfg.enable = value;
    core_cycles(100);
  endtask

  task automatic wait_stream();
    while (beat_queue.size() > 0 || tvalid || gap_left > 0) @(posedge clk_in);
  endtask

  // Waits until every numbered frame has its hand-off or no hand-off can come.
  task automatic wait_quiet(int unsigned limit);
    int unsigned idle;
    wait_stream();
    idle = 0;
    while (idle < 3000 && limit > 0) begin
      @(posedge clk_core);
      limit--;
      if (src_valid || take_order.size() > 0 || wr_req_valid || wr_data_valid ||
          responses.size() > 0) begin
        idle = 0;
      end else begin
        idle++;
      end
    end
    check(limit > 0, "capture went quiet");
  endtask

  function automatic frame_rec send(int unsigned width, int unsigned height, fate_e fate,
                                    stream_err_e err = ErrNone, int unsigned err_line = 0,
                                    int unsigned extra = 0, int unsigned blank = 200);
    frame_rec rec;
    rec = make_frame(width, height);
    rec.numbered    = enabled;
    rec.expect_fate = fate;
    rec.seen_fate   = FateNone;
    queue_frame(rec, err, err_line, extra, blank);
    if (fate == FateListed) event_expect[FRC_EV_IN_FRAME]++;
    return rec;
  endfunction

  function automatic void expect_event(frc_event_e index, int unsigned count);
    event_expect[index] += count;
  endfunction

  function automatic void check_fates(string name);
    int mismatches;
    mismatches = 0;
    foreach (frames[i]) begin
      if (frames[i].numbered && frames[i].number >= 0 &&
          frames[i].seen_fate != frames[i].expect_fate) begin
        mismatches++;
        $display("  frame %0d (id %0d): fate %0d, expected %0d", frames[i].number, frames[i].id,
                 frames[i].seen_fate, frames[i].expect_fate);
      end
      if (!frames[i].numbered) begin
        if (frames[i].seen_fate != FateNone) mismatches++;
      end
    end
    check(mismatches == 0, {name, ": every frame met its expected fate"});
    foreach (CaptureEvents[i]) begin
      frc_event_e ev;
      ev = CaptureEvents[i];
      check(event_count[ev] == event_expect[ev], $sformatf(
            "%s: event %0d counted %0d, expected %0d", name, ev, event_count[ev], event_expect[ev]
            ));
    end
    frames.delete();
  endfunction

  // Core reset drops every frame in flight and restarts the numbering.
  task automatic reset_core_models();
    by_number.delete();
    next_number = 0;
    last_listed = -1;
    foreach (event_expect[i]) event_expect[i] = 0;
  endtask

  // ==========================================================================
  // Scenarios
  // ==========================================================================
  // ==========================================================================
  // Stop and idle latencies
  // ==========================================================================
  // STOP must reach the input domain within 14 clk_in plus 12 core cycles,
  // and a taken frame must lower idle_o within 2 clk_in plus 8 core cycles
  // of its start of frame. Together they stay inside the specified 16 clk_in
  // plus 24 core cycles from the register write.
  longint      stop_seen_at = -1;
  bit          stop_arrived = 1'b0;
  int unsigned stop_arrivals = 0;
  longint      sof_at = -1;
  bit          sof_taken = 1'b0;
  int unsigned sof_idle_checks = 0;
  longint      stop_worst = 0;
  longint      sof_idle_worst = 0;

  function automatic longint in_cycles(int unsigned count);
    return longint'(count) * 2 * in_half_ps;
  endfunction

  function automatic longint core_time(int unsigned count);
    return longint'(count) * 2 * core_half_ps;
  endfunction

  always @(posedge clk_core) begin
    if (!cfg.stop || !rst_core_n) begin
      stop_seen_at = -1;
      stop_arrived = 1'b0;
    end else if (stop_seen_at < 0) begin
      stop_seen_at = $time;
    end
    if (sof_at >= 0 && free_take) sof_taken = 1'b1;
    if (sof_at >= 0 && sof_taken && !idle) begin
      check($time - sof_at <= in_cycles(2) + core_time(8), $sformatf(
            "idle_o fell %0d ps after a taken start of frame", $time - sof_at));
      sof_idle_checks++;
      if ($time - sof_at > sof_idle_worst) sof_idle_worst = $time - sof_at;
      sof_at = -1;
    end
  end

  always @(posedge clk_in) begin
    if (stop_seen_at >= 0 && !stop_arrived && rst_in_n && !u_dut.setup_in.enable) begin
      check($time - stop_seen_at <= in_cycles(14) + core_time(12), $sformatf(
            "STOP reached the input domain %0d ps after it was set", $time - stop_seen_at));
      stop_arrived = 1'b1;
      stop_arrivals++;
      if ($time - stop_seen_at > stop_worst) stop_worst = $time - stop_seen_at;
    end
    if (tvalid && tready && tuser && idle && rst_core_n) begin
      sof_at    = $time;
      sof_taken = 1'b0;
    end
  end

  frame_rec    rec;
  int unsigned stop_waited;
  int unsigned stop_busy;

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("LATENCY=%d", latency)) latency = 250;
    if (!$value$plusargs("DENSE=%d", dense_run)) dense_run = 1'b0;
    dense     = dense_run;
    rng_state = {32'(seed), 32'h4341_5054} ^ 64'h9E37_79B9_7F4A_7C15;
    void'(rand32());
    stamp_min      = 64'h7FFF_FFFF_FFFF_FFFF;
    stamp_max      = 0;

    cfg            = '0;
    cfg.fb_base    = FbBase;
    cfg.fb_stride  = FbStride;
    cfg.qtr_base   = QtrBase;
    cfg.qtr_stride = QtrStride;
    cur_width      = 128;
    cur_height     = 32;
    cfg.width      = 12'd128;
    cfg.height     = 12'd32;
    next_number    = 0;

    // resets released apart
    #50000;
    rst_core_raw_n = 1'b1;
    #13000;
    rst_in_raw_n = 1'b1;
    core_cycles(50);
    set_enable(1'b1);

    // clean frames
    $display("-- clean frames 128x32");
    repeat (4) rec = send(128, 32, FateListed);
    wait_quiet(400000);
    check_fates("clean");

    // early start of frame, known only when the next frame starts
    $display("-- early start of frame");
    rec = send(128, 32, FateDiscard, ErrTruncate, 10);
    expect_event(FRC_EV_IN_DROP_FORMAT, 1);
    rec = send(128, 32, FateListed);
    rec = send(128, 32, FateListed);
    wait_quiet(400000);
    check_fates("early start");

    $display("-- start of frame on the second beat");
    rec = send(128, 32, FateDiscard, ErrTruncate, 0);
    expect_event(FRC_EV_IN_DROP_FORMAT, 1);
    rec = send(128, 32, FateListed);
    wait_quiet(400000);
    check_fates("start of frame on the second beat");

    $display("-- TLAST on the start of frame");
    rec = send(128, 32, FateDiscard, ErrFirstLast);
    expect_event(FRC_EV_IN_DROP_FORMAT, 1);
    wait_quiet(400000);
    check_fates("TLAST on the start of frame");
    rec = send(128, 32, FateListed);
    wait_quiet(400000);
    check_fates("after TLAST on the start of frame");

    // Line errors are discarded before any later start of frame arrives.
    $display("-- short line");
    rec = send(128, 32, FateDiscard, ErrShortLine, 5);
    expect_event(FRC_EV_IN_DROP_FORMAT, 1);
    wait_quiet(400000);
    check_fates("short line");
    rec = send(128, 32, FateListed);
    wait_quiet(400000);
    check_fates("after short line");

    $display("-- long line");
    rec = send(128, 32, FateDiscard, ErrLongLine, 20);
    expect_event(FRC_EV_IN_DROP_FORMAT, 1);
    wait_quiet(400000);
    check_fates("long line");
    rec = send(128, 32, FateListed);
    wait_quiet(400000);
    check_fates("after long line");

    $display("-- missing TLAST on the last line");
    rec = send(128, 32, FateDiscard, ErrLongLine, 31);
    expect_event(FRC_EV_IN_DROP_FORMAT, 1);
    wait_quiet(400000);
    check_fates("missing TLAST");
    rec = send(128, 32, FateListed);
    wait_quiet(400000);
    check_fates("after missing TLAST");

    // extra lines
    $display("-- extra lines");
    rec = send(128, 32, FateListed, ErrNone, 0, 64 + 5);
    expect_event(FRC_EV_IN_EXTRA_LINES, 64 + 5);
    rec = send(128, 32, FateListed);
    wait_quiet(400000);
    check_fates("extra lines");

    // no free buffer
    $display("-- no free buffer");
    hold_listed = 1'b1;
    repeat (NumBufs) rec = send(128, 32, FateListed);
    repeat (2) rec = send(128, 32, FateNone, ErrNone, 0, 0, 3000);
    expect_event(FRC_EV_IN_DROP_NOBUF, 2);
    wait_quiet(400000);
    hold_listed = 1'b0;
    @(posedge clk_core);
    foreach (buf_state[b]) buf_state[b] = BufFree;
    rec = send(128, 32, FateListed);
    rec = send(128, 32, FateListed);
    wait_quiet(400000);
    check_fates("no free buffer");

    // Hand-offs are refused, so four frames wait and the fifth finds no slot.
    $display("-- four frames in flight");
    src_ready_pct    = 0;
    handoffs_at_mark = handoffs;
    repeat (4) rec = send(128, 32, FateListed);
    rec = send(128, 32, FateNone);
    expect_event(FRC_EV_IN_DROP_OVERFLOW, 1);
    wait_stream();
    core_cycles(3000);
    check(handoffs_at_mark == handoffs, "no hand-off while the sequencer refuses");
    src_ready_pct = 80;
    rec = send(128, 32, FateListed);
    rec = send(128, 32, FateListed);
    wait_quiet(400000);
    check_fates("four frames in flight");

    // A frame of another height that finds no slot must leave the shape of
    // the waiting frames alone, or the last of them loses its difference.
    $display("-- size change, four frames in flight");
    src_ready_pct = 0;
    repeat (4) rec = send(128, 32, FateListed);
    wait_stream();
    set_picture(128, 16);
    rec = send(128, 16, FateNone);
    expect_event(FRC_EV_IN_DROP_OVERFLOW, 1);
    wait_stream();
    core_cycles(3000);
    src_ready_pct = 80;
    wait_quiet(400000);
    check_fates("size change, four frames in flight");
    set_picture(128, 32);
    rec = send(128, 32, FateListed);
    rec = send(128, 32, FateListed);
    wait_quiet(400000);
    check_fates("after size change, four frames in flight");

    // A stopped port fills the quarter line buffer first.
    $display("-- overflow, port stopped");
    stall = 1'b1;
    rec   = send(128, 32, FateDiscard);
    expect_event(FRC_EV_IN_DROP_OVERFLOW, 1);
    wait_stream();
    stall = 1'b0;
    rec   = send(128, 32, FateListed);
    rec   = send(128, 32, FateListed);
    wait_quiet(400000);
    check_fates("overflow, port stopped");

    // The tile writer is held while the quarter lines flow, so the band
    // buffer fills. This is the only case that reaches inside the unit.
    $display("-- overflow, tile writer held");
    quarter_lines_seen = 0;
    #(CoreHalfPs);
    force u_dut.band_job_ready = 1'b0;
    rec = send(128, 32, FateDiscard);
    expect_event(FRC_EV_IN_DROP_OVERFLOW, 1);
    wait_stream();
    core_cycles(2000);
    #(CoreHalfPs);
    release u_dut.band_job_ready;
    wait_quiet(400000);
    check(quarter_lines_seen >= 6, "quarter lines written while the band buffer overflowed");
    rec = send(128, 32, FateListed);
    rec = send(128, 32, FateListed);
    wait_quiet(400000);
    check_fates("overflow, tile writer held");

    // write response error
    $display("-- write response error");
    inject_in = 5;
    rec = send(128, 32, FateDiscard);
    expect_event(FRC_EV_IN_DROP_WRESP, 1);
    rec = send(128, 32, FateListed, ErrNone, 0, 0, 3000);
    rec = send(128, 32, FateListed);
    wait_quiet(400000);
    check_fates("write response error");

    // A frame taken while enabled is finished after the enable clears, and
    // later frames are neither taken nor numbered.
    $display("-- disabled");
    rec = send(128, 32, FateListed);
    while (beat_queue.size() > 128 * 32 / 4 / 2) @(posedge clk_in);
    set_enable(1'b0);
    repeat (2) rec = send(128, 32, FateNone);
    wait_stream();
    set_enable(1'b1);
    rec = send(128, 32, FateListed);
    rec = send(128, 32, FateListed);
    wait_quiet(400000);
    check_fates("disabled");

    // STOP lets the frame being taken finish and be written, takes no later
    // frame, and idle_o rises once the taken frame has its responses.
    $display("-- stop");
    rec = send(128, 32, FateListed);
    while (beat_queue.size() > 128 * 32 / 4 / 2) @(posedge clk_in);
    check(!idle, "idle_o low while a frame is captured");
    cfg.stop = 1'b1;
    core_cycles(100);
    enabled = 1'b0;
    repeat (2) rec = send(128, 32, FateNone);
    enabled = 1'b1;
    stop_waited = 0;
    while (!idle && stop_waited < 400000) begin
      @(posedge clk_core);
      stop_waited++;
    end
    check(idle, "idle_o rose while stopped");
    stop_busy = 0;
    while (beat_queue.size() > 0 || tvalid || gap_left > 0) begin
      @(posedge clk_core);
      stop_busy += int'(!idle || wr_req_valid || wr_data_valid);
    end
    check(stop_busy == 0, "capture wrote or left idle while stopped with frames on the input");
    cfg.stop = 1'b0;
    core_cycles(100);
    repeat (24) begin
      #($urandom_range(0, 2 * in_half_ps));
      cfg.stop = 1'b1;
      core_cycles(80);
      cfg.stop = 1'b0;
      core_cycles(80);
    end
    check(stop_arrivals >= 25, $sformatf("STOP latency measured %0d times", stop_arrivals));
    rec = send(128, 32, FateListed);
    rec = send(128, 32, FateListed);
    wait_quiet(400000);
    check_fates("stop");

    // input reset in mid-frame, discarded with no later start of frame
    $display("-- input reset");
    rec = send(128, 32, FateDiscard);
    expect_event(FRC_EV_IN_DROP_FORMAT, 1);
    while (beat_queue.size() > 128 * 32 / 4 / 2) @(posedge clk_in);
    rst_in_raw_n = 1'b0;
    flush = 1'b1;
    while (flush) @(posedge clk_in);
    repeat (5) @(posedge clk_in);
    rst_in_raw_n = 1'b1;
    wait_quiet(400000);
    check_fates("input reset");

    // again, with a start of frame waiting for the first cycle of TREADY
    $display("-- input reset, start of frame at once");
    rec = send(128, 32, FateDiscard);
    expect_event(FRC_EV_IN_DROP_FORMAT, 1);
    while (beat_queue.size() > 128 * 32 / 4 / 3) @(posedge clk_in);
    rst_in_raw_n = 1'b0;
    flush = 1'b1;
    while (flush) @(posedge clk_in);
    rec = send(128, 32, FateListed);
    expect_first_ready = 1'b1;
    repeat (5) @(posedge clk_in);
    #1000;
    rst_in_raw_n = 1'b1;
    rec = send(128, 32, FateListed);
    wait_quiet(400000);
    check(!expect_first_ready, "start of frame after the input reset was taken");
    check_fates("input reset, start of frame at once");

    // core reset in mid-frame
    $display("-- core reset");
    rec = send(128, 32, FateNone);
    while (beat_queue.size() > 128 * 32 / 4 / 2) @(posedge clk_in);
    rst_core_raw_n = 1'b0;
    cfg.enable     = 1'b0;
    fork
      begin
        @(posedge clk_core);
        reset_core_models();
        frames.delete();
      end
      // The setup crossing takes the core reset into clk_in on its third edge.
      begin
        repeat (3) @(posedge clk_in);
        #1;
        check(!tready, "TREADY high after the third clk_in edge of a core reset");
      end
    join
    flush = 1'b1;
    while (flush) @(posedge clk_in);
    rec = send(128, 32, FateListed);
    expect_first_ready = 1'b1;
    core_cycles(20);
    cfg.enable     = 1'b1;
    rst_core_raw_n = 1'b1;
    rec            = send(128, 32, FateListed);
    wait_quiet(400000);
    check(!expect_first_ready, "start of frame after the core reset was taken");
    check(rec.number == 1, "numbering restarts after a core reset");
    check_fates("core reset");

    // The core clock is slowed below clk_in, so the capture FIFO fills.
    $display("-- capture FIFO overflow");
    core_half_ps = 4 * in_half_ps;
    dense        = 1'b1;
    rec          = send(128, 32, FateDiscard);
    expect_event(FRC_EV_IN_DROP_OVERFLOW, 1);
    wait_stream();
    core_half_ps = CoreHalfPs;
    dense        = dense_run;
    wait_quiet(400000);
    check_fates("capture FIFO overflow");
    rec = send(128, 32, FateListed);
    rec = send(128, 32, FateListed);
    wait_quiet(400000);
    check_fates("after capture FIFO overflow");

    // wider pictures
    $display("-- 448x16");
    set_picture(448, 16);
    repeat (3) rec = send(448, 16, FateListed);
    wait_quiet(400000);
    check_fates("448x16");

    // Eight bands per frame, so the band buffer turns over while the tiles
    // of the band before are still in flight.
    $display("-- 3840x64");
    set_picture(3840, 64);
    repeat (2) rec = send(3840, 64, FateListed, ErrNone, 0, 0, 2000);
    wait_quiet(4000000);
    check_fates("3840x64");

    // a size change needs a quiet input, then a clean frame
    $display("-- back to 128x32");
    set_picture(128, 32);
    repeat (2) rec = send(128, 32, FateListed);
    wait_quiet(400000);
    check_fates("128x32 again");

    check(sof_idle_checks > 10, $sformatf("idle_o latency measured %0d times", sof_idle_checks));
    $display("STOP to the input domain at most %0d ps, start of frame to idle_o low at most %0d ps",
             stop_worst, sof_idle_worst);
    check(!ready_fault, "TREADY low only in reset");
    check(!other_events, "capture drives only its own events");
    $display("stamp offset %0d to %0d ps", stamp_min, stamp_max);
    check(stamp_max - stamp_min <= longint'(CorePs), "stamp offset constant to one core cycle");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "capture unit test failed");
    $finish;
  end

  // Watchdog
  initial begin
    #(64'd4_000_000_000);
    $display("FAIL: watchdog");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

endmodule
