// ============================================================================
// frc_tb_src_model.sv : AXI4-Stream video source model
// ============================================================================

module frc_tb_src_model
  import frc_pkg::*;
  import frc_tb_pkg::*;
(
    input  logic                 clk_i,
    output logic                 tvalid_o,
    input  logic                 tready_i,
    output logic [GroupBits-1:0] tdata_o,
    output logic [          0:0] tuser_o,
    output logic                 tlast_o
);

  localparam realtime Skew = 1.0;

  // ==========================================================================
  // Configuration
  // ==========================================================================
  int unsigned           width = 256;
  int unsigned           height = 128;
  int unsigned           h_total = 80;
  int unsigned           v_total = 134;
  frc_tb_jitter_e        jitter = FRC_TB_JITTER_NONE;
  bit                    idle_garbage = 1'b1;
  int unsigned           error_permille = 0;

  // ==========================================================================
  // Clip
  // ==========================================================================
  int unsigned           clip_frames = 0;
  logic            [9:0] clip_y                      [];
  logic            [9:0] clip_cb                     [];
  logic            [9:0] clip_cr                     [];

  // ==========================================================================
  // State and statistics
  // ==========================================================================
  longint unsigned       cycle_q = 0;
  int unsigned           frames_sent = 0;
  int unsigned           frames_intact = 0;
  int unsigned           beats_lost = 0;
  int unsigned           beats_sent = 0;
  int unsigned           extra_beats = 0;
  int unsigned           errors = 0;
  bit                    running = 1'b0;
  bit                    stop_req = 1'b0;
  bit                    restart_req = 1'b0;
  bit                    in_frame = 1'b0;
  bit                    in_line = 1'b0;
  longint unsigned       next_start = 0;
  int                    log_fd = 0;
  frc_tb_err_e           error_queue                 [$ ];
  bit                    intact_log                  [$ ];
  frc_tb_rng             rng;
  event                  frame_started;
  event                  frame_done;

  always @(posedge clk_i) cycle_q <= cycle_q + 1;

  initial begin
    tvalid_o = 1'b0;
    tdata_o  = '0;
    tuser_o  = '0;
    tlast_o  = 1'b0;
    rng      = new(frc_tb_arg_int("+SEED", 1), 32'h5352_4331);
  end

  // ==========================================================================
  // Clip loading
  // ==========================================================================
  // The clip is raw yuv422p10le, a Y plane followed by half-width Cb and Cr.
  function automatic int load_clip(string path, int unsigned clip_width, int unsigned clip_height,
                                   int unsigned frame_count);
    int fd;
    int low;
    int high;
    int unsigned luma_size;
    int unsigned chroma_size;
    fd = $fopen(path, "rb");
    if (fd == 0) begin
      $display("ERROR: source: cannot open clip %s", path);
      errors++;
      return 0;
    end
    width       = clip_width;
    height      = clip_height;
    luma_size   = clip_width * clip_height;
    chroma_size = luma_size / 2;
    clip_y      = new[luma_size * frame_count];
    clip_cb     = new[chroma_size * frame_count];
    clip_cr     = new[chroma_size * frame_count];
    clip_frames = 0;
    for (int unsigned frame = 0; frame < frame_count; frame++) begin
      for (int unsigned plane = 0; plane < 3; plane++) begin
        int unsigned count;
        count = (plane == 0) ? luma_size : chroma_size;
        for (int unsigned i = 0; i < count; i++) begin
          low  = $fgetc(fd);
          high = $fgetc(fd);
          if (low < 0 || high < 0) begin
            $fclose(fd);
            $display("ERROR: source: clip %s holds only %0d frames", path, clip_frames);
            errors++;
            return clip_frames;
          end
          case (plane)
            0:       clip_y[frame*luma_size+i] = 10'({high[7:0], low[7:0]});
            1:       clip_cb[frame*chroma_size+i] = 10'({high[7:0], low[7:0]});
            default: clip_cr[frame*chroma_size+i] = 10'({high[7:0], low[7:0]});
          endcase
        end
      end
      clip_frames++;
    end
    $fclose(fd);
    return clip_frames;
  endfunction

  // One stream pixel of a clip frame, chroma in the high ten bits
  function automatic frc_pix_t clip_pixel(int unsigned frame, int unsigned x, int unsigned y);
    frc_pix_t    pix;
    int unsigned luma_index;
    int unsigned chroma_index;
    luma_index = frame * width * height + y * width + x;
    chroma_index = frame * width * height / 2 + y * (width / 2) + x / 2;
    pix.y = clip_y[luma_index];
    pix.c = (x % 2 == 0) ? clip_cb[chroma_index] : clip_cr[chroma_index];
    return pix;
  endfunction

  function automatic frc_group_t clip_group(int unsigned frame, int unsigned beat, int unsigned y);
    frc_group_t group;
    for (int unsigned p = 0; p < GroupPixels; p++) begin
      if (4 * beat + p < width && y < height) group[p] = clip_pixel(frame, 4 * beat + p, y);
      else group[p] = '0;
    end
    return group;
  endfunction

  // ==========================================================================
  // Control
  // ==========================================================================
  function automatic void open_log(string path);
    log_fd = $fopen(path, "w");
    if (log_fd == 0) begin
      $display("ERROR: source: cannot open %s", path);
      errors++;
    end else
      $fwrite(
          log_fd,
          "# index intact error first_beat_cycle first_beat_ps lost_beats %s\n",
          "clip_frame jitter_cycles"
      );
  endfunction

  function automatic void close_log();
    if (log_fd != 0) $fclose(log_fd);
    log_fd = 0;
  endfunction

  function automatic void inject(frc_tb_err_e err);
    error_queue.push_back(err);
  endfunction

  // Start playing, first start of frame after delay cycles
  task automatic start(int unsigned delay = 1);
    if (running) return;
    stop_req   = 1'b0;
    next_start = cycle_q + longint'(delay);
    running    = 1'b1;
    fork
      play();
    join_none
  endtask

  // Stop after the frame being sent
  task automatic stop();
    stop_req = 1'b1;
    while (running) @(posedge clk_i);
  endtask

  // Abandon the current frame and start a new one in the next cycle
  function automatic void restart();
    restart_req = 1'b1;
  endfunction

  // Cycles until the next start of frame is due
  function automatic longint cycles_to_sof();
    return longint'(next_start) - longint'(cycle_q);
  endfunction

  // ==========================================================================
  // Beat driver
  // ==========================================================================
  // Outputs change one skew after an edge with blocking assignments,
  // because the simulator can reorder nonblocking assignments made from
  // suspended tasks.
  task automatic drive_idle();
    #(Skew);
    tvalid_o = 1'b0;
    if (idle_garbage) begin
      tdata_o = {rng.next64(), 16'(rng.next())};
      tuser_o = 1'(rng.next());
      tlast_o = 1'(rng.next());
    end
    @(posedge clk_i);
  endtask

  // Drives one beat and reports whether it was taken
  task automatic drive_beat(frc_group_t data, bit user, bit last, inout int unsigned lost);
    #(Skew);
    tvalid_o = 1'b1;
    tdata_o  = data;
    tuser_o  = user;
    tlast_o  = last;
    @(posedge clk_i);
    beats_sent++;
    if (!tready_i) begin
      lost++;
      beats_lost++;
    end
  endtask

  // ==========================================================================
  // Frame player
  // ==========================================================================
  task automatic play();
    int unsigned index;
    index = frames_sent;
    while (!stop_req) begin
      play_frame(index);
      index++;
    end
    #(Skew);
    tvalid_o = 1'b0;
    running  = 1'b0;
  endtask

  task automatic play_frame(int unsigned index);
    frc_tb_err_e     err;
    int unsigned     lines;
    int unsigned     active_beats;
    int unsigned     error_line;
    int unsigned     error_beats;
    int unsigned     cut_line;
    int unsigned     cut_beat;
    int unsigned     clip_frame;
    int unsigned     lost;
    longint unsigned frame_start;
    longint          displacement;
    longint unsigned first_cycle;
    realtime         first_time;
    bit              cut;

    // Frame plan
    err = FRC_TB_ERR_NONE;
    if (error_queue.size() != 0) err = error_queue.pop_front();
    else if (error_permille != 0 && rng.chance(error_permille))
      err = frc_tb_err_e'(rng.range(int'(FRC_TB_ERR_EARLY_SOF), int'(FRC_TB_ERR_EXTRA_LINES)));
    active_beats = width / GroupPixels;
    lines        = height;
    error_line   = rng.range(0, height - 1);
    error_beats  = active_beats;
    cut_line     = '1;
    cut_beat     = 0;
    case (err)
      FRC_TB_ERR_SHORT_LINE: error_beats = active_beats - rng.range(1, active_beats - 1);
      FRC_TB_ERR_LONG_LINE:
      error_beats = active_beats +
          rng.range(1, (h_total - active_beats > 4) ? 4 : h_total - active_beats);
      FRC_TB_ERR_MISSING_LINES: lines = height - rng.range(1, (height > 4) ? 4 : height - 1);
      FRC_TB_ERR_EXTRA_LINES: lines = height + rng.range(1, (v_total - height > 3) ? 2 : 1);
      FRC_TB_ERR_EARLY_SOF: begin
        cut_line = rng.range(1, height - 1);
        cut_beat = rng.range(0, active_beats - 1);
      end
      default: ;
    endcase

    // Start of frame, displaced from its ideal instant by up to half a line
    // either way
    frame_start = next_start;
    case (jitter)
      FRC_TB_JITTER_UNIFORM:
      displacement = longint'(rng.range(0, 2 * (h_total / 2))) - longint'(h_total / 2);
      FRC_TB_JITTER_EXTREMES:
      displacement = (index % 2 == 0) ? longint'(h_total / 2) : -longint'(h_total / 2);
      default: displacement = 0;
    endcase

    // Signed, because an early start can fall before cycle zero
    if (longint'(frame_start) + displacement <= longint'(cycle_q)) frame_start = cycle_q + 1;
    else frame_start = longint'(frame_start) + displacement;
    displacement = longint'(frame_start) - longint'(next_start);
    next_start   = next_start + longint'(h_total) * longint'(v_total);
    while (cycle_q < frame_start && !restart_req) drive_idle();
    restart_req = 1'b0;

    clip_frame  = (clip_frames == 0) ? 0 : index % clip_frames;
    lost        = 0;
    cut         = 1'b0;
    first_cycle = cycle_q + 1;
    first_time  = 0.0;
    in_frame    = 1'b1;
    ->frame_started;

    // Lines
    for (int unsigned line = 0; line < lines && !cut; line++) begin
      int unsigned beats;
      longint unsigned line_start;
      line_start = frame_start + longint'(line) * longint'(h_total);
      while (cycle_q < line_start && !restart_req) drive_idle();
      if (restart_req) begin
        cut = 1'b1;
        break;
      end
      beats = (line == error_line && err inside {FRC_TB_ERR_SHORT_LINE, FRC_TB_ERR_LONG_LINE}) ?
          error_beats : active_beats;
      in_line = 1'b1;
      for (int unsigned beat = 0; beat < beats; beat++) begin
        if (line == cut_line && beat == cut_beat) begin
          cut = 1'b1;
          break;
        end
        if (restart_req) begin
          cut = 1'b1;
          break;
        end
        drive_beat(clip_group(clip_frame, beat, line), line == 0 && beat == 0, beat == beats - 1,
                   lost);

        // The first beat is logged at the edge that samples it
        if (line == 0 && beat == 0) begin
          first_cycle = cycle_q;
          first_time  = $realtime;
        end
        if (line >= height) extra_beats++;
      end
      in_line = 1'b0;
    end
    in_frame = 1'b0;

    // An early start of frame follows at once and restarts the schedule.
    if (cut) begin
      next_start  = cycle_q;
      restart_req = 1'b1;
      if (err == FRC_TB_ERR_NONE) err = FRC_TB_ERR_EARLY_SOF;
    end
    if (stop_req) restart_req = 1'b0;

    frames_sent++;
    if (err == FRC_TB_ERR_NONE && lost == 0) frames_intact++;
    intact_log.push_back(err == FRC_TB_ERR_NONE && lost == 0);
    if (log_fd != 0)
      $fwrite(
          log_fd,
          "%0d %0d %s %0d %0.0f %0d %0d %0d\n",
          index,
          (err == FRC_TB_ERR_NONE && lost == 0),
          frc_tb_err_name(
              err
          ),
          first_cycle,
          first_time,
          lost,
          clip_frame,
          displacement
      );
    ->frame_done;
  endtask

endmodule
