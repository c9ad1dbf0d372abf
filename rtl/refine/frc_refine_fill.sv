// ============================================================================
// frc_refine_fill.sv : segment windows of one frame and their tile fills
// ============================================================================

`include "frc_assert.svh"

module frc_refine_fill
  import frc_pkg::*;
  import frc_refine_pkg::*;
#(
    parameter int unsigned Tags = 16
) (
    input logic       clk_i,
    // Assertions sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic       flush_i,
    input frc_buf_t   buf_i,
    input frc_coord_t width_i,
    input frc_coord_t height_i,

    // steps in bank order
    input  logic                        step_valid_i,
    output logic                        step_ready_o,
    input  frc_reach_t [RefineSegs-1:0] step_reach_i,

    // window state per bank and segment
    output logic [WinBanks-1:0][RefineSegs-1:0] filled_o,
    output logic [WinBanks-1:0][RefineSegs-1:0] bad_o,
    input  logic [WinBanks-1:0]                 release_i,

    // cache tile port
    output logic          tile_req_valid_o,
    input  logic          tile_req_ready_i,
    output frc_tile_req_t tile_req_o,
    input  logic          tile_rsp_valid_i,
    // The fill reads tags below Tags only, and the op and way of an answer
    // are of no use to it.
    /* verilator lint_off UNUSEDSIGNAL */
    input  frc_tile_rsp_t tile_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // windows
    output frc_window_t win_o[RefineSegs][WinBanks]
);

  localparam int unsigned Quarters = WinQuarters;
  localparam int unsigned Parts = WinParts;
  localparam int unsigned TagBits = $clog2(Tags);

  typedef frc_slot_count_t count_t;
  typedef logic [TagBits-1:0] tag_t;

  // ==========================================================================
  // Banks and plans
  // ==========================================================================
  // Step n takes bank n mod 2 once the search of step n - 2 has released it.
  logic                            next_bank;
  logic             [WinBanks-1:0] busy_q;
  logic                            plan_ready;
  logic                            step_take;
  logic                            slot_valid;
  // The valid bit of the picked slot is implied by slot_valid.
  /* verilator lint_off UNUSEDSIGNAL */
  frc_refine_slot_t                pick;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            issue;
  logic                            done;
  logic                            done_bank;
  frc_seg_t                        done_seg;
  count_t                          done_count;
  logic                            wr_valid_q;
  logic                            wr_bank_q;
  frc_seg_t                        wr_seg_q;
  logic             [Quarters-1:0] wr_quarters_q;
  logic             [   Parts-1:0] wr_parts_q;
  logic                            wr_err_q;

  assign step_ready_o = plan_ready && !busy_q[next_bank];
  assign step_take    = step_valid_i && step_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else if (flush_i) begin
      busy_q <= '0;
    end else begin
      busy_q <= busy_q & ~release_i;
      if (step_take) begin
        busy_q[next_bank] <= 1'b1;
      end
    end
  end

  frc_refine_plan u_plan (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .width_i        (width_i),
      .height_i       (height_i),
      .step_valid_i   (step_valid_i && !busy_q[next_bank]),
      .step_ready_o   (plan_ready),
      .step_reach_i   (step_reach_i),
      .step_rank_i    ('0),
      .next_bank_o    (next_bank),
      .slot_valid_o   (slot_valid),
      .slot_o         (pick),
      /* verilator lint_off PINCONNECTEMPTY */
      // Windows are read without a rank.
      .slot_rank_o    (),
      /* verilator lint_on PINCONNECTEMPTY */
      .slot_take_i    (issue),
      .done_o         (done),
      .done_bank_o    (done_bank),
      .done_seg_o     (done_seg),
      .done_count_o   (done_count),
      .mark_valid_i   (wr_valid_q),
      .mark_bank_i    (wr_bank_q),
      .mark_seg_i     (wr_seg_q),
      .mark_quarters_i(wr_quarters_q),
      .mark_parts_i   (wr_parts_q),
      .mark_err_i     (wr_err_q),
      .bad_o          (bad_o)
  );

  // ==========================================================================
  // Tags
  // ==========================================================================
  logic [Tags-1:0] tag_busy_q;
  tag_t            tag_free;
  logic            tag_any;
  logic            out_free;

  always_comb begin
    tag_free = '0;
    tag_any  = 1'b0;
    for (int tag = Tags - 1; tag >= 0; tag--) begin
      if (!tag_busy_q[tag]) begin
        tag_free = tag_t'(tag);
        tag_any  = 1'b1;
      end
    end
  end

  assign out_free = !tile_req_valid_o || tile_req_ready_i;
  assign issue    = !flush_i && slot_valid && out_free && tag_any;

  // ==========================================================================
  // Port and tags
  // ==========================================================================
  // A request on the port stays there across a flush until it is taken, and
  // its answer is dropped like every other answer still due.
  logic               req_valid_q;
  frc_tile_req_t      req_q;
  frc_refine_target_t tag_info_q  [Tags];
  frc_refine_target_t rsp_info;
  logic               rsp_live;
  tag_t               rsp_tag;
  tag_t               req_tag;

  assign rsp_tag          = tile_rsp_i.tag[TagBits-1:0];
  assign req_tag          = tile_req_o.tag[TagBits-1:0];

  assign tile_req_valid_o = req_valid_q;
  assign tile_req_o       = req_q;
  assign rsp_info         = tag_info_q[rsp_tag];
  assign rsp_live         = tile_rsp_valid_i && !rsp_info.stale && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q       <= '0;
      tag_busy_q  <= '0;
      for (int tag = 0; tag < Tags; tag++) begin
        tag_info_q[tag] <= '0;
      end
    end else begin
      if (tile_req_valid_o && tile_req_ready_i) begin
        req_valid_q <= 1'b0;
      end
      if (tile_rsp_valid_i) begin
        tag_busy_q[rsp_tag] <= 1'b0;
      end
      if (issue) begin
        req_valid_q          <= 1'b1;
        req_q.tag            <= frc_tile_tag_t'(tag_free);
        req_q.tile.buf_idx   <= buf_i;
        req_q.tile.row       <= pick.row;
        req_q.tile.col       <= pick.col;
        tag_busy_q[tag_free] <= 1'b1;
        tag_info_q[tag_free] <= pick.target;
      end
      if (flush_i) begin
        for (int tag = 0; tag < Tags; tag++) begin
          tag_info_q[tag].stale <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Answers
  // ==========================================================================
  // The edge copy is chosen once per answer, so each window sample only
  // takes the sample of its own line and column in the tile.
  frc_win_block_t               rows_edged;
  frc_win_block_t               block;
  logic           [WinCols-1:0] col_mask;

  always_comb begin
    for (int r = 0; r < TileHeight; r++) begin
      case (rsp_info.row_edge)
        EdgeFirst: rows_edged[r] = tile_rsp_i.luma[0];
        EdgeLast:  rows_edged[r] = tile_rsp_i.luma[TileHeight-1];
        default:   rows_edged[r] = tile_rsp_i.luma[r];
      endcase
      for (int c = 0; c < TileWidth; c++) begin
        case (rsp_info.col_edge)
          EdgeFirst: block[r][c] = rows_edged[r][0];
          EdgeLast:  block[r][c] = rows_edged[r][TileWidth-1];
          default:   block[r][c] = rows_edged[r][c];
        endcase
      end
    end

    for (int w = 0; w < WinCols; w++) begin
      if (rsp_info.col_first <= rsp_info.col_last) begin
        col_mask[w] = frc_win_col_t'(w) >= rsp_info.col_first
                      && frc_win_col_t'(w) <= rsp_info.col_last;
      end else begin
        col_mask[w] = frc_win_col_t'(w) >= rsp_info.col_first
                      || frc_win_col_t'(w) <= rsp_info.col_last;
      end
    end
  end

  // Write stage
  logic           [WinCols-1:0] wr_cols_q;
  frc_win_block_t               wr_block_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q    <= 1'b0;
      wr_bank_q     <= 1'b0;
      wr_seg_q      <= '0;
      wr_quarters_q <= '0;
      wr_parts_q    <= '0;
      wr_cols_q     <= '0;
      wr_err_q      <= 1'b0;
    end else begin
      wr_valid_q <= rsp_live;
      if (rsp_live) begin
        wr_bank_q     <= rsp_info.bank;
        wr_seg_q      <= rsp_info.seg;
        wr_quarters_q <= rsp_info.quarters;
        wr_parts_q    <= rsp_info.parts;
        wr_cols_q     <= col_mask;
        wr_err_q      <= tile_rsp_i.err;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_live) begin
      wr_block_q <= block;
    end
  end

  // ==========================================================================
  // Window storage
  // ==========================================================================
  for (genvar seg = 0; seg < RefineSegs; seg++) begin : gen_seg
    for (genvar bank = 0; bank < WinBanks; bank++) begin : gen_bank
      logic hit;

      assign hit = wr_valid_q && wr_seg_q == frc_seg_t'(seg) && wr_bank_q == 1'(bank);

      frc_refine_win u_win (
          .clk_i     (clk_i),
          .write_i   (hit),
          .quarters_i(wr_quarters_q),
          .cols_i    (wr_cols_q),
          .block_i   (wr_block_q),
          .win_o     (win_o[seg][bank])
      );
    end
  end

  // ==========================================================================
  // Answers due
  // ==========================================================================
  count_t [WinBanks-1:0][RefineSegs-1:0] due_q;
  logic   [WinBanks-1:0][RefineSegs-1:0] planned_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_q     <= '0;
      planned_q <= '0;
    end else if (flush_i) begin
      due_q     <= '0;
      planned_q <= '0;
    end else begin
      if (step_take) begin
        planned_q[next_bank] <= '0;
      end
      if (done) begin
        due_q[done_bank][done_seg]     <= done_count;
        planned_q[done_bank][done_seg] <= 1'b1;
      end
      if (wr_valid_q) begin
        due_q[wr_bank_q][wr_seg_q] <= due_q[wr_bank_q][wr_seg_q] - 1'b1;
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < WinBanks; bank++) begin
      for (int seg = 0; seg < RefineSegs; seg++) begin
        filled_o[bank][seg] = busy_q[bank] && planned_q[bank][seg] && due_q[bank][seg] == '0;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  logic [WinBanks-1:0][RefineSegs-1:0] live_target;

  always_comb begin
    live_target = '0;
    for (int tag = 0; tag < Tags; tag++) begin
      if (tag_busy_q[tag] && !tag_info_q[tag].stale) begin
        live_target[tag_info_q[tag].bank][tag_info_q[tag].seg] = 1'b1;
      end
    end
  end

  `FRC_ASSERT(ReqStable, tile_req_valid_o && !tile_req_ready_i |=> tile_req_valid_o && $stable
                         (tile_req_o))
  `FRC_ASSERT(TagUnique, issue |-> !tag_busy_q[tag_free])
  `FRC_ASSERT(TagKnown, tile_rsp_valid_i |-> tag_busy_q[rsp_tag])
  `FRC_ASSERT(ReqTagBusy, tile_req_valid_o |-> tag_busy_q[req_tag])
  `FRC_ASSERT(NoWriteWhileRead, wr_valid_q |-> !filled_o[wr_bank_q][wr_seg_q])
  `FRC_ASSERT(FilledAnswered, (filled_o & live_target) == '0)
  `FRC_ASSERT(DueKnown, wr_valid_q |-> due_q[wr_bank_q][wr_seg_q] != '0)

  logic [WinBanks-1:0] bank_filled;

  always_comb begin
    for (int bank = 0; bank < WinBanks; bank++) begin
      bank_filled[bank] = &filled_o[bank];
    end
  end

  `FRC_ASSERT(ReleaseFilled, (release_i & ~bank_filled) == '0)
endmodule
