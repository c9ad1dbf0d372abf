// ============================================================================
// frc_interp_gather.sv : window responses to per-pixel bilinear taps
// ============================================================================

`include "frc_assert.svh"

module frc_interp_gather
  import frc_pkg::*;
  import frc_interp_pkg::*;
#(
    parameter int unsigned RspDepth  = 16,
    parameter int unsigned DescDepth = 16,
    parameter int unsigned OutCredit = 12
) (
    input logic clk_i,
    input logic rst_ni,

    // group descriptors from the fetch
    input  logic             desc_valid_i,
    output logic             desc_ready_o,
    input  frc_interp_desc_t desc_i,

    // cache window responses, always accepted
    input  logic         [NumPorts-1:0] win_rsp_valid_i,
    input  frc_win_rsp_t [NumPorts-1:0] win_rsp_i,
    output logic         [NumPorts-1:0] rsp_pop_o,

    // taps to the blend, paced by free entries of the write queue
    output logic          out_valid_o,
    output frc_blend_in_t out_o,
    input  logic          out_credit_i,

    output logic idle_o
);

  localparam int unsigned CreditBits = $clog2(OutCredit + 1);

  typedef logic [CreditBits-1:0] credit_t;

  // ==========================================================================
  // Queues
  // ==========================================================================
  logic             desc_valid;
  logic             desc_pop;
  frc_interp_desc_t desc;

  frc_fifo #(
      .Width($bits(frc_interp_desc_t)),
      .Depth(DescDepth)
  ) u_desc (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (desc_valid_i),
      .in_ready_o (desc_ready_o),
      .in_data_i  (desc_i),
      .out_valid_o(desc_valid),
      .out_ready_i(desc_pop),
      .out_data_o (desc),
      /* verilator lint_off PINCONNECTEMPTY */
      // Credits bound the occupancy, so the level is not needed.
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  logic         [NumPorts-1:0] rsp_ready;
  logic         [NumPorts-1:0] rsp_valid;
  frc_win_rsp_t [NumPorts-1:0] rsp;

  for (genvar port = 0; port < NumPorts; port++) begin : gen_rsp
    frc_fifo #(
        .Width($bits(frc_win_rsp_t)),
        .Depth(RspDepth)
    ) u_rsp (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (win_rsp_valid_i[port]),
        .in_ready_o (rsp_ready[port]),
        .in_data_i  (win_rsp_i[port]),
        .out_valid_o(rsp_valid[port]),
        .out_ready_i(rsp_pop_o[port]),
        .out_data_o (rsp[port]),
        /* verilator lint_off PINCONNECTEMPTY */
        // Credits bound the occupancy, so the level is not needed.
        .count_o    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    // The fetch issues a request only with room for its response.
    `FRC_ASSERT(RspRoom, win_rsp_valid_i[port] |-> rsp_ready[port])
  end

  // ==========================================================================
  // Window sequencing
  // ==========================================================================
  // A port takes one window per cycle. The group leaves when both ports have
  // taken all of theirs, which for a single window each is the same cycle.
  frc_win_idx_t                win_q    [NumPorts];
  credit_t                     credit_q;
  logic                        hole_q;
  logic                        can_emit;
  logic                        complete;
  logic                        emit;
  logic                        pop_err;
  logic         [NumPorts-1:0] done;
  logic         [NumPorts-1:0] avail;
  logic         [NumPorts-1:0] last;
  logic         [NumPorts-1:0] finish;

  assign can_emit = credit_q != '0;

  for (genvar port = 0; port < NumPorts; port++) begin : gen_port
    assign done[port]      = win_q[port] >= desc.num_win[port];
    assign avail[port]     = desc_valid && !done[port] && rsp_valid[port];
    assign last[port]      = win_q[port] + frc_win_idx_t'(1) == desc.num_win[port];
    assign finish[port]    = done[port] || (last[port] && avail[port]);
    assign rsp_pop_o[port] = avail[port] && (!last[port] || !complete || can_emit);
  end

  assign complete = desc_valid && (&finish);
  assign pop_err  = (rsp_pop_o[PortA] && rsp[PortA].err) || (rsp_pop_o[PortB] && rsp[PortB].err);
  assign emit     = complete && can_emit;
  assign desc_pop = emit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int port = 0; port < NumPorts; port++) begin
        win_q[port] <= '0;
      end
      credit_q <= credit_t'(OutCredit);
      hole_q   <= 1'b0;
    end else begin
      for (int port = 0; port < NumPorts; port++) begin
        win_q[port] <= emit ? '0 : win_q[port] + frc_win_idx_t'(rsp_pop_o[port]);
      end
      credit_q <= credit_q + credit_t'(out_credit_i) - credit_t'(emit);
      if (emit) begin
        hole_q <= 1'b0;
      end else if (pop_err) begin
        hole_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Tap extraction
  // ==========================================================================
  // Taps from this cycle's windows are merged with those held from earlier
  // windows of the same group. Taps of a port that a pixel does not use are
  // sent as zero, which keeps unused window data out of the arithmetic.
  frc_tap_samples_t held_q        [   NumPorts] [GroupPixels];
  frc_pix_t         held_cosited_q[GroupPixels];
  frc_tap_samples_t merged        [   NumPorts] [GroupPixels];
  frc_pix_t         merged_cosited[GroupPixels];
  logic             hole;

  always_comb begin
    frc_pix_tap_t tap;
    logic         cosited_here;
    for (int port = 0; port < NumPorts; port++) begin
      for (int pixel = 0; pixel < GroupPixels; pixel++) begin
        tap = desc.tap[port][pixel];
        merged[port][pixel] = held_q[port][pixel];
        if (rsp_pop_o[port] && (tap.win == win_q[port])) begin
          merged[port][pixel].luma[0]   = rsp[port].pix[tap.row0][tap.luma_col0].y;
          merged[port][pixel].luma[1]   = rsp[port].pix[tap.row0][tap.luma_col1].y;
          merged[port][pixel].luma[2]   = rsp[port].pix[tap.row1][tap.luma_col0].y;
          merged[port][pixel].luma[3]   = rsp[port].pix[tap.row1][tap.luma_col1].y;
          merged[port][pixel].chroma[0] = rsp[port].pix[tap.row0][tap.chroma_col0].c;
          merged[port][pixel].chroma[1] = rsp[port].pix[tap.row0][tap.chroma_col1].c;
          merged[port][pixel].chroma[2] = rsp[port].pix[tap.row1][tap.chroma_col0].c;
          merged[port][pixel].chroma[3] = rsp[port].pix[tap.row1][tap.chroma_col1].c;
        end
        merged[port][pixel].frac_x  = tap.frac_x;
        merged[port][pixel].frac_y  = tap.frac_y;
        merged[port][pixel].frac_cx = tap.frac_cx;
        if (!tap.need) begin
          merged[port][pixel].luma   = '0;
          merged[port][pixel].chroma = '0;
        end
      end
    end

    cosited_here = rsp_pop_o[desc.cosited_port] && (desc.cosited_win == win_q[desc.cosited_port]);
    for (int pixel = 0; pixel < GroupPixels; pixel++) begin
      merged_cosited[pixel] = held_cosited_q[pixel];
      if (cosited_here) begin
        merged_cosited[pixel] =
            rsp[desc.cosited_port].pix[desc.cosited_row][desc.cosited_col+frc_win_col_t'(pixel)];
      end
      if (!desc.cosited_need) begin
        merged_cosited[pixel] = '0;
      end
    end

    hole = hole_q || pop_err;
  end

  always_ff @(posedge clk_i) begin
    for (int port = 0; port < NumPorts; port++) begin
      for (int pixel = 0; pixel < GroupPixels; pixel++) begin
        held_q[port][pixel] <= merged[port][pixel];
      end
    end
    for (int pixel = 0; pixel < GroupPixels; pixel++) begin
      held_cosited_q[pixel] <= merged_cosited[pixel];
    end
  end

  // ==========================================================================
  // Output register
  // ==========================================================================
  logic          out_valid_q;
  frc_blend_in_t out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= emit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      out_q.hole <= hole;
      out_q.skip <= desc.skip;
      for (int pixel = 0; pixel < GroupPixels; pixel++) begin
        out_q.pix[pixel].src[PortA] <= merged[PortA][pixel];
        out_q.pix[pixel].src[PortB] <= merged[PortB][pixel];
        out_q.pix[pixel].weight_b   <= desc.weight_b[pixel];
        out_q.pix[pixel].fade       <= desc.fade[pixel];
        out_q.pix[pixel].cosited    <= merged_cosited[pixel];
      end
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_o = out_q;
  // Every credit back means the blend and the write queue are empty too.
  assign idle_o = !desc_valid && !out_valid_q && (win_q[PortA] == '0) && (win_q[PortB] == '0) &&
      (credit_q == credit_t'(OutCredit));

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `FRC_ASSERT(CreditBound, credit_q <= credit_t'(OutCredit))
  `FRC_ASSERT(CreditReturn, out_credit_i |-> credit_q != credit_t'(OutCredit))
  logic windows_bounded;

  assign windows_bounded = (desc.num_win[PortA] <= frc_win_idx_t'(MaxWin)) &&
      (desc.num_win[PortB] <= frc_win_idx_t'(MaxWin));

  `FRC_ASSERT(WindowsBounded, desc_valid |-> windows_bounded)
  `FRC_ASSERT(
      GroupHasWindow,
      desc_valid && !desc.skip |-> (desc.num_win[PortA] != '0) || (desc.num_win[PortB] != '0))
  `FRC_COVER(MultiWindow, emit && (desc.num_win[PortA] > frc_win_idx_t'(1)))
  `FRC_COVER(HoleGroup, emit && hole)

endmodule
