// ============================================================================
// frc_rescue.sv : co-sited rescue reads of frame A from DRAM
// ============================================================================

`include "frc_assert.svh"

module frc_rescue
  import frc_pkg::*;
  import frc_mem_pkg::*;
  import frc_interp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // frame
    input logic                  run_i,
    input logic                  soon_i,
    input logic                  discard_i,
    input frc_group_idx_t        line_groups_i,
    input frc_coord_t            height_i,
    input logic           [ 2:0] mark_i,
    input logic           [27:0] base_page_i,
    input logic           [ 4:0] row_pages_i,

    // positions
    input frc_raster_pos_t drain_pos_i,
    input frc_slot_t       drain_slot_i,
    input frc_raster_pos_t write_pos_i,

    // holes left by the interpolator
    input  logic          hole_valid_i,
    output logic          hole_ready_o,
    input  frc_hole_req_t hole_i,

    // memory read client
    output logic         rd_req_valid_o,
    input  logic         rd_req_ready_i,
    output frc_mem_req_t rd_req_o,
    input  logic         rd_rsp_valid_i,
    input  frc_rd_rsp_t  rd_rsp_i,

    // decoded groups to the line buffer
    output frc_rescue_wr_t  [BeatGroups-1:0] wr_o,
    output frc_rescue_row_t                  row_o,

    output logic read_o,
    output logic rresp_err_o,
    output logic first_band_o,
    output logic idle_o
);

  localparam int unsigned RowBits = 4;
  localparam int unsigned ByteBits = 8;
  localparam int unsigned GroupBytes = GroupBits / ByteBits;
  localparam int unsigned BeatBytes = AxiDataBits / ByteBits;
  localparam int unsigned CarryBytes = 8;
  localparam int unsigned WideBytes = BeatBytes + CarryBytes;
  localparam int unsigned JoinBits = 7;
  localparam int unsigned StartBits = 5;

  typedef logic [RowBits-1:0] rows_t;
  typedef logic [RescueTagBits-1:0] rtag_t;
  typedef logic [JoinBits-1:0] join_t;
  typedef logic [StartBits-1:0] start_t;

  // ==========================================================================
  // Registered positions
  // ==========================================================================
  // The request side works from positions one cycle old. Both only move
  // forward, so a stale position can only ask for rows that are no longer
  // needed, and the line buffer drops those groups.
  frc_raster_pos_t ahead_q;
  frc_line_t       drain_line_q;
  frc_slot_t       drain_slot_q;
  logic            need_q;
  frc_line_t       lead_limit;

  logic            early_q;

  assign lead_limit = drain_pos_i.line + frc_line_t'(mark_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      need_q       <= 1'b0;
      ahead_q      <= '0;
      drain_line_q <= '0;
      drain_slot_q <= '0;
    end else begin
      // No read starts before soon_i, except in the first band's early
      // window, because in the blanking the lead only shows how far the
      // frame has got, and the reads would hold up the cache fills of the
      // first rows.
      need_q <= run_i && (soon_i || early_q) && (write_pos_i.line < lead_limit)
          && (write_pos_i.line < height_i);
      ahead_q <= frc_pos_before(write_pos_i, drain_pos_i) ? drain_pos_i : write_pos_i;
      drain_line_q <= drain_pos_i.line;
      drain_slot_q <= drain_slot_i;
    end
  end

  // ==========================================================================
  // Early window
  // ==========================================================================
  // A rescue read issued at soon_i returns after line 0 has been drained on
  // a raster line shorter than the read latency. The first band of a frame
  // may therefore start EarlyCycles before soon_i is expected, which is when
  // it rose in the last timed frame, counted from the fall of soon_i at the
  // frame start. A frame is timed when soon_i fell between the start of its
  // run and the end of the run before, so the count began at its frame start.
  localparam int unsigned SinceBits = 24;
  localparam int unsigned EarlyCycles = 512;

  typedef logic [SinceBits-1:0] since_t;

  since_t since_q;
  since_t early_at_q;
  logic   early_known_q;
  logic   soon_q;
  logic   run_q;
  logic   fell_q;
  logic   timed_q;
  logic   first_done_q;
  logic   band_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q       <= '0;
      early_at_q    <= '0;
      early_known_q <= 1'b0;
      soon_q        <= 1'b0;
      run_q         <= 1'b0;
      fell_q        <= 1'b0;
      timed_q       <= 1'b0;
      first_done_q  <= 1'b0;
      early_q       <= 1'b0;
    end else begin
      soon_q <= soon_i;
      run_q  <= run_i;

      if (soon_q && !soon_i) begin
        since_q <= '0;
      end else if (since_q != '1) begin
        since_q <= since_q + since_t'(1);
      end

      // Timed frames
      if (soon_q && !soon_i) begin
        fell_q  <= 1'b1;
        timed_q <= 1'b1;
      end else if (run_i && !run_q) begin
        fell_q  <= 1'b0;
        timed_q <= fell_q;
      end

      if (timed_q && soon_i && !soon_q) begin
        early_known_q <= 1'b1;
        early_at_q    <= (since_q > since_t'(EarlyCycles)) ? since_q - since_t'(EarlyCycles) : '0;
      end

      if (!run_i) begin
        first_done_q <= 1'b0;
      end else if (band_end) begin
        first_done_q <= 1'b1;
      end

      early_q <= run_i && !soon_i && timed_q && early_known_q && !first_done_q
          && (since_q >= early_at_q);
    end
  end

  // ==========================================================================
  // Band sweep
  // ==========================================================================
  // While the lead is short the reader sweeps a band of lines, from the first
  // line not yet produced to the end of its tile row or of the buffer, one
  // read per tile column covering every row of the band that is still
  // needed. The sweep starts at the column of the first needed group and
  // wraps, so the drain's own line is read first.
  logic      sweep_q;
  frc_line_t band_first_q;
  frc_line_t band_last_q;
  frc_seg_t  col_start_q;
  frc_seg_t  col_q;
  logic      wrapped_q;
  logic      marker_q;
  frc_line_t marker_line_q;
  frc_seg_t  last_col;
  frc_seg_t  ahead_col;
  frc_line_t buffer_last;

  assign last_col    = frc_seg_t'((line_groups_i >> BankBits) - frc_group_idx_t'(1));
  assign ahead_col   = frc_seg_t'(ahead_q.group >> BankBits);
  assign buffer_last = drain_line_q + frc_line_t'(NumSlots - 1);

  // Next band
  //
  // A read costs a full memory latency whatever its length, so a band waits
  // until the rest of its half tile row fits in the buffer, and its reads
  // then cover up to four rows in ten beats. A band that waits starts two
  // line periods or more before the drain reaches it.
  localparam int unsigned HalfTileRows = TileHeight / 2;

  frc_line_t start_line;
  frc_line_t start_last;
  frc_line_t start_half_last;
  logic      start_ok;

  always_comb begin
    start_line = ahead_q.line;
    if (marker_q && (marker_line_q > start_line)) begin
      start_line = marker_line_q;
    end
    start_last = start_line | frc_line_t'(TileHeight - 1);
    if (start_last > buffer_last) begin
      start_last = buffer_last;
    end
    if (start_last > height_i - frc_line_t'(1)) begin
      start_last = height_i - frc_line_t'(1);
    end
    start_half_last = start_line | frc_line_t'(HalfTileRows - 1);
    if (start_half_last > height_i - frc_line_t'(1)) begin
      start_half_last = height_i - frc_line_t'(1);
    end
    start_ok = (start_line < height_i) && (start_half_last <= buffer_last);

    // The first band stops at its half tile row. Its reads are then at most
    // ten beats, and the sweep reaches the last column before the drain.
    if (!first_done_q && (start_last > start_half_last)) begin
      start_last = start_half_last;
    end
  end

  // Rows of the current column
  frc_line_t col_first;
  logic      col_overtaken;
  logic      col_wanted;
  logic      col_end;
  frc_seg_t  col_next;
  logic      wrap_next;

  always_comb begin
    frc_line_t floor_line;
    floor_line = band_first_q + frc_line_t'(wrapped_q);
    if (ahead_q.line < band_first_q) begin
      col_first = floor_line;
    end else begin
      col_first = (col_q >= ahead_col) ? ahead_q.line : ahead_q.line + frc_line_t'(1);
      if (col_first < floor_line) begin
        col_first = floor_line;
      end
    end
    col_overtaken = ahead_q.line > band_last_q;
    col_wanted    = !col_overtaken && (col_first <= band_last_q);

    col_next  = col_q + frc_seg_t'(1);
    wrap_next = wrapped_q;
    col_end   = 1'b0;
    if (col_q == last_col) begin
      if (!wrapped_q && (col_start_q != '0)) begin
        col_next  = '0;
        wrap_next = 1'b1;
      end else begin
        col_end = 1'b1;
      end
    end else if (wrapped_q && (col_next == col_start_q)) begin
      col_end = 1'b1;
    end
  end

  // ==========================================================================
  // Request selection
  // ==========================================================================
  typedef struct packed {
    frc_line_t     line;
    frc_slot_t     slot;
    rows_t         rows;
    frc_seg_t      col;
    logic          hole_mode;
    frc_seg_mask_t mask;
  } job_t;

  logic gen_free;
  logic sweep_step;
  logic hole_take;
  logic hole_drop;
  logic hole_turn_q;
  logic emit;
  job_t job;

  assign sweep_step   = sweep_q && gen_free && need_q && (!hole_valid_i || !hole_turn_q);
  assign hole_drop    = hole_valid_i && (!run_i || (hole_i.line < drain_line_q));
  assign hole_take    = hole_valid_i && !hole_drop && soon_i && gen_free && !sweep_step;
  assign hole_ready_o = hole_take || hole_drop;
  assign emit         = (sweep_step && col_wanted) || hole_take;
  assign band_end     = sweep_step && (col_overtaken || col_end);

  always_comb begin
    job = '0;
    if (hole_take) begin
      job.line      = hole_i.line;
      job.slot      = hole_i.slot;
      job.rows      = rows_t'(1);
      job.col       = hole_i.seg;
      job.hole_mode = 1'b1;
      job.mask      = hole_i.mask;
    end else begin
      job.line = col_first;
      job.slot = frc_slot_add(drain_slot_q, SlotBits'(col_first - drain_line_q));
      job.rows = rows_t'(band_last_q - col_first + frc_line_t'(1));
      job.col  = col_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q       <= 1'b0;
      band_first_q  <= '0;
      band_last_q   <= '0;
      col_start_q   <= '0;
      col_q         <= '0;
      wrapped_q     <= 1'b0;
      marker_q      <= 1'b0;
      marker_line_q <= '0;
      hole_turn_q   <= 1'b0;
    end else begin
      if (emit) begin
        hole_turn_q <= !hole_take;
      end
      // The marker of a finished early band is kept until soon_i, so that
      // the band is not read twice.
      if (!need_q) begin
        sweep_q <= 1'b0;
        if (soon_i || !run_i || !first_done_q) begin
          marker_q <= 1'b0;
        end
      end else if (!sweep_q) begin
        if (start_ok) begin
          sweep_q       <= 1'b1;
          band_first_q  <= start_line;
          band_last_q   <= start_last;
          col_start_q   <= (start_line == ahead_q.line) ? ahead_col : '0;
          col_q         <= (start_line == ahead_q.line) ? ahead_col : '0;
          wrapped_q     <= 1'b0;
          marker_q      <= 1'b1;
          marker_line_q <= start_last + frc_line_t'(1);
        end
      end else if (sweep_step) begin
        if (band_end) begin
          sweep_q <= 1'b0;
        end else begin
          col_q     <= col_next;
          wrapped_q <= wrap_next;
        end
      end
    end
  end

  // ==========================================================================
  // Address pipeline
  // ==========================================================================
  // Tile rows r0..r1 are bytes 80 r0 to 80 r1 + 79 of the tile. The read
  // starts at the beat holding the first byte, which is half way into it
  // for odd r0.
  function automatic logic [4:0] first_beat(logic [2:0] row);
    unique case (row)
      3'd0: return 5'd0;
      3'd1: return 5'd2;
      3'd2: return 5'd5;
      3'd3: return 5'd7;
      3'd4: return 5'd10;
      3'd5: return 5'd12;
      3'd6: return 5'd15;
      default: return 5'd17;
    endcase
  endfunction

  function automatic logic [4:0] last_beat(logic [2:0] row);
    unique case (row)
      3'd0: return 5'd2;
      3'd1: return 5'd4;
      3'd2: return 5'd7;
      3'd3: return 5'd9;
      3'd4: return 5'd12;
      3'd5: return 5'd14;
      3'd6: return 5'd17;
      default: return 5'd19;
    endcase
  endfunction

  logic gen_valid_q;
  job_t gen_q;
  logic addr_valid_q;
  job_t addr_job_q;
  logic [13:0] addr_row_page_q;
  logic [4:0] addr_col_page_q;
  logic [11:0] addr_offset_q;
  logic [AxiLenBits-1:0] addr_len_q;
  logic addr_free;
  logic addr_load;
  logic req_free;
  logic req_load;

  typedef struct packed {
    frc_line_t     line;
    frc_slot_t     slot;
    rows_t         rows;
    frc_seg_t      col;
    logic          hole_mode;
    frc_seg_mask_t mask;
    logic          half;
  } tag_info_t;

  logic                       req_valid_q;
  tag_info_t                  info_q      [RescueTags];
  logic      [RescueTags-1:0] busy_q;
  logic      [RescueTags-1:0] first_q;
  logic                       tag_free;
  rtag_t                      free_tag;

  assign gen_free  = !gen_valid_q || addr_load;
  assign addr_free = !addr_valid_q || req_load;
  assign addr_load = gen_valid_q && addr_free;
  assign req_free  = !req_valid_q || rd_req_ready_i;
  assign req_load  = addr_valid_q && req_free && tag_free && run_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_valid_q  <= 1'b0;
      addr_valid_q <= 1'b0;
      req_valid_q  <= 1'b0;
    end else begin
      // Jobs not yet offered to the memory port are dropped when the frame
      // stops.
      if (!run_i) begin
        gen_valid_q  <= 1'b0;
        addr_valid_q <= 1'b0;
      end else begin
        if (gen_free) begin
          gen_valid_q <= emit;
        end
        if (addr_free) begin
          addr_valid_q <= gen_valid_q;
        end
      end
      if (req_free) begin
        req_valid_q <= req_load;
      end
    end
  end

  logic [2:0] row_first;
  logic [2:0] row_last;
  logic [4:0] beat_first;

  assign row_first  = gen_q.line[2:0];
  assign row_last   = row_first + 3'(gen_q.rows - rows_t'(1));
  assign beat_first = first_beat(row_first);

  // Sweep jobs of the first band
  logic gen_first_q;
  logic addr_first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_first_q  <= 1'b0;
      addr_first_q <= 1'b0;
    end else begin
      if (gen_free && emit) begin
        gen_first_q <= !hole_take && !first_done_q;
      end
      if (addr_load) begin
        addr_first_q <= gen_first_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (gen_free && emit) begin
      gen_q <= job;
    end
    if (addr_load) begin
      addr_job_q <= gen_q;
      addr_row_page_q <= 14'(gen_q.line >> 3) * 14'(row_pages_i);
      addr_col_page_q <= frc_col_page(frc_tile_col_t'(gen_q.col));
      addr_offset_q <= 12'(frc_col_slot(
          frc_tile_col_t'(gen_q.col)
      )) * 12'(TileBytes) + 12'({beat_first, 5'b00000});
      addr_len_q <= AxiLenBits'(last_beat(row_last) - beat_first);
    end
  end

  // ==========================================================================
  // Request and tags
  // ==========================================================================
  always_comb begin
    tag_free = 1'b0;
    free_tag = '0;
    for (int tag = RescueTags - 1; tag >= 0; tag--) begin
      if (!busy_q[tag]) begin
        tag_free = 1'b1;
        free_tag = rtag_t'(tag);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_load) begin
      rd_req_o.addr <= {base_page_i + 28'(addr_row_page_q) + 28'(addr_col_page_q), addr_offset_q};
      rd_req_o.len <= addr_len_q;
      rd_req_o.tag <= frc_tag_t'(free_tag);
      info_q[free_tag] <= '{
          line: addr_job_q.line,
          slot: addr_job_q.slot,
          rows: addr_job_q.rows,
          col: addr_job_q.col,
          hole_mode: addr_job_q.hole_mode,
          mask: addr_job_q.mask,
          half: addr_job_q.line[0]
      };
    end
  end

  assign rd_req_valid_o = req_valid_q;
  assign read_o         = req_valid_q && rd_req_ready_i;

  // ==========================================================================
  // Beat decoding
  // ==========================================================================
  // Groups are ten bytes and beats 32, so a group can straddle two beats.
  // Each tag keeps the top eight bytes of its last beat, and a beat is read
  // as those bytes followed by its own 32. The first group of the beat then
  // starts at byte 8 - carry, or at byte 24 in the first beat of a read that
  // starts half way into it.
  typedef struct packed {
    join_t                          next;
    logic [3:0]                     carry;
    logic                           first;
    logic                           err;
    logic [CarryBytes*ByteBits-1:0] tail;
  } tag_state_t;

  tag_state_t       state_q     [RescueTags];
  rtag_t            rsp_tag;
  tag_info_t        rsp_info;
  tag_state_t       rsp_state;
  start_t           start;
  logic       [2:0] beat_groups;
  logic             rsp_err;

  assign rsp_tag   = rtag_t'(rd_rsp_i.tag);
  assign rsp_info  = info_q[rsp_tag];
  assign rsp_state = state_q[rsp_tag];
  assign rsp_err   = rd_rsp_i.resp != FRC_RESP_OKAY;

  always_comb begin
    start = (rsp_state.first && rsp_info.half) ? start_t'(24) :
        start_t'(CarryBytes) - start_t'(rsp_state.carry);
    unique case (start)
      start_t'(0):  beat_groups = 3'd4;
      start_t'(24): beat_groups = 3'd1;
      default:      beat_groups = 3'd3;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= '0;
      first_q <= '0;
    end else begin
      if (req_load) begin
        busy_q[free_tag]  <= 1'b1;
        first_q[free_tag] <= addr_first_q;
      end
      if (rd_rsp_valid_i && rd_rsp_i.last) begin
        busy_q[rsp_tag]  <= 1'b0;
        first_q[rsp_tag] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // First band
  // ==========================================================================
  // The memory port holds back cache reads while a read of the first band
  // is on its way. At a frame start the fills of the first rows take the
  // read data channel, and line 0 is drained from active_near on.
  logic first_band_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_band_q <= 1'b0;
    end else begin
      first_band_q <= (sweep_q && !first_done_q) || (gen_valid_q && gen_first_q) ||
          (addr_valid_q && addr_first_q) || ((busy_q & first_q) != '0);
    end
  end

  assign first_band_o = first_band_q;

  always_ff @(posedge clk_i) begin
    if (req_load) begin
      state_q[free_tag].next  <= '0;
      state_q[free_tag].carry <= '0;
      state_q[free_tag].first <= 1'b1;
      state_q[free_tag].err   <= 1'b0;
    end
    if (rd_rsp_valid_i) begin
      state_q[rsp_tag].next  <= rsp_state.next + join_t'(beat_groups);
      state_q[rsp_tag].carry <= 4'(6'(WideBytes) - 6'(start) - 6'(beat_groups) * 6'(GroupBytes));
      state_q[rsp_tag].first <= 1'b0;
      state_q[rsp_tag].err   <= rsp_state.err || rsp_err;
      state_q[rsp_tag].tail  <= rd_rsp_i.data[AxiDataBits-1-:CarryBytes*ByteBits];
    end
  end

  assign rresp_err_o = rd_rsp_valid_i && rsp_err && !rsp_state.err;

  // Beat stage
  logic                            beat_valid_q;
  logic   [WideBytes*ByteBits-1:0] beat_wide_q;
  start_t                          beat_start_q;
  logic   [                   2:0] beat_groups_q;
  join_t                           beat_next_q;
  logic                            beat_ok_q;
  job_t                            beat_info_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= rd_rsp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_rsp_valid_i) begin
      beat_wide_q <= {rd_rsp_i.data, rsp_state.tail};
      beat_start_q <= start;
      beat_groups_q <= beat_groups;
      beat_next_q <= rsp_state.next;
      beat_ok_q <= !rsp_state.err && !rsp_err;
      beat_info_q <= '{
          line: rsp_info.line,
          slot: rsp_info.slot,
          rows: rsp_info.rows,
          col: rsp_info.col,
          hole_mode: rsp_info.hole_mode,
          mask: rsp_info.mask
      };
    end
  end

  // Group extraction, with the beat padded so that every case selects in
  // range
  localparam int unsigned PadBytes = 48;

  logic [PadBytes*ByteBits-1:0] beat_padded;

  assign beat_padded = (PadBytes * ByteBits)'(beat_wide_q);

  frc_rescue_wr_t  [BeatGroups-1:0] wr_d;
  frc_rescue_row_t                  row_d;

  always_comb begin
    join_t index;
    join_t total;
    rows_t row;
    row_d = '0;
    total = join_t'({beat_info_q.rows, 3'b000});
    for (int slot = 0; slot < BeatGroups; slot++) begin
      index = beat_next_q + join_t'(slot);
      row = rows_t'(index >> BankBits);
      wr_d[slot].valid = beat_valid_q && beat_ok_q && !discard_i &&
          (3'(slot) < beat_groups_q) && (index < total);
      wr_d[slot].line = beat_info_q.line + frc_line_t'(row);
      wr_d[slot].slot = frc_slot_add(beat_info_q.slot, SlotBits'(row));
      wr_d[slot].seg = beat_info_q.col;
      wr_d[slot].bank = index[BankBits-1:0];
      wr_d[slot].hole_mode = beat_info_q.hole_mode;
      wr_d[slot].hole_pick = beat_info_q.mask[index[BankBits-1:0]];
      unique case (beat_start_q)
        start_t'(0): wr_d[slot].pix = beat_padded[(0+slot*GroupBytes)*ByteBits+:GroupBits];
        start_t'(2): wr_d[slot].pix = beat_padded[(2+slot*GroupBytes)*ByteBits+:GroupBits];
        start_t'(4): wr_d[slot].pix = beat_padded[(4+slot*GroupBytes)*ByteBits+:GroupBits];
        start_t'(6): wr_d[slot].pix = beat_padded[(6+slot*GroupBytes)*ByteBits+:GroupBits];
        start_t'(8): wr_d[slot].pix = beat_padded[(8+slot*GroupBytes)*ByteBits+:GroupBits];
        default:     wr_d[slot].pix = beat_padded[24*ByteBits+:GroupBits];
      endcase
      if (wr_d[slot].valid && (wr_d[slot].bank == frc_bank_t'(NumBanks - 1))) begin
        row_d = '{
            valid: 1'b1,
            line: wr_d[slot].line,
            slot: wr_d[slot].slot,
            seg: wr_d[slot].seg,
            hole_mode: beat_info_q.hole_mode
        };
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_o  <= '0;
      row_o <= '0;
    end else begin
      wr_o  <= wr_d;
      row_o <= row_d;
    end
  end

  logic wr_pending;

  always_comb begin
    wr_pending = row_o.valid;
    for (int slot = 0; slot < BeatGroups; slot++) begin
      wr_pending = wr_pending || wr_o[slot].valid;
    end
  end

  assign idle_o = !gen_valid_q && !addr_valid_q && !req_valid_q && (busy_q == '0) &&
      !beat_valid_q && !wr_pending;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `FRC_ASSERT_STABLE(ReqStable, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `FRC_ASSERT(RspRequested, rd_rsp_valid_i |-> busy_q[rsp_tag])
  `FRC_ASSERT(RspTagRange, rd_rsp_valid_i |-> rd_rsp_i.tag < frc_tag_t'(RescueTags))
  `FRC_ASSERT(RspBeatsBounded,
              rd_rsp_valid_i |-> rsp_state.next < join_t'(SegGroups * TileHeight + BeatGroups))
  logic [31:0] req_end;
  logic        rows_fit;

  assign req_end = 32'(rd_req_o.addr[PageBits-1:0]) + 32'(rd_req_o.len + 1) * 32'(BeatBytes);
  assign rows_fit = (job.rows != '0) && (job.rows <= rows_t'(TileHeight)) &&
      (job.line[2:0] + 3'(job.rows - rows_t'(1)) >= job.line[2:0]);

  `FRC_ASSERT(ReqInPage, rd_req_valid_o |-> req_end <= 32'(PageBytes))
  `FRC_ASSERT(JobRows, emit |-> rows_fit)
  `FRC_ASSERT(NoJobBeforeSoon, emit |-> soon_i || $past(soon_i) || $past(early_q))
  `FRC_ASSERT(HoleAfterSoon, hole_take |-> soon_i)
  `FRC_COVER(SweepWraps, sweep_step && wrap_next && !wrapped_q)
  `FRC_COVER(AllTagsBusy, busy_q == '1)
  `FRC_COVER(ReadError, rresp_err_o)

endmodule
