// ============================================================================
// tb_frc_cadence.sv : cadence detector against the expected hand-off
// ============================================================================

module tb_frc_cadence;
  import frc_pkg::*;
  import frc_reg_pkg::*;

  int unsigned passed = 0;
  int unsigned failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 30) $display("FAIL %0t: %s", $time, what);
    end
  endfunction

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.25 clk = !clk;

  frc_cfg_t            cfg = '0;
  logic                in_valid = 1'b0;
  logic                in_ready;
  logic                in_discard = 1'b0;
  frc_source_t         in_src = '0;
  logic                out_valid;
  logic                out_ready = 1'b0;
  logic                out_discard;
  frc_source_t         out_src;
  frc_cadence_status_t status;
  frc_events_t         events;

  frc_cadence dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cfg_i        (cfg),
      .src_valid_i  (in_valid),
      .src_ready_o  (in_ready),
      .src_discard_i(in_discard),
      .src_i        (in_src),
      .src_valid_o  (out_valid),
      .src_ready_i  (out_ready),
      .src_discard_o(out_discard),
      .src_o        (out_src),
      .status_o     (status),
      .events_o     (events)
  );

  // ==========================================================================
  // Expected hand-off
  // ==========================================================================
  typedef struct {
    bit     lost;
    int     buf_idx;
    int     number;
    longint stamp;
    longint diff;
    bit     discard;
    int     cadence;
    int     locked;
    int     position;
    int     ev_lock;
    int     ev_release;
    int     ev_repeat;
    bit     bypass;
  } expect_t;

  expect_t expected    [$];
  int      end_release;

  task automatic load_expected(string path);
    int    fd;
    string line;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fgets(
        line, fd
    ) > 0) begin
      expect_t item;
      string   kind;
      int      count;
      item  = '{default: 0};
      count = $sscanf(line, "%s", kind);
      if (count != 1) continue;
      if (kind == "lost") begin
        item.lost = 1'b1;
        expected.push_back(item);
      end else if (kind == "out") begin
        int discard, bypass;
        count = $sscanf(
            line,
            "out %d %d %d %d %d %d %d %d %d %d %d %d",
            item.buf_idx,
            item.number,
            item.stamp,
            item.diff,
            discard,
            item.cadence,
            item.locked,
            item.position,
            item.ev_lock,
            item.ev_release,
            item.ev_repeat,
            bypass
        );
        if (count != 12) $fatal(1, "unparsed line: %s", line);
        item.discard = discard[0];
        item.bypass  = bypass[0];
        expected.push_back(item);
      end else if (kind == "end") begin
        count = $sscanf(line, "end %d", end_release);
        if (count != 1) $fatal(1, "unparsed line: %s", line);
      end else begin
        $fatal(1, "unparsed line: %s", line);
      end
    end
    $fclose(fd);
  endtask

  // ==========================================================================
  // Monitor
  // ==========================================================================
  longint           cycle = 0;
  longint           accept_cycle       [$];
  longint           last_accept;
  int               outstanding = 0;
  int               ev_lock = 0;
  int               ev_release = 0;
  int               ev_repeat = 0;
  int               frames_seen = 0;
  int               foreign_events = 0;
  logic      [31:0] thresh_now;
  frc_time_t        last_listed;
  bit               listed_once = 1'b0;
  bit               out_valid_q = 1'b0;
  longint           valid_rise = -1;

  // Input diff and discard by frame number, for the checks that need no model
  longint           in_diff            [int];
  bit               in_discarded       [int];

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      accept_cycle.delete();
      outstanding = 0;
      ev_lock     = 0;
      ev_release  = 0;
      ev_repeat   = 0;
      out_valid_q = 1'b0;
    end else begin
      // a frame's events come in cycle 3 after its handshake, and a release
      // by the configuration only while no frame is inside
      if (events[FRC_EV_CADENCE_LOCK] != 0 || events[FRC_EV_CADENCE_REPEAT] != 0 ||
          events[FRC_EV_CADENCE_RELEASE] != 0) begin
        check(
            cycle == last_accept + 3 || (outstanding == 0 && events[FRC_EV_CADENCE_LOCK] == 0 &&
                                           events[FRC_EV_CADENCE_REPEAT] == 0),
            $sformatf("events in cycle %0d after the last handshake", cycle - last_accept));
      end
      ev_lock += int'(events[FRC_EV_CADENCE_LOCK]);
      ev_release += int'(events[FRC_EV_CADENCE_RELEASE]);
      ev_repeat += int'(events[FRC_EV_CADENCE_REPEAT]);
      for (int i = 0; i < NumEvents; i++) begin
        if (i != FRC_EV_CADENCE_LOCK && i != FRC_EV_CADENCE_RELEASE &&
            i != FRC_EV_CADENCE_REPEAT && events[i] != '0) begin
          foreign_events++;
        end
      end

      // out_valid_q: the offer of the cycle before is still waiting
      if (out_valid && !out_valid_q) valid_rise = cycle;
      out_valid_q = out_valid && !out_ready;

      if (in_valid && in_ready) begin
        accept_cycle.push_back(cycle);
        last_accept = cycle;
        outstanding++;
        in_diff[int'(in_src.frame_no)]      = longint'(in_src.diff);
        in_discarded[int'(in_src.frame_no)] = in_discard;
      end

      if (out_valid && out_ready) begin
        expect_t item;
        longint  accepted;
        while (expected.size() > 0 && expected[0].lost) void'(expected.pop_front());
        accepted = (accept_cycle.size() > 0) ? accept_cycle.pop_front() : -1;
        outstanding--;
        frames_seen++;
        if (expected.size() == 0) begin
          check(1'b0, $sformatf("frame %0d handed over beyond the expected list", out_src.frame_no
                ));
        end else begin
          item = expected.pop_front();
          check(
              out_src.buf_idx == frc_buf_t'(item.buf_idx) &&
                out_src.frame_no == frc_frame_no_t'(item.number) &&
                out_src.diff == 32'(item.diff),
              $sformatf(
              "frame %0d buffer %0d diff %0d, expected frame %0d buffer %0d diff %0d",
              out_src.frame_no,
              out_src.buf_idx,
              out_src.diff,
              item.number,
              item.buf_idx,
              item.diff
              ));
          check(out_src.stamp == frc_time_t'(item.stamp), $sformatf(
                "frame %0d time %0d, expected %0d", item.number, out_src.stamp, item.stamp));
          check(out_discard == item.discard, $sformatf(
                "frame %0d discard %0d, expected %0d", item.number, out_discard, item.discard));
          check(
              status.cadence == frc_cadence_e'(item.cadence) &&
                status.locked == item.locked[0] && status.position == 4'(item.position),
              $sformatf(
              "frame %0d status %0d/%0d/%0d, expected %0d/%0d/%0d",
              item.number,
              status.cadence,
              status.locked,
              status.position,
              item.cadence,
              item.locked,
              item.position
              ));
          check(
              ev_lock == item.ev_lock && ev_release == item.ev_release &&
                ev_repeat == item.ev_repeat,
              $sformatf(
              "frame %0d events %0d/%0d/%0d, expected %0d/%0d/%0d",
              item.number,
              ev_lock,
              ev_release,
              ev_repeat,
              item.ev_lock,
              item.ev_release,
              item.ev_repeat
              ));
          if (item.bypass) begin
            check(accepted == cycle, $sformatf(
                  "frame %0d passes through in the cycle of its handshake", item.number));
          end else begin
            check(valid_rise == accepted + 4, $sformatf(
                  "frame %0d offered %0d cycles after its handshake, expected 4",
                  item.number,
                  valid_rise - accepted
                  ));
          end
        end
        ev_lock    = 0;
        ev_release = 0;
        ev_repeat  = 0;

        // checks from the rules alone, without the model
        if (out_discard) begin
          check(
              in_discarded[int'(out_src.frame_no)] ||
                in_diff[int'(out_src.frame_no)] <= longint'(thresh_now),
              $sformatf("frame %0d discarded only as a repeat", out_src.frame_no));
        end else begin
          frc_time_t step;
          step = out_src.stamp - last_listed;
          if (listed_once) begin
            check(!step[TimeBits-1], $sformatf("frame %0d time goes back", out_src.frame_no));
          end
          last_listed = out_src.stamp;
          listed_once = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  int stall_percent = 0;

  always @(negedge clk) begin
    out_ready <= ($urandom_range(0, 99) >= stall_percent);
  end

  // ==========================================================================
  // Capture
  // ==========================================================================
  task automatic wait_empty();
    int guard = 0;
    while (outstanding != 0 && guard < 100000) begin
      @(negedge clk);
      guard++;
    end
    check(outstanding == 0, "every frame handed over");
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic run_stimulus(string path);
    int    fd;
    string line;
    string kind;
    string prev_kind;
    int    count;

    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    prev_kind = "";
    while ($fgets(
        line, fd
    ) > 0) begin
      count = $sscanf(line, "%s", kind);
      if (count != 1) continue;
      if (kind == "cfg") begin
        int enable, film, periods;
        longint thresh;
        count = $sscanf(line, "cfg %d %d %d %d", enable, film, periods, thresh);
        if (count != 4) $fatal(1, "unparsed line: %s", line);
        wait_empty();
        cfg.enable                = enable[0];
        cfg.film_mode             = film[0];
        cfg.cadence.lock_periods  = 4'(periods);
        cfg.cadence.repeat_thresh = 32'(thresh);
        thresh_now                = 32'(thresh);
        idle(8);
      end else if (kind == "stall") begin
        count = $sscanf(line, "stall %d", stall_percent);
        if (count != 1) $fatal(1, "unparsed line: %s", line);
      end else if (kind == "reset") begin
        if (prev_kind == "frame") begin
          while (cycle < last_accept + 2) @(negedge clk);
        end else begin
          wait_empty();
        end
        rst_n = 1'b0;
        idle(3);
        rst_n = 1'b1;
        idle(8);
      end else if (kind == "frame") begin
        int buf_idx, number, discard;
        longint stamp, diff;
        count = $sscanf(line, "frame %d %d %d %d %d", buf_idx, number, stamp, diff, discard);
        if (count != 5) $fatal(1, "unparsed line: %s", line);
        in_valid        = 1'b1;
        in_discard      = discard[0];
        in_src.buf_idx  = frc_buf_t'(buf_idx);
        in_src.frame_no = frc_frame_no_t'(number);
        in_src.stamp    = frc_time_t'(stamp);
        in_src.diff     = 32'(diff);
        do begin
          @(posedge clk);
        end while (!in_ready);
        @(negedge clk);
        in_valid   = 1'b0;
        in_discard = 1'b0;
        in_src     = frc_source_t'({$urandom(), $urandom(), $urandom(), $urandom()});
        // the next item may be a reset that must meet this frame inside
        if ($urandom_range(0, 3) == 0) idle($urandom_range(0, 12));
      end else begin
        $fatal(1, "unparsed line: %s", line);
      end
      prev_kind = kind;
    end
    $fclose(fd);
    wait_empty();
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    string stim_path;
    string expect_path;
    if (!$value$plusargs("STIM=%s", stim_path)) $fatal(1, "no +STIM");
    if (!$value$plusargs("EXPECT=%s", expect_path)) $fatal(1, "no +EXPECT");
    load_expected(expect_path);
    check(expected.size() > 0, "expected list is not empty");

    idle(3);
    rst_n = 1'b1;
    idle(4);
    run_stimulus(stim_path);
    idle(20);

    while (expected.size() > 0 && expected[0].lost) void'(expected.pop_front());
    check(expected.size() == 0, $sformatf("%0d expected frames never handed over", expected.size()
          ));
    check(ev_lock == 0 && ev_repeat == 0 && ev_release == end_release, $sformatf(
          "events after the last frame %0d/%0d/%0d, expected 0/%0d/0",
          ev_lock,
          ev_release,
          ev_repeat,
          end_release
          ));
    check(foreign_events == 0, $sformatf("%0d cycles with another unit's event", foreign_events));
    $display("%0d frames handed over", frames_seen);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #1ms;
    $display("FAIL: timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "timeout");
  end

endmodule
