// ============================================================================
// frc_tb_trace.sv : per-frame trace of the motion path and cache
// ============================================================================

`define TRACE_DUT frc_tb.u_dut
`define TRACE_CACHE frc_tb.u_dut.u_cache
`define TRACE_ALLOC frc_tb.u_dut.u_cache.u_alloc
`define TRACE_REFINE frc_tb.u_dut.u_refine
`define TRACE_INTERP frc_tb.u_dut.u_interp
`define TRACE_DRAIN frc_tb.u_dut.u_interp.u_drain
`define TRACE_RESCUE frc_tb.u_dut.u_interp.u_rescue

module frc_tb_trace
  import frc_pkg::*;
  import frc_mem_pkg::*;
  import frc_interp_pkg::*;
  import frc_cache_pkg::*;
(
    input logic clk_i
);

  // ==========================================================================
  // Names and sizes
  // ==========================================================================
  localparam int unsigned Sides = 2;
  localparam int unsigned Entries = 2 * TilePinCredit;
  localparam int unsigned EntryBits = $clog2(Entries);
  localparam int unsigned Locs = NumTagBanks * NumSets * Ways;
  localparam int unsigned MaxLines = 4096;
  localparam int unsigned MaxRuns = 6;

  // requester classes of an allocation
  localparam int unsigned ReqWin = 0;
  localparam int unsigned ReqTouch = 1;
  localparam int unsigned ReqRead = 2;
  localparam int unsigned ReqPrefetch = 3;
  localparam int unsigned ReqWalk = 4;
  localparam int unsigned NumReq = 5;

  // victim classes
  localparam int unsigned VicEmpty = 0;
  localparam int unsigned VicConsumed = 1;
  localparam int unsigned VicLater = 2;
  localparam int unsigned VicCurrent = 3;
  localparam int unsigned NumVic = 4;

  localparam string ReqName[NumReq] = '{"win", "touch", "read", "pf", "walk"};
  localparam string VicName[NumVic] = '{"empty", "consumed", "later", "current"};

  bit    on;
  int    fd;
  int    rescue_fd;
  string out_dir;

  initial begin
    int value;
    on = 1'b0;
    if ($value$plusargs("TRACE=%d", value)) begin
      on = value != 0;
    end
    if (!$value$plusargs("OUTDIR=%s", out_dir)) begin
      out_dir = ".";
    end
    if (on) begin
      fd = $fopen({out_dir, "/trace.log"}, "w");
      if (fd == 0) begin
        $fatal(1, "trace: cannot write %s/trace.log", out_dir);
      end
      write_header();
      rescue_fd = $fopen({out_dir, "/rescue.log"}, "w");
      if (rescue_fd == 0) begin
        $fatal(1, "trace: cannot write %s/rescue.log", out_dir);
      end
      write_rescue_header();
    end
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic longint pick(longint values[$], int percent);
    longint sorted[$];
    int index;
    if (values.size() == 0) begin
      return -1;
    end
    sorted = values;
    sorted.sort();
    index = (sorted.size() - 1) * percent / 100;
    return sorted[index];
  endfunction

  function automatic string spread(longint values[$], bit wide);
    if (values.size() == 0) begin
      return "-";
    end
    if (wide) begin
      return $sformatf("%0d/%0d/%0d/%0d", pick(values, 0), pick(values, 50), pick(values, 90),
                       pick(values, 100));
    end
    return $sformatf("%0d/%0d/%0d", pick(values, 0), pick(values, 10), pick(values, 50));
  endfunction

  function automatic int loc_index(frc_cache_loc_t loc);
    return (int'(loc.bank) * NumSets + int'(loc.set)) * Ways + int'(loc.way);
  endfunction

  function automatic string at(longint stamp);
    return stamp < 0 ? "-" : $sformatf("%0d", stamp);
  endfunction

  task automatic write_header();
    $fdisplay(fd, "# one line per output frame, times in core cycles from the frame start");
    $fdisplay(fd, "# frame mode                 frame number and descriptor (interp, copy, black)");
    $fdisplay(fd, "# ref_busy ref_wait          refinement busy and window-wait cycles");
    $fdisplay(fd, "# ref_starve ref_full        busy cycles without a full step, with no output room");
    $fdisplay(fd, "# ref_start ref_end          first pixel issue, fall of busy");
    $fdisplay(fd, "# wait_late wait_untouched wait_take  wait cycles with an asked tile whose touch is");
    $fdisplay(fd, "#                            unanswered, with the next tile not touched yet, else");
    $fdisplay(fd, "# touches lead_ask lead_take touches issued, touch to fill request and to take");
    $fdisplay(fd, "#                            (min/p10/median)");
    $fdisplay(fd, "# touch_rsp                  touch to touch answer (min/median/p90/max)");
    $fdisplay(fd, "# hold_tags hold_pins hold_bucket hold_port  walker cycles with a tile to touch and");
    $fdisplay(fd, "#                            no touch tag, no pin credit, a full bucket, a busy port");
    $fdisplay(fd, "# pins_max ahead_full        most pins of one port, cycles with the record queue full");
    $fdisplay(fd, "# late_asks late_wait        fill requests before the touch answer, their wait");
    $fdisplay(fd, "# miss_lat                   fill issue to line valid (min/median/p90/max)");
    $fdisplay(fd, "# miss_win miss_tile_touch miss_tile_read  first-lookup misses per port kind");
    $fdisplay(fd, "# alloc_<req>                fills allocated per requester");
    $fdisplay(fd, "# rescue_reads               rescue reads issued");
    $fdisplay(fd, "# pf_drop_full pf_drop_tags walk_parked  prefetch decisions without a fill");
    $fdisplay(fd, "# parked_cycles              cycles with a walk request parked");
    $fdisplay(fd, "# ev_<req>_<class>           evictions of valid lines by requester and victim class");
    $fdisplay(fd, "# touch_between touch_after  touch victims at or before its rank, after its rank");
    $fdisplay(fd, "# order_viol not_oldest      touch victims at or before its rank while an empty line,");
    $fdisplay(fd, "#                            one of another frame, a consumed row or a row after the");
    $fdisplay(fd, "#                            rank was free, while an older unread line was free");
    $fdisplay(fd, "# refetch_<req>              fills of a tile filled before in the frame");
    $fdisplay(fd, "# refetch_evictor            requester:evictor pairs of the refetches");
    $fdisplay(fd, "# lead_min lead_first        median line minus interpolator line, minimum and at the");
    $fdisplay(fd, "#                            rise of active_soon");
    $fdisplay(fd, "# lead_cyc_min lead_cyc_first  first write of line L minus first median output of L");
    $fdisplay(fd, "# black cosited black_runs   hard and soft underflow groups, runs line:first-last");
    $fdisplay(fd, "# t_soon t_first_black t_last_black  active_soon rise and black group times");
    $fdisplay(fd, "# t_write t_drain_interp     first interpolator group, first interpolated group sent");
    $fdisplay(fd, "# rescue_first rescue_row0   first rescue read of line 0 and its row arrival");
    $fdisplay(fd, "# rescue_black               rescue reads of black lines issued before the last black");
    $fdisplay(fd, "# rescue_wait                cycles a rescue read waited for the memory port");
    $fdisplay(fd, "# t_line0 t_line1            motion of lines 0 and 1 complete at the occlusion output");
    $fdisplay(fd, "# win_stall motion_starve    interpolator cycles with a window request refused, with");
    $fdisplay(fd, "#                            its motion input empty");
    $fdisplay(fd, "# t_cvec t_issue t_refout t_median t_motion t_winreq  first event of each stage");
    $fdisplay(fd, "# holder                     stage without its first output at the first black group");
    $fdisplay(fd, "# t_active t_active_end      first active beat, end of the last active line");
    $fdisplay(fd, "# ib_cycles ib_take ib_skip ib_starve ib_back ib_other  INTERP_CYCLES over active");
    $fdisplay(fd, "#                            lines: cycles taking a group, skipping one, waiting for");
    $fdisplay(fd, "#                            motion, held by the window requests, any other");
    $fdisplay(fd, "# ib_*_behind                the same until the first interpolated group is sent");
    $fdisplay(fd, "# ref_step_early ref_wait_early ref_full_early  refinement steps, window waits and");
    $fdisplay(fd, "#                            output stalls before the first motion group");
    $fdisplay(fd, "# t_ahead walk_ahead         rise of the next frame's walk, fills of that frame's");
    $fdisplay(fd, "#                            tiles allocated before its start");
    $fdisplay(fd, "# lead_ask_wide lead_take_wide  lead_ask and lead_take as min/median/p90/max");
    $fdisplay(fd, "# miss_pf miss_walk          prefetch and walk decisions without the tile, re-offers");
    $fdisplay(fd, "#                            of a parked walk request included");
    $fdisplay(fd, "# tv_empty tv_consumed tv_past tv_unread  touch victims from the raw tags: empty, of a");
    $fdisplay(fd, "#                            consumed row or another frame, of a row after the rank");
    $fdisplay(fd, "#                            or the next frame, of a row from the interpolator's to the rank");
    $fdisplay(fd, "# unread_free_past unread_free_consumed  tv_unread victims taken while a line of the");
    $fdisplay(fd, "#                            past-rank or consumed class was free in the set");
    $fdisplay(fd, "# ref_lead_min ref_lead_first  refinement output line minus interpolator line");
    $fdisplay(fd, "# ref_wait_rows              ref_wait by tile row of the last refinement output, row:cycles");
    $fdisplay(fd, "# touch_rows                 touch fills by rank, row:fills");
    $fflush(fd);
  endtask

  task automatic write_rescue_header();
    $fdisplay(rescue_fd, "# one line per rescue read of lines 0 to %0d, times in core cycles from the frame start",
              RescueLines - 1);
    $fdisplay(rescue_fd, "# frame tag line col rows beats  read and the rows it covers");
    $fdisplay(rescue_fd, "# offered granted               request offered to the memory port, granted");
    $fdisplay(rescue_fd, "# port_cache port_rescue port_coarse  reads outstanding at the port at the grant");
    $fdisplay(rescue_fd, "# dram_reads dram_ready dram_beats  reads in the DRAM model at the grant, of them past");
    $fdisplay(rescue_fd, "#                            their latency, and beats still to send");
    $fdisplay(rescue_fd, "# first_beat row_done last_beat  first beat, last beat of the first row, last beat");
    $fdisplay(rescue_fd, "# drained                     drain sent the first group of the column in the first line");
    $fdisplay(rescue_fd, "# kind                        state of that group when sent (interp, cosited, black)");
    $fflush(rescue_fd);
  endtask

  // ==========================================================================
  // Rescue reads
  // ==========================================================================
  localparam int unsigned RescueLines = 8;
  localparam int unsigned RescueCols = 128;
  localparam int unsigned MaxRescue = 4096;

  typedef struct {
    int     tag;
    int     line;
    int     col;
    int     rows;
    int     beats;
    longint offered;
    longint granted;
    int     port[3];
    int     dram_reads;
    int     dram_ready;
    int     dram_beats;
    int     row_beats;
    int     seen;
    longint first_beat;
    longint row_done;
    longint last_beat;
  } rescue_rec_t;

  rescue_rec_t rescue_rec[$];
  int          rescue_by_tag[RescueTags];
  longint      rescue_offered;
  longint      col_drained[RescueLines][RescueCols];
  string       col_kind[RescueLines][RescueCols];

  task automatic clear_rescue();
    rescue_rec.delete();
    for (int t = 0; t < RescueTags; t++) rescue_by_tag[t] = -1;
    for (int l = 0; l < RescueLines; l++) begin
      for (int c = 0; c < RescueCols; c++) begin
        col_drained[l][c] = -1;
        col_kind[l][c] = "-";
      end
    end
  endtask

  task automatic write_rescue();
    foreach (rescue_rec[i]) begin
      rescue_rec_t r;
      r = rescue_rec[i];
      $fdisplay(rescue_fd,
                "frame=%0d tag=%0d line=%0d col=%0d rows=%0d beats=%0d offered=%0d granted=%0d port_cache=%0d port_rescue=%0d port_coarse=%0d dram_reads=%0d dram_ready=%0d dram_beats=%0d first_beat=%s row_done=%s last_beat=%s drained=%s kind=%s",
                frame_count, r.tag, r.line, r.col, r.rows, r.beats, r.offered, r.granted,
                r.port[FRC_RD_CACHE], r.port[FRC_RD_RESCUE], r.port[FRC_RD_COARSE], r.dram_reads,
                r.dram_ready, r.dram_beats, at(r.first_beat), at(r.row_done), at(r.last_beat),
                at(col_drained[r.line][r.col]), col_kind[r.line][r.col]);
    end
    $fflush(rescue_fd);
  endtask

  // Beats of tile row r are 80 r / 32 to (80 r + 79) / 32.
  function automatic int row_last_beat(int row);
    return (80 * row + 79) / 32;
  endfunction

  function automatic int row_first_beat(int row);
    return (80 * row) / 32;
  endfunction

  task automatic sample_rescue();
    frc_mem_req_t req;
    frc_rd_rsp_t  rsp;
    req = `TRACE_DUT.rd_req[FRC_RD_RESCUE];
    if (`TRACE_DUT.rd_req_valid[FRC_RD_RESCUE] && rescue_offered < 0) begin
      rescue_offered = rel;
    end
    if (`TRACE_DUT.rd_req_valid[FRC_RD_RESCUE] && `TRACE_DUT.rd_req_ready[FRC_RD_RESCUE]) begin
      rescue_rec_t r;
      int row;
      r.tag = int'(req.tag);
      r.line = int'(`TRACE_RESCUE.info_q[req.tag].line);
      r.col = int'(`TRACE_RESCUE.info_q[req.tag].col);
      r.rows = int'(`TRACE_RESCUE.info_q[req.tag].rows);
      r.beats = int'(req.len) + 1;
      r.offered = rescue_offered;
      r.granted = rel;
      for (int c = 0; c < 3; c++) r.port[c] = int'(`TRACE_DUT.u_memport.u_rd.count_q[c]);
      r.dram_reads = int'(frc_tb.u_dram.reads_outstanding());
      r.dram_ready = int'(frc_tb.u_dram.reads_ready());
      r.dram_beats = int'(frc_tb.u_dram.beats_outstanding());
      row = r.line % 8;
      r.row_beats = row_last_beat(row) - row_first_beat(row) + 1;
      r.seen = 0;
      r.first_beat = -1;
      r.row_done = -1;
      r.last_beat = -1;
      rescue_offered = -1;
      if (r.line < RescueLines && r.col < RescueCols && rescue_rec.size() < MaxRescue) begin
        rescue_by_tag[r.tag] = rescue_rec.size();
        rescue_rec.push_back(r);
      end else begin
        rescue_by_tag[r.tag] = -1;
      end
    end
    if (`TRACE_DUT.rd_rsp_valid[FRC_RD_RESCUE]) begin
      int index;
      rsp = `TRACE_DUT.rd_rsp;
      index = rescue_by_tag[int'(rsp.tag[RescueTagBits-1:0])];
      if (index >= 0) begin
        rescue_rec[index].seen++;
        if (rescue_rec[index].first_beat < 0) rescue_rec[index].first_beat = rel;
        if (rescue_rec[index].seen == rescue_rec[index].row_beats) rescue_rec[index].row_done = rel;
        if (rsp.last) begin
          rescue_rec[index].last_beat = rel;
          rescue_by_tag[int'(rsp.tag[RescueTagBits-1:0])] = -1;
        end
      end
    end
    if (`TRACE_DRAIN.send && !`TRACE_DRAIN.black_i) begin
      int line;
      int group;
      line  = int'(`TRACE_DRAIN.pos_o.line);
      group = int'(`TRACE_DRAIN.pos_o.group);
      if (line < RescueLines && group % 8 == 0 && group / 8 < RescueCols) begin
        col_drained[line][group/8] = rel;
        col_kind[line][group/8] = `TRACE_DRAIN.kind == FRC_GK_INTERP ? "interp" :
            `TRACE_DRAIN.kind == FRC_GK_COSITED ? "cosited" : "black";
      end
    end
  endtask

  // ==========================================================================
  // Per-frame state
  // ==========================================================================
  longint now;
  longint frame_begin;
  int     frame_count;
  string  mode;

  longint ref_busy, ref_wait, ref_starve, ref_full, ref_start, ref_end;
  longint wait_late, wait_untouched, wait_take;
  longint touches, late_asks;
  longint hold_tags, hold_pins, hold_bucket, hold_port, pins_max, ahead_full;
  longint lead_ask[$], lead_take[$], touch_rsp[$], late_wait[$], miss_lat[$];
  longint miss_win, miss_tile_touch, miss_tile_read, rescue_reads;
  longint alloc_count[NumReq];
  longint evict[NumReq][NumVic];
  longint touch_between, touch_after, order_viol, not_oldest;
  longint pf_drop_full, pf_drop_tags, walk_parked, parked_cycles;
  longint rescue_wait, t_line0, t_line1, win_stall, motion_starve, motion_groups;
  longint refetch[NumReq];
  longint refetch_by[NumReq][NumReq];
  int     filled[bit [$bits(frc_tile_t)-1:0]];
  int     evicted_by[bit [$bits(frc_tile_t)-1:0]];

  longint lead_min, lead_first, lead_cyc_min, lead_cyc_first;
  int     median_line;
  longint median_first[MaxLines];
  longint write_first[MaxLines];

  longint black, cosited;
  string  black_runs;
  int     run_count, run_line, run_first, run_last;
  longint t_soon, t_first_black, t_last_black, t_write, t_drain_interp;
  longint rescue_first, rescue_row0, rescue_black;
  longint rescue_line_first[MaxLines];
  int     black_last_line;
  longint t_cvec, t_issue, t_refout, t_median, t_motion, t_winreq;
  string  holder;

  // interpolator cycles over active lines
  localparam int unsigned IbCycles = 0;
  localparam int unsigned IbTake = 1;
  localparam int unsigned IbSkip = 2;
  localparam int unsigned IbStarve = 3;
  localparam int unsigned IbBack = 4;
  localparam int unsigned IbOther = 5;
  localparam int unsigned NumIb = 6;
  localparam string IbName[NumIb] = '{"cycles", "take", "skip", "starve", "back", "other"};

  bit     active_line;
  bit     active_seen;
  longint t_active, t_active_end;
  longint ib[NumIb];
  longint ib_behind[NumIb];
  longint ref_step_early, ref_wait_early, ref_full_early;
  longint t_ahead, walk_ahead;
  bit     open_q;

  // touch victims and rows
  longint tv_empty, tv_consumed, tv_past, tv_unread;
  longint unread_free_past, unread_free_consumed;
  longint miss_pf, miss_walk;
  longint ref_lead_min, ref_lead_first;
  int     refine_line;
  longint ref_wait_row[MaxTileRows];
  longint touch_row[MaxTileRows];

  longint t_touch[Sides][Entries];
  longint t_ask[Sides][Entries];
  longint t_fill_issue[Locs];
  frc_cache_loc_t tag_loc[1<<TagBits];
  frc_line_t rescue_pending_line;

  task automatic clear_frame();
    ref_busy = 0; ref_wait = 0; ref_starve = 0; ref_full = 0; ref_start = -1; ref_end = -1;
    wait_late = 0; wait_untouched = 0; wait_take = 0;
    touches = 0; late_asks = 0;
    hold_tags = 0; hold_pins = 0; hold_bucket = 0; hold_port = 0; pins_max = 0; ahead_full = 0;
    lead_ask.delete(); lead_take.delete(); touch_rsp.delete(); late_wait.delete();
    miss_lat.delete();
    miss_win = 0; miss_tile_touch = 0; miss_tile_read = 0; rescue_reads = 0;
    touch_between = 0; touch_after = 0; order_viol = 0; not_oldest = 0;
    pf_drop_full = 0; pf_drop_tags = 0; walk_parked = 0; parked_cycles = 0;
    rescue_wait = 0; t_line0 = -1; t_line1 = -1; win_stall = 0; motion_starve = 0;
    motion_groups = 0;
    for (int r = 0; r < NumReq; r++) begin
      alloc_count[r] = 0;
      refetch[r] = 0;
      for (int v = 0; v < NumVic; v++) evict[r][v] = 0;
      for (int e = 0; e < NumReq; e++) refetch_by[r][e] = 0;
    end
    filled.delete();
    evicted_by.delete();
    lead_min = 1 << 30; lead_first = 1 << 30; lead_cyc_min = 1 << 40; lead_cyc_first = 1 << 40;
    median_line = -1;
    for (int l = 0; l < MaxLines; l++) begin
      median_first[l] = -1;
      write_first[l] = -1;
      rescue_line_first[l] = -1;
    end
    black = 0; cosited = 0; black_runs = ""; run_count = 0; run_line = -1;
    t_soon = -1; t_first_black = -1; t_last_black = -1; t_write = -1; t_drain_interp = -1;
    rescue_first = -1; rescue_row0 = -1; rescue_black = 0; black_last_line = -1;
    t_cvec = -1; t_issue = -1; t_refout = -1; t_median = -1; t_motion = -1; t_winreq = -1;
    holder = "-";
    active_seen = active_line;
    t_active = -1; t_active_end = -1;
    for (int i = 0; i < NumIb; i++) begin
      ib[i] = 0;
      ib_behind[i] = 0;
    end
    ref_step_early = 0; ref_wait_early = 0; ref_full_early = 0;
    t_ahead = -1; walk_ahead = 0;
    tv_empty = 0; tv_consumed = 0; tv_past = 0; tv_unread = 0;
    unread_free_past = 0; unread_free_consumed = 0;
    miss_pf = 0; miss_walk = 0;
    ref_lead_min = 1 << 30; ref_lead_first = 1 << 30;
    refine_line = -1;
    for (int r = 0; r < MaxTileRows; r++) begin
      ref_wait_row[r] = 0;
      touch_row[r] = 0;
    end
  endtask

  function automatic string row_list(longint counts[MaxTileRows]);
    string text;
    text = "";
    for (int r = 0; r < MaxTileRows; r++) begin
      if (counts[r] != 0) text = {text, text == "" ? "" : ",", $sformatf("%0d:%0d", r, counts[r])};
    end
    return text == "" ? "-" : text;
  endfunction

  task automatic close_run();
    if (run_line >= 0 && run_count < MaxRuns) begin
      black_runs = {black_runs, black_runs == "" ? "" : ",",
                    $sformatf("%0d:%0d-%0d", run_line, run_first, run_last)};
      run_count++;
    end else if (run_line >= 0 && run_count == MaxRuns) begin
      black_runs = {black_runs, ",..."};
      run_count++;
    end
    run_line = -1;
  endtask

  // ==========================================================================
  // Frame line
  // ==========================================================================
  task automatic write_frame();
    string line;
    string evicts;
    string pairs;
    close_run();
    for (int l = 0; l < MaxLines; l++) begin
      if (median_first[l] >= 0 && write_first[l] >= 0) begin
        longint lead;
        lead = write_first[l] - median_first[l];
        if (lead < lead_cyc_min) lead_cyc_min = lead;
        if (l == 0) lead_cyc_first = lead;
      end
      if (l <= black_last_line && rescue_line_first[l] >= 0 && rescue_line_first[l] <= t_last_black)
        rescue_black++;
    end
    evicts = "";
    pairs  = "";
    for (int r = 0; r < NumReq; r++) begin
      for (int v = 0; v < NumVic; v++) begin
        evicts = {evicts, $sformatf(" ev_%s_%s=%0d", ReqName[r], VicName[v], evict[r][v])};
      end
      for (int e = 0; e < NumReq; e++) begin
        if (refetch_by[r][e] != 0) begin
          pairs = {pairs, pairs == "" ? "" : ",",
                   $sformatf("%s:%s=%0d", ReqName[r], ReqName[e], refetch_by[r][e])};
        end
      end
    end
    line = $sformatf(
        "frame=%0d mode=%s ref_busy=%0d ref_wait=%0d ref_starve=%0d ref_full=%0d ref_start=%s ref_end=%s",
        frame_count, mode, ref_busy, ref_wait, ref_starve, ref_full, at(ref_start), at(ref_end));
    line = {line, $sformatf(" wait_late=%0d wait_untouched=%0d wait_take=%0d", wait_late,
                            wait_untouched, wait_take)};
    line = {line, $sformatf(" touches=%0d lead_ask=%s lead_take=%s touch_rsp=%s", touches,
                            spread(lead_ask, 0), spread(lead_take, 0), spread(touch_rsp, 1))};
    line = {line, $sformatf(" hold_tags=%0d hold_pins=%0d hold_bucket=%0d hold_port=%0d", hold_tags,
                            hold_pins, hold_bucket, hold_port)};
    line = {line, $sformatf(" pins_max=%0d ahead_full=%0d", pins_max, ahead_full)};
    line = {line, $sformatf(" late_asks=%0d late_wait=%s miss_lat=%s", late_asks,
                            spread(late_wait, 1), spread(miss_lat, 1))};
    line = {line, $sformatf(" miss_win=%0d miss_tile_touch=%0d miss_tile_read=%0d", miss_win,
                            miss_tile_touch, miss_tile_read)};
    for (int r = 0; r < NumReq; r++) begin
      line = {line, $sformatf(" alloc_%s=%0d", ReqName[r], alloc_count[r])};
    end
    line = {line, $sformatf(" rescue_reads=%0d pf_drop_full=%0d pf_drop_tags=%0d walk_parked=%0d",
                            rescue_reads, pf_drop_full, pf_drop_tags, walk_parked)};
    line = {line, $sformatf(" parked_cycles=%0d", parked_cycles)};
    line = {line, evicts};
    line = {line, $sformatf(" touch_between=%0d touch_after=%0d order_viol=%0d not_oldest=%0d",
                            touch_between, touch_after, order_viol, not_oldest)};
    for (int r = 0; r < NumReq; r++) begin
      line = {line, $sformatf(" refetch_%s=%0d", ReqName[r], refetch[r])};
    end
    line = {line, " refetch_evictor=", pairs == "" ? "-" : pairs};
    line = {line, $sformatf(" lead_min=%s lead_first=%s lead_cyc_min=%s lead_cyc_first=%s",
                            lead_min == (1 << 30) ? "-" : $sformatf("%0d", lead_min),
                            lead_first == (1 << 30) ? "-" : $sformatf("%0d", lead_first),
                            lead_cyc_min == (1 << 40) ? "-" : $sformatf("%0d", lead_cyc_min),
                            lead_cyc_first == (1 << 40) ? "-" : $sformatf("%0d", lead_cyc_first))};
    line = {line, $sformatf(" black=%0d cosited=%0d black_runs=%s", black, cosited,
                            black_runs == "" ? "-" : black_runs)};
    line = {line, $sformatf(" t_soon=%s t_first_black=%s t_last_black=%s t_write=%s t_drain_interp=%s",
                            at(t_soon), at(t_first_black), at(t_last_black), at(t_write),
                            at(t_drain_interp))};
    line = {line, $sformatf(" rescue_first=%s rescue_row0=%s rescue_black=%0d rescue_wait=%0d",
                            at(rescue_first), at(rescue_row0), rescue_black, rescue_wait)};
    line = {line, $sformatf(" t_line0=%s t_line1=%s win_stall=%0d motion_starve=%0d", at(t_line0),
                            at(t_line1), win_stall, motion_starve)};
    line = {line, $sformatf(" t_cvec=%s t_issue=%s t_refout=%s t_median=%s t_motion=%s t_winreq=%s holder=%s",
                            at(t_cvec), at(t_issue), at(t_refout), at(t_median), at(t_motion),
                            at(t_winreq), holder)};
    line = {line, $sformatf(" t_active=%s t_active_end=%s", at(t_active), at(t_active_end))};
    for (int i = 0; i < NumIb; i++) begin
      line = {line, $sformatf(" ib_%s=%0d", IbName[i], ib[i])};
    end
    for (int i = 0; i < NumIb; i++) begin
      line = {line, $sformatf(" ib_%s_behind=%0d", IbName[i], ib_behind[i])};
    end
    line = {line, $sformatf(" ref_step_early=%0d ref_wait_early=%0d ref_full_early=%0d",
                            ref_step_early, ref_wait_early, ref_full_early)};
    line = {line, $sformatf(" t_ahead=%s walk_ahead=%0d", at(t_ahead), walk_ahead)};
    line = {line, $sformatf(" lead_ask_wide=%s lead_take_wide=%s miss_pf=%0d miss_walk=%0d",
                            spread(lead_ask, 1), spread(lead_take, 1), miss_pf, miss_walk)};
    line = {line, $sformatf(" tv_empty=%0d tv_consumed=%0d tv_past=%0d tv_unread=%0d", tv_empty,
                            tv_consumed, tv_past, tv_unread)};
    line = {line, $sformatf(" unread_free_past=%0d unread_free_consumed=%0d", unread_free_past,
                            unread_free_consumed)};
    line = {line, $sformatf(" ref_lead_min=%s ref_lead_first=%s",
                            ref_lead_min == (1 << 30) ? "-" : $sformatf("%0d", ref_lead_min),
                            ref_lead_first == (1 << 30) ? "-" : $sformatf("%0d", ref_lead_first))};
    line = {line, " ref_wait_rows=", row_list(ref_wait_row), " touch_rows=", row_list(touch_row)};
    $fdisplay(fd, "%s", line);
    $fflush(fd);
  endtask

  final begin
    if (on && frame_count > 0) begin
      write_frame();
      write_rescue();
      $fclose(fd);
      $fclose(rescue_fd);
    end
  end

  // ==========================================================================
  // Sampling
  // ==========================================================================
  function automatic int requester();
    if (`TRACE_ALLOC.a1_prefetch_q) begin
      return `TRACE_ALLOC.a1_ahead_q || `TRACE_ALLOC.a1_wait_q ? ReqWalk : ReqPrefetch;
    end
    if (int'(`TRACE_ALLOC.a1_port_q) < 2) begin
      return ReqWin;
    end
    return `TRACE_ALLOC.a1_touch_q ? ReqTouch : ReqRead;
  endfunction

  longint rel;
  bit     soon_q;

  // active lines of the raster
  initial begin
    active_line = 1'b0;
    forever begin
      @(frc_tb.u_panel.active_begin);
      active_line = 1'b1;
    end
  end

  initial begin
    forever begin
      @(frc_tb.u_panel.active_end);
      active_line = 1'b0;
    end
  end

  always @(posedge clk_i) begin
    if (on && `TRACE_DUT.rst_core_n) begin
      now++;
      rel = now - frame_begin;

      // frame boundary
      if (`TRACE_DUT.frame_start) begin
        if (frame_count > 0) begin
          write_frame();
          write_rescue();
        end
        clear_rescue();
        rescue_offered = -1;
        frame_count++;
        frame_begin = now;
        rel = 0;
        clear_frame();
        mode = "-";
      end
      if (mode == "-" && !`TRACE_DUT.frame_start) begin
        if (!`TRACE_DUT.desc.has_a) mode = "black";
        else if (`TRACE_DUT.desc.copy || !`TRACE_DUT.desc.has_b || `TRACE_DUT.desc.k == '0)
          mode = "copy";
        else mode = $sformatf("interp_k%0d", `TRACE_DUT.desc.k);
      end

      sample_refine();
      sample_touch(0);
      sample_touch(1);
      sample_cache();
      sample_alloc();
      sample_output();
      sample_rescue();
      sample_interp();
    end
  end

  task automatic sample_interp();
    int kind;
    if (active_line && !active_seen) begin
      active_seen = 1'b1;
      t_active = rel;
    end
    if (!active_line && active_seen && t_active >= 0 && t_active_end < 0) begin
      t_active_end = rel;
    end
    if (`TRACE_CACHE.next_open && !open_q && t_ahead < 0) t_ahead = rel;
    open_q = `TRACE_CACHE.next_open;

    if (!active_line || !`TRACE_INTERP.interp_busy) begin
      return;
    end
    if (`TRACE_INTERP.u_fetch.take) begin
      kind = `TRACE_INTERP.u_fetch.skip ? IbSkip : IbTake;
    end else if (`TRACE_INTERP.u_fetch.can_take && `TRACE_INTERP.u_fetch.advance) begin
      kind = IbStarve;
    end else if (`TRACE_INTERP.u_fetch.can_take) begin
      kind = IbBack;
    end else begin
      kind = IbOther;
    end
    ib[IbCycles]++;
    ib[kind]++;
    if (t_drain_interp < 0) begin
      ib_behind[IbCycles]++;
      ib_behind[kind]++;
    end
  endtask

  task automatic sample_refine();
    logic full;
    if (`TRACE_DUT.rf_cvec_rsp_valid && t_cvec < 0) t_cvec = rel;
    if (`TRACE_REFINE.issue && t_issue < 0) t_issue = rel;
    if (`TRACE_DUT.refine_valid && `TRACE_DUT.refine_ready) begin
      if (t_refout < 0) t_refout = rel;
      refine_line = int'(`TRACE_DUT.refine_out.y);
    end
    if (`TRACE_DUT.median_valid && `TRACE_DUT.median_ready) begin
      int y;
      y = int'(`TRACE_DUT.median_out.y);
      if (t_median < 0) t_median = rel;
      median_line = y;
      if (y < MaxLines && median_first[y] < 0) median_first[y] = rel;
    end
    if (`TRACE_DUT.motion_valid && `TRACE_DUT.motion_ready) begin
      longint groups;
      groups = longint'(`TRACE_DUT.cfg.width >> 2);
      if (t_motion < 0) t_motion = rel;
      motion_groups++;
      if (motion_groups == groups) t_line0 = rel;
      if (motion_groups == 2 * groups) t_line1 = rel;
    end
    if (`TRACE_INTERP.run && `TRACE_DUT.motion_ready && !`TRACE_DUT.motion_valid) motion_starve++;
    if ((`TRACE_DUT.win_req_valid & ~`TRACE_DUT.win_req_ready) != '0) win_stall++;
    if (`TRACE_DUT.win_req_valid != '0 && t_winreq < 0) t_winreq = rel;

    if (`TRACE_REFINE.u_ahead.rec_valid_q && !`TRACE_REFINE.u_ahead.queue_ready) ahead_full++;

    if (`TRACE_DUT.refine_busy && t_motion < 0) begin
      if (`TRACE_REFINE.full_q[`TRACE_REFINE.cur_step_q] && `TRACE_REFINE.room
          && `TRACE_REFINE.step_ready && !`TRACE_REFINE.flush) begin
        ref_step_early++;
      end else if (`TRACE_REFINE.full_q[`TRACE_REFINE.cur_step_q] && `TRACE_REFINE.room
                   && !`TRACE_REFINE.flush) begin
        ref_wait_early++;
      end else if (`TRACE_REFINE.full_q[`TRACE_REFINE.cur_step_q] && !`TRACE_REFINE.room) begin
        ref_full_early++;
      end
    end
    if (`TRACE_DUT.refine_busy) begin
      ref_busy++;
      if (`TRACE_REFINE.issue && ref_start < 0) ref_start = rel;
      full = `TRACE_REFINE.full_q[`TRACE_REFINE.cur_step_q];
      if (full && `TRACE_REFINE.room && !`TRACE_REFINE.step_ready && !`TRACE_REFINE.flush) begin
        bit late;
        bit untouched;
        ref_wait++;
        ref_wait_row[refine_line < 0 ? 0 : (refine_line / TileHeight) % MaxTileRows]++;
        late = 0;
        untouched = 0;
        for (int side = 0; side < Sides; side++) begin
          if (side == 0) begin
            late |= (`TRACE_REFINE.gen_touch[0].u_touch.asked_q & `TRACE_REFINE.gen_touch[0].u_touch.busy_q
                     & ~`TRACE_REFINE.gen_touch[0].u_touch.done_q) != '0;
            untouched |= `TRACE_REFINE.gen_touch[0].u_touch.fill_req_valid_i
                         && !`TRACE_REFINE.gen_touch[0].u_touch.busy_q[`TRACE_REFINE.gen_touch[0].u_touch.next_q];
          end else begin
            late |= (`TRACE_REFINE.gen_touch[1].u_touch.asked_q & `TRACE_REFINE.gen_touch[1].u_touch.busy_q
                     & ~`TRACE_REFINE.gen_touch[1].u_touch.done_q) != '0;
            untouched |= `TRACE_REFINE.gen_touch[1].u_touch.fill_req_valid_i
                         && !`TRACE_REFINE.gen_touch[1].u_touch.busy_q[`TRACE_REFINE.gen_touch[1].u_touch.next_q];
          end
        end
        if (late) wait_late++;
        else if (untouched) wait_untouched++;
        else wait_take++;
      end else if (!full) begin
        ref_starve++;
      end else if (!`TRACE_REFINE.room) begin
        ref_full++;
      end
    end else if (ref_busy != 0 && ref_end < 0) begin
      ref_end = rel;
    end
  endtask

  // Touch module signals differ only in the generate index, so each side
  // gets its own copy of the probes.
  task automatic sample_touch(int side);
    logic touch, share, touch_rsp_now, ask, take;
    logic [EntryBits-1:0] wr, rsp_pin, next, take_pin;
    logic done_next, shared_take;
    logic open, share_hit, tag_any, port_busy;
    longint pins, bucket_pins;
    logic [Entries-1:0] asked, shared;
    if (side == 0) begin
      touch = `TRACE_REFINE.gen_touch[0].u_touch.touch;
      share = `TRACE_REFINE.gen_touch[0].u_touch.share;
      touch_rsp_now = `TRACE_REFINE.gen_touch[0].u_touch.touch_rsp;
      ask = `TRACE_REFINE.gen_touch[0].u_touch.ask;
      take = `TRACE_REFINE.gen_touch[0].u_touch.take;
      wr = EntryBits'(`TRACE_REFINE.gen_touch[0].u_touch.wr_q);
      rsp_pin = EntryBits'(`TRACE_REFINE.gen_touch[0].u_touch.rsp_pin);
      next = EntryBits'(`TRACE_REFINE.gen_touch[0].u_touch.next_q);
      take_pin = EntryBits'(`TRACE_REFINE.gen_touch[0].u_touch.take_pin);
      asked = `TRACE_REFINE.gen_touch[0].u_touch.asked_q;
      shared = `TRACE_REFINE.gen_touch[0].u_touch.shared_q;
      done_next = `TRACE_REFINE.gen_touch[0].u_touch.done_q[`TRACE_REFINE.gen_touch[0].u_touch.next_q];
      open = `TRACE_REFINE.gen_touch[0].u_touch.slot_open;
      share_hit = `TRACE_REFINE.gen_touch[0].u_touch.share_hit;
      tag_any = `TRACE_REFINE.gen_touch[0].u_touch.touch_tag_any;
      port_busy = `TRACE_REFINE.gen_touch[0].u_touch.queue_valid != '0
                  || `TRACE_REFINE.gen_touch[0].u_touch.held_valid_q;
      pins = longint'(`TRACE_REFINE.gen_touch[0].u_touch.pins_q);
      bucket_pins = longint'(`TRACE_REFINE.gen_touch[0].u_touch.bucket_q[
          `TRACE_REFINE.gen_touch[0].u_touch.touch_bucket]);
    end else begin
      touch = `TRACE_REFINE.gen_touch[1].u_touch.touch;
      share = `TRACE_REFINE.gen_touch[1].u_touch.share;
      touch_rsp_now = `TRACE_REFINE.gen_touch[1].u_touch.touch_rsp;
      ask = `TRACE_REFINE.gen_touch[1].u_touch.ask;
      take = `TRACE_REFINE.gen_touch[1].u_touch.take;
      wr = EntryBits'(`TRACE_REFINE.gen_touch[1].u_touch.wr_q);
      rsp_pin = EntryBits'(`TRACE_REFINE.gen_touch[1].u_touch.rsp_pin);
      next = EntryBits'(`TRACE_REFINE.gen_touch[1].u_touch.next_q);
      take_pin = EntryBits'(`TRACE_REFINE.gen_touch[1].u_touch.take_pin);
      asked = `TRACE_REFINE.gen_touch[1].u_touch.asked_q;
      shared = `TRACE_REFINE.gen_touch[1].u_touch.shared_q;
      done_next = `TRACE_REFINE.gen_touch[1].u_touch.done_q[`TRACE_REFINE.gen_touch[1].u_touch.next_q];
      open = `TRACE_REFINE.gen_touch[1].u_touch.slot_open;
      share_hit = `TRACE_REFINE.gen_touch[1].u_touch.share_hit;
      tag_any = `TRACE_REFINE.gen_touch[1].u_touch.touch_tag_any;
      port_busy = `TRACE_REFINE.gen_touch[1].u_touch.queue_valid != '0
                  || `TRACE_REFINE.gen_touch[1].u_touch.held_valid_q;
      pins = longint'(`TRACE_REFINE.gen_touch[1].u_touch.pins_q);
      bucket_pins = longint'(`TRACE_REFINE.gen_touch[1].u_touch.bucket_q[
          `TRACE_REFINE.gen_touch[1].u_touch.touch_bucket]);
    end
    if (`TRACE_REFINE.flush) begin
      return;
    end

    // Walker holds, first reason only
    if (pins > pins_max) pins_max = pins;
    if (open && !share_hit && !touch) begin
      if (port_busy) hold_port++;
      else if (!tag_any) hold_tags++;
      else if (pins >= longint'(TilePinCredit)) hold_pins++;
      else if (bucket_pins >= 7) hold_bucket++;
    end

    if (touch) begin
      touches++;
      t_touch[side][wr] = rel;
    end
    if (share) begin
      t_touch[side][wr] = -1;
    end
    if (touch_rsp_now && t_touch[side][rsp_pin] >= 0) begin
      touch_rsp.push_back(rel - t_touch[side][rsp_pin]);
      if (asked[rsp_pin] && t_ask[side][rsp_pin] >= 0) begin
        late_wait.push_back(rel - t_ask[side][rsp_pin]);
      end
    end
    if (ask) begin
      t_ask[side][next] = -1;
      if (t_touch[side][next] >= 0 && !shared[next]) begin
        lead_ask.push_back(rel - t_touch[side][next]);
        if (!done_next && !(touch_rsp_now && rsp_pin == next)) begin
          late_asks++;
          t_ask[side][next] = rel;
        end
      end
    end
    if (take && !shared[take_pin] && t_touch[side][take_pin] >= 0) begin
      lead_take.push_back(rel - t_touch[side][take_pin]);
    end
  endtask

  task automatic sample_cache();
    for (int port = 0; port < 2; port++) begin
      if (`TRACE_CACHE.port_miss[port]) miss_win++;
    end
    if (`TRACE_CACHE.tile_miss[0]) begin
      if (`TRACE_CACHE.gen_tport[0].u_tport.u_compare.cmp_touch_q) miss_tile_touch++;
      else miss_tile_read++;
    end
    if (`TRACE_CACHE.tile_miss[1]) begin
      if (`TRACE_CACHE.gen_tport[1].u_tport.u_compare.cmp_touch_q) miss_tile_touch++;
      else miss_tile_read++;
    end
    if (`TRACE_CACHE.fill_valid) begin
      tag_loc[`TRACE_CACHE.fill.tag] = `TRACE_CACHE.fill.loc;
    end
    if (`TRACE_CACHE.issue) begin
      t_fill_issue[loc_index(tag_loc[`TRACE_CACHE.rd_req_o.tag])] = now;
    end
    if (`TRACE_CACHE.done) begin
      int index;
      index = loc_index(`TRACE_CACHE.done_loc);
      if (t_fill_issue[index] > 0) begin
        miss_lat.push_back(now - t_fill_issue[index]);
        t_fill_issue[index] = 0;
      end
    end
  endtask

  task automatic sample_alloc();
    int req;
    if (`TRACE_ALLOC.parked_q) parked_cycles++;
    if (!`TRACE_ALLOC.a1_valid_q) begin
      return;
    end
    req = requester();
    if (`TRACE_ALLOC.park) walk_parked++;
    if (`TRACE_ALLOC.a1_prefetch_q && !`TRACE_ALLOC.present) begin
      if (req == ReqWalk) miss_walk++;
      else miss_pf++;
    end
    if (`TRACE_ALLOC.a1_prefetch_q && !`TRACE_ALLOC.present && !`TRACE_ALLOC.park) begin
      if (!`TRACE_ALLOC.have_victim) pf_drop_full++;
      else if (!`TRACE_ALLOC.tag_ok) pf_drop_tags++;
    end
    if (`TRACE_ALLOC.allocate) begin
      frc_cache_way_t victim;
      frc_cache_tag_t tag;
      bit [$bits(frc_tile_t)-1:0] key;
      int vic;
      alloc_count[req]++;
      if (`TRACE_ALLOC.a1_ahead_q) walk_ahead++;
      victim = `TRACE_ALLOC.victim;
      tag = `TRACE_ALLOC.tag_i[victim];
      if (`TRACE_ALLOC.empty[victim]) vic = VicEmpty;
      else if (`TRACE_ALLOC.consumed[victim]) vic = VicConsumed;
      else if (`TRACE_ALLOC.later[victim]) vic = VicLater;
      else vic = VicCurrent;
      if (vic != VicEmpty) begin
        evict[req][vic]++;
        evicted_by[tag.tile] = req;
      end

      if (`TRACE_ALLOC.a1_touch_q && !`TRACE_ALLOC.a1_prefetch_q) sample_touch_victim(victim);

      // Touch victims against the touch's own rank, from the raw tags. A
      // victim the interpolator has yet to read breaks the order when an
      // empty line, a line of another frame, of a consumed row or of a row
      // after the rank was free.
      if (`TRACE_ALLOC.a1_touch_q && !`TRACE_ALLOC.a1_prefetch_q
          && (vic == VicLater || vic == VicCurrent)) begin
        frc_tile_row_t rank, row;
        frc_cache_frame_t frame;
        bit victim_after, earlier, older;
        rank = `TRACE_ALLOC.a1_row_q;
        row = `TRACE_ALLOC.cur_row_i;
        frame = `TRACE_ALLOC.cur_frame_i;
        victim_after = tag.frame != frame || tag.use_row > rank;
        earlier = 0;
        older = 0;
        for (int w = 0; w < Ways; w++) begin
          frc_cache_tag_t other;
          other = `TRACE_ALLOC.tag_i[w];
          if (`TRACE_ALLOC.held[w] || `TRACE_ALLOC.pending_i[w]) continue;
          if (!`TRACE_ALLOC.valid_i[w] || other.frame != frame || other.use_row < row
              || other.use_row > rank) begin
            earlier = 1;
          end else if (other.use_row < tag.use_row) begin
            older = 1;
          end
        end
        if (victim_after) begin
          touch_after++;
        end else begin
          touch_between++;
          if (earlier) order_viol++;
          else if (older) not_oldest++;
        end
      end

      // Refetches of the frame's own A and B
      key = `TRACE_ALLOC.a1_req_q.tile;
      if (`TRACE_DUT.desc.has_a && (`TRACE_ALLOC.a1_req_q.tile.buf_idx == `TRACE_DUT.desc.buf_a
          || (`TRACE_DUT.desc.has_b && `TRACE_ALLOC.a1_req_q.tile.buf_idx == `TRACE_DUT.desc.buf_b))
          && !`TRACE_ALLOC.a1_ahead_q) begin
        if (filled.exists(key)) begin
          refetch[req]++;
          if (evicted_by.exists(key)) refetch_by[req][evicted_by[key]]++;
        end
        filled[key] = 1;
      end
    end
  endtask

  // Classes of a line for a touch of rank a1_row_q, from the raw tags and
  // apart from the allocator's own masks.
  localparam int unsigned LineHeld = 0;
  localparam int unsigned LineEmpty = 1;
  localparam int unsigned LineConsumed = 2;
  localparam int unsigned LinePast = 3;
  localparam int unsigned LineUnread = 4;

  function automatic int touch_class(int way);
    frc_cache_tag_t   tag;
    frc_tile_row_t    rank, row;
    frc_cache_frame_t frame;
    bit               next;
    tag = `TRACE_ALLOC.tag_i[way];
    rank = `TRACE_ALLOC.a1_row_q;
    row = `TRACE_ALLOC.cur_row_i;
    frame = `TRACE_ALLOC.cur_frame_i;
    next = `TRACE_CACHE.next_open && tag.frame == frc_cache_frame_t'(frame + 1'b1);
    if (`TRACE_ALLOC.held[way]) return LineHeld;
    if (!`TRACE_ALLOC.valid_i[way]) return `TRACE_ALLOC.pending_i[way] ? LineHeld : LineEmpty;
    if (next || (tag.frame == frame && tag.use_row > rank)) return LinePast;
    if (tag.frame != frame || tag.use_row < row) return LineConsumed;
    return LineUnread;
  endfunction

  task automatic sample_touch_victim(frc_cache_way_t victim);
    bit free_past, free_consumed;
    touch_row[int'(`TRACE_ALLOC.a1_row_q) % MaxTileRows]++;
    case (touch_class(int'(victim)))
      LineEmpty:    tv_empty++;
      LineConsumed: tv_consumed++;
      LinePast:     tv_past++;
      LineUnread: begin
        tv_unread++;
        free_past = 0;
        free_consumed = 0;
        for (int w = 0; w < Ways; w++) begin
          if (touch_class(w) == LinePast) free_past = 1;
          if (touch_class(w) == LineConsumed) free_consumed = 1;
        end
        if (free_past) unread_free_past++;
        if (free_consumed) unread_free_consumed++;
      end
      default: ;
    endcase
  endtask

  task automatic sample_output();
    int line;
    int group;
    if (`TRACE_DUT.rd_req_valid[FRC_RD_RESCUE] && !`TRACE_DUT.rd_req_ready[FRC_RD_RESCUE]) begin
      rescue_wait++;
    end
    if (`TRACE_DUT.rd_req_valid[FRC_RD_RESCUE] && `TRACE_DUT.rd_req_ready[FRC_RD_RESCUE]) begin
      rescue_reads++;
      line = int'(rescue_pending_line);
      if (line == 0 && rescue_first < 0) rescue_first = rel;
      if (line < MaxLines && rescue_line_first[line] < 0) rescue_line_first[line] = rel;
    end
    if (`TRACE_RESCUE.req_load) begin
      rescue_pending_line = `TRACE_RESCUE.addr_job_q.line;
    end
    if (`TRACE_RESCUE.row_o.valid && `TRACE_RESCUE.row_o.line == '0 && rescue_row0 < 0) begin
      rescue_row0 = rel;
    end

    if (`TRACE_INTERP.soon_q && !soon_q && t_soon < 0) begin
      t_soon = rel;
      if (median_line >= 0) lead_first = median_line - int'(`TRACE_INTERP.write_pos.line);
      if (refine_line >= 0) ref_lead_first = refine_line - int'(`TRACE_INTERP.write_pos.line);
    end
    soon_q = `TRACE_INTERP.soon_q;

    if (`TRACE_INTERP.group_valid) begin
      line = int'(`TRACE_INTERP.write_pos.line);
      if (t_write < 0) t_write = rel;
      if (line < MaxLines && write_first[line] < 0) write_first[line] = rel;
      if (median_line >= 0 && median_line - line < lead_min) lead_min = median_line - line;
      if (refine_line >= 0 && refine_line - line < ref_lead_min) ref_lead_min = refine_line - line;
    end

    if (`TRACE_DRAIN.send && !`TRACE_DRAIN.black_i) begin
      line  = int'(`TRACE_DRAIN.pos_o.line);
      group = int'(`TRACE_DRAIN.pos_o.group);
      if (`TRACE_DRAIN.kind == FRC_GK_INTERP && t_drain_interp < 0) t_drain_interp = rel;
      if (`TRACE_DRAIN.kind == FRC_GK_COSITED) cosited++;
      if (`TRACE_DRAIN.kind == FRC_GK_EMPTY) begin
        black++;
        if (t_first_black < 0) begin
          t_first_black = rel;
          if (t_cvec < 0) holder = "coarse";
          else if (t_issue < 0) holder = "refine_start";
          else if (t_refout < 0) holder = "refine";
          else if (t_motion < 0) holder = "median_occlusion";
          else if (t_winreq < 0 || t_write < 0) holder = "interp_cache";
          else holder = "none";
        end
        t_last_black = rel;
        if (line > black_last_line) black_last_line = line;
        if (run_line == line && group == run_last + 1) begin
          run_last = group;
        end else begin
          close_run();
          run_line  = line;
          run_first = group;
          run_last  = group;
        end
      end
    end
  endtask

endmodule
