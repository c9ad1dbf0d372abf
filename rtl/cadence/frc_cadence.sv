// ============================================================================
// frc_cadence.sv : 3:2 and 2:2 film cadence detector
// ============================================================================

`include "frc_assert.svh"

module frc_cadence
  import frc_pkg::*;
  import frc_reg_pkg::*;
(
    input  logic                clk_i,
    // Assertions sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the enable, the film bit and the cadence group are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  frc_cfg_t            cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                src_valid_i,
    output logic                src_ready_o,
    input  logic                src_discard_i,
    input  frc_source_t         src_i,
    output logic                src_valid_o,
    input  logic                src_ready_i,
    output logic                src_discard_o,
    output frc_source_t         src_o,
    output frc_cadence_status_t status_o,
    output frc_events_t         events_o
);

  localparam int unsigned WindowBits = 5;
  localparam int unsigned HistBits = WindowBits - 1;
  localparam int unsigned SeenBits = 3;
  localparam int unsigned RunBits = 7;

  typedef logic [WindowBits-1:0] window_t;
  typedef logic [RunBits-1:0] run_t;
  typedef logic [3:0] position_t;

  typedef enum logic [1:0] {
    StIdle     = 2'd0,
    StClassify = 2'd1,
    StDecide   = 2'd2,
    StTime     = 2'd3
  } state_e;

  logic active;

  assign active = cfg_i.enable && cfg_i.film_mode;

  // ==========================================================================
  // Path selection
  // ==========================================================================
  // The path changes only with no frame inside and no offer from capture, so
  // a handshake always completes on the path on which it began.
  state_e state_q;
  state_e state_d;
  logic   send_q;
  logic   pipe_q;
  logic   pipe_empty;

  assign pipe_empty = (state_q == StIdle) && !send_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_q <= 1'b0;
    end else if (pipe_empty && !src_valid_i) begin
      pipe_q <= active;
    end
  end

  // ==========================================================================
  // Input stage
  // ==========================================================================
  logic        accept;
  logic        in_discard_q;
  frc_source_t in_q;
  logic        out_ready;

  assign accept    = pipe_q && pipe_empty && src_valid_i;
  assign out_ready = send_q && src_ready_i;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StIdle:     if (accept) state_d = StClassify;
      StClassify: state_d = StDecide;
      StDecide:   state_d = StTime;
      StTime:     state_d = StIdle;
      default:    state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StIdle;
      in_discard_q <= 1'b0;
      in_q         <= '0;
    end else begin
      state_q <= state_d;
      if (accept) begin
        in_discard_q <= src_discard_i;
        in_q         <= src_i;
      end
    end
  end

  // ==========================================================================
  // Frame class
  // ==========================================================================
  // A repeat is at most CAD_THRESH and a new frame above four times it.
  // The band between, and a frame without a previous one, break the window.
  localparam logic [DiffSumBits-1:0] NoPrevious = '1;

  logic                        is_repeat_q;
  logic                        is_new_q;
  logic      [DiffSumBits+1:0] new_floor;
  frc_time_t                   prev_stamp_q;
  frc_time_t                   stamp_step_q;

  assign new_floor = {cfg_i.cadence.repeat_thresh, 2'b00};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      is_repeat_q  <= 1'b0;
      is_new_q     <= 1'b0;
      stamp_step_q <= '0;
    end else if (state_q == StClassify) begin
      is_repeat_q  <= (in_q.diff != NoPrevious) && (in_q.diff <= cfg_i.cadence.repeat_thresh);
      is_new_q     <= (in_q.diff != NoPrevious) && ((DiffSumBits + 2)'(in_q.diff) > new_floor);
      stamp_step_q <= in_q.stamp - prev_stamp_q;
    end
  end

  // ==========================================================================
  // Window and runs
  // ==========================================================================
  // hist_q holds the classes of up to four earlier frames, newest in bit 0,
  // a repeat as 1. seen_q counts how many of them are valid.
  logic      [HistBits-1:0] hist_q;
  logic      [SeenBits-1:0] seen_q;
  run_t                     run32_q;
  run_t                     run22_q;
  window_t                  window;
  logic                     in_pattern;
  logic                     follow32;
  logic                     follow22;
  position_t                position32;
  position_t                position22;
  logic                     match32;
  logic                     match22;

  assign window = {hist_q, is_repeat_q};
  assign in_pattern = active && !in_discard_q && (is_repeat_q || is_new_q) &&
      (seen_q == SeenBits'(HistBits));

  always_comb begin
    match32    = 1'b1;
    position32 = '0;
    unique case (window)
      5'b11010: position32 = 4'd0;
      5'b10101: position32 = 4'd1;
      5'b01011: position32 = 4'd2;
      5'b10110: position32 = 4'd3;
      5'b01101: position32 = 4'd4;
      default:  match32 = 1'b0;
    endcase
  end

  always_comb begin
    match22    = 1'b1;
    position22 = '0;
    unique case (window)
      5'b01010: position22 = 4'd0;
      5'b10101: position22 = 4'd1;
      default:  match22 = 1'b0;
    endcase
  end

  assign follow32 = in_pattern && match32;
  assign follow22 = in_pattern && match22;

  function automatic run_t step_run(logic follow, run_t run);
    if (!follow) return '0;
    return (run == '1) ? run : run + 1'b1;
  endfunction

  run_t run32_next;
  run_t run22_next;
  run_t need32;
  run_t need22;
  run_t periods;

  assign run32_next = step_run(follow32, run32_q);
  assign run22_next = step_run(follow22, run22_q);
  assign periods    = (cfg_i.cadence.lock_periods == '0) ? run_t'(1) :
      run_t'(cfg_i.cadence.lock_periods);
  assign need32 = (periods << 2) + periods;
  assign need22 = periods << 1;

  // ==========================================================================
  // Lock
  // ==========================================================================
  frc_cadence_e        mode_q;
  frc_cadence_e        mode_d;
  logic                locked_q;
  logic                locked_d;
  frc_cadence_status_t status_q;
  frc_cadence_status_t status_d;
  logic                lock_event;
  logic                release_event;
  logic                repeat_event;
  logic                keep_lock;
  logic                out_discard_d;
  logic                use_middle_d;
  position_t           locked_position;

  assign keep_lock = (mode_q == FRC_CADENCE_32) ? follow32 : follow22;
  assign locked_position = (mode_d == FRC_CADENCE_32) ? position32 : position22;

  always_comb begin
    mode_d        = mode_q;
    locked_d      = locked_q;
    status_d      = status_q;
    lock_event    = 1'b0;
    release_event = 1'b0;
    repeat_event  = 1'b0;
    out_discard_d = in_discard_q;
    use_middle_d  = 1'b0;

    if (!active) begin
      release_event = locked_q;
      locked_d      = 1'b0;
      mode_d        = FRC_CADENCE_VIDEO;
      status_d      = '0;
    end else if (state_q == StDecide) begin
      if (locked_q && !keep_lock) begin
        release_event = 1'b1;
        locked_d      = 1'b0;
        mode_d        = FRC_CADENCE_VIDEO;
      end else if (!locked_q && follow32 && (run32_next >= need32)) begin
        lock_event = 1'b1;
        locked_d   = 1'b1;
        mode_d     = FRC_CADENCE_32;
      end else if (!locked_q && follow22 && (run22_next >= need22)) begin
        lock_event = 1'b1;
        locked_d   = 1'b1;
        mode_d     = FRC_CADENCE_22;
      end

      // a frame that releases the lock is handled as video
      if (locked_d) begin
        status_d      = '{cadence: mode_d, locked: 1'b1, position: locked_position};
        repeat_event  = is_repeat_q;
        out_discard_d = in_discard_q || is_repeat_q;
        use_middle_d  = !is_repeat_q && (mode_d == FRC_CADENCE_32) && (position32 == 4'd3);
      end else if (follow32 && (!follow22 || (run32_next >= run22_next))) begin
        status_d = '{cadence: FRC_CADENCE_32, locked: 1'b0, position: position32};
      end else if (follow22) begin
        status_d = '{cadence: FRC_CADENCE_22, locked: 1'b0, position: position22};
      end else begin
        status_d = '0;
      end
    end
  end

  // A break, a discarded frame or an inactive detector empties the window.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_q   <= '0;
      seen_q   <= '0;
      run32_q  <= '0;
      run22_q  <= '0;
      mode_q   <= FRC_CADENCE_VIDEO;
      locked_q <= 1'b0;
      status_q <= '0;
    end else begin
      mode_q   <= mode_d;
      locked_q <= locked_d;
      status_q <= status_d;
      if (!active || (!pipe_q && src_valid_i)) begin
        seen_q  <= '0;
        run32_q <= '0;
        run22_q <= '0;
      end else if (state_q == StDecide) begin
        run32_q <= run32_next;
        run22_q <= run22_next;
        if (!in_discard_q && (is_repeat_q || is_new_q)) begin
          hist_q <= window[HistBits-1:0];
          seen_q <= (seen_q == SeenBits'(HistBits)) ? seen_q : seen_q + 1'b1;
        end else begin
          seen_q <= '0;
        end
      end
    end
  end

  // ==========================================================================
  // Film time and output stage
  // ==========================================================================
  // At position 3 of 3:2 the film time is the midpoint between the stamp of
  // the frame before and the frame's own stamp, half a period before it.
  logic        out_discard_q;
  logic        use_middle_q;
  frc_source_t out_q;
  frc_time_t   middle;

  assign middle = prev_stamp_q + (stamp_step_q >> 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_discard_q <= 1'b0;
      use_middle_q  <= 1'b0;
      prev_stamp_q  <= '0;
      out_q         <= '0;
      send_q        <= 1'b0;
    end else begin
      if (state_q == StDecide) begin
        out_discard_q <= out_discard_d;
        use_middle_q  <= use_middle_d;
      end
      if (state_q == StTime) begin
        out_q       <= in_q;
        out_q.stamp <= use_middle_q ? middle : in_q.stamp;
        if (!in_discard_q) begin
          prev_stamp_q <= in_q.stamp;
        end
      end
      if (state_q == StTime) begin
        send_q <= 1'b1;
      end else if (out_ready) begin
        send_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Ports
  // ==========================================================================
  always_comb begin
    if (pipe_q) begin
      src_ready_o   = pipe_empty;
      src_valid_o   = send_q;
      src_discard_o = out_discard_q;
      src_o         = out_q;
    end else begin
      src_ready_o   = src_ready_i;
      src_valid_o   = src_valid_i;
      src_discard_o = src_discard_i;
      src_o         = src_i;
    end
  end

  frc_events_t events_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
    end else begin
      events_q                         <= '0;
      events_q[FRC_EV_CADENCE_LOCK]    <= EventIncBits'(lock_event);
      events_q[FRC_EV_CADENCE_RELEASE] <= EventIncBits'(release_event);
      events_q[FRC_EV_CADENCE_REPEAT]  <= EventIncBits'(repeat_event);
    end
  end

  assign events_o = events_q;
  assign status_o = status_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifdef FRC_ASSERT_ON
  // Time of the last frame listed through the detector
  frc_time_t last_listed_q;
  logic      listed_once_q;
  logic      listed;
  frc_time_t listed_step;

  assign listed      = src_valid_o && src_ready_i && !src_discard_o;
  assign listed_step = src_o.stamp - last_listed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_listed_q <= '0;
      listed_once_q <= 1'b0;
    end else if (!cfg_i.enable) begin
      listed_once_q <= 1'b0;
    end else if (listed) begin
      last_listed_q <= src_o.stamp;
      listed_once_q <= 1'b1;
    end
  end

  `FRC_ASSERT(ListedTimesForward, listed && listed_once_q |-> !listed_step[TimeBits-1])
