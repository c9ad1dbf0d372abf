// ============================================================================
// frc_raster_fv.sv : raster counter bound and vertical step properties
// ============================================================================

`include "frc_assert.svh"

module frc_raster_fv
  import frc_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic [511:0] choice_i
);

  typedef logic signed [VTimeBits+1:0] vdiff_t;

  // ==========================================================================
  // Free choices
  // ==========================================================================
  typedef struct packed {
    logic                 stepped;
    logic [VTimeBits-1:0] step;
    logic                 send;
    frc_raster_t          cfg;
    vdiff_t               delta;
    logic                 frame_busy;
    logic                 line_busy;
    logic                 word_valid;
    frc_out_word_t        word;
  } choice_t;

  choice_t pick;

  assign pick = choice_t'(choice_i[$bits(choice_t)-1:0]);

  // ==========================================================================
  // Reset at the first cycle only
  // ==========================================================================
`ifdef FORMAL
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  ResetFirst :
  assume property (@(posedge clk_i) first_q == !rst_ni);
`endif

  // ==========================================================================
  // Mode and step limit, drawn in reset and held
  // ==========================================================================
  // In stepped mode the configuration source behaves as the lock servo must:
  // each vertical total it sends is within the step limit of the one it sent
  // before, and it sends at most once per output frame. In free mode it may
  // send anything at any time.
  logic                 stepped_q;
  logic [VTimeBits-1:0] step_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
`ifdef FORMAL
      stepped_q <= pick.stepped;
      step_q    <= pick.step;
`else
      // Simulation checks the stepped source on small rasters.
      stepped_q <= 1'b1;
      step_q    <= VTimeBits'(pick.step[1:0]);
`endif
    end
  end

  // ==========================================================================
  // Configuration source
  // ==========================================================================
  logic                        boundary;
  logic                        sent_q;
  logic                        sent_frame_q;
  logic        [VTimeBits-1:0] last_total_q;
  frc_raster_t                 cfg;
  vdiff_t                      delta;
  vdiff_t                      stepped_total;
  logic                        step_ok;
  logic                        sane_total;
  logic                        cfg_valid;

  always_comb begin
    cfg = pick.cfg;
`ifndef FORMAL
    // The frame pulse check of the raster needs two groups a line or two
    // lines a frame, so simulation keeps to rasters of that size.
    cfg.h_total      = HTimeBits'(pick.cfg.h_total[5:0]) + HTimeBits'(8);
    cfg.h_active     = HTimeBits'(pick.cfg.h_active[5:0]);
    cfg.h_sync_start = HTimeBits'(pick.cfg.h_sync_start[5:0]);
    cfg.h_sync_end   = HTimeBits'(pick.cfg.h_sync_end[5:0]);
    cfg.v_total      = VTimeBits'(pick.cfg.v_total[3:0]) + VTimeBits'(2);
    cfg.v_active     = VTimeBits'(pick.cfg.v_active[3:0]);
    cfg.v_sync_start = VTimeBits'(pick.cfg.v_sync_start[3:0]);
    cfg.v_sync_end   = VTimeBits'(pick.cfg.v_sync_end[3:0]);
    cfg.enable       = pick.cfg.enable || pick.cfg.v_sync_end[11:10] != '0;
`endif
`ifdef FORMAL
    delta = pick.delta;
`else
    delta = vdiff_t'(signed'(pick.delta[2:0]));
`endif
    stepped_total = vdiff_t'({1'b0, last_total_q}) + delta;
    if (stepped_q && sent_q) begin
      cfg.v_total = VTimeBits'(stepped_total);
    end
  end

  assign step_ok = !stepped_q || !sent_q
                   || (delta <= vdiff_t'({1'b0, step_q}) && -delta <= vdiff_t'({1'b0, step_q})
                       && stepped_total >= 0 && stepped_total < vdiff_t'(1 << VTimeBits)
                       && !sent_frame_q);
`ifndef FORMAL
  assign sane_total = stepped_total >= vdiff_t'(2);
