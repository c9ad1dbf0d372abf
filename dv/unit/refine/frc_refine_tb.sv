// ============================================================================
// frc_refine_tb.sv : refinement unit testbench
// ============================================================================

`include "frc_assert.svh"

module frc_refine_tb;

  import frc_pkg::*;
  import frc_reg_pkg::*;

  localparam int MaxPix = 3840 * 64;
  localparam int MaxBlk = 480 * 8;
  localparam int MaxTiles = 120 * 8;
  localparam int MaxSeq = 8;
  localparam int HitLatency = 6;
  localparam int TilePinsPerLine = 7;
  localparam int Ways = 4;
  localparam int CvecLimit = 8;
  localparam int BufA = 1;
  localparam int BufB = 2;

  // ==========================================================================
  // Clock and reset
  // ==========================================================================
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // ==========================================================================
  // Case
  // ==========================================================================
  string               case_dir;
  int                  width = 64;
  int                  height = 16;
  int                  k = 8;
  int                  search_x = 128;
  int                  search_y = 64;
  int                  k_weight = 0;
  int                  center = 0;
  int                  ready_pct = 100;
  int                  stall_pct = 0;
  int                  cvec_lat_max = 8;
  int                  hit_latency = HitLatency;
  int                  tile_extra_max = 0;
  int                  miss_latency = 0;
  int                  cache_tiles = 0;
  int                  max_cycles = 2000000;
  int                  max_idle = 50000;
  int                  paper = 0;
  int                  seq_kind                 [MaxSeq];
  int                  seq_arg                  [MaxSeq];
  int                  seq_count = 0;
  bit                  err_tile                 [     2] [MaxTiles];
  logic  [PixBits-1:0] img_a                    [MaxPix];
  logic  [PixBits-1:0] img_b                    [MaxPix];
  logic  [       15:0] field                    [MaxBlk];
  int                  failures = 0;
  int                  dump;

  // Sequence kinds
  localparam int SeqFull = 0;
  localparam int SeqCopy = 1;
  localparam int SeqAbort = 2;
  localparam int SeqReset = 3;
  localparam int SeqStill = 4;

  function automatic void fail(string msg);
    failures++;
    if (failures < 20) $display("FAIL %0d: %s", cycle, msg);
  endfunction

  task automatic read_case();
    int    fd;
    int    n;
    int    value;
    int    side;
    int    tx;
    int    ty;
    string key;

    fd = $fopen({case_dir, "/case.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/case.txt", case_dir);
    while (!$feof(
        fd
    )) begin
      n = $fscanf(fd, "%s", key);
      if (n != 1) break;
      if (key == "err") begin
        n = $fscanf(fd, "%d %d %d", side, tx, ty);
        err_tile[side][ty*120+tx] = 1'b1;
      end else if (key == "rate_target") begin
        // read by the checker only
        n = $fscanf(fd, "%s", key);
      end else if (key == "seq") begin
        n = $fscanf(fd, "%d %d", seq_kind[seq_count], seq_arg[seq_count]);
        seq_count++;
      end else begin
        n = $fscanf(fd, "%d", value);
        if (n != 1) $fatal(1, "bad value for %s", key);
        case (key)
          "width":          width = value;
          "height":         height = value;
          "k":              k = value;
          "search_x":       search_x = value;
          "search_y":       search_y = value;
          "k_weight":       k_weight = value;
          "center":         center = value;
          "ready_pct":      ready_pct = value;
          "stall_pct":      stall_pct = value;
          "cvec_lat_max":   cvec_lat_max = value;
          "hit_latency":    hit_latency = value;
          "tile_extra_max": tile_extra_max = value;
          "miss_latency":   miss_latency = value;
          "cache_tiles":    cache_tiles = value;
          "max_cycles":     max_cycles = value;
          "max_idle":       max_idle = value;
          "paper":          paper = value;
          default:          $fatal(1, "unknown key %s", key);
        endcase
      end
    end
    $fclose(fd);
    $readmemh({case_dir, "/ya.hex"}, img_a, 0, width * height - 1);
    $readmemh({case_dir, "/yb.hex"}, img_b, 0, width * height - 1);
    $readmemh({case_dir, "/field.hex"}, field, 0, (width / 8) * (height / 8) - 1);
  endtask

  // ==========================================================================
  // Device under test
  // ==========================================================================
  frc_cfg_t              cfg;
  logic                  frame_start = 1'b0;
  frc_desc_t             desc;
  logic                  cvec_req_valid;
  frc_tile_row_t         cvec_req_row;
  frc_block_col_t        cvec_req_col;
  logic                  cvec_rsp_valid = 1'b0;
  frc_cvec_t             cvec_rsp = '0;
  logic            [1:0] tile_req_valid;
  logic            [1:0] tile_req_ready = '0;
  frc_tile_req_t   [1:0] tile_req;
  logic            [1:0] tile_rsp_valid = '0;
  frc_tile_rsp_t   [1:0] tile_rsp = '0;
  logic                  out_valid;
  logic                  out_ready = 1'b0;
  frc_refine_out_t       out;
  frc_events_t           events;
  logic                  refine_busy;

  frc_refine dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .frame_start_i   (frame_start),
      .desc_i          (desc),
      .cvec_req_valid_o(cvec_req_valid),
      .cvec_req_row_o  (cvec_req_row),
      .cvec_req_col_o  (cvec_req_col),
      .cvec_rsp_valid_i(cvec_rsp_valid),
      .cvec_rsp_i      (cvec_rsp),
      .tile_req_valid_o(tile_req_valid),
      .tile_req_ready_i(tile_req_ready),
      .tile_req_o      (tile_req),
      .tile_rsp_valid_i(tile_rsp_valid),
      .tile_rsp_i      (tile_rsp),
      .out_valid_o     (out_valid),
      .out_ready_i     (out_ready),
      .out_o           (out),
      .events_o        (events),
      .refine_busy_o   (refine_busy)
  );

  // ==========================================================================
  // Coarse-vector responder
  // ==========================================================================
  // Answers in request order after a random latency, one a cycle.
  typedef struct {
    longint due;
    int     row;
    int     col;
  } cvec_pend_t;

  cvec_pend_t cvec_queue        [$];
  longint     cvec_last_due = 0;
  int         cvec_count = 0;

  always @(posedge clk) begin
    cvec_rsp_valid <= 1'b0;
    if (!rst_n) begin
      cvec_queue.delete();
    end else begin
      if (cvec_req_valid) begin
        cvec_pend_t pend;
        longint due;
        due = cycle + 1 + longint'($urandom_range(cvec_lat_max, 0));
        if (due <= cvec_last_due) due = cvec_last_due + 1;
        cvec_last_due = due;
        cvec_count++;
        pend.due = due;
        pend.row = int'(cvec_req_row);
        pend.col = int'(cvec_req_col);
        if (pend.row >= height / 8 || pend.col >= width / 8)
          fail("coarse vector request outside the grid");
        cvec_queue.push_back(pend);
        if (cvec_queue.size() > CvecLimit) fail("more than 8 coarse-vector requests outstanding");
      end
      if (cvec_queue.size() > 0 && cvec_queue[0].due <= cycle) begin
        cvec_pend_t pend;
        pend = cvec_queue.pop_front();
        cvec_rsp_valid <= 1'b1;
        cvec_rsp       <= frc_cvec_t'(field[pend.row*(width/8)+pend.col]);
      end
    end
  end

  // ==========================================================================
  // Cache tile ports
  // ==========================================================================
  // Every accepted request is answered after hit_latency cycles plus a random
  // extra, one answer a cycle per port, the earliest due first. With
  // miss_latency set, a port also models its share of the cache: a touch of
  // a tile that it does not hold allocates a line, evicting the least
  // recently touched line without pins once cache_tiles lines are held, and
  // is answered miss_latency cycles later. Touches of a line being filled
  // wait for it. Without miss_latency every touch hits.
  typedef struct {
    longint        accepted;
    longint        due;
    frc_tile_req_t req;
  } tile_pend_t;

  typedef struct {
    longint ready;
    longint used;
    int     way;
    int     pins;
  } line_t;

  tile_pend_t    tile_queue           [2]           [       $];
  bit            tag_busy             [2]           [TileTags];
  line_t         lines                [2]           [int];
  int            pins                 [2] = '{0, 0};
  int            next_way             [2] = '{0, 0};
  longint        tile_count           [2] = '{0, 0};
  bit            tile_held            [2] = '{0, 0};
  frc_tile_req_t tile_held_req        [2];

  // Per frame measurement
  longint        tile_requests        [2] = '{0, 0};
  longint        tile_takes           [2] = '{0, 0};
  longint        tile_misses          [2] = '{0, 0};
  longint        tile_stalls          [2] = '{0, 0};
  longint        tile_answers         [2] = '{0, 0};
  longint        tile_latency         [2] = '{0, 0};
  int            tile_peak            [2] = '{0, 0};
  int            pin_peak             [2] = '{0, 0};
  longint        wait_events = 0;

  bit            held_at_start = 1'b0;
  int            out_row = 0;

  function automatic int tile_key(frc_tile_req_t req);
    return int'(req.tile.row) * 1024 + int'(req.tile.col);
  endfunction

  function automatic frc_tile_rsp_t answer(int side, frc_tile_req_t req);
    frc_tile_rsp_t rsp;
    int            x0;
    int            y0;
    x0      = TileWidth * int'(req.tile.col);
    y0      = TileHeight * int'(req.tile.row);
    rsp     = '0;
    rsp.tag = req.tag;
    rsp.op  = req.op;
    rsp.err = err_tile[side][int'(req.tile.row)*120+int'(req.tile.col)];
    if (req.op == TileTouch) begin
      rsp.way = frc_tile_way_t'(lines[side][tile_key(req)].way);
    end else begin
      for (int r = 0; r < TileHeight; r++) begin
        for (int c = 0; c < TileWidth; c++) begin
          rsp.luma[r][c] = side == 0 ? img_a[(y0+r)*width+x0+c] : img_b[(y0+r)*width+x0+c];
        end
      end
    end
    return rsp;
  endfunction

  // Lookup of a touch or read, returning the cycle from which it can be
  // answered. A touch pins the line.
  function automatic longint touch_line(int side, frc_tile_req_t req, bit pin);
    int     key;
    int     victim;
    longint oldest;
    key = tile_key(req);
    if (!lines[side].exists(key)) begin
      if (miss_latency > 0 && cache_tiles > 0 && lines[side].num() >= cache_tiles) begin
        victim = -1;
        oldest = 0;
        foreach (lines[side][other]) begin
          if (lines[side][other].pins == 0 && lines[side][other].ready <= cycle
              && (victim < 0 || lines[side][other].used < oldest)) begin
            victim = other;
            oldest = lines[side][other].used;
          end
        end
        if (victim < 0) fail($sformatf("port %0d has no line without a pin", side));
        else lines[side].delete(victim);
      end
      lines[side][key].ready = miss_latency > 0 ? cycle + miss_latency : cycle;
      lines[side][key].way   = next_way[side];
      lines[side][key].pins  = 0;
      next_way[side]         = (next_way[side] + 1) % Ways;
      if (miss_latency > 0) tile_misses[side]++;
    end
    lines[side][key].used = cycle;
    if (pin) lines[side][key].pins++;
    if (lines[side][key].pins > TilePinsPerLine)
      fail($sformatf(
           "port %0d holds %0d pins on tile (%0d, %0d)",
           side,
           lines[side][key].pins,
           req.tile.col,
           req.tile.row
           ));
    return lines[side][key].ready;
  endfunction

  // A frame start drops every pin and every touch not yet answered.
  task automatic drop_pins(int side);
    foreach (lines[side][key]) lines[side][key].pins = 0;
    pins[side] = 0;
    for (int i = tile_queue[side].size() - 1; i >= 0; i--) begin
      if (tile_queue[side][i].req.op == TileTouch) begin
        tag_busy[side][tile_queue[side][i].req.tag] = 1'b0;
        tile_queue[side].delete(i);
      end
    end
  endtask

  for (genvar side = 0; side < 2; side++) begin : gen_cache
    always @(posedge clk) begin
      tile_rsp_valid[side] <= 1'b0;
      if (!rst_n) begin
        tile_queue[side].delete();
        lines[side].delete();
        pins[side] = 0;
        for (int t = 0; t < TileTags; t++) tag_busy[side][t] = 1'b0;
        tile_held[side] = 1'b0;
        tile_req_ready[side] <= 1'b0;
      end else begin
        // Held request. After a frame start a held touch may be withdrawn
        // and a held take may become a read of the same tag and tile.
        if (tile_held[side] && !(tile_req_valid[side] && tile_req[side] == tile_held_req[side])) begin
          frc_tile_req_t as_read;
          as_read    = tile_held_req[side];
          as_read.op = TileRead;
          if (!(held_at_start && (tile_held_req[side].op == TileTouch && !tile_req_valid[side]
                || tile_held_req[side].op == TileTake && tile_req_valid[side]
                && tile_req[side].op == TileRead && tile_req[side].tag == as_read.tag
                && tile_req[side].tile == as_read.tile)))
            fail($sformatf("tile request of port %0d dropped or changed before ready", side));
        end
        tile_held[side]     = tile_req_valid[side] && !tile_req_ready[side];
        tile_held_req[side] = tile_req[side];
        if (tile_held[side]) tile_stalls[side]++;

        // Accept
        if (tile_req_valid[side] && tile_req_ready[side]) begin
          tile_pend_t    pend;
          frc_tile_req_t req;
          longint        ready;
          req = tile_req[side];
          if (int'(req.tile.buf_idx) != (side == 0 ? BufA : BufB))
            fail($sformatf("tile request of port %0d for buffer %0d", side, req.tile.buf_idx));
          if (int'(req.tile.col) >= width / TileWidth || int'(req.tile.row) >= height / TileHeight)
            fail($sformatf(
                 "port %0d tile (%0d, %0d) outside the picture", side, req.tile.col, req.tile.row));
          if (tag_busy[side][req.tag])
            fail($sformatf("tag %0d of port %0d reused while unanswered", req.tag, side));
          ready         = cycle;
          pend.accepted = cycle;
          pend.req      = req;
          case (req.op)
            TileTouch: begin
              // A touch serves a block row at or after the one leaving the
              // unit, and its reach spans at most 9 tile rows either way.
              if (int'(req.rank) < out_row || int'(req.rank) > out_row + 4
                  || int'(req.rank) >= height / 8
                  || int'(req.tile.row) > int'(req.rank) + 10
                  || int'(req.tile.row) < int'(req.rank) - 10)
                fail($sformatf(
                     "touch of port %0d for tile row %0d with rank %0d, output at row %0d",
                     side,
                     req.tile.row,
                     req.rank,
                     out_row
                     ));
              if (!frame_start) begin
                ready = touch_line(side, req, 1'b1);
                pins[side]++;
                if (pins[side] > pin_peak[side]) pin_peak[side] = pins[side];
                if (pins[side] > TilePinCredit)
                  fail($sformatf("port %0d holds %0d pins", side, pins[side]));
              end
              tile_requests[side]++;
            end
            TileTake: begin
              int key;
              key = tile_key(req);
              if (frame_start) begin
                // the pins are dropped in this cycle anyway
              end else if (!lines[side].exists(key) || lines[side][key].pins == 0)
                fail($sformatf(
                     "take of port %0d for tile (%0d, %0d) without a pin",
                     side,
                     req.tile.col,
                     req.tile.row
                     ));
              else if (int'(req.way) != lines[side][key].way)
                fail($sformatf(
                     "take of port %0d names way %0d, line is in way %0d",
                     side,
                     req.way,
                     lines[side][key].way
                     ));
              else begin
                lines[side][key].pins--;
                pins[side]--;
              end
              tile_takes[side]++;
            end
            TileRead: begin
              if (miss_latency > 0) ready = touch_line(side, req, 1'b0);
              tile_requests[side]++;
            end
            default: fail($sformatf("request of port %0d with op %0d", side, req.op));
          endcase
          pend.due = (ready > cycle + hit_latency - 1 ? ready : cycle + hit_latency - 1)
                     + longint'($urandom_range(tile_extra_max, 0));
          // A touch taken in the cycle of a frame start is dropped with it.
          if (!(req.op == TileTouch && frame_start)) begin
            tag_busy[side][req.tag] = 1'b1;
            tile_queue[side].push_back(pend);
          end
          if (tile_queue[side].size() > tile_peak[side]) tile_peak[side] = tile_queue[side].size();
          tile_count[side]++;
        end
        if (frame_start) drop_pins(side);

        // Answer
        begin
          int pick;
          pick = -1;
          for (int i = 0; i < tile_queue[side].size(); i++) begin
            if (tile_queue[side][i].due <= cycle &&
                (pick < 0 || tile_queue[side][i].due < tile_queue[side][pick].due))
              pick = i;
          end
          if (pick >= 0) begin
            tile_pend_t pend;
            pend = tile_queue[side][pick];
            tile_queue[side].delete(pick);
            tag_busy[side][pend.req.tag] = 1'b0;
            tile_rsp_valid[side] <= 1'b1;
            tile_rsp[side]       <= answer(side, pend.req);
            tile_answers[side]++;
            tile_latency[side] += cycle + 1 - pend.accepted;
          end
        end

        tile_req_ready[side] <= $urandom_range(99, 0) >= stall_pct;
      end
    end
  end

  always @(posedge clk) held_at_start <= frame_start;

  // ==========================================================================
  // Output sink and contract checks
  // ==========================================================================
  longint frame_begin = 0;
  int     frame_idx = -1;
  int     frame_kind = SeqFull;
  int     group_y = -1;
  int     group_cols = 0;
  bit     seen_col             [3840];
  longint words = 0;
  longint first_out = 0;
  longint last_out = 0;
  int     err_events = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      out_ready <= $urandom_range(99, 0) < ready_pct;
      for (int ev = 0; ev < NumEvents; ev++) begin
        if (ev != FRC_EV_REFINE_RRESP_ERR && ev != FRC_EV_REFINE_WAIT && events[ev] != '0)
          fail($sformatf("event %0d is not one of the refinement", ev));
      end
      if (int'(events[FRC_EV_REFINE_WAIT]) > 1) fail("REFINE_WAIT stepped by more than one");
      err_events += int'(events[FRC_EV_REFINE_RRESP_ERR]);
      wait_events += longint'(events[FRC_EV_REFINE_WAIT]);
      if (frame_start && out_valid) fail("output valid in the cycle of a frame start");
      if (out_valid && out_ready) begin
        int x;
        int y;
        string line;
        x = int'(out.x);
        y = int'(out.y);
        if (frame_kind == SeqCopy || frame_kind == SeqStill)
          fail("output in a frame that is not interpolated");
        if (y % 4 != 0 || y + 4 > height || x >= width)
          fail($sformatf("output outside the picture (%0d, %0d)", x, y));
        if (y != group_y) begin
          if (group_y >= 0 && group_cols != width)
            fail($sformatf("group %0d left with %0d columns", group_y, group_cols));
          if (y < group_y) fail("groups out of order");
          group_y    = y;
          group_cols = 0;
          out_row    = y / 8;
          for (int c = 0; c < 3840; c++) seen_col[c] = 1'b0;
        end
        if (x < width) begin
          if (seen_col[x]) fail($sformatf("column %0d of group %0d twice", x, y));
          seen_col[x] = 1'b1;
        end
        group_cols++;
        if (words == 0) first_out = cycle;
        last_out = cycle;
        words++;
        line = $sformatf("P %0d %0d %0d", frame_idx, x, y);
        for (int lane = 0; lane < RefineLanes; lane++) begin
          frc_rvec_t pix;
          int        vx;
          int        vy;
          pix  = out.pix[lane];
          vx   = int'(pix.vec.x);
          vy   = int'(pix.vec.y);
          line = {line, $sformatf(" %0d %0d %0d %0d", vx, vy, pix.bme, pix.reliable)};
        end
        $fdisplay(dump, "%s", line);
      end
    end else begin
      out_ready <= 1'b0;
    end
  end

  // Busy covers every output of a refined frame but its last group, and
  // falls within three cycles of the start of any other frame.
  always @(posedge clk) begin
    if (rst_n && frame_idx >= 0) begin
      if (out_valid && int'(out.y) + 4 < height && !refine_busy)
        fail($sformatf("output at line %0d while refine_busy_o is low", out.y));
      if ((frame_kind == SeqCopy || frame_kind == SeqStill) && cycle > frame_begin + 3 && refine_busy)
        fail("refine_busy_o high in a frame that is not interpolated");
    end
  end

  `FRC_ASSERT_CLK(OutStable, out_valid && !out_ready |=> out_valid && $stable(out) || frame_start,
                  clk, rst_n)

  // ==========================================================================
  // Sequence
  // ==========================================================================
  // Frame bookkeeping changes on the falling edge, so the sink and the port
  // models, which sample on the rising edge, see it without a race.
  task automatic start_frame(int kind);
    @(negedge clk);
    if (frame_idx >= 0) $fdisplay(dump, "E %0d %0d", frame_idx, err_events);
    frame_idx++;
    frame_kind  = kind;
    group_y     = -1;
    group_cols  = 0;
    out_row     = 0;
    words       = 0;
    err_events  = 0;
    wait_events = 0;
    for (int side = 0; side < 2; side++) begin
      tile_requests[side] = 0;
      tile_takes[side]    = 0;
      tile_misses[side]   = 0;
      pin_peak[side]      = 0;
      tile_stalls[side]   = 0;
      tile_answers[side]  = 0;
      tile_latency[side]  = 0;
      tile_peak[side]     = 0;
    end
    frame_begin = cycle;
    frame_start = 1'b1;
    $fdisplay(dump, "F %0d %0d", frame_idx, kind);

    @(negedge clk);
    frame_start = 1'b0;
    desc        = '0;
    desc.has_a  = 1'b1;
    desc.has_b  = 1'b1;
    desc.copy   = kind == SeqCopy;
    desc.k      = kind == SeqStill ? '0 : frc_phase_t'(k);
    desc.buf_a  = frc_buf_t'(BufA);
    desc.buf_b  = frc_buf_t'(BufB);
  endtask

  task automatic run_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic run_full();
    longint limit;
    longint last_words;
    longint last_step;

    // A frame that stops delivering is a hang, judged on cycles without a
    // word rather than on the whole frame's budget.
    limit      = cycle + longint'(max_cycles);
    last_words = words;
    last_step  = cycle;
    while (words < longint'(width / 4 * height) && cycle < limit
           && cycle - last_step < longint'(max_idle)) begin
      @(posedge clk);
      if (words != last_words) begin
        last_words = words;
        last_step  = cycle;
      end
    end
    run_cycles(4);
    if (refine_busy) fail($sformatf("refine_busy_o still high after frame %0d", frame_idx));
    if (words != longint'(width / 4 * height)) begin
      fail($sformatf("frame %0d delivered %0d of %0d words", frame_idx, words, width / 4 * height));
    end else begin
      $fdisplay(
          dump, "R %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
          frame_idx, last_out - frame_begin + 1, first_out - frame_begin, tile_requests[0],
          tile_requests[1], tile_stalls[0], tile_stalls[1], tile_answers[0], tile_answers[1],
          tile_latency[0], tile_latency[1], wait_events, tile_peak[0], tile_peak[1], tile_takes[0],
          tile_takes[1], tile_misses[0], tile_misses[1], pin_peak[0], pin_peak[1]);
    end
  endtask

  initial begin
    if (!$value$plusargs("CASE=%s", case_dir)) $fatal(1, "no +CASE");
    read_case();
    dump                     = $fopen({case_dir, "/out.txt"}, "w");

    cfg                      = '0;
    cfg.enable               = 1'b1;
    cfg.width                = frc_coord_t'(width);
    cfg.height               = frc_coord_t'(height);
    cfg.search.x             = 8'(search_x);
    cfg.search.y             = 7'(search_y);
    cfg.refine.k             = 7'(k_weight);
    cfg.refine.center_coarse = center[0];
    desc                     = '0;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    for (int s = 0; s < seq_count; s++) begin
      case (seq_kind[s])
        SeqFull: begin
          start_frame(SeqFull);
          run_full();
        end
        SeqCopy, SeqStill: begin
          longint tile_before;
          int     cvec_before;
          start_frame(seq_kind[s]);
          tile_before = tile_count[0] + tile_count[1];
          cvec_before = cvec_count;
          run_cycles(seq_arg[s]);
          // A request held on a port across the frame start may still be taken.
          if (tile_count[0] + tile_count[1] - tile_before > 2 || cvec_count != cvec_before)
            fail("requests in a frame that is not interpolated");
        end
        SeqAbort: begin
          start_frame(SeqAbort);
          run_cycles(seq_arg[s]);
        end
        SeqReset: begin
          start_frame(SeqAbort);
          run_cycles(seq_arg[s]);
          rst_n <= 1'b0;
          run_cycles(3);
          rst_n <= 1'b1;
          run_cycles(3);
        end
        default: $fatal(1, "bad sequence kind");
      endcase
    end
    $fdisplay(dump, "E %0d %0d", frame_idx, err_events);
    $fclose(dump);
    $display("testbench: %0d failures", failures);
    $display("%0d passed, %0d failed", failures == 0 ? 1 : 0, failures == 0 ? 0 : 1);
    $finish;
  end

endmodule