`endif

  `FRC_ASSERT_STABLE(OutputHeld, src_valid_o, src_ready_i, {src_o, src_discard_o})
  `FRC_ASSERT_STABLE(InputHeld, src_valid_i, src_ready_o, {src_i, src_discard_i})
  `FRC_ASSERT(PathChangesWhenQuiet, pipe_q != $past(pipe_q) |-> $past(pipe_empty && !src_valid_i))
  `FRC_ASSERT(LockedNeedsActive, locked_q |-> $past(active))
  `FRC_ASSERT(LockedHasCadence, locked_q |-> (mode_q != FRC_CADENCE_VIDEO))
  `FRC_ASSERT(StatusLockedMatches, status_o.locked == locked_q)
  `FRC_ASSERT(RepeatOnlyWhenLocked, repeat_event |-> locked_d)
  `FRC_ASSERT(OneFrameInside, send_q |-> (state_q == StIdle))
  `FRC_ASSERT_KNOWN(OutputKnown, {src_valid_o, src_ready_o})
  `FRC_COVER(Lock32, lock_event && (mode_d == FRC_CADENCE_32))
  `FRC_COVER(Lock22, lock_event && (mode_d == FRC_CADENCE_22))
  `FRC_COVER(ReleaseOnBreak, release_event && active)
  `FRC_COVER(MiddleTime, send_q && use_middle_q)
  `FRC_COVER(SequencerStall, send_q && !src_ready_i)

endmodule
