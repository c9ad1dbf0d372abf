// ============================================================================
// frc_median_tb.sv : vector median and occlusion unit testbench
// ============================================================================

`include "frc_tb_rand.svh"

module frc_median_tb;

  import frc_pkg::*;
  import frc_reg_pkg::*;

  localparam int ModeChain = 0;
  localparam int ModeOcc = 1;
  localparam int ResetCycles = 3;
  localparam int QuietCycles = 40;
  localparam int IdleFrameCycles = 400;

  // ==========================================================================
  // Clock and reset
  // ==========================================================================
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  int unsigned rng_state = 32'h1234_5678;
  `TB_RAND_FUNCTIONS

  // ==========================================================================
  // Devices under test
  // ==========================================================================
  frc_cfg_t          cfg = '0;
  logic              frame_start = 1'b0;
  frc_desc_t         desc = '0;
  logic              med_in_valid = 1'b0;
  logic              med_in_ready;
  frc_refine_out_t   med_in = '0;
  logic              med_out_valid;
  logic              med_out_ready;
  frc_vec_group_t    med_out;
  logic              occ_in_valid;
  logic              occ_in_ready;
  frc_vec_group_t    occ_in;
  logic              tb_occ_valid = 1'b0;
  frc_vec_group_t    tb_occ_in = '0;
  logic              gate = 1'b0;
  logic              motion_valid;
  logic              motion_ready = 1'b0;
  frc_group_motion_t motion;
  frc_events_t       events;
  int                mode = ModeChain;

  frc_median u_median (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cfg_i        (cfg),
      .frame_start_i(frame_start),
      .desc_i       (desc),
      .in_valid_i   (med_in_valid),
      .in_ready_o   (med_in_ready),
      .in_i         (med_in),
      .out_valid_o  (med_out_valid),
      .out_ready_i  (med_out_ready),
      .out_o        (med_out)
  );

  assign occ_in_valid  = (mode == ModeOcc) ? tb_occ_valid : med_out_valid && gate;
  assign occ_in        = (mode == ModeOcc) ? tb_occ_in : med_out;
  assign med_out_ready = (mode == ModeOcc) ? 1'b0 : occ_in_ready && gate;

  frc_occlusion u_occlusion (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .frame_start_i (frame_start),
      .desc_i        (desc),
      .in_valid_i    (occ_in_valid),
      .in_ready_o    (occ_in_ready),
      .in_i          (occ_in),
      .motion_valid_o(motion_valid),
      .motion_ready_i(motion_ready),
      .motion_o      (motion),
      .events_o      (events)
  );

  // ==========================================================================
  // Current frame
  // ==========================================================================
  int width;
  int height;
  int in_gap;
  int mid_gap;
  int stall;
  int vec_x[];
  int vec_y[];
  int bme[];
  int reliable[];
  int order[];
  int items;
  int next_item;
  bit feed_on = 1'b0;
  bit hold_ready = 1'b0;
  bit idle_frame = 1'b0;
  int fed = 0;
  int delivered = 0;
  int ready_in_idle = 0;
  longint first_in;
  longint last_in;
  longint first_out;
  longint last_out;
  longint first_mid;
  longint steady_out_from;
  longint steady_out_to;
  longint steady_mid_from;
  longint steady_mid_to;
  int mid_count = 0;
  longint last_mid;
  int out_fd;

  function automatic int at(int x, int y);
    return y * width + x;
  endfunction

  // Band order for the median with random columns in every band, raster
  // groups for the occlusion unit
  function automatic void build_order();
    int tmp;
    int swap;
    if (mode == ModeChain) begin
      items = width * height / 4;
      order = new[items];
      for (int band = 0; band < height / 4; band++) begin
        for (int col = 0; col < width; col++) begin
          order[band*width+col] = col;
        end
        for (int col = width - 1; col > 0; col--) begin
          swap = int'(pick(0, col));
          tmp = order[band*width+col];
          order[band*width+col] = order[band*width+swap];
          order[band*width+swap] = tmp;
        end
      end
    end else begin
      items = width * height / 4;
      order = new[items];
    end
  endfunction

  function automatic frc_refine_out_t refine_item(int index);
    frc_refine_out_t item;
    int x;
    int y;
    x = order[index];
    y = (index / width) * 4;
    item.x = frc_coord_t'(x);
    item.y = frc_coord_t'(y);
    for (int lane = 0; lane < RefineLanes; lane++) begin
      item.pix[lane].vec.x    = VecXBits'(vec_x[at(x, y+lane)]);
      item.pix[lane].vec.y    = VecYBits'(vec_y[at(x, y+lane)]);
      item.pix[lane].bme      = BmeBits'(bme[at(x, y+lane)]);
      item.pix[lane].reliable = reliable[at(x, y+lane)] != 0;
    end
    return item;
  endfunction

  function automatic frc_vec_group_t occ_item(int index);
    frc_vec_group_t item;
    int x;
    int y;
    x = (index % (width / 4)) * 4;
    y = index / (width / 4);
    item.x = frc_coord_t'(x);
    item.y = frc_coord_t'(y);
    for (int pixel = 0; pixel < GroupPixels; pixel++) begin
      item.pix[pixel].vec.x    = VecXBits'(vec_x[at(x+pixel, y)]);
      item.pix[pixel].vec.y    = VecYBits'(vec_y[at(x+pixel, y)]);
      item.pix[pixel].bme      = BmeBits'(bme[at(x+pixel, y)]);
      item.pix[pixel].reliable = reliable[at(x+pixel, y)] != 0;
    end
    return item;
  endfunction

  // ==========================================================================
  // Input driver
  // ==========================================================================
  // A presented item holds until it is taken. Gaps come only between items.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      med_in_valid <= 1'b0;
      tb_occ_valid <= 1'b0;
    end else if (mode == ModeChain) begin
      if (med_in_valid && med_in_ready) begin
        fed = fed + 1;
        if (fed == 1) first_in = cycle;
        last_in = cycle;
      end
      if (!feed_on) begin
        med_in_valid <= 1'b0;
      end else if (!med_in_valid || med_in_ready) begin
        if (next_item < items && !chance(in_gap)) begin
          med_in_valid <= 1'b1;
          med_in       <= refine_item(next_item);
          next_item = next_item + 1;
        end else begin
          med_in_valid <= 1'b0;
        end
      end
    end else begin
      if (tb_occ_valid && occ_in_ready) begin
        fed = fed + 1;
        if (fed == 1) first_in = cycle;
        last_in = cycle;
      end
      if (!feed_on) begin
        tb_occ_valid <= 1'b0;
      end else if (!tb_occ_valid || occ_in_ready) begin
        if (next_item < items && !chance(in_gap)) begin
          tb_occ_valid <= 1'b1;
          tb_occ_in    <= occ_item(next_item);
          next_item = next_item + 1;
        end else begin
          tb_occ_valid <= 1'b0;
        end
      end
    end
  end

  // Gaps between the units and output backpressure. The gate stays open
  // while the occlusion unit has not taken a presented group.
  always @(posedge clk) begin
    if (occ_in_valid && !occ_in_ready && mode == ModeChain) begin
      gate <= 1'b1;
    end else begin
      gate <= !chance(mid_gap);
    end
    motion_ready <= !hold_ready && !chance(stall);
  end

  // ==========================================================================
  // Monitor
  // ==========================================================================
  string       line;
  frc_events_t other;

  always @(posedge clk) begin
    if (rst_n) begin
      if (med_out_valid && med_out_ready) begin
        line = $sformatf("M %0d %0d", med_out.y, med_out.x);
        for (int pixel = 0; pixel < GroupPixels; pixel++) begin
          line = {
            line,
            $sformatf(
                " %0d %0d %0d %0d",
                int'(med_out.pix[pixel].vec.x),
                int'(med_out.pix[pixel].vec.y),
                int'(med_out.pix[pixel].bme),
                int'(med_out.pix[pixel].reliable)
            )
          };
        end
        $fdisplay(out_fd, "%s", line);
        if (mid_count == width) steady_mid_from = cycle;
        if (mid_count == (height - 4) * width / 4) steady_mid_to = cycle;
        mid_count = mid_count + 1;
        if (first_mid < 0) first_mid = cycle;
        last_mid = cycle;
      end
      if (motion_valid && motion_ready) begin
        line = "O";
        for (int pixel = 0; pixel < GroupPixels; pixel++) begin
          line = {
            line,
            $sformatf(
                " %0d %0d %0d %0d",
                int'(motion[pixel].vec.x),
                int'(motion[pixel].vec.y),
                int'(motion[pixel].fetch),
                int'(motion[pixel].fade)
            )
          };
        end
        $fdisplay(out_fd, "%s", line);
        if (delivered == width) steady_out_from = cycle;
        if (delivered == (height - 4) * width / 4) steady_out_to = cycle;
        delivered = delivered + 1;
        if (first_out < 0) first_out = cycle;
        last_out = cycle;
      end
      if (events != '0) begin
        other = events;
        other[FRC_EV_OCC_PREV] = '0;
        other[FRC_EV_OCC_NEXT] = '0;
        other[FRC_EV_FADE] = '0;
        $fdisplay(out_fd, "E %0d %0d %0d %0d", events[FRC_EV_OCC_PREV], events[FRC_EV_OCC_NEXT],
                  events[FRC_EV_FADE], other != '0);
      end
      if (frame_start) begin
        $fdisplay(out_fd, "F");
      end
      if (idle_frame && !frame_start && (med_in_ready || occ_in_ready)) begin
        ready_in_idle = ready_in_idle + 1;
      end
    end
  end

  // ==========================================================================
  // Frames
  // ==========================================================================
  task automatic start_frame(int frame_width, int frame_height, frc_occ_cfg_t occ,
                             frc_desc_t next_desc, bit scramble);
    @(posedge clk);
    frame_start <= 1'b1;
    cfg <= '0;
    cfg.width <= frc_coord_t'(frame_width);
    cfg.height <= frc_coord_t'(frame_height);
    cfg.occ <= occ;
    @(posedge clk);
    frame_start <= 1'b0;
    desc <= next_desc;
    if (scramble) begin
      cfg.width <= frc_coord_t'(64);
      cfg.height <= frc_coord_t'(16);
      cfg.occ <= frc_occ_cfg_t'({rnd(), rnd()});
    end
  endtask

  task automatic reset_units();
    hold_ready <= 1'b1;
    repeat (3) @(posedge clk);
    rst_n   <= 1'b0;
    feed_on <= 1'b0;
    repeat (ResetCycles) @(posedge clk);
    $fdisplay(out_fd, "R");
    rst_n <= 1'b1;
    hold_ready <= 1'b0;
  endtask

  initial begin
    int fd;
    int count;
    int frames;
    int throughput;
    int lead;
    int params[16];
    longint limit;
    longint begin_cycle;
    frc_occ_cfg_t occ;
    frc_desc_t next_desc;
    string stim;
    string out;

    if (!$value$plusargs("STIM=%s", stim) || !$value$plusargs("OUT=%s", out)) begin
      $display("FAIL missing +STIM or +OUT");
      $display("0 passed, 1 failed");
      $finish;
    end
    void'($value$plusargs("SEED=%d", rng_state));
    fd = $fopen(stim, "r");
    out_fd = $fopen(out, "w");
    if (fd == 0 || out_fd == 0) begin
      $display("FAIL cannot open %s or %s", stim, out);
      $display("0 passed, 1 failed");
      $finish;
    end
    count =
        $fscanf(fd, "%d %d %d %d %d %d %d", mode, in_gap, mid_gap, stall, throughput, lead, frames);
    if (count != 7) begin
      $display("FAIL bad stimulus header");
      $display("0 passed, 1 failed");
      $finish;
    end

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    for (int frame = 0; frame < frames; frame++) begin
      for (int field = 0; field < 16; field++) begin
        count = $fscanf(fd, "%d", params[field]);
        if (count != 1) begin
          $display("FAIL bad frame header %0d", frame);
          $display("0 passed, 1 failed");
          $finish;
        end
      end
      width  = params[0];
      height = params[1];
      if (params[15] != 0) begin
        vec_x = new[width * height];
        vec_y = new[width * height];
        bme = new[width * height];
        reliable = new[width * height];
        for (int index = 0; index < width * height; index++) begin
          count =
              $fscanf(fd, "%d %d %d %d", vec_x[index], vec_y[index], bme[index], reliable[index]);
          if (count != 4) begin
            $display("FAIL short field in frame %0d", frame);
            $display("0 passed, 1 failed");
            $finish;
          end
        end
      end
      build_order();
      next_desc           = '0;
      next_desc.has_a     = params[2] != 0;
      next_desc.has_b     = params[3] != 0;
      next_desc.copy      = params[4] != 0;
      next_desc.k         = frc_phase_t'(params[5]);
      occ.occ_bme         = BmeBits'(params[6]);
      occ.occ_div         = 11'(params[7]);
      occ.fade_bme        = BmeBits'(params[8]);
      occ.fade_shift      = 4'(params[9]);
      occ.fade_unreliable = FadeBits'(params[10]);

      feed_on             = 1'b0;
      next_item           = 0;
      fed                 = 0;
      delivered           = 0;
      mid_count           = 0;
      first_in            = -1;
      first_out           = -1;
      first_mid           = -1;
      idle_frame          = params[15] == 0;
      start_frame(width, height, occ, next_desc, params[14] != 0);
      if (lead > 0) begin
        repeat (pick(0, lead)) @(posedge clk);
      end
      feed_on = params[15] != 0;
      begin_cycle = cycle;
      limit = 40 * longint'(width) * height / 4 + 4000;

      forever begin
        @(posedge clk);
        if (params[11] >= 0 && fed >= params[11]) begin
          break;
        end
        if (params[12] >= 0 && delivered >= params[12]) begin
          break;
        end
        if (params[13] >= 0 && fed >= params[13]) begin
          reset_units();
          repeat (QuietCycles) @(posedge clk);
          break;
        end
        if (idle_frame && cycle - begin_cycle >= IdleFrameCycles) begin
          break;
        end
        if (!idle_frame && delivered == width * height / 4) begin
          repeat (QuietCycles) @(posedge clk);
          break;
        end
        if (cycle - begin_cycle > limit) begin
          $fdisplay(out_fd, "W timeout in frame %0d after %0d inputs and %0d outputs", frame, fed,
                    delivered);
          break;
        end
      end
      if (throughput != 0 && !idle_frame) begin
        $fdisplay(out_fd, "T %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", width, height,
                  first_in, last_in, first_mid, last_mid, first_out, last_out, steady_mid_from,
                  steady_mid_to, steady_out_from, steady_out_to);
      end
    end
    feed_on = 1'b0;
    repeat (QuietCycles) @(posedge clk);
    $fdisplay(out_fd, "I %0d", ready_in_idle);
    $fclose(out_fd);
    $fclose(fd);
    $display("simulation done at cycle %0d", cycle);
    $finish;
  end

endmodule
