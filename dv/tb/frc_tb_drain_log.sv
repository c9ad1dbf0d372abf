// ============================================================================
// frc_tb_drain_log.sv : drained groups sent co-sited or black
// ============================================================================

`define DRAIN_LOG_DRAIN frc_tb.u_dut.u_interp.u_drain

module frc_tb_drain_log
  import frc_pkg::*;
(
    input logic clk_i
);

  int     fd;
  string  out_dir;
  int     frame;
  longint words;
  longint frame_groups;
  longint cosited;
  longint black;
  bit     open;
  bit     in_reset;

  // frame given up
  bit     giving_up;
  longint given_up;
  longint give_first;
  longint give_last;

  initial begin
    frame     = -1;
    open      = 1'b0;
    giving_up = 1'b0;
    in_reset  = 1'b1;
    if (!$value$plusargs("OUTDIR=%s", out_dir)) begin
      out_dir = ".";
    end
    fd = $fopen({out_dir, "/drain.log"}, "w");
    if (fd == 0) begin
      $fatal(1, "drain log: cannot write %s/drain.log", out_dir);
    end
    $fdisplay(fd, "# F frame cycle                first word sent");
    $fdisplay(fd, "# C frame word cycle           word sent co-sited (UNDERFLOW), cycle counted");
    $fdisplay(fd, "# B frame word cycle           word sent black (HARD_UNDERFLOW), cycle counted");
    $fdisplay(fd, "# E frame words cosited black  frame left, words sent and flagged");
    $fdisplay(fd, "# G frame first last groups    frame given up, groups counted black");
    $fdisplay(fd, "# X cycle                      drain reset");
    $fdisplay(fd, "# U cycle underflow hard word  counter pulse that no word explains");
    $fdisplay(fd, "# words are numbered in raster order from 0, cycles are core cycles");
  end

  // ==========================================================================
  // Frame records
  // ==========================================================================
  function automatic void close_frame();
    if (open) begin
      $fdisplay(fd, "E %0d %0d %0d %0d", frame, words, cosited, black);
      $fflush(fd);
      open = 1'b0;
    end
    if (giving_up) begin
      $fdisplay(fd, "G %0d %0d %0d %0d", frame, give_first, give_last, given_up);
      giving_up = 1'b0;
    end
  endfunction

  function automatic void open_frame(longint cycle);
    close_frame();
    frame++;
    words        = 0;
    cosited      = 0;
    black        = 0;
    frame_groups = longint'(`DRAIN_LOG_DRAIN.line_groups_i) * longint'(`DRAIN_LOG_DRAIN.height_i);
    open         = 1'b1;
    $fdisplay(fd, "F %0d %0d", frame, cycle);
  endfunction

  // ==========================================================================
  // Sampling
  // ==========================================================================
  // The drain raises its counter outputs in the cycle in which it pushes a
  // group into its two-word output queue (u_out), and the word leaves the
  // queue at least one cycle later. The flags are queued with the pushes and
  // logged when their word is accepted. A black count without a push is a
  // frame given up, and any other pulse without a push is unexplained.
  bit          flag_underflow[$];
  int unsigned flag_hard[$];
  longint      flag_cycle[$];

  always @(posedge clk_i) begin
    longint      cycle;
    bit          sent;
    bit          push;
    bit          underflow;
    int unsigned hard;
    bit          word_underflow;
    int unsigned word_hard;
    longint      word_cycle;
    cycle     = longint'(frc_tb.core_cycles);
    sent      = `DRAIN_LOG_DRAIN.out_valid_o && `DRAIN_LOG_DRAIN.out_ready_i;
    push      = `DRAIN_LOG_DRAIN.u_out.in_valid_i && `DRAIN_LOG_DRAIN.u_out.in_ready_o;
    underflow = `DRAIN_LOG_DRAIN.underflow_o;
    hard      = int'(`DRAIN_LOG_DRAIN.hard_underflow_o);

    if (!`DRAIN_LOG_DRAIN.rst_ni) begin
      if (!in_reset) begin
        close_frame();
        $fdisplay(fd, "X %0d", cycle);
        $fflush(fd);
      end
      in_reset = 1'b1;
      flag_underflow.delete();
      flag_hard.delete();
      flag_cycle.delete();
    end else begin
      in_reset = 1'b0;

      // word accepted
      if (sent) begin
        if (flag_underflow.size() == 0) begin
          $fdisplay(fd, "U %0d 0 0 1", cycle);
          word_underflow = 1'b0;
          word_hard      = 0;
          word_cycle     = cycle;
        end else begin
          word_underflow = flag_underflow.pop_front();
          word_hard      = flag_hard.pop_front();
          word_cycle     = flag_cycle.pop_front();
        end
        if (`DRAIN_LOG_DRAIN.out_o.first) begin
          open_frame(cycle);
        end
        if (open && !(word_underflow && word_hard != 0) && word_hard <= 1) begin
          if (word_underflow) begin
            $fdisplay(fd, "C %0d %0d %0d", frame, words, word_cycle);
            cosited++;
          end else if (word_hard == 1) begin
            $fdisplay(fd, "B %0d %0d %0d", frame, words, word_cycle);
            black++;
          end
          words++;
          if (words == frame_groups) begin
            close_frame();
          end
        end else if (word_underflow || word_hard != 0) begin
          $fdisplay(fd, "U %0d %0d %0d 1", cycle, word_underflow, word_hard);
        end
      end

      // word pushed, or a count without a word
      if (push) begin
        flag_underflow.push_back(underflow);
        flag_hard.push_back(hard);
        flag_cycle.push_back(cycle);
      end else if (hard != 0 && !underflow) begin
        if (!giving_up) begin
          close_frame();
          frame++;
          giving_up    = 1'b1;
          given_up     = 0;
          give_first   = cycle;
          frame_groups = longint'(`DRAIN_LOG_DRAIN.line_groups_i) *
              longint'(`DRAIN_LOG_DRAIN.height_i);
        end
        given_up += longint'(hard);
        give_last = cycle;
        if (given_up >= frame_groups) begin
          close_frame();
        end
      end else if (underflow || hard != 0) begin
        $fdisplay(fd, "U %0d %0d %0d 0", cycle, underflow, hard);
      end
    end
  end

endmodule
