// ============================================================================
// frc_cap_band.sv : two-band line buffer ahead of the tile writer
// ============================================================================

`include "frc_assert.svh"

module frc_cap_band
  import frc_pkg::*;
  import frc_cap_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic             beat_valid_i,
    // The end of frame and the signature bank are for the other paths.
    /* verilator lint_off UNUSEDSIGNAL */
    input  frc_cap_beat_t    beat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output frc_cap_slot_ev_t overflow_o,

    // complete bands
    output logic              job_valid_o,
    input  logic              job_ready_i,
    output frc_cap_band_job_t job_o,
    output frc_cap_slot_ev_t  job_push_o,
    input  logic              job_done_i,
    input  logic              job_done_half_i,

    // tile reads
    input  logic           rd_en_i,
    input  logic           rd_half_i,
    input  frc_band_addr_t rd_addr_i,
    output frc_band_word_t rd_data_o
);

  localparam int unsigned GatherBits = (WordBeats - 1) * GroupBits;

  // ==========================================================================
  // Band writer
  // ==========================================================================
  // Each half holds one band until the tile writer has read it. A band that
  // would start on a half still in use is an overflow, and the rest of the
  // frame is dropped here at once.
  logic                            wr_half_q;
  logic           [           1:0] busy_q;
  logic                            dropping_q;
  logic           [GatherBits-1:0] gather_q;

  logic                            band_first;
  logic                            band_last;
  logic                            blocked;
  logic                            accept;
  logic                            word_write;
  frc_band_addr_t                  wr_addr;
  frc_band_word_t                  wr_word;
  logic                            push;

  assign band_first       = beat_i.beat == '0 && beat_i.line[TileSubRowBits-1:0] == '0;
  assign band_last        = beat_i.eol && beat_i.line[TileSubRowBits-1:0] == '1;
  assign blocked          = band_first && busy_q[wr_half_q];
  assign accept           = beat_valid_i && (beat_i.sof || !dropping_q) && !blocked;
  assign word_write       = accept && beat_i.beat[1:0] == 2'd3;
  assign wr_addr          = {beat_i.line[TileSubRowBits-1:0], beat_i.beat[BeatIdxBits-1:2]};
  assign wr_word          = {beat_i.data, gather_q};
  assign push             = accept && band_last;

  assign overflow_o.valid = beat_valid_i && (beat_i.sof || !dropping_q) && blocked;
  assign overflow_o.slot  = beat_i.slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_half_q  <= 1'b0;
      busy_q     <= '0;
      dropping_q <= 1'b0;
    end else begin
      if (beat_valid_i && beat_i.sof) begin
        dropping_q <= 1'b0;
      end
      if (overflow_o.valid) begin
        dropping_q <= 1'b1;
      end
      if (job_done_i) begin
        busy_q[job_done_half_i] <= 1'b0;
      end
      if (push) begin
        busy_q[wr_half_q] <= 1'b1;
        wr_half_q         <= !wr_half_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      gather_q <= {beat_i.data, gather_q[GatherBits-1:GroupBits]};
    end
  end

  // ==========================================================================
  // Job queue
  // ==========================================================================
  // At most one job per half is queued, so two entries never fill.
  frc_cap_band_job_t job_in;
  logic              job_in_ready;

  assign job_in.half = wr_half_q;
  assign job_in.row  = frc_tile_row_t'(beat_i.line >> TileSubRowBits);
  assign job_in.slot = beat_i.slot;

  frc_fifo #(
      .Width($bits(frc_cap_band_job_t)),
      .Depth(2)
  ) u_jobs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push),
      .in_ready_o (job_in_ready),
      .in_data_i  (job_in),
      .out_valid_o(job_valid_o),
      .out_ready_i(job_ready_i),
      .out_data_o (job_o),
      /* verilator lint_off PINCONNECTEMPTY */
      // The busy flags of the halves already bound the queue.
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign job_push_o.valid = push;
  assign job_push_o.slot  = beat_i.slot;

  // ==========================================================================
  // Band halves
  // ==========================================================================
  logic           rd_half_q;
  frc_band_word_t half_data [2];

  for (genvar h = 0; h < 2; h++) begin : gen_half
    logic           write;
    logic           read;
    frc_band_addr_t addr;

    assign write = word_write && wr_half_q == 1'(h);
    assign read  = rd_en_i && rd_half_i == 1'(h);
    assign addr  = write ? wr_addr : rd_addr_i;

    frc_ram_1p #(
        .Width(WordBits),
        .Depth(BandDepth)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni  (rst_ni),
        .req_i  (write || read),
        .we_i   (write),
        .addr_i (addr),
        .wdata_i(wr_word),
        .rdata_o(half_data[h])
    );

    `FRC_ASSERT(HalfOneUser, !(write && read))
    `FRC_ASSERT(ReadBusyHalf, read |-> busy_q[h])
    `FRC_ASSERT(WriteFreeHalf, write |-> !busy_q[h])
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_half_q <= 1'b0;
    end else if (rd_en_i) begin
      rd_half_q <= rd_half_i;
    end
  end

  assign rd_data_o = half_data[rd_half_q];

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `FRC_ASSERT(JobQueueRoom, push |-> job_in_ready)
  `FRC_ASSERT(DoneBusyHalf, job_done_i |-> busy_q[job_done_half_i])
  `FRC_COVER(BandOverflow, overflow_o.valid)
  `FRC_COVER(BothHalvesBusy, busy_q == 2'b11)

endmodule
