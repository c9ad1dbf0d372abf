// ============================================================================
// frc_refine_fill_tb.sv : window fill checks against the picture
// ============================================================================

module frc_refine_fill_tb;

  import frc_pkg::*;
  import frc_refine_pkg::*;

  localparam int Buffers = 4;
  localparam int Reach = RefineReach;

  // ==========================================================================
  // Settings
  // ==========================================================================
  string test;
  int    width;
  int    height;
  int    phase;
  int    search_x;
  int    search_y;
  int    side;
  int    field_kind;
  int    frames;
  int    lat_min;
  int    lat_max;
  int    ready_pct;
  int    search_cycles;
  int    abort_pct;
  int    err_tiles;
  int    seed;

  // Coarse field kinds
  localparam int FieldPan = 0;
  localparam int FieldRandom = 1;
  localparam int FieldMixed = 2;

  // ==========================================================================
  // Device
  // ==========================================================================
  logic                                           clk;
  logic                                           rst_n;
  logic                                           flush;
  frc_buf_t                                       buf_idx;
  logic                                           step_valid;
  logic                                           step_ready;
  frc_reach_t    [RefineSegs-1:0]                 step_reach;
  logic          [  WinBanks-1:0][RefineSegs-1:0] filled;
  logic          [  WinBanks-1:0][RefineSegs-1:0] bad;
  logic          [  WinBanks-1:0]                 release_bank;
  logic                                           req_valid;
  logic                                           req_ready;
  frc_tile_req_t                                  req;
  logic                                           rsp_valid;
  frc_tile_rsp_t                                  rsp;
  frc_window_t                                    win          [RefineSegs][WinBanks];

  frc_refine_fill dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .flush_i         (flush),
      .buf_i           (buf_idx),
      .width_i         (frc_coord_t'(width)),
      .height_i        (frc_coord_t'(height)),
      .step_valid_i    (step_valid),
      .step_ready_o    (step_ready),
      .step_reach_i    (step_reach),
      .filled_o        (filled),
      .bad_o           (bad),
      .release_i       (release_bank),
      .tile_req_valid_o(req_valid),
      .tile_req_ready_i(req_ready),
      .tile_req_o      (req),
      .tile_rsp_valid_i(rsp_valid),
      .tile_rsp_i      (rsp),
      .win_o           (win)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Pictures and tile errors
  // ==========================================================================
  frc_sample_t pic     [Buffers][];
  bit          err_tile[Buffers][];

  function automatic int clamp(int value, int low, int high);
    return value < low ? low : (value > high ? high : value);
  endfunction

  function automatic frc_sample_t sample (int buffer, int x, int y);
    return pic[buffer][clamp(y, 0, height-1)*width+clamp(x, 0, width-1)];
  endfunction

  task automatic make_picture(int buffer);
    int tiles;
    tiles = (width / TileWidth) * (height / TileHeight);
    pic[buffer] = new[width * height];
    err_tile[buffer] = new[tiles];
    for (int index = 0; index < width * height; index++) begin
      pic[buffer][index] = frc_sample_t'($urandom_range(0, 1023));
    end
    for (int index = 0; index < tiles; index++) begin
      err_tile[buffer][index] = 1'b0;
    end
    for (int count = 0; count < err_tiles; count++) begin
      err_tile[buffer][$urandom_range(0, tiles-1)] = 1'b1;
    end
  endtask

  // ==========================================================================
  // Steps and reaches
  // ==========================================================================
  frc_reach_t steps[$][RefineSegs];

  function automatic int floor_k(int u);
    return (phase * u) >>> 4;
  endfunction

  // Ends of the search box of one component, both at the upper end when
  // the box is empty
  function automatic int box_hi(int c, int range);
    return c + Reach > range ? range : c + Reach;
  endfunction

  function automatic int box_lo(int c, int range);
    int lo;
    lo = c - Reach < -range ? -range : c - Reach;
    return lo > box_hi(c, range) ? box_hi(c, range) : lo;
  endfunction

  task automatic make_steps();
    int blocks;
    int cx[];
    int cy[];
    int pan_x;
    int pan_y;
    blocks = width / BlockSize;
    cx = new[blocks * (height / BlockSize)];
    cy = new[blocks * (height / BlockSize)];
    pan_x = 2 * $urandom_range(0, search_x) - search_x;
    pan_y = 2 * $urandom_range(0, search_y) - search_y;
    void'($value$plusargs("PAN_X=%d", pan_x));
    void'($value$plusargs("PAN_Y=%d", pan_y));
    pan_x = clamp(pan_x, -search_x, search_x) & ~1;
    pan_y = clamp(pan_y, -search_y, search_y) & ~1;
    for (int index = 0; index < cx.size(); index++) begin
      cx[index] = pan_x;
      cy[index] = pan_y;
      if (field_kind == FieldRandom || field_kind == FieldMixed && $urandom_range(0, 99) < 37) begin
        cx[index] = (2 * $urandom_range(0, search_x) - search_x) & ~1;
        cy[index] = (2 * $urandom_range(0, search_y) - search_y) & ~1;
        if (field_kind == FieldMixed) begin
          cx[index] = 2 * ($urandom_range(0, 17) - 10);
          cy[index] = 2 * ($urandom_range(0, 15) - 8);
        end
      end
    end

    steps.delete();
    for (int group = 0; group < height / 4; group++) begin
      for (int block = 0; block < width / 32; block++) begin
        frc_reach_t step[RefineSegs];
        for (int seg = 0; seg < RefineSegs; seg++) begin
          int bx;
          int by;
          int x0;
          int y0;
          int lo_x;
          int hi_x;
          int lo_y;
          int hi_y;
          bx   = seg * (width / 32) + block;
          by   = group / 2;
          x0   = BlockSize * bx;
          y0   = 4 * group;
          lo_x = box_lo(cx[by*blocks+bx], search_x);
          hi_x = box_hi(cx[by*blocks+bx], search_x);
          lo_y = box_lo(cy[by*blocks+bx], search_y);
          hi_y = box_hi(cy[by*blocks+bx], search_y);
          if (side == 0) begin
            step[seg].col_lo  = frc_line_t'(x0 - floor_k(hi_x) - 2);
            step[seg].col_hi  = frc_line_t'(x0 + 9 - floor_k(lo_x));
            step[seg].line_lo = frc_line_t'(y0 - floor_k(hi_y) - 1);
            step[seg].line_hi = frc_line_t'(y0 + 4 - floor_k(lo_y));
          end else begin
            step[seg].col_lo  = frc_line_t'(x0 + lo_x - floor_k(lo_x) - 2);
            step[seg].col_hi  = frc_line_t'(x0 + 9 + hi_x - floor_k(hi_x));
            step[seg].line_lo = frc_line_t'(y0 + lo_y - floor_k(lo_y) - 1);
            step[seg].line_hi = frc_line_t'(y0 + 4 + hi_y - floor_k(hi_y));
          end
        end
        steps.push_back(step);
      end
    end
  endtask

  // ==========================================================================
  // Checks
  // ==========================================================================
  int passed = 0;
  int failed = 0;

  task automatic fail(string message);
    failed++;
    if (failed <= 20) $display("FAIL %s", message);
  endtask

  function automatic bit reach_bad(int buffer, frc_reach_t reach);
    int tx_lo;
    int tx_hi;
    int ty_lo;
    int ty_hi;
    bit result;
    tx_lo  = clamp(int'(reach.col_lo), 0, width - 1) / TileWidth;
    tx_hi  = clamp(int'(reach.col_hi), 0, width - 1) / TileWidth;
    ty_lo  = clamp(int'(reach.line_lo), 0, height - 1) / TileHeight;
    ty_hi  = clamp(int'(reach.line_hi), 0, height - 1) / TileHeight;
    result = 1'b0;
    for (int ty = ty_lo; ty <= ty_hi; ty++) begin
      for (int tx = tx_lo; tx <= tx_hi; tx++) begin
        if (err_tile[buffer][ty*(width/TileWidth)+tx]) result = 1'b1;
      end
    end
    return result;
  endfunction

  // Every position of every segment's reach against the picture
  task automatic check_step(int frame, int index, int buffer, string when);
    int bank;
    int wrong;
    bank = index % 2;
    for (int seg = 0; seg < RefineSegs; seg++) begin
      frc_reach_t reach;
      reach = steps[index][seg];
      wrong = 0;
      for (int y = int'(reach.line_lo); y <= int'(reach.line_hi); y++) begin
        for (int x = int'(reach.col_lo); x <= int'(reach.col_hi); x++) begin
          frc_sample_t got;
          frc_sample_t want;
          got  = win[seg][bank][y&(WinLines-1)][x&(WinCols-1)];
          want = sample (buffer, x, y);
          if (got !== want) begin
            if (wrong == 0) begin
              fail($sformatf(
                   "frame %0d step %0d segment %0d %s: (%0d, %0d) holds %0d, picture %0d",
                   frame,
                   index,
                   seg,
                   when,
                   x,
                   y,
                   got,
                   want
                   ));
            end
            wrong++;
          end
        end
      end
      if (wrong == 0) passed++;
      if (bad[bank][seg] !== reach_bad(buffer, reach)) begin
        fail($sformatf(
             "frame %0d step %0d segment %0d %s: bad %0b, expected %0b",
             frame,
             index,
             seg,
             when,
             bad[bank][seg],
             reach_bad(
                 buffer, reach
             )
             ));
      end else begin
        passed++;
      end
    end
  endtask

  // ==========================================================================
  // Tile port
  // ==========================================================================
  // Answers leave after a random latency in any order, at most one a cycle
  // and never in the cycle of acceptance.
  typedef struct {
    frc_tile_req_t req;
    longint        due;
  } pending_t;

  pending_t pending      [       $];
  longint   cycle = 0;
  int       requests = 0;
  bit       tag_out      [TileTags];

  task automatic port_drive();
    int ready_list[$];
    rsp_valid = 1'b0;
    rsp       = '0;
    for (int index = 0; index < pending.size(); index++) begin
      if (pending[index].due <= cycle) ready_list.push_back(index);
    end
    if (ready_list.size() > 0) begin
      int pick;
      frc_tile_req_t answered;
      int buffer;
      int tx;
      int ty;
      pick      = ready_list[$urandom_range(0, ready_list.size()-1)];
      answered  = pending[pick].req;
      buffer    = int'(answered.tile.buf_idx);
      tx        = int'(answered.tile.col);
      ty        = int'(answered.tile.row);
      rsp_valid = 1'b1;
      rsp.tag   = answered.tag;
      rsp.err   = err_tile[buffer][ty*(width/TileWidth)+tx];
      for (int r = 0; r < TileHeight; r++) begin
        for (int c = 0; c < TileWidth; c++) begin
          rsp.luma[r][c] = pic[buffer][(TileHeight*ty+r)*width+TileWidth*tx+c];
        end
      end
      tag_out[answered.tag] = 1'b0;
      pending.delete(pick);
    end
    req_ready = $urandom_range(0, 99) < ready_pct;
  endtask

  task automatic port_take();
    if (req_valid && req_ready) begin
      pending_t entry;
      if (tag_out[req.tag]) fail($sformatf("tag %0d given out twice", req.tag));
      if (int'(req.tile.col) >= width / TileWidth || int'(req.tile.row) >= height / TileHeight) begin
        fail($sformatf("tile (%0d, %0d) outside the picture", req.tile.col, req.tile.row));
      end
      if (req.tile.buf_idx !== buf_idx) fail("request for another buffer");
      tag_out[req.tag] = 1'b1;
      entry.req = req;
      entry.due = cycle + 1 + longint'($urandom_range(lat_min, lat_max));
      pending.push_back(entry);
      requests++;
    end
  endtask

  // ==========================================================================
  // Search side
  // ==========================================================================
  int     frame;
  int     offered;
  int     searched;
  int     wait_cycles;
  bit     searching;
  longint frame_start;
  longint step_cycles;
  longint step_count;
  int     frame_requests;
  longint pan_requests;
  longint pan_steps;

  task automatic run_frame(bit abort);
    int abort_at;
    buf_idx = frc_buf_t'(frame % Buffers);
    make_picture(frame % Buffers);
    make_steps();
    abort_at = abort ? $urandom_range(4, steps.size() - 1) : -1;

    @(negedge clk);
    flush = 1'b1;
    port_drive();
    #1;
    port_take();
    @(posedge clk);
    cycle++;
    @(negedge clk);
    flush          = 1'b0;
    offered        = 0;
    searched       = 0;
    searching      = 1'b0;
    frame_start    = cycle;
    frame_requests = requests;

    while (searched < steps.size()) begin
      release_bank = '0;
      step_valid   = 1'b0;
      step_reach   = '0;
      port_drive();

      // Search of the oldest step
      if (!searching && searched < offered && filled[searched%2] == '1) begin
        check_step(frame, searched, frame % Buffers, "at fill");
        searching   = 1'b1;
        wait_cycles = search_cycles;
      end else if (searching) begin
        if (filled[searched%2] != '1) fail($sformatf("step %0d lost its fill", searched));
        if (wait_cycles > 1) begin
          wait_cycles--;
        end else begin
          check_step(frame, searched, frame % Buffers, "at release");
          release_bank[searched%2] = 1'b1;
          searching = 1'b0;
          searched++;
        end
      end

      if (searched == abort_at) break;

      if (offered < steps.size()) begin
        step_valid = 1'b1;
        for (int seg = 0; seg < RefineSegs; seg++) begin
          step_reach[seg] = steps[offered][seg];
        end
      end
      #1;
      port_take();
      if (step_valid && step_ready) offered++;
      @(posedge clk);
      cycle++;
      @(negedge clk);
    end

    release_bank = '0;
    step_valid   = 1'b0;
    if (abort_at < 0) begin
      step_cycles += cycle - frame_start;
      step_count += steps.size();
      pan_requests += requests - frame_requests;
      pan_steps += steps.size();
    end
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================
  initial begin
    if (!$value$plusargs("TEST=%s", test)) test = "pan";
    width         = 128;
    height        = 32;
    phase         = 8;
    search_x      = 128;
    search_y      = 64;
    side          = 0;
    field_kind    = FieldPan;
    frames        = 3;
    lat_min       = 5;
    lat_max       = 5;
    ready_pct     = 100;
    search_cycles = 32;
    abort_pct     = 0;
    err_tiles     = 0;
    seed          = 1;
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));

    case (test)
      "pan": begin
        width = 256;
        phase = 8;
        search_x = 12;
        search_y = 4;
      end
      "pan_b": begin
        width = 256;
        phase = 5;
        side = 1;
        search_x = 12;
        search_y = 4;
      end
      "pan4k": begin
        width  = 3840;
        frames = 1;
      end
      "pan4k_mixed": begin
        width = 3840;
        phase = 7;
        field_kind = FieldMixed;
        frames = 1;
      end
      "random_k1": begin
        width = 512;
        phase = 1;
        side = 1;
        field_kind = FieldRandom;
      end
      "random_k15": begin
        width = 512;
        phase = 15;
        field_kind = FieldRandom;
      end
      "random": begin
        field_kind = FieldRandom;
        phase = 0;
        frames = 8;
        lat_min = 1;
        lat_max = 40;
        ready_pct = 60;
        search_cycles = 3;
        err_tiles = 3;
      end
      "edges": begin
        width = 64;
        height = 16;
        field_kind = FieldRandom;
        search_x = 40;
        search_y = 24;
        frames = 8;
        lat_min = 1;
        lat_max = 12;
        ready_pct = 80;
        search_cycles = 5;
        err_tiles = 2;
      end
      "abort": begin
        field_kind = FieldRandom;
        frames = 8;
        lat_min = 1;
        lat_max = 60;
        abort_pct = 60;
        search_cycles = 4;
        err_tiles = 2;
      end
      default: $fatal(1, "unknown test %s", test);
    endcase

    // Overrides for measurements
    void'($value$plusargs("WIDTH=%d", width));
    void'($value$plusargs("HEIGHT=%d", height));
    void'($value$plusargs("PHASE=%d", phase));
    void'($value$plusargs("SIDE=%d", side));
    void'($value$plusargs("FIELD=%d", field_kind));
    void'($value$plusargs("SEARCH_X=%d", search_x));
    void'($value$plusargs("SEARCH_Y=%d", search_y));
    void'($value$plusargs("SEARCH_CYCLES=%d", search_cycles));

    rst_n        = 1'b0;
    flush        = 1'b0;
    buf_idx      = '0;
    step_valid   = 1'b0;
    step_reach   = '0;
    release_bank = '0;
    req_ready    = 1'b0;
    rsp_valid    = 1'b0;
    rsp          = '0;
    step_cycles  = 0;
    step_count   = 0;
    pan_requests = 0;
    pan_steps    = 0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (frame = 0; frame < frames; frame++) begin
      if (phase == 0) phase = $urandom_range(1, 15);
      run_frame($urandom_range(0, 99) < abort_pct);
      if (test == "random") phase = 0;
    end

    // Answers still due
    repeat (lat_max + 20) begin
      port_drive();
      #1;
      port_take();
      @(posedge clk);
      cycle++;
      @(negedge clk);
    end
    if (pending.size() != 0) fail($sformatf("%0d requests never answered", pending.size()));

    if (step_count > 0) begin
      $display("note: %0.2f tile requests per step, %0.1f cycles per step",
               real'(pan_requests) / real'(pan_steps), real'(step_cycles) / real'(step_count));
      $display("rate: %0.2f pixels per cycle with a %0d-cycle search",
               128.0 * real'(step_count) / real'(step_cycles), search_cycles);
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #200ms;
    $display("FAIL time-out");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
