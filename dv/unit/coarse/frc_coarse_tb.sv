// ============================================================================
// frc_coarse_tb.sv : coarse estimator unit testbench
// ============================================================================

`include "frc_assert.svh"

module frc_coarse_tb;

  import frc_pkg::*;
  import frc_mem_pkg::*;
  import frc_reg_pkg::*;

  localparam int MaxRanges = 64;
  localparam int MaxFrames = 32;
  localparam int Timeout = 40000000;
  localparam int ReadyTimeout = 4000000;

  // Frame modes of the stimulus
  localparam int WaitReady = 0;
  localparam int WaitFixed = 1;
  localparam int ResetAfter = 2;
  localparam int DisableAfter = 3;
  localparam int WithdrawReady = 4;
  localparam int WithdrawFixed = 5;
  localparam int WithdrawLastRow = 6;
  localparam int StartSoon = 7;

  // ==========================================================================
  // Clock, reset and counting
  // ==========================================================================
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  int     passes = 0;
  int     fails = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  task automatic check(bit condition, string message);
    if (condition) begin
      passes++;
    end else begin
      fails++;
      $display("%0d FAIL: %s", cycle, message);
    end
  endtask

  // ==========================================================================
  // Device under test
  // ==========================================================================
  frc_cfg_t       cfg;
  logic           frame_start = 1'b0;
  frc_desc_t      next_desc;
  logic           next_desc_valid = 1'b0;
  logic           field_ready;
  frc_vec_t       global_vec;
  logic           pf_req_valid = 1'b0;
  logic           pf_req_next = 1'b0;
  frc_tile_row_t  pf_req_row = '0;
  frc_block_col_t pf_req_col = '0;
  logic           pf_rsp_valid;
  frc_cvec_t      pf_rsp;
  logic           rf_req_valid = 1'b0;
  frc_tile_row_t  rf_req_row = '0;
  frc_block_col_t rf_req_col = '0;
  logic           rf_rsp_valid;
  frc_cvec_t      rf_rsp;
  logic           rd_req_valid;
  logic           rd_req_ready = 1'b0;
  frc_mem_req_t   rd_req;
  logic           rd_rsp_valid = 1'b0;
  frc_rd_rsp_t    rd_rsp = '0;
  logic           wr_req_valid;
  logic           wr_req_ready = 1'b0;
  frc_mem_req_t   wr_req;
  logic           wr_data_valid;
  logic           wr_data_ready = 1'b0;
  frc_wr_data_t   wr_data;
  logic           wr_rsp_valid = 1'b0;
  frc_wr_rsp_t    wr_rsp = '0;
  frc_events_t    events;
  frc_buf_pages_t [MaxBuffers-1:0] buf_pages = '0;

  frc_coarse u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cfg_i            (cfg),
      .frame_start_i    (frame_start),
      .next_desc_i      (next_desc),
      .next_desc_valid_i(next_desc_valid),
      .buf_pages_i      (buf_pages),
      .field_ready_o    (field_ready),
      .global_vec_o     (global_vec),
      .pf_req_valid_i   (pf_req_valid),
      .pf_req_next_i    (pf_req_next),
      .pf_req_row_i     (pf_req_row),
      .pf_req_col_i     (pf_req_col),
      .pf_rsp_valid_o   (pf_rsp_valid),
      .pf_rsp_o         (pf_rsp),
      .rf_req_valid_i   (rf_req_valid),
      .rf_req_row_i     (rf_req_row),
      .rf_req_col_i     (rf_req_col),
      .rf_rsp_valid_o   (rf_rsp_valid),
      .rf_rsp_o         (rf_rsp),
      .rd_req_valid_o   (rd_req_valid),
      .rd_req_ready_i   (rd_req_ready),
      .rd_req_o         (rd_req),
      .rd_rsp_valid_i   (rd_rsp_valid),
      .rd_rsp_i         (rd_rsp),
      .wr_req_valid_o   (wr_req_valid),
      .wr_req_ready_i   (wr_req_ready),
      .wr_req_o         (wr_req),
      .wr_data_valid_o  (wr_data_valid),
      .wr_data_ready_i  (wr_data_ready),
      .wr_data_o        (wr_data),
      .wr_rsp_valid_i   (wr_rsp_valid),
      .wr_rsp_i         (wr_rsp),
      .events_o         (events)
  );

  // ==========================================================================
  // Stimulus file
  // ==========================================================================
  int             width;
  int             height;
  int             search_x;
  int             search_y;
  int             thresh;
  int             penalty;
  int             spatial_penalty = 0;
  int             temporal_penalty = 0;
  int             zero_penalty = 0;
  int             global_penalty = 0;
  longint         seed;
  longint         qtr_base;
  longint         qtr_stride;
  longint         field_base;
  int             rd_lat_min;
  int             rd_lat_max;
  int             wr_lat_min;
  int             wr_lat_max;
  int             rd_ready_pct;
  int             wr_ready_pct;
  int             data_ready_pct;
  int             rd_limit = 0;
  int             rd_others = 0;
  int             pf_pct;
  int             rf_pct;
  int             vport_rows;
  int             num_rderr = 0;
  longint         rderr_lo       [MaxRanges];
  longint         rderr_hi       [MaxRanges];
  int             num_wrerr = 0;
  int             wrerr_frame    [MaxRanges];
  longint         wrerr_addr     [MaxRanges];
  int             wrerr_count    [MaxRanges];
  int             num_frames = 0;
  int             frame_mode     [MaxFrames];
  int             frame_cycles   [MaxFrames];
  int             frame_k        [MaxFrames];
  int             frame_a        [MaxFrames];
  int             frame_b        [MaxFrames];
  int             frame_has_a    [MaxFrames];
  int             frame_has_b    [MaxFrames];
  int             frame_copy     [MaxFrames];
  string          dir;
  int             out;

  logic   [255:0] mem            [longint];

  task automatic load_stimulus();
    int    fd;
    string kind;
    int    code;
    longint beat;
    logic [255:0] data;
    fd = $fopen({dir, "/stim.txt"}, "r");
    if (fd == 0) begin
      $fatal(1, "no stimulus in %s", dir);
    end
    forever begin
      code = $fscanf(fd, "%s", kind);
      if (code != 1 || kind == "end") begin
        break;
      end
      case (kind)
        "cfg":
        code = $fscanf(
            fd,
            "%d %d %d %d %d %d %d %d %d %d",
            width,
            height,
            search_x,
            search_y,
            thresh,
            penalty,
            seed,
            qtr_base,
            qtr_stride,
            field_base
        );
        "mem":
        code = $fscanf(
            fd,
            "%d %d %d %d %d %d %d",
            rd_lat_min,
            rd_lat_max,
            wr_lat_min,
            wr_lat_max,
            rd_ready_pct,
            wr_ready_pct,
            data_ready_pct
        );
        "kinds":
        code = $fscanf(
            fd, "%d %d %d %d", spatial_penalty, temporal_penalty, zero_penalty, global_penalty
        );
        "bus": code = $fscanf(fd, "%d %d", rd_limit, rd_others);
        "vport": code = $fscanf(fd, "%d %d %d", pf_pct, rf_pct, vport_rows);
        "rderr": begin
          code = $fscanf(fd, "%d %d", rderr_lo[num_rderr], rderr_hi[num_rderr]);
          num_rderr++;
        end
        "wrerr": begin
          code = $fscanf(fd, "%d %d %d", wrerr_frame[num_wrerr], wrerr_addr[num_wrerr],
                         wrerr_count[num_wrerr]);
          num_wrerr++;
        end
        "frame": begin
          code = $fscanf(
              fd,
              "%d %d %d %d %d %d %d %d",
              frame_mode[num_frames],
              frame_cycles[num_frames],
              frame_k[num_frames],
              frame_a[num_frames],
              frame_b[num_frames],
              frame_has_a[num_frames],
              frame_has_b[num_frames],
              frame_copy[num_frames]
          );
          num_frames++;
        end
        default: $fatal(1, "unknown stimulus line %s", kind);
      endcase
    end
    $fclose(fd);

    fd = $fopen({dir, "/mem.hex"}, "r");
    while ($fscanf(
        fd, "%h %h", beat, data
    ) == 2) begin
      mem[beat] = data;
    end
    $fclose(fd);
  endtask

  function automatic int lat(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  // ==========================================================================
  // Client rules
  // ==========================================================================
  `FRC_ASSERT_STABLE_CLK(TbReadHeld, rd_req_valid, rd_req_ready, rd_req, clk, rst_n)
  `FRC_ASSERT_STABLE_CLK(TbWriteHeld, wr_req_valid, wr_req_ready, wr_req, clk, rst_n)
  `FRC_ASSERT_STABLE_CLK(TbDataHeld, wr_data_valid, wr_data_ready, wr_data, clk, rst_n)

  always @(posedge clk) begin
    if (rst_n && rd_req_valid) begin
      if (rd_req.addr[4:0] != 0 || 32'(rd_req.addr[11:0]) + 32 * (32'(rd_req.len) + 1) > 4096
          || rd_req.tag >= 16) begin
        check(0, $sformatf(
              "read request %h len %0d tag %0d breaks the client rules",
              rd_req.addr,
              rd_req.len,
              rd_req.tag
              ));
      end
    end
    if (rst_n && wr_req_valid) begin
      if (wr_req.addr[4:0] != 0 || 32'(wr_req.addr[11:0]) + 32 * (32'(wr_req.len) + 1) > 4096
          || wr_req.tag >= 16 || wr_req.len >= 64) begin
        check(0, $sformatf(
              "write request %h len %0d tag %0d breaks the client rules",
              wr_req.addr,
              wr_req.len,
              wr_req.tag
              ));
      end
    end
  end

  // ==========================================================================
  // Memory model
  // ==========================================================================
  // Reads wait for a random latency and for every write to their page that
  // was accepted in an earlier cycle and has no response yet, as the memory
  // port orders them. Beats of different reads interleave at random. A read
  // limit holds the request ready low, as the memory port does for a client
  // at its limit, and bursts of other clients that are always ready take
  // their share of the read beats, as in the top-level memory model.
  typedef struct {
    longint addr;
    int     len;
    int     tag;
    longint accept;
    longint due;
    int     beat;
    int     err_beat;
  } read_t;

  typedef struct {
    longint addr;
    int     len;
    int     tag;
    longint accept;
    bit     done;
  } write_t;

  typedef struct {
    int     tag;
    longint due;
    bit     err;
    longint page;
    longint accept;
  } bresp_t;

  read_t          reads            [        $];
  write_t         writes           [        $];
  logic   [255:0] wbeats           [        $];
  bit             wlasts           [        $];
  bresp_t         bresps           [        $];
  int             frame_index = 0;
  int             wrerr_left       [MaxRanges];
  longint         last_bresp = -10;
  int             rd_errors = 0;
  int             wr_errors = 0;
  int             new_requests = 0;

  function automatic bit read_blocked(read_t read);
    foreach (bresps[i]) begin
      if (bresps[i].page == read.addr >> 12 && bresps[i].accept < read.accept) begin
        return 1;
      end
    end
    foreach (writes[i]) begin
      if (writes[i].addr >> 12 == read.addr >> 12 && writes[i].accept < read.accept) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic bit read_room();
    return rd_limit == 0 || reads.size() < rd_limit;
  endfunction

  function automatic int read_error_beat(longint addr, int len);
    for (int r = 0; r < num_rderr; r++) begin
      if (addr >= rderr_lo[r] && addr <= rderr_hi[r]) begin
        return int'($urandom_range(len));
      end
    end
    return -1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads.delete();
      writes.delete();
      wbeats.delete();
      wlasts.delete();
      bresps.delete();
      rd_rsp_valid  <= 1'b0;
      wr_rsp_valid  <= 1'b0;
      rd_req_ready  <= 1'b0;
      wr_req_ready  <= 1'b0;
      wr_data_ready <= 1'b0;
    end else begin
      // accepted requests and data
      if (rd_req_valid && rd_req_ready) begin
        read_t read;
        read.addr     = longint'(rd_req.addr);
        read.len      = int'(rd_req.len);
        read.tag      = int'(rd_req.tag);
        read.accept   = cycle;
        read.due      = cycle + lat(rd_lat_min, rd_lat_max);
        read.beat     = 0;
        read.err_beat = read_error_beat(read.addr, read.len);
        reads.push_back(read);
      end
      if (wr_req_valid && wr_req_ready) begin
        write_t write;
        write.addr   = longint'(wr_req.addr);
        write.len    = int'(wr_req.len);
        write.tag    = int'(wr_req.tag);
        write.accept = cycle;
        write.done   = 0;
        writes.push_back(write);
      end
      if (wr_data_valid && wr_data_ready) begin
        wbeats.push_back(wr_data.data);
        wlasts.push_back(wr_data.last);
        check(wr_data.strb == '1, "write strobes full");
      end

      // complete write bursts land and wait for their response
      if (writes.size() > 0 && wbeats.size() > writes[0].len) begin
        write_t write;
        bresp_t b;
        bit     err;
        write = writes.pop_front();
        err   = 0;
        for (int r = 0; r < num_wrerr; r++) begin
          if (wrerr_frame[r] == frame_index && write.addr == wrerr_addr[r]
              && wrerr_left[r] > 0) begin
            err = 1;
            wrerr_left[r]--;
          end
        end
        for (int beat = 0; beat <= write.len; beat++) begin
          logic [255:0] data;
          bit           last;
          data = wbeats.pop_front();
          last = wlasts.pop_front();
          check(last == (beat == write.len), "write last on the final beat only");
          if (!err) begin
            mem[(write.addr>>5)+beat] = data;
          end
        end
        b.tag    = write.tag;
        b.due    = cycle + lat(wr_lat_min, wr_lat_max);
        b.err    = err;
        b.page   = write.addr >> 12;
        b.accept = write.accept;
        bresps.push_back(b);
        if (err) begin
          wr_errors++;
        end
      end

      // one write response per cycle
      wr_rsp_valid <= 1'b0;
      begin
        int pick;
        int count;
        pick  = -1;
        count = 0;
        foreach (bresps[i]) begin
          if (bresps[i].due <= cycle) begin
            count++;
            if ($urandom_range(count - 1) == 0) begin
              pick = i;
            end
          end
        end
        if (pick >= 0) begin
          wr_rsp_valid <= 1'b1;
          wr_rsp.tag   <= frc_tag_t'(bresps[pick].tag);
          wr_rsp.resp  <= bresps[pick].err ? FRC_RESP_SLVERR : FRC_RESP_OKAY;
          bresps.delete(pick);
          last_bresp = cycle + 1;
        end
      end

      // one read beat per cycle, oldest burst of its tag first
      rd_rsp_valid <= 1'b0;
      begin
        int pick;
        int count;
        pick  = -1;
        count = rd_others;
        foreach (reads[i]) begin
          bit eligible;
          eligible = reads[i].due <= cycle && !read_blocked(reads[i]);
          for (int j = 0; j < i; j++) begin
            if (reads[j].tag == reads[i].tag) begin
              eligible = 0;
            end
          end
          if (eligible) begin
            count++;
            if ($urandom_range(count - 1) == 0) begin
              pick = i;
            end
          end
        end
        if (pick >= 0) begin
          longint beat_addr;
          beat_addr = (reads[pick].addr >> 5) + reads[pick].beat;
          rd_rsp_valid <= 1'b1;
          rd_rsp.tag   <= frc_tag_t'(reads[pick].tag);
          rd_rsp.data  <= mem.exists(beat_addr) ? mem[beat_addr] : '0;
          rd_rsp.last  <= reads[pick].beat == reads[pick].len;
          if (reads[pick].beat == reads[pick].err_beat) begin
            rd_rsp.resp <= FRC_RESP_SLVERR;
            rd_rsp.data <= {8{$urandom}};
            if (reads[pick].err_beat >= 0) begin
              rd_errors++;
            end
          end else begin
            rd_rsp.resp <= FRC_RESP_OKAY;
          end
          if (reads[pick].beat == reads[pick].len) begin
            reads.delete(pick);
          end else begin
            reads[pick].beat++;
          end
        end
      end

      rd_req_ready  <= $urandom_range(99) < rd_ready_pct && read_room();
      wr_req_ready  <= $urandom_range(99) < wr_ready_pct;
      wr_data_ready <= $urandom_range(99) < data_ready_pct;
    end
  end

  // ==========================================================================
  // Block row waits
  // ==========================================================================
  longint wait_first = 0;
  longint wait_lines = 0;
  longint wait_rows = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.run && !u_dut.u_search.active_q && !u_dut.u_search.pipe_busy
        && u_dut.u_search.want < u_dut.u_search.rows_total) begin
      if (!u_dut.u_search.started_q) begin
        wait_first++;
      end else if (!u_dut.lines_ready) begin
        wait_lines++;
      end else if (!u_dut.rows_ready) begin
        wait_rows++;
      end
    end
  end

  // ==========================================================================
  // Field bookkeeping
  // ==========================================================================
  // The testbench follows the slot rule of the specification. The field
  // made current at a frame start with field_ready high is the previous final
  // field of the next estimate, and a new final field goes to the other one
  // of slots 1 and 2. Every ready field is copied when it rises, so that the
  // port answers are compared with what was written, not with the memory.
  bit     cur_valid = 0;
  int     cur_slot = 0;
  int     cur_version = 0;
  int     ready_slot = 1;
  int     ready_version = 0;
  int     versions = 0;
  int     field_slot = 1;
  bit     field_live = 0;
  int     field_index = 0;
  bit     ready_q = 0;
  longint ready_cycle = -1000;
  longint desc_cycle = 0;
  longint ev_total            [4];
  bit     abandoned = 0;
  logic   withdrawing = 1'b0;
  logic   withdrawn = 1'b0;
  int     withdrawn_ready = 0;
  longint withdraw_cycle = -100;
  bit     last_row_taken = 0;
  logic   [15:0] snapshots    [longint];

  // Field state in force in the two cycles before each answer
  bit     hist_cur_valid      [2];
  int     hist_cur_version    [2];
  bit     hist_ready          [2];
  int     hist_ready_version  [2];
  bit     abandon_next = 0;
  logic   desc_valid_q = 1'b0;
  longint rise_cycle = -100;
  bit     first_request = 1;
  frc_vec_t gvec_early;

  always @(posedge clk) begin
    if (rst_n) begin
      ev_total[0] += longint'(events[FRC_EV_COARSE_RRESP_ERR]);
      ev_total[1] += longint'(events[FRC_EV_COARSE_WRESP_ERR]);
      ev_total[2] += longint'(events[FRC_EV_COARSE_FIELD]);
      ev_total[3] += longint'(events[FRC_EV_COARSE_UNRELIABLE]);
      for (int e = 0; e < NumEvents; e++) begin
        if (e < FRC_EV_COARSE_RRESP_ERR || e > FRC_EV_COARSE_UNRELIABLE) begin
          if (events[e] != '0) begin
            check(0, $sformatf("event %0d is not the estimator's", e));
          end
        end
      end
    end
  end

  function automatic logic [15:0] field_word(int slot, int row, int col);
    longint addr;
    logic [255:0] beat;
    addr = (field_base + 68 * slot) * 4096 + 1024 * row + 2 * col;
    beat = mem.exists(addr >> 5) ? mem[addr>>5] : '0;
    return beat[8*(addr&31)+:16];
  endfunction

  task automatic dump_field(int index);
    int bw;
    int bh;
    int words;
    bw    = width / 8;
    bh    = height / 8;
    words = (bw + 15) / 16;
    for (int slot = 0; slot < 3; slot++) begin
      for (int row = 0; row < bh; row++) begin
        $fwrite(out, "row %0d %0d %0d", index, slot, row);
        for (int col = 0; col < 16 * words; col++) begin
          $fwrite(out, " %04h", field_word(slot, row, col));
        end
        $fwrite(out, "\n");
      end
    end
  endtask

  // field_ready rises one cycle after the last write response. The state
  // in force in the ending cycle is recorded before it is updated.
  logic signed [VecXBits-1:0] gvec_x;
  logic signed [VecYBits-1:0] gvec_y;

  function automatic longint snapshot_key(int version, int row, int col);
    return (longint'(version) << 20) | (longint'(row) << 10) | longint'(col);
  endfunction

  always @(posedge clk) begin
    int version;
    version = field_ready && !ready_q ? versions + 1 : ready_version;
    hist_cur_valid[1]     <= hist_cur_valid[0];
    hist_cur_version[1]   <= hist_cur_version[0];
    hist_ready[1]         <= hist_ready[0];
    hist_ready_version[1] <= hist_ready_version[0];
    hist_cur_valid[0]     <= cur_valid;
    hist_cur_version[0]   <= cur_version;
    hist_ready[0]         <= field_ready;
    hist_ready_version[0] <= version;
    ready_q               <= field_ready;
    if (rst_n && field_ready && !ready_q) begin
      check(last_bresp + 1 == cycle, $sformatf(
            "field_ready rises the cycle after the last write response (response %0d)", last_bresp
            ));
      check(gvec_early == global_vec, "GLOBAL_VEC set before the first read and held");
      versions      = version;
      ready_version = version;
      ready_slot    = field_slot;
      ready_cycle   = cycle;
      field_live    = 0;
      for (int row = 0; row < height / 8; row++) begin
        for (int col = 0; col < width / 8; col++) begin
          snapshots[snapshot_key(version, row, col)] = field_word(field_slot, row, col);
        end
      end
      gvec_x = global_vec.x;
      gvec_y = global_vec.y;
      $fwrite(out, "ready %0d %0d %0d %0d %0d\n", field_index, cycle - desc_cycle, gvec_x, gvec_y,
              field_slot);
      dump_field(field_index);
    end
    if (rst_n && frame_start) begin
      if (field_ready) begin
        cur_valid   = 1;
        cur_slot    = ready_slot;
        cur_version = ready_version;
        if (cycle - ready_cycle < 130) begin
          $fwrite(out, "late %0d %0d\n", field_index, cycle - ready_cycle);
        end
      end
      abandoned  = abandon_next;
      field_live = 0;
    end

    // withdrawn schedule
    if (rst_n && cycle == withdraw_cycle + 1) begin
      check(!field_ready, $sformatf("field_ready falls with the withdrawal of frame %0d",
                                    field_index));
    end

    // The estimator sees the fall in this cycle, so requests for the field
    // are counted from the next one.
    if (rst_n && withdrawing && desc_valid_q && !next_desc_valid) begin
      withdrawing <= 1'b0;
      withdrawn   <= 1'b1;
      withdraw_cycle = cycle;
      field_live = 0;
      withdrawn_ready += int'(field_ready);
      $fwrite(out, "withdraw %0d %0d\n", field_index, field_ready);
    end
    if (rst_n && next_desc_valid && !desc_valid_q) begin
      abandoned = 0;
      withdrawn <= 1'b0;
      rise_cycle = cycle;
      field_index = frame_index;
      first_request = 0;
      field_slot = cur_valid && cur_slot == 1 ? 2 : 1;
      field_live = 1;
      last_row_taken = 0;
    end
    if (rst_n && !first_request && rd_req_valid && rd_req.tag < 12 && cycle > rise_cycle) begin
      first_request = 1;
      gvec_early = global_vec;
      $fwrite(out, "first %0d %0d\n", field_index, cycle - rise_cycle);
      check(!field_ready, $sformatf("field_ready low once the field of frame %0d has begun",
                                    field_index));
    end
    desc_valid_q <= next_desc_valid;
  end

  // ==========================================================================
  // Slots of the final rows
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n && wr_req_valid && wr_req_ready) begin
      longint offset;
      int     slot;
      int     row;
      offset = longint'(wr_req.addr) - field_base * 4096;
      slot   = int'(offset / (68 * 4096));
      row    = int'(offset % (68 * 4096) / 1024);
      if (slot != 0) begin
        check(!(cur_valid && slot == cur_slot), $sformatf(
              "final row %0d written into slot %0d of the current field", row, slot));
        if (field_live) begin
          check(slot == field_slot, $sformatf(
                "final row %0d of field %0d written into slot %0d, slot %0d expected", row,
                field_index, slot, field_slot));
          // Pass 2 runs from the bottom row up, so row 0 is written last.
          last_row_taken |= row == 0;
        end
      end
    end
  end

  // ==========================================================================
  // Abandoned fields leave nothing behind
  // ==========================================================================
  logic rd_valid_q;
  logic wr_valid_q;
  logic rd_take_q;
  logic wr_take_q;

  always @(posedge clk) begin
    rd_valid_q <= rd_req_valid;
    wr_valid_q <= wr_req_valid;
    rd_take_q  <= rd_req_valid && rd_req_ready;
    wr_take_q  <= wr_req_valid && wr_req_ready;
    if (rst_n && (abandoned || withdrawn)) begin
      if (rd_req_valid && (!rd_valid_q || rd_take_q) && rd_req.tag < 14) begin
        new_requests++;
      end
      if (wr_req_valid && (!wr_valid_q || wr_take_q)) begin
        new_requests++;
      end
    end
  end

  // ==========================================================================
  // Coarse-vector ports
  // ==========================================================================
  typedef struct {
    bit     next;
    int     row;
    int     col;
    longint made;
  } vreq_t;

  vreq_t pf_queue[$];
  vreq_t rf_queue[$];
  int    pf_answers = 0;
  int    rf_answers = 0;
  int    pf_wrong = 0;
  int    rf_wrong = 0;
  int    left_answers = 0;

  // Cycles of the last two frame starts
  longint start_last = -100;
  longint start_before = -100;

  // A request made before a frame start and looked up after it, two cycles
  // before its answer, is answered with the zero vector.
  function automatic bit left_over(vreq_t request);
    longint lookup;
    lookup = cycle - 2;
    return (request.made < start_last && start_last < lookup)
        || (request.made < start_before && start_before < lookup);
  endfunction

  function automatic frc_cvec_t expected(vreq_t request);
    int version;
    if (left_over(request)) begin
      left_answers++;
      return '{reliable: 1'b1, y: '0, x: '0};
    end
    if (request.next) begin
      if (!hist_ready[1]) begin
        return '{reliable: 1'b1, y: '0, x: '0};
      end
      version = hist_ready_version[1];
    end else begin
      if (!hist_cur_valid[1]) begin
        return '{reliable: 1'b1, y: '0, x: '0};
      end
      version = hist_cur_version[1];
    end
    return frc_cvec_t'(snapshots[snapshot_key(version, request.row, request.col)]);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_queue.delete();
      rf_queue.delete();
      pf_req_valid <= 1'b0;
      rf_req_valid <= 1'b0;
    end else begin
      if (frame_start) begin
        start_before = start_last;
        start_last   = cycle;
      end
      if (pf_rsp_valid) begin
        vreq_t request;
        frc_cvec_t want;
        if (pf_queue.size() == 0) begin
          check(0, "prefetcher answer without a request");
        end else begin
          request = pf_queue.pop_front();
          want = expected(request);
          pf_answers++;
          if (pf_rsp != want) begin
            pf_wrong++;
            if (pf_wrong < 5) begin
              $display("%0d pf next %0d row %0d col %0d got %h expected %h", cycle, request.next,
                       request.row, request.col, pf_rsp, want);
            end
          end
        end
      end
      if (rf_rsp_valid) begin
        vreq_t request;
        frc_cvec_t want;
        if (rf_queue.size() == 0) begin
          check(0, "refinement answer without a request");
        end else begin
          request = rf_queue.pop_front();
          want = expected(request);
          rf_answers++;
          if (rf_rsp != want) begin
            rf_wrong++;
            if (rf_wrong < 5) begin
              $display("%0d rf row %0d col %0d got %h expected %h", cycle, request.row,
                       request.col, rf_rsp, want);
            end
          end
        end
      end

      pf_req_valid <= 1'b0;
      rf_req_valid <= 1'b0;
      if (pf_queue.size() < 8 - int'(pf_rsp_valid == 0) && $urandom_range(99) < pf_pct) begin
        vreq_t request;
        request.next = $urandom_range(1);
        request.row = request.next && $urandom_range(3) != 0 ? $urandom_range(1) :
            $urandom_range(vport_rows - 1);
        request.col = $urandom_range(width / 8 - 1);
        request.made = cycle + 1;
        pf_queue.push_back(request);
        pf_req_valid <= 1'b1;
        pf_req_next  <= request.next;
        pf_req_row   <= frc_tile_row_t'(request.row);
        pf_req_col   <= frc_block_col_t'(request.col);
      end
      if (rf_queue.size() < 8 - int'(rf_rsp_valid == 0) && $urandom_range(99) < rf_pct) begin
        vreq_t request;
        request.next = 0;
        request.row  = $urandom_range(vport_rows - 1);
        request.col  = $urandom_range(width / 8 - 1);
        request.made = cycle + 1;
        rf_queue.push_back(request);
        rf_req_valid <= 1'b1;
        rf_req_row   <= frc_tile_row_t'(request.row);
        rf_req_col   <= frc_block_col_t'(request.col);
      end
    end
  end

  // ==========================================================================
  // Frame sequence
  // ==========================================================================
  task automatic set_config(bit enable);
    cfg                = '0;
    cfg.enable         = enable;
    cfg.width          = frc_coord_t'(width);
    cfg.height         = frc_coord_t'(height);
    cfg.field_base     = 28'(field_base);
    cfg.limit_coarse   = rd_limit == 0 ? 6'd63 : 6'(rd_limit);
    cfg.search.x       = 8'(search_x);
    cfg.search.y       = 7'(search_y);
    cfg.coarse.thresh  = SadBits'(thresh);
    cfg.coarse.penalty = 8'(penalty);
    cfg.coarse.seed    = 32'(seed);

    // COARSE_PENALTY
    cfg.coarse.spatial_penalty  = 8'(spatial_penalty);
    cfg.coarse.temporal_penalty = 8'(temporal_penalty);
    cfg.coarse.zero_penalty     = 8'(zero_penalty);
    cfg.coarse.global_penalty   = 8'(global_penalty);

    // Quarter pages of each buffer from the stimulus layout
    for (int b = 0; b < MaxBuffers; b++) begin
      buf_pages[b].qtr_page = frc_page_t'(qtr_base + longint'(b) * qtr_stride);
    end
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    next_desc_valid = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    cur_valid = 0;
    field_live = 0;
    $fwrite(out, "reset %0d\n", frame_index);
  endtask

  task automatic pulse_frame_start();
    @(posedge clk);
    frame_start <= 1'b1;
    @(posedge clk);
    frame_start <= 1'b0;
    next_desc_valid <= 1'b0;
  endtask

  initial begin
    int     seed_arg;
    bit     estimated;
    bit     offer_again;
    longint start;
    if (!$value$plusargs("DIR=%s", dir)) begin
      $fatal(1, "+DIR missing");
    end
    if (!$value$plusargs("SEED=%d", seed_arg)) begin
      seed_arg = 1;
    end
    void'($urandom(seed_arg));
    load_stimulus();
    for (int r = 0; r < num_wrerr; r++) begin
      wrerr_left[r] = wrerr_count[r];
    end
    out = $fopen({dir, "/result.txt"}, "w");
    set_config(1'b1);
    next_desc = '0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

    offer_again = 0;
    for (int f = 0; f < num_frames; f++) begin
      frame_index = f;
      if (offer_again) begin
        // The sequencer forms the schedule again some cycles after the
        // restart that withdrew it.
        $fwrite(out, "offer %0d %0d\n", f, field_ready);
        repeat (11 + $urandom_range(13)) @(posedge clk);
      end else begin
        // frame start of frame f, then the schedule of frame f + 1
        $fwrite(out, "start %0d %0d\n", f, field_ready);
        pulse_frame_start();
        repeat (10) @(posedge clk);
      end
      offer_again  = 0;
      abandon_next = 0;
      next_desc       <= '0;
      next_desc.has_a <= frame_has_a[f] != 0;
      next_desc.has_b <= frame_has_b[f] != 0;
      next_desc.copy  <= frame_copy[f] != 0;
      next_desc.k     <= frc_phase_t'(frame_k[f]);
      next_desc.buf_a <= frc_buf_t'(frame_a[f]);
      next_desc.buf_b <= frc_buf_t'(frame_b[f]);
      next_desc_valid <= 1'b1;
      desc_cycle = cycle + 1;
      estimated = frame_has_a[f] != 0 && frame_has_b[f] != 0 && frame_copy[f] == 0
          && frame_k[f] != 0;
      start = cycle;
      case (frame_mode[f])
        WaitReady: begin
          while (!field_ready && cycle - start < frame_cycles[f]) begin
            @(posedge clk);
          end
          check(field_ready || !estimated, $sformatf("field of frame %0d became ready", f));
          repeat (20 + $urandom_range(200)) @(posedge clk);
        end
        WaitFixed: begin
          while (cycle - start < frame_cycles[f]) begin
            @(posedge clk);
          end
        end
        ResetAfter: begin
          while (cycle - start < frame_cycles[f]) begin
            @(posedge clk);
          end
          do_reset();
        end
        DisableAfter: begin
          while (cycle - start < frame_cycles[f]) begin
            @(posedge clk);
          end
          set_config(1'b0);
          repeat (50) @(posedge clk);
          check(!field_ready, "no field is ready while disabled");
          set_config(1'b1);
          cur_valid  = 0;
          field_live = 0;
          $fwrite(out, "disable %0d\n", f);
        end
        WithdrawReady, StartSoon: begin
          while (!field_ready && cycle - start < ReadyTimeout) begin
            @(posedge clk);
          end
          check(field_ready && estimated, $sformatf("field of frame %0d became ready", f));
          repeat (frame_cycles[f]) @(posedge clk);
        end
        WithdrawFixed: begin
          while (cycle - start < frame_cycles[f]) begin
            @(posedge clk);
          end
        end
        WithdrawLastRow: begin
          while (!last_row_taken && cycle - start < ReadyTimeout) begin
            @(posedge clk);
          end
          check(last_row_taken && !field_ready, $sformatf(
                "last final row of frame %0d taken before the field is ready", f));
          repeat (frame_cycles[f]) @(posedge clk);
        end
        default: $fatal(1, "unknown frame mode %0d", frame_mode[f]);
      endcase
      if (frame_mode[f] inside {WithdrawReady, WithdrawFixed, WithdrawLastRow}) begin
        next_desc_valid <= 1'b0;
        withdrawing     <= 1'b1;
        offer_again = 1;
        @(posedge clk);
      end
      abandon_next = estimated && !field_ready && frame_mode[f] == WaitFixed;
    end
    check(!offer_again, "the last schedule is not withdrawn");
    frame_index = num_frames;
    $fwrite(out, "start %0d %0d\n", num_frames, field_ready);
    pulse_frame_start();
    repeat (3000) @(posedge clk);
    pf_pct = 0;
    rf_pct = 0;
    while ((pf_queue.size() > 0 || rf_queue.size() > 0 || reads.size() > 0
            || bresps.size() > 0) && cycle < Timeout) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);

    check(new_requests == 0, $sformatf("%0d requests for an abandoned field", new_requests));
    check(pf_wrong == 0 && rf_wrong == 0, $sformatf(
          "coarse-vector answers, %0d of %0d prefetcher and %0d of %0d refinement wrong",
          pf_wrong,
          pf_answers,
          rf_wrong,
          rf_answers
          ));
    check(pf_queue.size() == 0 && rf_queue.size() == 0, "every request answered");
    check(reads.size() == 0 && writes.size() == 0 && bresps.size() == 0,
          "no transaction left open");
    check(ev_total[0] == rd_errors, $sformatf(
          "COARSE_RRESP_ERR %0d for %0d bad reads", ev_total[0], rd_errors));
    $fwrite(out, "events %0d %0d %0d %0d\n", ev_total[0], ev_total[1], ev_total[2], ev_total[3]);
    $fwrite(out, "answers %0d %0d\n", pf_answers, rf_answers);
    $fwrite(out, "tb %0d %0d\n", passes, fails);
    $fclose(out);
    $display("answers: prefetcher %0d, refinement %0d, %0d of them left from an earlier frame",
             pf_answers, rf_answers, left_answers);
    $display("perf: %0d cycles before first block rows, %0d between rows for lines, %0d %s",
             wait_first, wait_lines, wait_rows, "for field rows or the row buffer, all fields");
    $display("%0d passed, %0d failed", passes, fails);
    $finish;
  end

  initial begin
    #(2 * Timeout);
    $display("timeout");
    $display("%0d passed, %0d failed", passes, fails + 1);
    $finish;
  end

endmodule
