// ============================================================================
// frc_frame_timer.sv : core timebase, frame starts and line period
// ============================================================================

`include "frc_assert.svh"

module frc_frame_timer
  import frc_pkg::*;
  import frc_reg_pkg::*;
  import frc_timing_pkg::*;
(
    input logic clk_i,
    // Assertions sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic link_rst_ni,

    input logic        enable_i,
    input frc_raster_t raster_i,

    // raster configuration to clk_out
    output logic        raster_valid_o,
    input  logic        raster_ready_i,
    output frc_raster_t raster_o,

    // frame and line starts from clk_out
    input logic frame_pulse_i,
    input logic frame_restart_i,
    input logic line_pulse_i,

    // vertical total of the frame accepted in this cycle, and its release
    input  logic                    total_valid_i,
    input  logic    [VTimeBits-1:0] total_i,
    output logic                    release_valid_o,
    input  logic                    release_ready_i,
    output logic    [VTimeBits-1:0] release_total_o,
    output logic                    accept_o,
    output logic                    ignore_o,
    output period_t                 period_o,

    output frc_time_t   now_o,
    output logic        frame_apply_o,
    output logic        frame_start_o,
    output logic        frame_restart_o,
    output frc_time_t   frame_stamp_o,
    output frc_time_t   frame_length_o,
    output logic        active_soon_o,
    output logic        active_near_o,
    output frc_events_t events_o
);

  localparam int unsigned WindowLines = 64;
  localparam int unsigned WindowBits = $clog2(WindowLines);
  localparam int unsigned HalfBits = PeriodBits / 2;
  localparam int unsigned PartBits = VTimeBits + HalfBits;
  localparam int unsigned ProductBits = VTimeBits + PeriodBits;

  typedef logic [WindowBits-1:0] window_t;
  typedef logic [PartBits-1:0] part_t;
  typedef logic [ProductBits-1:0] product_t;

  // ==========================================================================
  // Timebase
  // ==========================================================================
  frc_time_t now_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  assign now_o = now_q;

  // ==========================================================================
  // Raster configuration
  // ==========================================================================
  // The sent copy is cleared by a reset of either domain, so a configuration
  // lost in a flushed crossing is sent again once the crossing is back.
  frc_raster_t sent_q;
  logic        send_q;
  logic        send_needed;
  logic        in_flight;

  assign send_needed = (raster_i != sent_q) && (raster_i.enable || sent_q.enable);

  always_ff @(posedge clk_i or negedge link_rst_ni) begin
    if (!link_rst_ni) begin
      sent_q <= '0;
      send_q <= 1'b0;
    end else if (send_q) begin
      if (raster_ready_i) begin
        send_q <= 1'b0;
      end
    end else if (send_needed) begin
      sent_q <= raster_i;
      send_q <= 1'b1;
    end
  end

  assign raster_valid_o = send_q;
  assign raster_o       = sent_q;

  // A frame start that arrives while a configuration is on its way may
  // belong to the timing before it, so it is dropped. The vertical total
  // of the frame is then always that of the last configuration sent.
  assign in_flight      = send_q || !raster_ready_i;

  // ==========================================================================
  // Line period
  // ==========================================================================
  // Windows of 64 lines run back to back, starting at the first line start
  // after enable. Clearing enable abandons the window in progress.
  logic    window_open_q;
  window_t window_lines_q;
  period_t window_cycles_q;
  period_t window_cycles_next;
  logic    window_done;
  period_t period_q;

  assign window_cycles_next = (window_cycles_q == '1) ? window_cycles_q : window_cycles_q + 1'b1;
  assign window_done        = enable_i && line_pulse_i && window_open_q && (window_lines_q == '1);

  always_ff @(posedge clk_i or negedge link_rst_ni) begin
    if (!link_rst_ni) begin
      window_open_q   <= 1'b0;
      window_lines_q  <= '0;
      window_cycles_q <= '0;
    end else begin
      window_cycles_q <= window_cycles_next;
      if (!enable_i) begin
        window_open_q <= 1'b0;
      end else if (line_pulse_i) begin
        window_lines_q <= window_lines_q + 1'b1;
        if (!window_open_q || window_done) begin
          window_open_q   <= 1'b1;
          window_lines_q  <= '0;
          window_cycles_q <= period_t'(1);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_q <= '0;
    end else if (window_done) begin
      period_q <= window_cycles_q;
    end
  end

  // ==========================================================================
  // Frame start
  // ==========================================================================
  // S(n) is taken in the cycle it arrives and applied three cycles later,
  // which leaves two stages for E(n) = (V(n) * P64) >> 6. A frame start
  // ignored while enabled, which begins a raster that starts again, goes
  // through the same stages with the configured total, so the sequencer can
  // schedule from it.
  logic                      accept;
  logic                      restart;
  logic                      link_live_q;
  logic                      arrive_q;
  logic                      multiply_q;
  logic                      apply_q;
  logic                      start_q;
  logic      [          3:0] restart_q;
  logic      [VTimeBits-1:0] lines_q;
  period_t                   period_taken_q;
  part_t                     part_low_q;
  part_t                     part_high_q;
  product_t                  product_q;
  frc_time_t                 stamp_q;
  frc_time_t                 length_q;

  // The line start crossing sees an output reset through its own
  // synchronizer, which may resolve a cycle after the link reset. A frame
  // start that arrives after the link reset has cleared the sent
  // configuration is dropped, as the crossing would drop it.
  always_ff @(posedge clk_i or negedge link_rst_ni) begin
    if (!link_rst_ni) begin
      link_live_q <= 1'b0;
    end else begin
      link_live_q <= 1'b1;
    end
  end

  // The raster marks the first frame start after it starts. That start is
  // ignored even when the handshake of the configuration it started from has
  // already completed, because the two cross apart.
  assign accept   = frame_pulse_i && enable_i && link_live_q && !in_flight && !frame_restart_i;
  assign restart  = frame_pulse_i && enable_i && link_live_q && (in_flight || frame_restart_i);
  assign accept_o = accept;
  assign ignore_o = frame_pulse_i && !accept;
  assign period_o = period_q;

  logic [VTimeBits-1:0] frame_total;

  assign frame_total = total_valid_i ? total_i : sent_q.v_total;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrive_q       <= 1'b0;
      multiply_q     <= 1'b0;
      apply_q        <= 1'b0;
      start_q        <= 1'b0;
      restart_q      <= '0;
      lines_q        <= '0;
      period_taken_q <= '0;
      part_low_q     <= '0;
      part_high_q    <= '0;
      product_q      <= '0;
      stamp_q        <= '0;
      length_q       <= '0;
    end else begin
      arrive_q   <= accept || restart;
      multiply_q <= arrive_q;
      apply_q    <= multiply_q;
      start_q    <= apply_q;
      restart_q  <= {restart_q[2:0], restart};
      if (accept || restart) begin
        lines_q        <= restart ? sent_q.v_total : frame_total;
        period_taken_q <= period_q;
      end
      if (arrive_q) begin
        part_low_q  <= part_t'(lines_q) * part_t'(period_taken_q[HalfBits-1:0]);
        part_high_q <= part_t'(lines_q) * part_t'(period_taken_q[PeriodBits-1:HalfBits]);
      end
      if (multiply_q) begin
        product_q <= {part_high_q, HalfBits'(0)} + product_t'(part_low_q);
      end
      if (apply_q) begin
        stamp_q  <= now_q;
        length_q <= TimeBits'(product_q >> WindowBits);
      end
    end
  end

  assign frame_apply_o   = apply_q && !restart_q[2];
  assign frame_start_o   = start_q && !restart_q[3];
  assign frame_restart_o = start_q && restart_q[3];
  assign frame_stamp_o   = stamp_q;
  assign frame_length_o  = length_q;

  // ==========================================================================
  // Frame release
  // ==========================================================================
  logic                 release_q;
  logic [VTimeBits-1:0] release_total_q;

  always_ff @(posedge clk_i or negedge link_rst_ni) begin
    if (!link_rst_ni) begin
      release_q       <= 1'b0;
      release_total_q <= '0;
    end else if (accept && total_valid_i) begin
      release_q       <= 1'b1;
      release_total_q <= total_i;
    end else if (release_ready_i) begin
      release_q <= 1'b0;
    end
  end

  assign release_valid_o = release_q;
  assign release_total_o = release_total_q;

  // ==========================================================================
  // Active soon
  // ==========================================================================
  // The frame start arrives with the line start of line 0, so the lines
  // counted after it give the line number directly. Neither level depends on
  // the enable, because the last frame before a disable needs both for its
  // drain and rescue reads. They are then kept until a frame start is applied
  // after the next enable.
  //
  // After a link reset the ignored frame start of the restarted raster starts
  // the count, with the configured total that the raster starts from, so the
  // replay of the frame held in the core has both levels and a first-word
  // deadline.
  typedef logic [VTimeBits-1:0] line_t;

  line_t soon_line_q;
  line_t line_count_q;
  logic  counting_q;
  logic  soon_q;
  logic  soon_reached;
  logic  count_restart;

  assign soon_reached  = counting_q && (line_count_q >= soon_line_q);
  assign count_restart = restart && !counting_q;

  always_ff @(posedge clk_i or negedge link_rst_ni) begin
    if (!link_rst_ni) begin
      soon_line_q  <= '0;
      line_count_q <= '0;
      counting_q   <= 1'b0;
      soon_q       <= 1'b0;
    end else begin
      if (accept || count_restart) begin
        counting_q <= 1'b1;
      end

      if (accept) begin
        soon_line_q  <= frame_total - sent_q.v_active - line_t'(1);
        line_count_q <= '0;
      end else if (count_restart) begin
        soon_line_q  <= sent_q.v_total - sent_q.v_active - line_t'(1);
        line_count_q <= '0;
      end else if (line_pulse_i && (line_count_q != '1)) begin
        line_count_q <= line_count_q + line_t'(1);
      end

      // The level of the frame before is kept until the new start is applied.
      if (frame_apply_o) begin
        soon_q <= soon_reached;
      end else if (!(arrive_q || multiply_q) || restart_q[1:0] != '0) begin
        soon_q <= soon_q || soon_reached;
      end
    end
  end

  assign active_soon_o = soon_q;

  // ==========================================================================
  // Active near
  // ==========================================================================
  // The first active line start is expected one line period after the line
  // start that raised active_soon, taking the period from the two line starts
  // before. The count is loaded two cycles short, for the count and the level
  // register, so active_near rises NearLead cycles before that arrival.
  // Without a period from the same raster frame, or on a line shorter than
  // the lead, active_near rises with active_soon.
  localparam int unsigned LineCycleBits = PeriodBits - WindowBits;
  localparam int unsigned NearLead = 32;

  typedef logic [LineCycleBits-1:0] line_cycles_t;

  localparam line_cycles_t NearLoadCut = line_cycles_t'(NearLead + 2);

  line_cycles_t line_cycles_q;
  line_cycles_t near_left_q;
  logic         line_seen_q;
  logic         period_known;
  logic         near_q;
  logic         near_reached;

  assign period_known = line_seen_q && !frame_pulse_i && (line_cycles_q != '1);
  assign near_reached = soon_reached && ((line_count_q != soon_line_q) || (near_left_q == '0));

  always_ff @(posedge clk_i or negedge link_rst_ni) begin
    if (!link_rst_ni) begin
      line_cycles_q <= '1;
      near_left_q   <= '0;
      line_seen_q   <= 1'b0;
      near_q        <= 1'b0;
    end else begin
      if (line_pulse_i) begin
        line_seen_q <= 1'b1;
      end

      if (line_pulse_i) begin
        line_cycles_q <= line_cycles_t'(1);
        near_left_q   <= (period_known && (line_cycles_q > NearLoadCut)) ?
            line_cycles_q - NearLoadCut : '0;
      end else begin
        if (line_cycles_q != '1) begin
          line_cycles_q <= line_cycles_q + line_cycles_t'(1);
        end
        if (near_left_q != '0) begin
          near_left_q <= near_left_q - line_cycles_t'(1);
        end
      end

      // same update rule as active_soon
      if (frame_apply_o) begin
        near_q <= near_reached;
      end else if (!(arrive_q || multiply_q) || restart_q[1:0] != '0) begin
        near_q <= near_q || near_reached;
      end
    end
  end

  assign active_near_o = near_q;

  always_comb begin
    events_o                   = '0;
    events_o[FRC_EV_OUT_FRAME] = EventIncBits'(frame_apply_o);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `FRC_ASSERT(ApplyWhileEnabled, frame_apply_o |-> enable_i)
  `FRC_ASSERT(RestartWithFrame, frame_restart_i |-> frame_pulse_i)
  `FRC_ASSERT(StartFollowsApply, frame_start_o == $past(frame_apply_o))
  `FRC_ASSERT(FramesApart, accept || restart |-> !(arrive_q || multiply_q || apply_q))
  `FRC_ASSERT(StampHeld, !apply_q |=> $stable(frame_stamp_o) && $stable(frame_length_o))
  `FRC_ASSERT(RestartAlone, frame_restart_o |-> !frame_start_o)
  `FRC_ASSERT_CLK(SendHeld, raster_valid_o && !raster_ready_i |=> raster_valid_o && $stable
                            (raster_o), clk_i, link_rst_ni)
  `FRC_ASSERT_CLK(ReleaseSentOnce, accept && total_valid_i |-> !release_q || release_ready_i,
                  clk_i, link_rst_ni)
  `FRC_ASSERT(NearNeedsSoon, active_near_o |-> active_soon_o)
  `FRC_ASSERT(SoonLowAtStart, frame_start_o && !$past(soon_reached) |-> !active_soon_o)
  `FRC_COVER(SoonAtStart, frame_start_o && active_soon_o)
  `FRC_COVER(NearAfterSoon, active_near_o && !$past(active_near_o) && $past(active_soon_o))
  `FRC_COVER(FrameDroppedInFlight, frame_pulse_i && enable_i && in_flight)
  `FRC_COVER(WindowDone, window_done)
  `FRC_COVER(WindowSaturated, window_open_q && (window_cycles_q == '1))

endmodule
