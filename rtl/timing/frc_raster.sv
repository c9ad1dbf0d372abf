// ============================================================================
// frc_raster.sv : output raster generator and word alignment
// ============================================================================

`include "frc_assert.svh"

module frc_raster
  import frc_pkg::*;
(
    input logic clk_i,
    // Assertions sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // raster configuration from the core
    input logic        cfg_valid_i,
    input frc_raster_t cfg_i,

    // vertical total of the current frame from the core
    input logic                 release_valid_i,
    input logic [VTimeBits-1:0] release_total_i,

    // frame and line starts to the core
    output logic frame_pulse_o,
    output logic frame_restart_o,
    input  logic frame_busy_i,
    output logic line_pulse_o,
    input  logic line_busy_i,

    // pixel words
    input  logic          word_valid_i,
    output logic          word_ready_o,
    input  frc_out_word_t word_i,

    // video out
    output logic                 vid_de_o,
    output logic                 vid_hsync_o,
    output logic                 vid_vsync_o,
    output logic [GroupBits-1:0] vid_data_o
);

  localparam int unsigned GroupCountBits = HTimeBits - 2;

  typedef logic [GroupCountBits-1:0] group_count_t;
  typedef logic [VTimeBits-1:0] line_t;

  localparam frc_pix_t BlackPix = '{c: PixBits'(512), y: PixBits'(64)};
  localparam frc_group_t BlackGroup = {GroupPixels{BlackPix}};

  // Sync polarity high, so the reset levels of the sync outputs are inactive
  localparam frc_raster_t RasterReset = '{hsync_high: 1'b1, vsync_high: 1'b1, default: '0};

  // ==========================================================================
  // Configuration
  // ==========================================================================
  // The last configuration received waits in pending and is taken at the
  // next frame start, or at once while the raster is stopped.
  frc_raster_t pending_q;
  frc_raster_t pending_d;
  frc_raster_t active_q;
  frc_raster_t active_d;

  assign pending_d = cfg_valid_i ? cfg_i : pending_q;

  // ==========================================================================
  // Counters
  // ==========================================================================
  logic         running_q;
  logic         running_d;
  group_count_t group_q;
  group_count_t group_d;
  line_t        line_q;
  line_t        line_d;
  group_count_t line_groups;
  logic         line_last;
  logic         frame_last;

  // A release is taken only while at least two blanking lines remain under
  // both totals, so DE and the line count never jump.
  typedef logic [VTimeBits:0] line_sum_t;

  line_sum_t release_line;
  logic      release_take;

  assign release_line = line_sum_t'(line_q) + line_sum_t'(2) + line_sum_t'(active_q.v_active);
  assign release_take = running_q && release_valid_i &&
      (release_line <= line_sum_t'(active_q.v_total)) &&
      (release_line <= line_sum_t'(release_total_i));

  assign line_groups = active_q.h_total[HTimeBits-1:2];
  assign line_last = (GroupCountBits + 1)'(group_q) + 1'b1 >= (GroupCountBits + 1)'(line_groups);
  assign frame_last = (VTimeBits + 1)'(line_q) + 1'b1 >= (VTimeBits + 1)'(active_q.v_total);

  always_comb begin
    running_d = running_q;
    active_d  = active_q;
    group_d   = group_q + 1'b1;
    line_d    = line_q;
    if (release_take) begin
      active_d.v_total = release_total_i;
    end
    if (!running_q) begin
      group_d = '0;
      line_d  = '0;
      if (pending_d.enable) begin
        running_d = 1'b1;
        active_d  = pending_d;
      end
    end else if (line_last) begin
      group_d = '0;
      line_d  = line_q + 1'b1;
      if (frame_last) begin
        line_d    = '0;
        running_d = pending_d.enable;
        active_d  = pending_d;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= RasterReset;
      active_q  <= RasterReset;
      running_q <= 1'b0;
      group_q   <= '0;
      line_q    <= '0;
    end else begin
      pending_q <= pending_d;
      active_q  <= active_d;
      running_q <= running_d;
      group_q   <= group_d;
      line_q    <= line_d;
    end
  end

  // ==========================================================================
  // Position
  // ==========================================================================
  logic  [HTimeBits-1:0] pixel;
  line_t                 first_active_line;
  logic                  active_line;
  logic                  de;
  logic                  first_beat;
  logic                  hsync_on;
  logic                  vsync_on;

  assign pixel = {group_q, 2'b00};
  assign first_active_line = active_q.v_total - active_q.v_active;
  assign active_line = line_q >= first_active_line;
  assign de = running_q && active_line && (pixel < active_q.h_active);
  assign first_beat = de && (group_q == '0) && (line_q == first_active_line);
  assign hsync_on = running_q && (pixel >= active_q.h_sync_start) && (pixel < active_q.h_sync_end);
  assign vsync_on          = running_q && (line_q >= active_q.v_sync_start) &&
      (line_q < active_q.v_sync_end);

  assign frame_pulse_o = running_q && (group_q == '0) && (line_q == '0) && !frame_busy_i;
  assign line_pulse_o = running_q && (group_q == '0) && !line_busy_i;

  // The first frame start sent after a start from stopped is marked, so the
  // core ignores it whichever of it and the configuration handshake crosses
  // first.
  logic restart_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_q <= 1'b1;
    end else if (!running_q) begin
      restart_q <= 1'b1;
    end else if (frame_pulse_o) begin
      restart_q <= 1'b0;
    end
  end

  assign frame_restart_o = frame_pulse_o && restart_q;

  // ==========================================================================
  // Word alignment
  // ==========================================================================
  // A frame shows words only while they line up with it: a first word at its
  // first active beat and a following word at every later one. Otherwise the
  // rest of the frame is black and words are dropped until a first word is
  // at the head, which then waits for the first beat of a later frame.
  //
  // Every word is dropped from a stop to the end of the first frame after the
  // next start. Such words belong to frames from before the stop, and the
  // core ignores the frame start of that first frame, so none is its own.
  // An output reset does not flush, because the replay of the frame in the
  // core is shown in the first frame after the reset.
  logic black_q;
  logic black_d;
  logic seek_q;
  logic seek_d;
  logic flush_q;
  logic flush_d;
  logic head_first;
  logic head_next;
  logic show;
  logic miss;
  logic discard;

  assign head_first   = word_valid_i && word_i.first;
  assign head_next    = word_valid_i && !word_i.first;
  assign show         = de && !black_q && !flush_q && (first_beat ? head_first : head_next);
  assign miss         = de && !black_q && !show;
  assign discard      = (flush_q && word_valid_i) || (seek_q && head_next);
  assign word_ready_o = show || discard;

  always_comb begin
    black_d = black_q;
    seek_d  = seek_q;
    flush_d = flush_q;
    if (!running_q || (frame_last && line_last)) begin
      black_d = 1'b0;
    end else if (miss) begin
      black_d = 1'b1;
    end
    if (miss || flush_q) begin
      seek_d = 1'b1;
    end else if (head_first) begin
      seek_d = 1'b0;
    end
    if (running_q && frame_last && line_last) begin
      flush_d = !pending_d.enable;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      black_q <= 1'b0;
      seek_q  <= 1'b1;
      flush_q <= 1'b0;
    end else begin
      black_q <= black_d;
      seek_q  <= seek_d;
      flush_q <= flush_d;
    end
  end

  // ==========================================================================
  // Output registers
  // ==========================================================================
  frc_group_t data_d;

  always_comb begin
    data_d = '0;
    if (show) begin
      data_d = word_i.pix;
    end else if (de) begin
      data_d = BlackGroup;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vid_de_o    <= 1'b0;
      vid_hsync_o <= 1'b0;
      vid_vsync_o <= 1'b0;
      vid_data_o  <= '0;
    end else begin
      vid_de_o    <= de;
      vid_hsync_o <= hsync_on ~^ active_q.hsync_high;
      vid_vsync_o <= vsync_on ~^ active_q.vsync_high;
      vid_data_o  <= data_d;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `FRC_ASSERT(GroupInLine, running_q && (line_groups != '0) |-> group_q < line_groups)
  `FRC_ASSERT(LineInFrame, running_q && (active_q.v_total != '0) |-> line_q < active_q.v_total)
  `FRC_ASSERT(StoppedAtOrigin, !running_q |-> (group_q == '0) && (line_q == '0))
  `FRC_ASSERT(PopOnlyValid, word_ready_o |-> word_valid_i)
  `FRC_ASSERT(DataZeroOutsideDe, !vid_de_o |-> vid_data_o == '0)
  `FRC_ASSERT(FramePulseSingle, frame_pulse_o |=> !frame_pulse_o)
  `FRC_ASSERT(RestartAfterStop, $rose(running_q) |-> restart_q)
  `FRC_ASSERT(ConfigOnlyAtFrameStart,
              running_q && !(frame_last && line_last) && !release_take |=> $stable(active_q))
  `FRC_ASSERT(ReleaseInBlanking, release_take |=> !de && (line_q < first_active_line))
  `FRC_COVER(MissAtFirstBeat, miss && first_beat)
  `FRC_COVER(MissInFrame, miss && !first_beat)
  `FRC_COVER(FirstWordInFrame, de && !black_q && !first_beat && head_first)
  `FRC_COVER(WordDropped, discard)
  `FRC_COVER(ReleaseTaken, release_take)
  `FRC_COVER(ReleaseIgnored, running_q && release_valid_i && !release_take)
  `FRC_COVER(ConfigAtFrameEnd, cfg_valid_i && running_q && frame_last && line_last)

endmodule
