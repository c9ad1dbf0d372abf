// ============================================================================
// frc_refine_ahead.sv : block records held ahead for the touches
// ============================================================================

`include "frc_assert.svh"

module frc_refine_ahead
  import frc_pkg::*;
  import frc_refine_pkg::*;
#(
    parameter int unsigned TouchSteps = 16
) (
    input logic             clk_i,
    // Assertions sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic             flush_i,
    input frc_phase_t       k_i,
    input logic       [7:0] search_x_i,
    input logic       [6:0] search_y_i,

    // block records from the walk
    input  logic            blk_valid_i,
    output logic            blk_ready_o,
    input  frc_refine_blk_t blk_i,

    // the same records, up to TouchSteps steps later
    output logic            blk_valid_o,
    input  logic            blk_ready_i,
    output frc_refine_blk_t blk_o,

    // reach of every step, to the touches of A and B
    output logic          [1:0]                 step_valid_o,
    input  logic          [1:0]                 step_ready_i,
    output frc_reach_t    [1:0][RefineSegs-1:0] step_reach_o,
    output frc_tile_row_t                       step_rank_o
);

  localparam int unsigned Depth = TouchSteps * RefineSegs;
  localparam int unsigned Sides = 2;

  // ==========================================================================
  // Box ends
  // ==========================================================================
  typedef struct packed {
    frc_refine_blk_t blk;
    frc_refine_box_t ends;
  } box_t;

  typedef struct packed {
    frc_refine_blk_t  blk;
    frc_reach_t [1:0] reach;
  } rec_t;

  logic box_valid_q;
  box_t box_q;
  logic rec_valid_q;
  rec_t rec_q;
  logic rec_take;
  logic box_move;
  box_t box;

  assign box_move    = !rec_valid_q || rec_take;
  assign blk_ready_o = !box_valid_q || box_move;

  // An empty box holds only its upper end, as in the block tables.
  always_comb begin
    frc_refine_box_t ends;

    ends          = refine_box(blk_i.nb.c.x, blk_i.nb.c.y, search_x_i, search_y_i);
    box.blk       = blk_i;
    box.ends      = ends;
    box.ends.lo_x = refine_min(ends.lo_x, ends.hi_x);
    box.ends.lo_y = refine_min(ends.lo_y, ends.hi_y);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      box_valid_q <= 1'b0;
      box_q       <= '0;
    end else if (flush_i) begin
      box_valid_q <= 1'b0;
    end else if (blk_ready_o) begin
      box_valid_q <= blk_valid_i;
      if (blk_valid_i) begin
        box_q <= box;
      end
    end
  end

  // ==========================================================================
  // Reach
  // ==========================================================================
  rec_t rec;

  always_comb begin
    frc_refine_wide_t x0;
    frc_refine_wide_t y0;
    frc_refine_ends_t ends_x;
    frc_refine_ends_t ends_y;

    x0        = frc_refine_wide_t'({box_q.blk.bx, 3'b000});
    y0        = frc_refine_wide_t'({box_q.blk.group, 2'b00});
    ends_x    = refine_ends(k_i, box_q.ends.lo_x, box_q.ends.hi_x);
    ends_y    = refine_ends(k_i, box_q.ends.lo_y, box_q.ends.hi_y);

    rec.blk   = box_q.blk;
    rec.reach = refine_reach(x0, y0, ends_x, ends_y);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
      rec_q       <= '0;
    end else if (flush_i) begin
      rec_valid_q <= 1'b0;
    end else if (box_move) begin
      rec_valid_q <= box_valid_q;
      if (box_valid_q) begin
        rec_q <= rec;
      end
    end
  end

  // ==========================================================================
  // Records for the search
  // ==========================================================================
  logic                         queue_ready;
  logic [$clog2(Depth + 1)-1:0] queue_count;
  logic                         step_room;

  assign rec_take = rec_valid_q && queue_ready && step_room && !flush_i;

  frc_fifo #(
      .Width($bits(frc_refine_blk_t)),
      .Depth(Depth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (rec_take),
      .in_ready_o (queue_ready),
      .in_data_i  (rec_q.blk),
      .out_valid_o(blk_valid_o),
      .out_ready_i(blk_ready_i),
      .out_data_o (blk_o),
      .count_o    (queue_count)
  );

  // ==========================================================================
  // Steps for the touches
  // ==========================================================================
  // Blocks come in segment order. A step is gathered while the one before
  // it waits for the touches of both frames.
  frc_reach_t [Sides-1:0][RefineSegs-1:0] gather_q;
  frc_seg_t                               gather_seg_q;
  logic       [Sides-1:0]                 pending_q;
  logic                                   gather_last;
  logic       [Sides-1:0]                 handed;
  logic       [Sides-1:0]                 pending_next;

  assign gather_last  = gather_seg_q == frc_seg_t'(RefineSegs - 1);
  assign handed       = step_valid_o & step_ready_i;
  assign pending_next = pending_q & ~handed;
  assign step_room    = !gather_last || pending_next == '0;
  assign step_valid_o = pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gather_q     <= '0;
      gather_seg_q <= '0;
      pending_q    <= '0;
      step_reach_o <= '0;
      step_rank_o  <= '0;
    end else if (flush_i) begin
      gather_seg_q <= '0;
      pending_q    <= '0;
    end else begin
      pending_q <= pending_next;
      if (rec_take) begin
        gather_seg_q <= gather_seg_q + 1'b1;
        for (int side = 0; side < Sides; side++) begin
          gather_q[side][gather_seg_q] <= rec_q.reach[side];
        end
        if (gather_last) begin
          pending_q   <= '1;
          step_rank_o <= frc_tile_row_t'(rec_q.blk.group >> 1);
          for (int side = 0; side < Sides; side++) begin
            step_reach_o[side]               <= gather_q[side];
            step_reach_o[side][RefineSegs-1] <= rec_q.reach[side];
          end
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `FRC_ASSERT(QueueTaken, rec_take |-> queue_ready)
  `FRC_ASSERT(StepHeld,
              step_valid_o[0] && !step_ready_i[0] && !flush_i |=> step_valid_o[0] && $stable
              (step_reach_o))
  `FRC_ASSERT(QueueBound, queue_count <= ($clog2(Depth + 1))'(Depth))

endmodule
