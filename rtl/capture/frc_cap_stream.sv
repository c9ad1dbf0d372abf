// ============================================================================
// frc_cap_stream.sv : input stream checks on clk_in
// ============================================================================

`include "frc_assert.svh"

module frc_cap_stream
  import frc_pkg::*;
  import frc_cap_pkg::*;
(
    input logic           clk_i,
    input logic           rst_ni,
    input frc_cap_setup_t setup_i,

    input  logic       s_tvalid_i,
    output logic       s_tready_o,
    input  frc_group_t s_tdata_i,
    input  logic       s_tuser_i,
    input  logic       s_tlast_i,

    output logic           push_valid_o,
    input  logic           push_ready_i,
    output frc_cap_entry_t push_entry_o
);

  typedef enum logic [1:0] {
    StIdle  = 2'd0,
    StFrame = 2'd1,
    StAfter = 2'd2
  } state_e;

  // ==========================================================================
  // Input register
  // ==========================================================================
  // TREADY follows the live bit of the setup crossing, which is flushed low
  // while either domain is in reset.
  logic       in_valid_q;
  frc_group_t in_data_q;
  logic       in_user_q;
  logic       in_last_q;

  assign s_tready_o = setup_i.live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_user_q  <= 1'b0;
      in_last_q  <= 1'b0;
    end else begin
      in_valid_q <= s_tvalid_i && s_tready_o;
      in_user_q  <= s_tuser_i;
      in_last_q  <= s_tlast_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s_tvalid_i && s_tready_o) begin
      in_data_q <= s_tdata_i;
    end
  end

  // ==========================================================================
  // Frame state
  // ==========================================================================
  state_e            state_q;
  state_e            state_d;
  frc_cap_beat_idx_t beat_q;
  frc_cap_beat_idx_t beat_d;
  frc_coord_t        line_q;
  frc_coord_t        line_d;
  frc_cap_beat_idx_t last_beat_q;
  frc_cap_beat_idx_t last_beat_d;
  frc_coord_t        last_line_q;
  frc_coord_t        last_line_d;
  frc_cap_cause_e    pending_q;
  frc_cap_cause_e    pending_d;
  logic              live_q;

  logic              beat;
  logic              line_end;
  logic              frame_end;
  frc_cap_cause_e    close_cause;
  frc_cap_beat_idx_t setup_last_beat;
  frc_coord_t        setup_last_line;

  assign beat      = in_valid_q && setup_i.live;
  assign line_end  = beat_q == last_beat_q;
  assign frame_end = line_q == last_line_q;

  // A start of frame closes the frame before it. An overflow or format error
  // still waiting to be sent wins over the early start itself.
  always_comb begin
    close_cause = FRC_CAP_NONE;
    if (pending_q != FRC_CAP_NONE) begin
      close_cause = pending_q;
    end else if (state_q == StFrame) begin
      close_cause = FRC_CAP_FORMAT;
    end
  end

  // Low bits of the programmed size are ignored, so a line is a whole number
  // of band words and a frame a whole number of bands.
  assign setup_last_beat = {setup_i.width[CoordBits-1:6], 4'd0} - frc_cap_beat_idx_t'(1);
  assign setup_last_line = {setup_i.height[CoordBits-1:3], 3'd0} - frc_coord_t'(1);

  // ==========================================================================
  // Entry to the capture FIFO
  // ==========================================================================
  logic beat_push;
  logic abort_push;

  always_comb begin
    beat_push          = 1'b0;
    push_entry_o       = '0;
    push_entry_o.data  = in_data_q;
    push_entry_o.kind  = FRC_CAP_BEAT;
    push_entry_o.cause = FRC_CAP_NONE;

    if (beat) begin
      if (in_user_q) begin
        if (setup_i.enable) begin
          beat_push          = 1'b1;
          push_entry_o.kind  = FRC_CAP_SOF;
          push_entry_o.cause = close_cause;
        end
      end else if (state_q == StFrame) begin
        if (in_last_q == line_end) begin
          beat_push        = 1'b1;
          push_entry_o.eol = in_last_q;
          push_entry_o.eof = in_last_q && frame_end;
        end
      end else if (state_q == StAfter) begin
        beat_push         = 1'b1;
        push_entry_o.kind = FRC_CAP_EXTRA;
      end
    end

    // A pending discard goes out in the first cycle without a beat entry.
    abort_push = !beat_push && pending_q != FRC_CAP_NONE && setup_i.live;
    if (abort_push) begin
      push_entry_o.kind  = FRC_CAP_ABORT;
      push_entry_o.cause = pending_q;
    end
  end

  assign push_valid_o = beat_push || abort_push;

  // ==========================================================================
  // Next state
  // ==========================================================================
  always_comb begin
    state_d     = state_q;
    beat_d      = beat_q;
    line_d      = line_q;
    last_beat_d = last_beat_q;
    last_line_d = last_line_q;
    pending_d   = pending_q;

    if (abort_push && push_ready_i) begin
      pending_d = FRC_CAP_NONE;
    end

    if (beat && in_user_q) begin
      last_beat_d = setup_last_beat;
      last_line_d = setup_last_line;
      state_d     = StIdle;
      if (!setup_i.enable) begin
        if (state_q == StFrame) begin
          pending_d = FRC_CAP_FORMAT;
        end
      end else if (!push_ready_i) begin
        // The start of frame is lost with its frame. The frame before still
        // gets its discard.
        pending_d = close_cause;
      end else if (in_last_q) begin
        pending_d = FRC_CAP_FORMAT;
      end else begin
        pending_d = FRC_CAP_NONE;
        state_d   = StFrame;
        beat_d    = frc_cap_beat_idx_t'(1);
        line_d    = '0;
      end
    end else if (beat && state_q == StFrame) begin
      if (in_last_q != line_end) begin
        state_d   = StIdle;
        pending_d = FRC_CAP_FORMAT;
      end else if (!push_ready_i) begin
        state_d   = StIdle;
        pending_d = FRC_CAP_OVERFLOW;
      end else begin
        beat_d = in_last_q ? '0 : beat_q + frc_cap_beat_idx_t'(1);
        line_d = line_q + frc_coord_t'(in_last_q);
        if (in_last_q && frame_end) begin
          state_d = StAfter;
        end
      end
    end

    // A flush of the crossings means the core has forgotten the frame.
    if (!setup_i.live) begin
      state_d   = StIdle;
      pending_d = FRC_CAP_NONE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= StIdle;
      beat_q      <= '0;
      line_q      <= '0;
      last_beat_q <= '0;
      last_line_q <= '0;
      pending_q   <= FRC_CAP_NONE;
      live_q      <= 1'b0;
    end else begin
      state_q     <= state_d;
      beat_q      <= beat_d;
      line_q      <= line_d;
      last_beat_q <= last_beat_d;
      last_line_q <= last_line_d;
      pending_q   <= pending_d;
      live_q      <= 1'b1;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  logic beat_lost;

  assign beat_lost = push_valid_o && !push_ready_i && push_entry_o.kind == FRC_CAP_BEAT;

  `FRC_ASSERT(LostBeatOverflows, beat_lost |=> pending_q == FRC_CAP_OVERFLOW)
  `FRC_ASSERT(NoPendingInFrame, state_q == StFrame |-> pending_q == FRC_CAP_NONE)
  `FRC_ASSERT(ReadyOnlyLive, s_tready_o |-> live_q)
  `FRC_ASSERT(BeatInRange, state_q == StFrame |-> beat_q <= last_beat_q && line_q <= last_line_q)
  `FRC_COVER(EarlyStart, beat && in_user_q && state_q == StFrame)
  `FRC_COVER(ExtraBeat, beat && state_q == StAfter && !in_user_q)
  `FRC_COVER(FormatError, beat && state_q == StFrame && !in_user_q && in_last_q != line_end)

endmodule
