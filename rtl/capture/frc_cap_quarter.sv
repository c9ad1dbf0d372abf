// ============================================================================
// frc_cap_quarter.sv : 2x2 luma decimation and quarter line bursts
// ============================================================================

`include "frc_assert.svh"

module frc_cap_quarter
  import frc_pkg::*;
  import frc_mem_pkg::*;
  import frc_cap_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic             beat_valid_i,
    input  frc_cap_beat_t    beat_i,
    output frc_cap_slot_ev_t overflow_o,

    // samples to the signatures
    output logic           qbeat_valid_o,
    output frc_cap_qbeat_t qbeat_o,

    // quarter line jobs
    output frc_cap_slot_ev_t                 job_push_o,
    output frc_cap_slot_ev_t                 job_done_o,
    input  frc_cap_layout_t  [SlotCount-1:0] layout_i,
    input  logic             [SlotCount-1:0] killed_i,

    // bursts to the writer
    output logic           req_valid_o,
    input  logic           req_ready_i,
    output frc_cap_burst_t req_o,
    output logic           data_valid_o,
    input  logic           data_ready_i,
    output frc_cap_wbeat_t data_o
);

  localparam int unsigned GatherBits = AxiDataBits - QtrPerBeat * QtrBits;
  localparam int unsigned QtrAddrBits = QtrBeatBits + 1;
  localparam int unsigned DataQueue = 4;
  localparam int unsigned SumBits = PairSumBits + 2;
  localparam int unsigned HalfPageBits = PageBits - 1;

  typedef logic [QtrBeatBits-1:0] qtr_beat_t;
  typedef logic [QtrAddrBits-1:0] qtr_addr_t;
  typedef logic [$clog2(DataQueue+1)-1:0] fill_t;
  typedef frc_pair_sum_t [QtrPerBeat-1:0] pair_sums_t;

  // ==========================================================================
  // Horizontal pair sums
  // ==========================================================================
  // Even lines leave their pair sums in a line RAM, and the odd line below
  // reads them back at the same beat.
  pair_sums_t sums;
  logic       odd_line;
  pair_sums_t above;

  always_comb begin
    for (int unsigned p = 0; p < QtrPerBeat; p++) begin
      sums[p] = frc_pair_sum_t'(beat_i.data[2*p].y) + frc_pair_sum_t'(beat_i.data[2*p+1].y);
    end
  end

  assign odd_line = beat_i.line[0];

  frc_ram_1p #(
      .Width($bits(pair_sums_t)),
      .Depth(PairRamDepth)
  ) u_pair_ram (
      .clk_i  (clk_i),
      .rst_ni  (rst_ni),
      .req_i  (beat_valid_i),
      .we_i   (!odd_line),
      .addr_i (beat_i.beat),
      .wdata_i(sums),
      .rdata_o(above)
  );

  // ==========================================================================
  // Quarter samples
  // ==========================================================================
  logic              s1_valid_q;
  logic              s1_sof_q;
  pair_sums_t        s1_sums_q;
  frc_cap_beat_idx_t s1_beat_q;
  frc_coord_t        s1_line_q;
  logic              s1_eol_q;
  logic              s1_eof_q;
  frc_cap_slot_t     s1_slot_q;
  logic              s1_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_sof_q   <= 1'b0;
    end else begin
      s1_valid_q <= beat_valid_i && odd_line;
      s1_sof_q   <= beat_valid_i && beat_i.sof;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_i) begin
      s1_sums_q <= sums;
      s1_beat_q <= beat_i.beat;
      s1_line_q <= beat_i.line;
      s1_eol_q  <= beat_i.eol;
      s1_eof_q  <= beat_i.eof;
      s1_slot_q <= beat_i.slot;
      s1_bank_q <= beat_i.bank;
    end
  end

  // (sum of four + 8) >> 4, saturated at 255
  logic           s2_valid_q;
  logic           s2_sof_q;
  logic           s2_eol_q;
  frc_cap_qbeat_t s2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_sof_q   <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_sof_q   <= s1_sof_q;
    end
  end

  logic [QtrPerBeat-1:0][SumBits-1:0] total;

  always_comb begin
    for (int unsigned p = 0; p < QtrPerBeat; p++) begin
      total[p] = SumBits'(s1_sums_q[p]) + SumBits'(above[p]) + SumBits'(8);
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      for (int unsigned p = 0; p < QtrPerBeat; p++) begin
        s2_q.sample[p] <= total[p][SumBits-1] ? '1 : total[p][SumBits-2:4];
      end
      s2_q.beat <= s1_beat_q;
      s2_q.line <= s1_line_q;
      s2_q.eof  <= s1_eof_q;
      s2_q.slot <= s1_slot_q;
      s2_q.bank <= s1_bank_q;
      s2_eol_q  <= s1_eol_q;
    end
  end

  assign qbeat_valid_o = s2_valid_q;
  assign qbeat_o       = s2_q;

  // ==========================================================================
  // Quarter line buffer
  // ==========================================================================
  // Two halves, one quarter line each. A line that would start on a half
  // still being sent is an overflow, and the rest of the frame is dropped.
  logic                  wr_half_q;
  logic [           1:0] busy_q;
  logic                  dropping_q;
  logic [GatherBits-1:0] gather_q;
  logic                  line_first;
  logic                  blocked;
  logic                  accept;
  logic                  write;
  logic                  push;
  logic                  done_half;

  assign line_first       = s2_q.beat == '0;
  assign blocked          = line_first && busy_q[wr_half_q];
  assign accept           = s2_valid_q && !dropping_q && !blocked;
  assign write            = accept && s2_q.beat[3:0] == '1;
  assign push             = accept && s2_eol_q;

  assign overflow_o.valid = s2_valid_q && !dropping_q && blocked;
  assign overflow_o.slot  = s2_q.slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_half_q  <= 1'b0;
      busy_q     <= '0;
      dropping_q <= 1'b0;
    end else begin
      if (s2_sof_q) begin
        dropping_q <= 1'b0;
      end
      if (overflow_o.valid) begin
        dropping_q <= 1'b1;
      end
      if (job_done_o.valid) begin
        busy_q[done_half] <= 1'b0;
      end
      if (push) begin
        busy_q[wr_half_q] <= 1'b1;
        wr_half_q         <= !wr_half_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      gather_q <= {s2_q.sample, gather_q[GatherBits-1:QtrPerBeat*QtrBits]};
    end
  end

  logic                        rd_en;
  qtr_addr_t                   rd_addr;
  logic      [AxiDataBits-1:0] rd_data;

  frc_ram_1r1w #(
      .Width(AxiDataBits),
      .Depth(QtrRamDepth)
  ) u_line_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (write),
      .wr_addr_i({wr_half_q, s2_q.beat[BeatIdxBits-1:4]}),
      .wr_data_i({s2_q.sample, gather_q}),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data)
  );

  // ==========================================================================
  // Job queue
  // ==========================================================================
  frc_cap_qtr_job_t job_in;
  logic             job_in_ready;
  logic             job_valid;
  logic             job_pop;
  frc_cap_qtr_job_t job;

  assign job_in.half = wr_half_q;
  assign job_in.line = QtrRowBits'(s2_q.line >> 1);
  assign job_in.slot = s2_q.slot;

  frc_fifo #(
      .Width($bits(frc_cap_qtr_job_t)),
      .Depth(2)
  ) u_jobs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push),
      .in_ready_o (job_in_ready),
      .in_data_i  (job_in),
      .out_valid_o(job_valid),
      .out_ready_i(job_pop),
      .out_data_o (job),
      /* verilator lint_off PINCONNECTEMPTY */
      // The busy flags of the halves already bound the queue.
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign job_push_o.valid = push;
  assign job_push_o.slot  = s2_q.slot;

  // ==========================================================================
  // Burst engine
  // ==========================================================================
  typedef enum logic [1:0] {
    StIdle  = 2'd0,
    StSetup = 2'd1,
    StReq   = 2'd2,
    StData  = 2'd3
  } state_e;

  state_e           state_q;
  frc_cap_qtr_job_t job_q;
  frc_page_t        page_q;
  qtr_beat_t        last_beat_q;
  qtr_beat_t        read_beat_q;
  qtr_beat_t        data_beat_q;
  logic             reads_done_q;
  logic             inflight_q;
  fill_t            data_count;
  logic             abandon;
  logic             finish;
  qtr_beat_t        line_beats;

  assign line_beats = qtr_beat_t'(layout_i[job_q.slot].tile_cols >> 1);
  assign abandon = state_q == StSetup && (killed_i[job_q.slot] || line_beats == '0);
  assign job_pop = state_q == StIdle && job_valid;

  assign req_valid_o = state_q == StReq;
  assign req_o.addr = {page_q, job_q.line[0], HalfPageBits'(0)};
  assign req_o.len = AxiLenBits'(last_beat_q);
  assign req_o.slot = job_q.slot;

  assign rd_en   = state_q == StData && !reads_done_q &&
                   (fill_t'(data_count) + fill_t'(inflight_q) < fill_t'(DataQueue));
  assign rd_addr = {job_q.half, read_beat_q};

  frc_fifo #(
      .Width(AxiDataBits),
      .Depth(DataQueue)
  ) u_data (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (inflight_q),
      /* verilator lint_off PINCONNECTEMPTY */
      // Reads are issued against the count, so the queue never refuses one.
      .in_ready_o (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data_i  (rd_data),
      .out_valid_o(data_valid_o),
      .out_ready_i(data_ready_i),
      .out_data_o (data_o.data),
      .count_o    (data_count)
  );

  assign data_o.last      = data_beat_q == last_beat_q;
  assign finish           = data_valid_o && data_ready_i && data_o.last;

  assign job_done_o.valid = abandon || finish;
  assign job_done_o.slot  = job_q.slot;
  assign done_half        = job_q.half;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StIdle;
      job_q        <= '0;
      page_q       <= '0;
      last_beat_q  <= '0;
      read_beat_q  <= '0;
      data_beat_q  <= '0;
      reads_done_q <= 1'b0;
      inflight_q   <= 1'b0;
    end else begin
      inflight_q <= rd_en;
      case (state_q)
        StIdle: begin
          if (job_valid) begin
            job_q   <= job;
            state_q <= StSetup;
          end
        end
        StSetup: begin
          page_q       <= layout_i[job_q.slot].qtr_page + frc_page_t'(job_q.line[QtrRowBits-1:1]);
          last_beat_q  <= line_beats - qtr_beat_t'(1);
          read_beat_q  <= '0;
          data_beat_q  <= '0;
          reads_done_q <= 1'b0;
          state_q      <= abandon ? StIdle : StReq;
        end
        StReq: begin
          if (req_ready_i) begin
            state_q <= StData;
          end
        end
        default: begin
          if (rd_en) begin
            read_beat_q <= read_beat_q + qtr_beat_t'(1);
            if (read_beat_q == last_beat_q) begin
              reads_done_q <= 1'b1;
            end
          end
          if (data_valid_o && data_ready_i) begin
            data_beat_q <= data_beat_q + qtr_beat_t'(1);
          end
          if (finish) begin
            state_q <= StIdle;
          end
        end
      endcase
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  int unsigned burst_end;

  assign burst_end = 32'(req_o.addr[PageBits-1:0]) + (32'(req_o.len) + 1) * AxiBeatBytes;

  `FRC_ASSERT(JobQueueRoom, push |-> job_in_ready)
  `FRC_ASSERT(WriteFreeHalf, write |-> !busy_q[wr_half_q])
  `FRC_ASSERT(DataQueueRoom, inflight_q |-> data_count < fill_t'(DataQueue))
  `FRC_ASSERT(DataOnlyInBurst, data_valid_o |-> state_q == StData)
  `FRC_ASSERT(DoneBusyHalf, job_done_o.valid |-> busy_q[done_half])
  `FRC_ASSERT_STABLE(ReqStable, req_valid_o, req_ready_i, req_o)
  `FRC_ASSERT_STABLE(DataStable, data_valid_o, data_ready_i, data_o)
  `FRC_ASSERT(LineInPage, req_valid_o |-> burst_end <= PageBytes)
  `FRC_COVER(QuarterOverflow, overflow_o.valid)

endmodule