`else
  assign sane_total = 1'b1;
`endif
  assign cfg_valid = pick.send && step_ok && (!stepped_q || !sent_q || sane_total);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q       <= 1'b0;
      sent_frame_q <= 1'b0;
      last_total_q <= '0;
    end else begin
      if (cfg_valid) begin
        sent_q       <= 1'b1;
        last_total_q <= cfg.v_total;
      end
      sent_frame_q <= cfg_valid || (sent_frame_q && !boundary);
    end
  end

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                 frame_pulse;
  logic                 line_pulse;
  logic                 word_ready;
  logic                 vid_de;
  logic                 vid_hsync;
  logic                 vid_vsync;
  logic [GroupBits-1:0] vid_data;

  frc_raster u_raster (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_valid_i  (cfg_valid),
      .cfg_i        (cfg),
      .release_valid_i(1'b0),
      .release_total_i('0),
      .frame_pulse_o(frame_pulse),
      /* verilator lint_off PINCONNECTEMPTY */
      .frame_restart_o(),
      /* verilator lint_on PINCONNECTEMPTY */
      .frame_busy_i (pick.frame_busy),
      .line_pulse_o (line_pulse),
      .line_busy_i  (pick.line_busy),
      .word_valid_i (pick.word_valid),
      .word_ready_o (word_ready),
      .word_i       (pick.word),
      .vid_de_o     (vid_de),
      .vid_hsync_o  (vid_hsync),
      .vid_vsync_o  (vid_vsync),
      .vid_data_o   (vid_data)
  );

  // ==========================================================================
  // Reference of the configuration in force
  // ==========================================================================
  // The raster takes the newest configuration at a frame start, or at once
  // while it is stopped.
  logic                        running;
  logic        [HTimeBits-3:0] group;
  logic        [VTimeBits-1:0] line;
  frc_raster_t                 active;
  frc_raster_t                 newest_q;
  frc_raster_t                 newest;
  frc_raster_t                 expect_q;
  logic        [HTimeBits-3:0] line_groups;
  logic                        frame_end;
  logic                        continues;
  vdiff_t                      next_step;

  assign running = u_raster.running_q;
  assign group = u_raster.group_q;
  assign line = u_raster.line_q;
  assign active = u_raster.active_q;
  assign line_groups = active.h_total[HTimeBits-1:2];

  assign frame_end = running && (32'(group) + 1 >= 32'(line_groups))
                     && (32'(line) + 1 >= 32'(active.v_total));
  assign boundary = frame_end || !running;
  assign newest = cfg_valid ? cfg : newest_q;
  assign continues = frame_end && newest.enable;
  assign next_step = vdiff_t'({1'b0, newest.v_total}) - vdiff_t'({1'b0, active.v_total});

  localparam frc_raster_t RasterReset = '{hsync_high: 1'b1, vsync_high: 1'b1, default: '0};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      newest_q <= RasterReset;
      expect_q <= RasterReset;
    end else begin
      newest_q <= newest;
      if (boundary && (running || newest.enable)) begin
        expect_q <= newest;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  logic group_ok;
  logic line_ok;
  logic origin_ok;
  logic step_kept;

  assign group_ok  = !running || group == '0 || group < line_groups;
  assign line_ok   = !running || line == '0 || line < active.v_total;
  assign origin_ok = running || (group == '0 && line == '0);
  // Model and design agree, which makes the properties inductive.
  logic   model_ok;
  vdiff_t pending_step;

  assign pending_step = vdiff_t'({1'b0, newest_q.v_total}) - vdiff_t'({1'b0, active.v_total});
  assign model_ok = newest_q == u_raster.pending_q && (!running || sent_q)
                    && (!stepped_q || !sent_q || last_total_q == newest_q.v_total)
                    && (!stepped_q || !running || sent_frame_q
                        || newest_q.v_total == active.v_total)
                    && (!stepped_q || !running
                        || (pending_step <= vdiff_t'({1'b0, step_q})
                            && -pending_step <= vdiff_t'({1'b0, step_q})));

  assign step_kept = !(stepped_q && continues)
                     || (next_step <= vdiff_t'({1'b0, step_q})
                         && -next_step <= vdiff_t'({1'b0, step_q}));

`ifdef FORMAL
  GroupInLine :
  assert property (@(posedge clk_i) !rst_ni || group_ok);

  LineInFrame :
  assert property (@(posedge clk_i) !rst_ni || line_ok);

  StoppedAtOrigin :
  assert property (@(posedge clk_i) !rst_ni || origin_ok);

  NewestAtFrameStart :
  assert property (@(posedge clk_i) !rst_ni || active == expect_q);

  VerticalStep :
  assert property (@(posedge clk_i) !rst_ni || step_kept);

  ModelAgrees :
  assert property (@(posedge clk_i) !rst_ni || model_ok);

  CoverStepUp :
  cover property (@(posedge clk_i)
      stepped_q && continues && next_step == vdiff_t'({1'b0, step_q}) && step_q == 12'd2
      && line_groups == 11'd2);

  CoverFreeJump :
  cover property (@(posedge clk_i) !stepped_q && continues && next_step > vdiff_t'(100));
`else
  `FRC_ASSERT(GroupInLine, group_ok)
  `FRC_ASSERT(LineInFrame, line_ok)
  `FRC_ASSERT(StoppedAtOrigin, origin_ok)
  `FRC_ASSERT(NewestAtFrameStart, active == expect_q)
  `FRC_ASSERT(VerticalStep, stepped_q && continues |-> step_kept)
  `FRC_ASSERT(StableInFrame, running && !frame_end |=> $stable(active))
  `FRC_ASSERT(ModelAgrees, model_ok)

  // ==========================================================================
  // Simulation reach
  // ==========================================================================
  int unsigned seen_steps;
  int unsigned seen_frames;

  always_ff @(posedge clk_i) begin
    if (rst_ni && continues) begin
      seen_frames <= seen_frames + 1;
      if (next_step != '0) begin
        seen_steps <= seen_steps + 1;
      end
    end
  end

  final begin
    $display("%m: %0d frame ends, %0d with a new vertical total", seen_frames, seen_steps);
    if (seen_steps == 0) begin
      $error("%m: a checked case never occurred");
    end
  end
`endif

endmodule
