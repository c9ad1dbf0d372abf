// ============================================================================
// frc_interp_fetch.sv : per-group window requests from the motion input
// ============================================================================

`include "frc_assert.svh"

module frc_interp_fetch
  import frc_pkg::*;
  import frc_interp_pkg::*;
#(
    parameter int unsigned RspDepth = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // frame
    input logic                           begin_i,
    input logic                           run_i,
    input frc_frame_mode_e                mode_i,
    input frc_phase_t                     k_i,
    input frc_coord_t                     width_i,
    input frc_coord_t                     height_i,
    input frc_group_idx_t                 line_groups_i,
    input frc_buf_t        [NumPorts-1:0] buf_i,
    input frc_raster_pos_t                drain_pos_i,

    // motion in raster order
    input  logic              motion_valid_i,
    output logic              motion_ready_o,
    input  frc_group_motion_t motion_i,

    // cache window requests
    output logic         [NumPorts-1:0] win_req_valid_o,
    input  logic         [NumPorts-1:0] win_req_ready_i,
    output frc_win_req_t [NumPorts-1:0] win_req_o,
    input  logic         [NumPorts-1:0] rsp_pop_i,

    // group descriptors to the gather
    output logic             desc_valid_o,
    input  logic             desc_ready_i,
    output frc_interp_desc_t desc_o,

    output frc_tile_row_t consume_row_o,
    output logic          busy_o,
    output logic          idle_o
);

  localparam int unsigned CreditBits = $clog2(RspDepth + 1);

  typedef logic [CreditBits-1:0] credit_t;

  logic           advance;

  // ==========================================================================
  // Intake
  // ==========================================================================
  frc_line_t      line_q;
  frc_group_idx_t group_q;
  logic           taken_all_q;
  logic           lead_ok;
  logic           can_take;
  logic           take;
  logic           interp_mode;

  assign interp_mode    = mode_i == FRC_FRAME_INTERP;
  assign lead_ok        = {1'b0, line_q} < {1'b0, drain_pos_i.line} + (LineBits + 1)'(NumSlots);
  assign can_take       = run_i && !taken_all_q && lead_ok;
  assign take           = can_take && advance && (!interp_mode || motion_valid_i);
  assign motion_ready_o = can_take && advance && interp_mode;
  assign consume_row_o  = frc_tile_row_t'(line_q >> 3);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q      <= '0;
      group_q     <= '0;
      taken_all_q <= 1'b1;
    end else if (begin_i) begin
      line_q      <= '0;
      group_q     <= '0;
      taken_all_q <= mode_i == FRC_FRAME_BLACK;
    end else if (take) begin
      if (group_q == line_groups_i - frc_group_idx_t'(1)) begin
        group_q <= '0;
        line_q  <= line_q + frc_line_t'(1);
        if (line_q == height_i - frc_line_t'(1)) begin
          taken_all_q <= 1'b1;
        end
      end else begin
        group_q <= group_q + frc_group_idx_t'(1);
      end
    end
  end

  // A group the drain has already sent is skipped. Its motion is taken, but
  // it reads no window and is not written, so after a long miss burst the
  // interpolator catches up at one group per cycle.
  logic skip;

  assign skip = frc_pos_before('{line: line_q, group: group_q}, drain_pos_i);

  // Copy frames read A co-sited and ignore the motion input.
  frc_group_motion_t motion;

  always_comb begin
    motion = motion_i;
    if (!interp_mode) begin
      for (int pixel = 0; pixel < GroupPixels; pixel++) begin
        motion[pixel]       = '0;
        motion[pixel].fetch = FRC_FETCH_PREV;
      end
    end
  end

  // ==========================================================================
  // Positions and clamped taps, stages 1 to 3
  // ==========================================================================
  logic        [GroupPixels-1:0]               geom_valid;
  logic        [GroupPixels-1:0]               geom_busy;
  logic        [GroupPixels-1:0][NumPorts-1:0] need;
  frc_coord_t  [GroupPixels-1:0][NumPorts-1:0] luma_col0;
  frc_coord_t  [GroupPixels-1:0][NumPorts-1:0] luma_col1;
  frc_coord_t  [GroupPixels-1:0][NumPorts-1:0] chroma_col0;
  frc_coord_t  [GroupPixels-1:0][NumPorts-1:0] chroma_col1;
  frc_coord_t  [GroupPixels-1:0][NumPorts-1:0] win_y;
  logic        [GroupPixels-1:0][NumPorts-1:0] row0;
  logic        [GroupPixels-1:0][NumPorts-1:0] row1;
  frc_frac_t   [GroupPixels-1:0][NumPorts-1:0] frac_x;
  frc_frac_t   [GroupPixels-1:0][NumPorts-1:0] frac_y;
  frc_frac_t   [GroupPixels-1:0][NumPorts-1:0] frac_cx;
  frc_weight_t [GroupPixels-1:0]               weight_b;
  frc_weight_t [GroupPixels-1:0]               fade;

  for (genvar pixel = 0; pixel < GroupPixels; pixel++) begin : gen_geom
    frc_interp_geom u_geom (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .k_i          (k_i),
        .width_i      (width_i),
        .height_i     (height_i),
        .advance_i    (advance),
        .valid_i      (take),
        .x_i          (frc_coord_t'({group_q, 2'(pixel)})),
        .y_i          (line_q),
        .motion_i     (motion[pixel]),
        .valid_o      (geom_valid[pixel]),
        .busy_o       (geom_busy[pixel]),
        .need_o       (need[pixel]),
        .luma_col0_o  (luma_col0[pixel]),
        .luma_col1_o  (luma_col1[pixel]),
        .chroma_col0_o(chroma_col0[pixel]),
        .chroma_col1_o(chroma_col1[pixel]),
        .win_y_o      (win_y[pixel]),
        .row0_o       (row0[pixel]),
        .row1_o       (row1[pixel]),
        .frac_x_o     (frac_x[pixel]),
        .frac_y_o     (frac_y[pixel]),
        .frac_cx_o    (frac_cx[pixel]),
        .weight_b_o   (weight_b[pixel]),
        .fade_o       (fade[pixel])
    );
  end

  // Group position travels beside the geometry stages.
  localparam int unsigned GeomStages = 3;

  frc_group_idx_t geom_group_q[GeomStages];
  frc_line_t      geom_line_q [GeomStages];
  logic           geom_skip_q [GeomStages];

  always_ff @(posedge clk_i) begin
    if (advance) begin
      geom_group_q[0] <= group_q;
      geom_line_q[0]  <= line_q;
      geom_skip_q[0]  <= skip;
      for (int stage = 1; stage < GeomStages; stage++) begin
        geom_group_q[stage] <= geom_group_q[stage-1];
        geom_line_q[stage]  <= geom_line_q[stage-1];
        geom_skip_q[stage]  <= geom_skip_q[stage-1];
      end
    end
  end

  // ==========================================================================
  // Stage 4: column span of every pixel
  // ==========================================================================
  // A pixel that gives a port no weight is left out of that port's windows.
  // Its span is empty and it matches any row.
  logic           s4_valid_q;
  frc_group_idx_t s4_group_q;
  frc_line_t      s4_line_q;
  logic           s4_skip_q;
  logic           s4_fade_any_q;
  frc_coord_t     s4_lo_q       [NumPorts][GroupPixels];
  frc_coord_t     s4_hi_q       [NumPorts][GroupPixels];
  logic           s4_same_q     [NumPorts][GroupPixels] [GroupPixels];

  // Taps that travel on unchanged, low column bits only
  typedef struct packed {
    frc_win_col_t luma_col0;
    frc_win_col_t luma_col1;
    frc_win_col_t chroma_col0;
    frc_win_col_t chroma_col1;
    logic         row0;
    logic         row1;
    frc_frac_t    frac_x;
    frc_frac_t    frac_y;
    frc_frac_t    frac_cx;
    logic         need;
    frc_coord_t   win_y;
  } tap_carry_t;

  tap_carry_t  s4_tap_q     [   NumPorts] [GroupPixels];
  frc_weight_t s4_weight_b_q[GroupPixels];
  frc_weight_t s4_fade_q    [GroupPixels];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else if (advance) begin
      s4_valid_q <= geom_valid[0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      s4_group_q    <= geom_group_q[GeomStages-1];
      s4_line_q     <= geom_line_q[GeomStages-1];
      s4_skip_q     <= geom_skip_q[GeomStages-1];
      s4_fade_any_q <= 1'b0;
      for (int pixel = 0; pixel < GroupPixels; pixel++) begin
        s4_weight_b_q[pixel] <= weight_b[pixel];
        s4_fade_q[pixel]     <= fade[pixel];
        if (fade[pixel] != '0) begin
          s4_fade_any_q <= 1'b1;
        end
      end
      for (int port = 0; port < NumPorts; port++) begin
        for (int pixel = 0; pixel < GroupPixels; pixel++) begin
          if (need[pixel][port]) begin
            s4_lo_q[port][pixel] <= (luma_col0[pixel][port] < chroma_col0[pixel][port]) ?
                luma_col0[pixel][port] : chroma_col0[pixel][port];
            s4_hi_q[port][pixel] <= (luma_col1[pixel][port] > chroma_col1[pixel][port]) ?
                luma_col1[pixel][port] : chroma_col1[pixel][port];
          end else begin
            s4_lo_q[port][pixel] <= '1;
            s4_hi_q[port][pixel] <= '0;
          end
          for (int other = 0; other < GroupPixels; other++) begin
            s4_same_q[port][pixel][other] <= !need[pixel][port] || !need[other][port] ||
                (win_y[pixel][port] == win_y[other][port]);
          end
          s4_tap_q[port][pixel] <= '{
              luma_col0: luma_col0[pixel][port][WinColBits-1:0],
              luma_col1: luma_col1[pixel][port][WinColBits-1:0],
              chroma_col0: chroma_col0[pixel][port][WinColBits-1:0],
              chroma_col1: chroma_col1[pixel][port][WinColBits-1:0],
              row0: row0[pixel][port],
              row1: row1[pixel][port],
              frac_x: frac_x[pixel][port],
              frac_y: frac_y[pixel][port],
              frac_cx: frac_cx[pixel][port],
              need: need[pixel][port],
              win_y: win_y[pixel][port]
          };
        end
      end
    end
  end

  // ==========================================================================
  // Stage 5: window start of every pixel run
  // ==========================================================================
  // A run of pixels first..last shares one window when their rows agree and
  // their span fits eight columns from an even start. The start is pulled in
  // at the right edge so the window stays inside the picture.
  frc_coord_t last_win_col;

  assign last_win_col = width_i - frc_coord_t'(WinWidth);

  logic           s5_valid_q;
  frc_group_idx_t s5_group_q;
  frc_line_t      s5_line_q;
  logic           s5_skip_q;
  logic           s5_fade_any_q;
  frc_coord_t     s5_start_q    [   NumPorts] [GroupPixels] [GroupPixels];
  frc_coord_t     s5_hi_q       [   NumPorts] [GroupPixels] [GroupPixels];
  logic           s5_same_q     [   NumPorts] [GroupPixels] [GroupPixels];
  tap_carry_t     s5_tap_q      [   NumPorts] [GroupPixels];
  frc_weight_t    s5_weight_b_q [GroupPixels];
  frc_weight_t    s5_fade_q     [GroupPixels];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q <= 1'b0;
    end else if (advance) begin
      s5_valid_q <= s4_valid_q;
    end
  end

  // Run extremes from adjacent pairs, so no run needs more than two levels
  frc_coord_t pair_lo [NumPorts][GroupPixels-1];
  frc_coord_t pair_hi [NumPorts][GroupPixels-1];
  frc_coord_t run_lo  [NumPorts][  GroupPixels] [GroupPixels];
  frc_coord_t run_hi  [NumPorts][  GroupPixels] [GroupPixels];
  logic       run_same[NumPorts][  GroupPixels] [GroupPixels];

  function automatic frc_coord_t min_coord(frc_coord_t a, frc_coord_t b);
    return (a < b) ? a : b;
  endfunction

  function automatic frc_coord_t max_coord(frc_coord_t a, frc_coord_t b);
    return (a > b) ? a : b;
  endfunction

  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      for (int pixel = 0; pixel < GroupPixels - 1; pixel++) begin
        pair_lo[port][pixel] = min_coord(s4_lo_q[port][pixel], s4_lo_q[port][pixel+1]);
        pair_hi[port][pixel] = max_coord(s4_hi_q[port][pixel], s4_hi_q[port][pixel+1]);
      end
      for (int first = 0; first < GroupPixels; first++) begin
        for (int last = 0; last < GroupPixels; last++) begin
          run_same[port][first][last] = 1'b1;
          for (int pixel = 0; pixel < GroupPixels; pixel++) begin
            if (pixel >= first && pixel <= last) begin
              run_same[port][first][last] = run_same[port][first][last] &&
                  s4_same_q[port][first][pixel];
            end
          end
          unique case (last - first)
            1: begin
              run_lo[port][first][last] = pair_lo[port][first];
              run_hi[port][first][last] = pair_hi[port][first];
            end
            2: begin
              run_lo[port][first][last] = min_coord(pair_lo[port][first], s4_lo_q[port][last]);
              run_hi[port][first][last] = max_coord(pair_hi[port][first], s4_hi_q[port][last]);
            end
            3: begin
              run_lo[port][first][last] = min_coord(pair_lo[port][0], pair_lo[port][2]);
              run_hi[port][first][last] = max_coord(pair_hi[port][0], pair_hi[port][2]);
            end
            default: begin
              run_lo[port][first][last] = s4_lo_q[port][first];
              run_hi[port][first][last] = s4_hi_q[port][first];
            end
          endcase
        end
      end
    end
  end

  frc_coord_t run_start[NumPorts][GroupPixels][GroupPixels];

  always_comb begin
    frc_coord_t even_lo;
    for (int port = 0; port < NumPorts; port++) begin
      for (int first = 0; first < GroupPixels; first++) begin
        for (int last = 0; last < GroupPixels; last++) begin
          even_lo = {run_lo[port][first][last][CoordBits-1:1], 1'b0};
          run_start[port][first][last] = (even_lo > last_win_col) ? last_win_col : even_lo;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      s5_group_q    <= s4_group_q;
      s5_line_q     <= s4_line_q;
      s5_skip_q     <= s4_skip_q;
      s5_fade_any_q <= s4_fade_any_q;
      s5_weight_b_q <= s4_weight_b_q;
      s5_fade_q     <= s4_fade_q;
      s5_tap_q      <= s4_tap_q;
      for (int port = 0; port < NumPorts; port++) begin
        for (int first = 0; first < GroupPixels; first++) begin
          for (int last = 0; last < GroupPixels; last++) begin
            s5_start_q[port][first][last] <= run_start[port][first][last];
            s5_hi_q[port][first][last]    <= run_hi[port][first][last];
            s5_same_q[port][first][last]  <= run_same[port][first][last];
          end
        end
      end
    end
  end

  // ==========================================================================
  // Stage 6: windows of each port
  // ==========================================================================
  // Pixels are taken in order, and each one joins the open window when the
  // run from that window's first pixel still fits.
  logic           s6_valid_q;
  frc_group_idx_t s6_group_q;
  frc_line_t      s6_line_q;
  logic           s6_skip_q;
  logic           s6_fade_any_q;
  frc_win_idx_t   s6_num_q      [   NumPorts];
  frc_win_pos_t   s6_win_q      [   NumPorts] [MaxMotionWin];
  frc_win_idx_t   s6_pick_q     [   NumPorts] [ GroupPixels];
  tap_carry_t     s6_tap_q      [   NumPorts] [ GroupPixels];
  frc_weight_t    s6_weight_b_q [GroupPixels];
  frc_weight_t    s6_fade_q     [GroupPixels];

  logic           fits          [   NumPorts] [ GroupPixels] [GroupPixels];
  frc_win_idx_t   num_win       [   NumPorts];
  frc_win_idx_t   pick          [   NumPorts] [ GroupPixels];
  frc_win_pos_t   win_pos       [   NumPorts] [MaxMotionWin];

  always_comb begin
    frc_coord_t span;
    for (int port = 0; port < NumPorts; port++) begin
      for (int first = 0; first < GroupPixels; first++) begin
        for (int last = 0; last < GroupPixels; last++) begin
          span = s5_hi_q[port][first][last] - s5_start_q[port][first][last];
          fits[port][first][last] = s5_same_q[port][first][last] &&
              (s5_hi_q[port][first][last] < s5_start_q[port][first][last] ||
               span < frc_coord_t'(WinWidth));
        end
      end
    end
  end

  always_comb begin
    logic [1:0] open_first;
    int open_win;
    int win_first[MaxMotionWin];
    int win_last[MaxMotionWin];
    for (int port = 0; port < NumPorts; port++) begin
      open_first = 0;
      open_win   = -1;
      for (int win = 0; win < MaxMotionWin; win++) begin
        win_first[win] = 0;
        win_last[win]  = 0;
      end
      for (int pixel = 0; pixel < GroupPixels; pixel++) begin
        pick[port][pixel] = '0;
        if (s5_tap_q[port][pixel].need) begin
          if (open_win >= 0 && fits[port][open_first][pixel]) begin
            win_last[open_win] = pixel;
          end else begin
            open_win            = open_win + 1;
            open_first          = 2'(pixel);
            win_first[open_win] = pixel;
            win_last[open_win]  = pixel;
          end
          pick[port][pixel] = frc_win_idx_t'(open_win);
        end
      end
      num_win[port] = frc_win_idx_t'(open_win + 1);
      for (int win = 0; win < MaxMotionWin; win++) begin
        win_pos[port][win].x = s5_start_q[port][win_first[win]][win_last[win]];
        win_pos[port][win].y = s5_tap_q[port][win_first[win]].win_y;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s6_valid_q <= 1'b0;
    end else if (advance) begin
      s6_valid_q <= s5_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      s6_group_q    <= s5_group_q;
      s6_line_q     <= s5_line_q;
      s6_skip_q     <= s5_skip_q;
      s6_fade_any_q <= s5_fade_any_q;
      s6_weight_b_q <= s5_weight_b_q;
      s6_fade_q     <= s5_fade_q;
      s6_tap_q      <= s5_tap_q;
      s6_num_q      <= num_win;
      s6_win_q      <= win_pos;
      s6_pick_q     <= pick;
    end
  end

  // ==========================================================================
  // Stage 7: tap offsets and the co-sited window
  // ==========================================================================
  // The fade target is the nearer frame, A up to k = 8. It reuses that port's
  // last motion window when the group's own pixels lie inside it.
  localparam frc_phase_t NearHalf = frc_phase_t'(PhaseOne / 2);

  frc_interp_desc_t desc;
  frc_interp_reqs_t reqs;

  always_comb begin
    frc_win_col_t base_x;
    frc_coord_t   own_x;
    frc_coord_t   own_y;
    frc_win_pos_t last_win;
    frc_win_idx_t near_num;
    logic         near_port;
    logic         reuse;

    desc = '0;
    reqs = '0;

    for (int port = 0; port < NumPorts; port++) begin
      reqs.num_win[port] = s6_num_q[port];
      desc.num_win[port] = s6_num_q[port];
      for (int win = 0; win < MaxMotionWin; win++) begin
        reqs.win[port][win] = s6_win_q[port][win];
      end
      for (int pixel = 0; pixel < GroupPixels; pixel++) begin
        base_x = s6_win_q[port][s6_pick_q[port][pixel][1:0]].x[WinColBits-1:0];
        desc.tap[port][pixel] = '{
            need: s6_tap_q[port][pixel].need,
            win: s6_pick_q[port][pixel],
            luma_col0: s6_tap_q[port][pixel].luma_col0 - base_x,
            luma_col1: s6_tap_q[port][pixel].luma_col1 - base_x,
            chroma_col0: s6_tap_q[port][pixel].chroma_col0 - base_x,
            chroma_col1: s6_tap_q[port][pixel].chroma_col1 - base_x,
            row0: s6_tap_q[port][pixel].row0,
            row1: s6_tap_q[port][pixel].row1,
            frac_x: s6_tap_q[port][pixel].frac_x,
            frac_y: s6_tap_q[port][pixel].frac_y,
            frac_cx: s6_tap_q[port][pixel].frac_cx
        };
      end
    end

    for (int pixel = 0; pixel < GroupPixels; pixel++) begin
      desc.weight_b[pixel] = s6_weight_b_q[pixel];
      desc.fade[pixel]     = s6_fade_q[pixel];
    end

    own_x = frc_coord_t'({s6_group_q, 2'b00});
    own_y = s6_line_q;
    near_port = k_i > NearHalf;
    near_num = s6_num_q[near_port];
    last_win = s6_win_q[near_port][near_num[1:0]-2'd1];
    reuse     = (near_num != '0) && (last_win.x <= own_x) &&
        (own_x <= last_win.x + frc_coord_t'(GroupPixels)) &&
        ((last_win.y == own_y) || (last_win.y + frc_coord_t'(1) == own_y));

    desc.cosited_need = s6_fade_any_q;
    desc.cosited_port = near_port;
    if (s6_fade_any_q) begin
      if (reuse) begin
        desc.cosited_win = near_num - frc_win_idx_t'(1);
        desc.cosited_col = frc_win_col_t'(own_x - last_win.x);
        desc.cosited_row = last_win.y != own_y;
      end else begin
        desc.cosited_win = near_num;
        reqs.num_win[near_port] = near_num + frc_win_idx_t'(1);
        desc.num_win[near_port] = near_num + frc_win_idx_t'(1);
        reqs.win[near_port][near_num].x = (own_x > last_win_col) ? last_win_col : own_x;
        reqs.win[near_port][near_num].y = (own_y == height_i - frc_coord_t'(1)) ?
            own_y - frc_coord_t'(1) : own_y;
        desc.cosited_col = (own_x > last_win_col) ? frc_win_col_t'(GroupPixels) : '0;
        desc.cosited_row = own_y == height_i - frc_coord_t'(1);
      end
    end

    desc.skip = s6_skip_q;
    if (s6_skip_q) begin
      desc.num_win      = '0;
      desc.cosited_need = 1'b0;
      reqs.num_win      = '0;
    end
  end

  // ==========================================================================
  // Request queue
  // ==========================================================================
  logic             skid_ready;
  logic             head_valid;
  logic             head_pop;
  frc_interp_reqs_t head;
  logic             push;

  assign advance      = skid_ready && desc_ready_i;
  assign push         = s6_valid_q && advance;
  assign desc_valid_o = push;
  assign desc_o       = desc;

  frc_fifo #(
      .Width($bits(frc_interp_reqs_t)),
      .Depth(2)
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push),
      .in_ready_o (skid_ready),
      .in_data_i  (reqs),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      /* verilator lint_off PINCONNECTEMPTY */
      // The queue is paced by its ready, so the level is not needed.
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ==========================================================================
  // Issue, one window per port and cycle
  // ==========================================================================
  frc_win_idx_t                issue_q   [NumPorts];
  credit_t                     credit_q  [NumPorts];
  logic         [NumPorts-1:0] fire;
  logic         [NumPorts-1:0] port_done;

  for (genvar port = 0; port < NumPorts; port++) begin : gen_issue
    frc_win_idx_t issue_next;

    assign win_req_valid_o[port] = head_valid && (issue_q[port] < head.num_win[port]) &&
        (credit_q[port] != '0);
    assign win_req_o[port] = '{
            buf_idx: buf_i[port],
            y: head.win[port][issue_q[port]].y,
            x: head.win[port][issue_q[port]].x
        };
    assign fire[port] = win_req_valid_o[port] && win_req_ready_i[port];
    assign issue_next = issue_q[port] + frc_win_idx_t'(fire[port]);
    assign port_done[port] = issue_next >= head.num_win[port];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        issue_q[port]  <= '0;
        credit_q[port] <= credit_t'(RspDepth);
      end else begin
        issue_q[port]  <= head_pop ? '0 : issue_next;
        credit_q[port] <= credit_q[port] + credit_t'(rsp_pop_i[port]) - credit_t'(fire[port]);
      end
    end

    `FRC_ASSERT_STABLE(ReqStable, win_req_valid_o[port], win_req_ready_i[port], win_req_o[port])
    `FRC_ASSERT(ReqInside,
                win_req_valid_o[port] |->
        !win_req_o[port].x[0] && (win_req_o[port].x <= last_win_col) &&
        (win_req_o[port].y <= height_i - frc_coord_t'(WinHeight)))
    `FRC_ASSERT(CreditBound, credit_q[port] <= credit_t'(RspDepth))
    `FRC_ASSERT(CreditReturn, rsp_pop_i[port] |-> credit_q[port] != credit_t'(RspDepth))
  end

  assign head_pop = head_valid && (&port_done);

  // ==========================================================================
  // Status
  // ==========================================================================
  // A group taken in the cycle that ends the run is still in the geometry
  // stages, so all three count here. Otherwise the next run could begin
  // with it still on its way to the line buffer.
  logic pipe_empty;

  assign pipe_empty = !(geom_busy[0] || s4_valid_q || s5_valid_q || s6_valid_q || head_valid);
  assign busy_o = can_take || !pipe_empty;
  assign idle_o     = pipe_empty && (credit_q[PortA] == credit_t'(RspDepth)) &&
      (credit_q[PortB] == credit_t'(RspDepth));

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `FRC_ASSERT(
      GeomLockstep,
      ((geom_valid == '0) || (geom_valid == '1)) && ((geom_busy == '0) || (geom_busy == '1)))
  `FRC_ASSERT(EmptyAtBegin, begin_i |-> pipe_empty)
  `FRC_ASSERT(
      GroupNeedsWindow,
      s6_valid_q && !s6_skip_q |-> (desc.num_win[PortA] != '0) || (desc.num_win[PortB] != '0))
  `FRC_ASSERT(MotionHeld, motion_valid_i && motion_ready_o |-> take)
  `FRC_ASSERT(LeadWindow, take |-> line_q < drain_pos_i.line + frc_line_t'(NumSlots))
  `FRC_COVER(SplitGroup, s6_valid_q && (s6_num_q[PortA] > frc_win_idx_t'(1)))
  `FRC_COVER(CositedWindow, push && desc.cosited_need)

endmodule
