// ============================================================================
// frc_drain.sv : raster-order drain of the output line buffer
// ============================================================================

`include "frc_assert.svh"

module frc_drain
  import frc_pkg::*;
  import frc_reg_pkg::*;
  import frc_interp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // frame
    input logic           begin_i,
    input logic           run_i,
    input logic           black_i,
    input frc_group_idx_t line_groups_i,
    input frc_coord_t     height_i,
    input logic           count_i,

    // output words
    output logic          out_valid_o,
    input  logic          out_ready_i,
    input  logic          out_low_i,
    input  logic          out_live_i,
    output frc_out_word_t out_o,

    // raster timing
    input logic soon_i,
    input logic near_i,
    input logic late_i,

    // line buffer
    input  frc_raster_pos_t                write_pos_i,
    output logic                           rd_en_o,
    output frc_buf_addr_t   [NumBanks-1:0] rd_addr_o,
    input  frc_buf_entry_t  [NumBanks-1:0] rd_entry_i,
    output frc_slot_t                      flag_slot_o,
    output frc_seg_t                       flag_seg_o,
    input  logic                           norm_flag_i,
    input  logic                           hole_flag_i,
    input  frc_bank_wr_t    [NumBanks-1:0] bank_wr_i,
    input  frc_flag_set_t                  norm_set_i,
    input  frc_flag_set_t                  hole_set_i,

    // drain position
    output frc_raster_pos_t pos_o,
    output frc_slot_t       slot_o,
    output logic            commit_o,
    output logic            line_done_o,
    output logic            done_o,
    output logic            started_o,
    output logic            idle_o,

    output logic                    underflow_o,
    output logic [EventIncBits-1:0] hard_underflow_o
);

  localparam frc_pix_t BlackPix = '{c: BlackChroma, y: BlackLuma};
  localparam int unsigned FrameGroupBits = GroupIdxBits + CoordBits;
  localparam int unsigned CountStep = (1 << EventIncBits) - 1;

  typedef logic [FrameGroupBits-1:0] frame_groups_t;

  // ==========================================================================
  // Position
  // ==========================================================================
  frc_line_t      line_q;
  frc_group_idx_t group_q;
  frc_slot_t      slot_q;
  logic           done_q;
  logic           sent_any_q;
  logic           send;
  logic           give_up;
  logic           last_group;
  logic           last_line;
  frc_bank_t      bank;
  frc_seg_t       seg;

  assign bank       = group_q[BankBits-1:0];
  assign seg        = frc_seg_t'(group_q >> BankBits);
  assign last_group = group_q == line_groups_i - frc_group_idx_t'(1);
  assign last_line  = line_q == height_i - frc_line_t'(1);

  // ==========================================================================
  // Whole-frame count
  // ==========================================================================
  // A given-up frame sends no word and the raster shows it black, so every
  // one of its groups is counted as a hard underflow, up to the event width
  // per cycle. The same count is made on count_i for a frame with A that
  // ended without starting. The drain stays busy until the count is out, so
  // the frame retires only after it.
  frame_groups_t frame_groups_q;
  frame_groups_t count_left_q;
  frame_groups_t count_step;
  logic          counting;

  assign counting = count_left_q != '0;
  assign count_step = (count_left_q > frame_groups_t'(CountStep)) ? frame_groups_t'(CountStep) :
      count_left_q;

  always_ff @(posedge clk_i) begin
    frame_groups_q <= frame_groups_t'(line_groups_i) * frame_groups_t'(height_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_left_q <= '0;
    end else if (give_up || count_i) begin
      count_left_q <= frame_groups_q;
    end else begin
      count_left_q <= count_left_q - count_step;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q  <= '0;
      group_q <= '0;
      slot_q  <= '0;
      done_q  <= 1'b1;
    end else if (begin_i) begin
      line_q  <= '0;
      group_q <= '0;
      slot_q  <= '0;
      done_q  <= 1'b0;
    end else if (give_up) begin
      done_q <= 1'b1;
    end else if (send) begin
      if (last_group) begin
        group_q <= '0;
        line_q  <= line_q + frc_line_t'(1);
        slot_q  <= frc_slot_add(slot_q, SlotBits'(1));
        done_q  <= last_line;
      end else begin
        group_q <= group_q + frc_group_idx_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_any_q <= 1'b0;
    end else if (begin_i) begin
      sent_any_q <= 1'b0;
    end else if (send) begin
      sent_any_q <= 1'b1;
    end
  end

  assign pos_o       = '{line: line_q, group: group_q};
  assign slot_o      = slot_q;
  assign commit_o    = send;
  assign line_done_o = send && last_group;
  assign done_o      = done_q;

  // first word sent or frame given up
  assign started_o   = (send && !sent_any_q) || give_up;

  // ==========================================================================
  // Segment registers
  // ==========================================================================
  // The current segment and the one after it are held in registers and
  // follow every bank write, so a send decision never waits on a RAM read.
  typedef struct packed {
    frc_buf_addr_t                 addr;
    frc_buf_entry_t [NumBanks-1:0] entry;
    logic                          norm;
    logic                          hole;
  } segment_t;

  typedef enum logic {
    SEG_CUR = 1'b0,
    SEG_NXT = 1'b1
  } seg_sel_e;

  segment_t                     cur_q;
  segment_t                     nxt_q;
  segment_t                     cur_d;
  segment_t                     nxt_d;
  logic                         cur_valid_q;
  logic                         nxt_valid_q;
  logic                         cur_valid_d;
  logic                         nxt_valid_d;
  logic                         load_q;
  seg_sel_e                     load_sel_q;
  frc_buf_addr_t                load_addr_q;
  frc_bank_wr_t  [NumBanks-1:0] wr_q;
  logic          [NumBanks-1:0] wr_en_q;
  frc_buf_addr_t                cur_addr;
  frc_buf_addr_t                nxt_addr;
  logic                         read_cur;
  logic                         read_nxt;
  logic                         switch_seg;

  frc_seg_t                     seg_last;

  function automatic frc_buf_addr_t seg_after(frc_buf_addr_t addr, frc_seg_t last);
    frc_slot_t slot;
    frc_seg_t  index;
    slot  = addr[BufAddrBits-1:SegBits];
    index = addr[SegBits-1:0];
    if (index == last) begin
      return frc_buf_addr(frc_slot_add(slot, SlotBits'(1)), '0);
    end
    return frc_buf_addr(slot, index + frc_seg_t'(1));
  endfunction

  assign seg_last = frc_seg_t'((line_groups_i >> BankBits) - frc_group_idx_t'(1));
  assign cur_addr = frc_buf_addr(slot_q, seg);
  assign nxt_addr = seg_after(cur_addr, seg_last);

  assign read_cur    = run_i && !black_i && !done_q && !cur_valid_q &&
      !(load_q && load_sel_q == SEG_CUR);
  assign read_nxt    = run_i && !black_i && !done_q && !read_cur && !nxt_valid_q &&
      !(load_q && load_sel_q == SEG_NXT);
  assign rd_en_o = read_cur || read_nxt;
  assign flag_slot_o = load_addr_q[BufAddrBits-1:SegBits];
  assign flag_seg_o = load_addr_q[SegBits-1:0];
  assign switch_seg = send && (bank == frc_bank_t'(NumBanks - 1));

  function automatic segment_t snoop(segment_t held, frc_bank_wr_t [NumBanks-1:0] wr,
                                     frc_flag_set_t norm_set, frc_flag_set_t hole_set);
    segment_t result;
    result = held;
    for (int target = 0; target < NumBanks; target++) begin
      if (wr[target].en && (wr[target].addr == held.addr)) begin
        result.entry[target] = wr[target].entry;
      end
    end
    if (norm_set.en && (frc_buf_addr(norm_set.slot, norm_set.seg) == held.addr)) begin
      result.norm = 1'b1;
    end
    if (hole_set.en && (frc_buf_addr(hole_set.slot, hole_set.seg) == held.addr)) begin
      result.hole = 1'b1;
    end
    return result;
  endfunction

  always_comb begin
    segment_t                    loaded;
    segment_t                    cur_held;
    segment_t                    nxt_held;
    logic                        cur_held_valid;
    logic                        nxt_held_valid;
    frc_bank_wr_t [NumBanks-1:0] wr_past;

    // RAM data misses the writes of its read cycle, so those are applied
    // first from their registered copy.
    for (int target = 0; target < NumBanks; target++) begin
      wr_past[target]    = wr_q[target];
      wr_past[target].en = wr_en_q[target];
    end
    loaded.addr    = load_addr_q;
    loaded.entry   = rd_entry_i;
    loaded.norm    = norm_flag_i;
    loaded.hole    = hole_flag_i;
    loaded         = snoop(loaded, wr_past, '0, '0);
    loaded         = snoop(loaded, bank_wr_i, norm_set_i, hole_set_i);

    cur_held       = snoop(cur_q, bank_wr_i, norm_set_i, hole_set_i);
    nxt_held       = snoop(nxt_q, bank_wr_i, norm_set_i, hole_set_i);
    cur_held_valid = cur_valid_q;
    nxt_held_valid = nxt_valid_q;
    if (load_q) begin
      if (load_sel_q == SEG_CUR) begin
        cur_held       = loaded;
        cur_held_valid = 1'b1;
      end else begin
        nxt_held       = loaded;
        nxt_held_valid = 1'b1;
      end
    end

    if (switch_seg) begin
      cur_d       = nxt_held;
      cur_valid_d = nxt_held_valid;
      nxt_d       = nxt_held;
      nxt_valid_d = 1'b0;
    end else begin
      cur_d       = cur_held;
      cur_valid_d = cur_held_valid;
      nxt_d       = nxt_held;
      nxt_valid_d = nxt_held_valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      nxt_valid_q <= 1'b0;
      load_q      <= 1'b0;
      load_sel_q  <= SEG_CUR;
      wr_en_q     <= '0;
    end else begin
      if (begin_i) begin
        cur_valid_q <= 1'b0;
        nxt_valid_q <= 1'b0;
        load_q      <= 1'b0;
      end else begin
        cur_valid_q <= cur_valid_d;
        nxt_valid_q <= nxt_valid_d;
        load_q      <= rd_en_o;
      end
      // a read of the next segment lands in the current one if it switches now
      load_sel_q <= (read_cur || switch_seg) ? SEG_CUR : SEG_NXT;
      for (int target = 0; target < NumBanks; target++) begin
        wr_en_q[target] <= bank_wr_i[target].en;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    cur_q       <= cur_d;
    nxt_q       <= nxt_d;
    load_addr_q <= rd_addr_o[0];
    wr_q        <= bank_wr_i;
  end

  // ==========================================================================
  // Read address
  // ==========================================================================
  // The address of the next read is formed a cycle early from the next
  // position and registered once per bank, because one register would drive
  // every macro of the line buffer. The copies carry keep so that synthesis
  // does not merge them back.
  frc_buf_addr_t                cur_step;
  frc_buf_addr_t                cur_next;
  frc_buf_addr_t                nxt_next;
  logic                         read_cur_next;
  frc_buf_addr_t                rd_addr_d;
  frc_buf_addr_t [NumBanks-1:0] rd_addr_q;

  assign cur_step = last_group ? frc_buf_addr(
      frc_slot_add(slot_q, SlotBits'(1)), '0
  ) : frc_buf_addr(
      slot_q, frc_seg_t'((group_q + frc_group_idx_t'(1)) >> BankBits)
  );

  always_comb begin
    if (begin_i) begin
      cur_next = frc_buf_addr('0, '0);
    end else if (send) begin
      cur_next = cur_step;
    end else begin
      cur_next = cur_addr;
    end
  end

  assign nxt_next = seg_after(cur_next, seg_last);
  assign read_cur_next = begin_i || (!cur_valid_d && !(rd_en_o && (read_cur || switch_seg)));
  assign rd_addr_d = read_cur_next ? cur_next : nxt_next;

  for (genvar target = 0; target < NumBanks; target++) begin : gen_rd_addr
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_addr_q[target] <= '0;
      end else begin
        rd_addr_q[target] <= rd_addr_d;
      end
    end
  end

  assign rd_addr_o = rd_addr_q;

  // ==========================================================================
  // Send decision
  // ==========================================================================
  // Interpolated data goes at once. So does co-sited data of a group the
  // interpolator has passed, because nothing better can arrive for it. Any
  // other group waits until the output FIFO runs low. Urgency is ignored
  // while the raster is in vertical blanking, where the FIFO starts the frame
  // empty, unless the FIFO has already filled once. The first word goes from
  // soon_i on so that it is aligned with the raster. The rest wait for near_i,
  // shortly before the first active line, which gives the rescue reader most
  // of a line period for the first rows.
  //
  // A first word that is not out when late_i rises could reach the FIFO after
  // the first active beat and would then be shown a frame late, taking the
  // frames behind it along. The frame is given up instead, the raster shows
  // it black and its groups are counted above.
  logic            low_q;
  logic            armed_q;
  logic            urgent;
  logic            passed;
  frc_buf_entry_t  entry;
  frc_group_kind_e kind;
  logic            settled;
  logic            out_space;
  frc_out_word_t   word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_q   <= 1'b1;
      armed_q <= 1'b0;
    end else begin
      low_q <= out_low_i;
      if (begin_i) begin
        armed_q <= 1'b0;
      end else if (run_i && !low_q) begin
        armed_q <= 1'b1;
      end
    end
  end

  assign urgent  = (armed_q || near_i || (soon_i && !sent_any_q)) && low_q;
  assign give_up = run_i && !done_q && !sent_any_q && late_i;
  assign passed  = frc_pos_before(pos_o, write_pos_i);
  assign entry   = cur_q.entry[bank];

  always_comb begin
    if (passed) begin
      unique case (entry.kind)
        FRC_GK_INTERP:  kind = FRC_GK_INTERP;
        FRC_GK_COSITED: kind = FRC_GK_COSITED;
        FRC_GK_HOLE:    kind = cur_q.hole ? FRC_GK_COSITED : FRC_GK_EMPTY;
        default:        kind = FRC_GK_EMPTY;
      endcase
    end else begin
      kind = cur_q.norm ? FRC_GK_COSITED : FRC_GK_EMPTY;
    end
  end

  assign settled = (kind == FRC_GK_INTERP) || (passed && kind == FRC_GK_COSITED);
  assign send = run_i && !done_q && !give_up && out_space && out_live_i &&
      (black_i || (cur_valid_q && (settled || urgent)));

  always_comb begin
    word.first = (line_q == '0) && (group_q == '0);
    for (int pixel = 0; pixel < GroupPixels; pixel++) begin
      word.pix[pixel] = BlackPix;
    end
    if (!black_i && (kind != FRC_GK_EMPTY)) begin
      word.pix = entry.pix;
    end
  end

  assign idle_o = !out_valid_o && !counting;
  assign underflow_o = send && !black_i && (kind == FRC_GK_COSITED);
  assign hard_underflow_o = counting ? EventIncBits'(count_step) :
      EventIncBits'(send && !black_i && (kind == FRC_GK_EMPTY));

  // The queue is emptied while the word crossing is down, and nothing is sent
  // into it then. Words of an aborted frame would otherwise enter the
  // crossing once it returns, and a first word among them would be shown in
  // place of the replay's.
  frc_fifo #(
      .Width($bits(frc_out_word_t)),
      .Depth(2)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (!out_live_i),
      .in_valid_i (send),
      .in_ready_o (out_space),
      .in_data_i  (word),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_o),
      /* verilator lint_off PINCONNECTEMPTY */
      // The queue is paced by its ready, so the level is not needed.
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
  frc_raster_pos_t prev_pos_q;

  always_ff @(posedge clk_i) begin
    if (send) begin
      prev_pos_q <= pos_o;
    end
  end

  logic next_in_line;
  logic next_line_start;

  assign next_in_line = (pos_o.line == prev_pos_q.line) &&
      (pos_o.group == prev_pos_q.group + frc_group_idx_t'(1));
  assign next_line_start = (pos_o.line == prev_pos_q.line + frc_line_t'(1)) && (pos_o.group == '0);

  `FRC_ASSERT(RasterOrder, send && sent_any_q |-> next_in_line || next_line_start)
  `FRC_ASSERT(FirstWord, send && !sent_any_q |-> (pos_o.line == '0) && (pos_o.group == '0))
  `FRC_ASSERT(CurrentSegment, send && !black_i |-> cur_q.addr == cur_addr)
  `FRC_ASSERT(NextSegment, nxt_valid_q && cur_valid_q |-> nxt_q.addr == nxt_addr)
  `FRC_ASSERT(ReadAddress, rd_en_o |-> rd_addr_o[0] == (read_cur ? cur_addr : nxt_addr))
  `FRC_ASSERT(NoFirstWordWhenLate, send && !sent_any_q |-> !late_i)
  `FRC_ASSERT(GiveUpBeforeFirstWord, give_up |-> (line_q == '0) && (group_q == '0))
  `FRC_ASSERT(NoSendWhileCounting, counting |-> !send)
  `FRC_ASSERT(EmptyWhileDown, !out_live_i |=> !out_valid_o)
  `FRC_ASSERT(GiveUpCountsFrame, give_up || count_i |-> frame_groups_q != '0)
  `FRC_ASSERT(CountOutsideRun, count_i |-> !run_i && !counting)
  `FRC_ASSERT(UnsettledOnlyWhenNear,
              send && sent_any_q && !black_i && !settled |-> armed_q || near_i)
  `FRC_COVER(GiveUp, give_up)
  `FRC_COVER(UrgentFromSoon, send && soon_i && !near_i && low_q && !armed_q && !settled)
  `FRC_COVER(UrgentFromNear, send && sent_any_q && near_i && low_q && !armed_q && !settled)
  `FRC_COVER(Underflow, underflow_o)
  `FRC_COVER(HardUnderflow, hard_underflow_o != '0)

endmodule
