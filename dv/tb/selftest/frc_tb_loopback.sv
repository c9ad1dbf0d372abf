// ============================================================================
// frc_tb_loopback.sv : stand-in DUT for the testbench self-test
// ============================================================================

module frc_tb_loopback
  import frc_pkg::*;
  import frc_mem_pkg::*;
  import frc_reg_pkg::*;
  import frc_tb_pkg::*;
(
    input logic clk_in_i,
    input logic rst_in_ni,
    input logic clk_core_i,
    input logic rst_core_ni,
    input logic clk_out_i,
    input logic rst_out_ni,

    input  logic                 s_axis_tvalid_i,
    output logic                 s_axis_tready_o,
    input  logic [GroupBits-1:0] s_axis_tdata_i,
    input  logic [          0:0] s_axis_tuser_i,
    input  logic                 s_axis_tlast_i,

    output logic                 vid_de_o,
    output logic                 vid_hsync_o,
    output logic                 vid_vsync_o,
    output logic [GroupBits-1:0] vid_data_o,

    output logic [  AxiIdBits-1:0] m_axi_awid_o,
    output logic [AxiAddrBits-1:0] m_axi_awaddr_o,
    output logic [ AxiLenBits-1:0] m_axi_awlen_o,
    output logic [            2:0] m_axi_awsize_o,
    output logic [            1:0] m_axi_awburst_o,
    output logic                   m_axi_awlock_o,
    output logic [            3:0] m_axi_awcache_o,
    output logic [            2:0] m_axi_awprot_o,
    output logic [            3:0] m_axi_awqos_o,
    output logic                   m_axi_awvalid_o,
    input  logic                   m_axi_awready_i,
    output logic [AxiDataBits-1:0] m_axi_wdata_o,
    output logic [AxiStrbBits-1:0] m_axi_wstrb_o,
    output logic                   m_axi_wlast_o,
    output logic                   m_axi_wvalid_o,
    input  logic                   m_axi_wready_i,
    input  logic [  AxiIdBits-1:0] m_axi_bid_i,
    input  logic [            1:0] m_axi_bresp_i,
    input  logic                   m_axi_bvalid_i,
    output logic                   m_axi_bready_o,
    output logic [  AxiIdBits-1:0] m_axi_arid_o,
    output logic [AxiAddrBits-1:0] m_axi_araddr_o,
    output logic [ AxiLenBits-1:0] m_axi_arlen_o,
    output logic [            2:0] m_axi_arsize_o,
    output logic [            1:0] m_axi_arburst_o,
    output logic                   m_axi_arlock_o,
    output logic [            3:0] m_axi_arcache_o,
    output logic [            2:0] m_axi_arprot_o,
    output logic [            3:0] m_axi_arqos_o,
    output logic                   m_axi_arvalid_o,
    input  logic                   m_axi_arready_i,
    input  logic [  AxiIdBits-1:0] m_axi_rid_i,
    input  logic [AxiDataBits-1:0] m_axi_rdata_i,
    input  logic [            1:0] m_axi_rresp_i,
    input  logic                   m_axi_rlast_i,
    input  logic                   m_axi_rvalid_i,
    output logic                   m_axi_rready_o,

    input  logic                   psel_i,
    input  logic                   penable_i,
    input  logic                   pwrite_i,
    input  logic [RegAddrBits-1:0] paddr_i,
    input  logic [           31:0] pwdata_i,
    input  logic [            3:0] pstrb_i,
    input  logic [            2:0] pprot_i,
    output logic [           31:0] prdata_o,
    output logic                   pready_o,
    output logic                   pslverr_o,

    output logic irq_o
);

  // The stand-in writes every clean input frame to DRAM one line per 1 KiB,
  // reads the newest one back during each output frame and shows it in the
  // next, so it converts rates by repeating and dropping frames.
  localparam int unsigned NumBuffers = 3;
  localparam int unsigned LineStride = 1024;
  localparam int unsigned FrameStride = 256 * LineStride;
  localparam int unsigned WriteIds = 4;
  localparam int unsigned ReadIds = 16;

  // ==========================================================================
  // Registers
  // ==========================================================================
  logic [31:0] regs[logic [RegAddrBits-1:0]];
  logic [31:0] stats[NumEvents];
  logic [31:0] desc_seq;
  logic [31:0] desc_frames;

  function automatic logic [31:0] reg_value(logic [RegAddrBits-1:0] addr);
    return regs.exists(addr) ? regs[addr] : 32'h0;
  endfunction

  function automatic bit mapped(logic [RegAddrBits-1:0] addr);
    frc_reg_e name;
    if (addr[1:0] != 2'b00) return 1'b0;
    if (addr >= FRC_REG_STAT_BASE && addr < FRC_REG_STAT_BASE + 4 * NumEvents) return 1'b1;
    name = name.first();
    forever begin
      if (name == addr && name != FRC_REG_STAT_BASE) return 1'b1;
      if (name == name.last()) break;
      name = name.next();
    end
    return 1'b0;
  endfunction

  function automatic logic [31:0] read_value(logic [RegAddrBits-1:0] addr);
    if (addr == FRC_REG_ID) return {IdMagic, 4'h0, IdVersion};
    if (addr == FRC_REG_DESC_SEQ) return desc_seq;
    if (addr == FRC_REG_DESC_FRAMES) return desc_frames;
    if (addr >= FRC_REG_STAT_BASE) return stats[(addr-FRC_REG_STAT_BASE)/4];
    return reg_value(addr);
  endfunction

  function automatic void count(frc_event_e event_index);
    stats[event_index] = stats[event_index] + 1;
  endfunction

  // One wait state on every access
  logic apb_wait_q;

  always @(posedge clk_core_i or negedge rst_core_ni) begin
    if (!rst_core_ni) begin
      regs.delete();
      foreach (stats[i]) stats[i] <= '0;
      apb_wait_q <= 1'b0;
      pready_o   <= 1'b0;
      pslverr_o  <= 1'b0;
      prdata_o   <= '0;
    end else begin
      pready_o  <= 1'b0;
      pslverr_o <= 1'b0;
      if (psel_i && penable_i && !pready_o) begin
        if (!apb_wait_q) apb_wait_q <= 1'b1;
        else begin
          apb_wait_q <= 1'b0;
          pready_o   <= 1'b1;
          if (!mapped(paddr_i)) pslverr_o <= 1'b1;
          else if (pwrite_i) begin
            logic [31:0] value;
            value = reg_value(paddr_i);
            for (int b = 0; b < 4; b++) if (pstrb_i[b]) value[8*b+:8] = pwdata_i[8*b+:8];
            regs[paddr_i] = value;
          end else prdata_o <= read_value(paddr_i);
        end
      end
    end
  end

  assign irq_o = 1'b0;

  // Programmed fields
  wire        enable = reg_value(FRC_REG_CTRL) [0];
  wire [11:0] width = reg_value(FRC_REG_PIC_SIZE) [11:0];
  wire [11:0] height = reg_value(FRC_REG_PIC_SIZE) [27:16];
  wire [39:0] fb_base = {reg_value(FRC_REG_FB_BASE) [27:0], 12'h000};
  wire [12:0] h_total = reg_value(FRC_REG_H_TOTAL) [12:0];
  wire [12:0] h_active = reg_value(FRC_REG_H_TOTAL) [28:16];
  wire [12:0] h_sync_start = reg_value(FRC_REG_H_SYNC) [12:0];
  wire [12:0] h_sync_end = reg_value(FRC_REG_H_SYNC) [28:16];
  wire [11:0] v_total = reg_value(FRC_REG_V_TOTAL) [11:0];
  wire [11:0] v_active = reg_value(FRC_REG_V_TOTAL) [27:16];
  wire [11:0] v_sync_start = reg_value(FRC_REG_V_SYNC) [11:0];
  wire [11:0] v_sync_end = reg_value(FRC_REG_V_SYNC) [27:16];
  wire        hsync_high = reg_value(FRC_REG_SYNC_POL) [0];
  wire        vsync_high = reg_value(FRC_REG_SYNC_POL) [1];

  // ==========================================================================
  // Shared state between the three clocks
  // ==========================================================================
  class lb_line;
    int unsigned buffer;
    int unsigned line;
    frc_group_t  groups [];
  endclass

  lb_line      line_q                                           [         $];
  int unsigned frame_of_buffer                                  [NumBuffers];
  bit          listed                                           [NumBuffers];
  int unsigned pending_b                                        [NumBuffers];
  bit          bad_write                                        [NumBuffers];
  bit          closed                                           [NumBuffers];
  int unsigned lines_written                                    [NumBuffers];
  int          reading_buffer = -1;
  int unsigned in_buffer = 0;
  int unsigned newest_frame = 0;
  bit          any_listed = 1'b0;
  frc_group_t  display                                          [         2] [];
  int unsigned display_frame                                    [         2];
  bit          display_ok                                       [         2];
  int unsigned shown = 0;
  bit          shown_valid = 1'b0;
  bit          frame_end_toggle = 1'b0;
  int unsigned probe_errors = 0;
  int unsigned probe_checks = 0;

  // Fault injection for the negative self-tests
  int unsigned glitch_frame = frc_tb_arg_int("+LB_GLITCH", 0);
  int unsigned tready_gap = frc_tb_arg_int("+LB_TREADY_GAP", 0);
  bit          vtrim = frc_tb_arg_int("+LB_VTRIM", 0);
  bit          cross_4k = frc_tb_arg_int("+LB_CROSS_4K", 0);

  // ==========================================================================
  // Input capture
  // ==========================================================================
  int unsigned in_line;
  int unsigned in_beat;
  bit          in_frame;
  bit          in_bad;
  int unsigned in_frame_no;
  int unsigned in_cycle;
  lb_line      in_current;

  function automatic void close_input_frame();
    closed[in_buffer] = !in_bad && in_line == height;
    if (!closed[in_buffer]) count(FRC_EV_IN_DROP_FORMAT);
    else count(FRC_EV_IN_FRAME);
    in_frame = 1'b0;
  endfunction

  always @(posedge clk_in_i or negedge rst_in_ni) begin
    if (!rst_in_ni) begin
      s_axis_tready_o <= 1'b0;
      in_frame = 1'b0;
      in_cycle = 0;
    end else begin
      in_cycle++;
      s_axis_tready_o <= rst_core_ni && (tready_gap == 0 || in_cycle % tready_gap != 0);
      if (s_axis_tvalid_i && s_axis_tready_o && enable) begin
        if (s_axis_tuser_i[0]) begin
          if (in_frame) close_input_frame();
          in_buffer = (in_buffer + 1) % NumBuffers;
          if (in_buffer == reading_buffer) in_buffer = (in_buffer + 1) % NumBuffers;
          listed[in_buffer]          = 1'b0;
          closed[in_buffer]          = 1'b0;
          bad_write[in_buffer]       = 1'b0;
          frame_of_buffer[in_buffer] = in_frame_no++;
          in_frame                   = 1'b1;
          in_bad                     = 1'b0;
          in_line                    = 0;
          in_beat                    = 0;
        end
        if (in_frame) begin
          if (in_beat == 0) begin
            in_current        = new();
            in_current.buffer = in_buffer;
            in_current.line   = in_line;
            in_current.groups = new[width / GroupPixels];
          end
          if (in_beat < width / GroupPixels && in_line < height)
            in_current.groups[in_beat] = frc_group_t'(s_axis_tdata_i);
          else in_bad = 1'b1;
          in_beat++;
          if (s_axis_tlast_i) begin
            if (in_beat != width / GroupPixels) in_bad = 1'b1;
            if (in_line < height) line_q.push_back(in_current);
            in_line++;
            in_beat = 0;
          end
        end
      end
    end
  end

  // ==========================================================================
  // DRAM traffic
  // ==========================================================================
  typedef enum int {
    LB_PROBE_WRITE,
    LB_PROBE_OLD,
    LB_PROBE_WAIT_B,
    LB_PROBE_NEW,
    LB_PROBE_DONE
  } lb_probe_e;

  localparam logic [39:0] ProbeAddr = 40'h10_0000_0000;
  frc_data_t   ProbeData;
  int unsigned probe_round = 0;

  lb_probe_e   probe_state;
  bit          probe_ar_sent;
  bit          probe_b_seen;
  bit          probe_ar_before_b;
  lb_line      wr_line;
  int unsigned wr_beat;
  int unsigned wr_burst_end;
  bit          wr_in_data;
  bit          wr_aw_done;
  int unsigned wr_id;
  int unsigned b_buffer          [WriteIds] [$];
  bit          end_seen_q;
  bit          fetch_active;
  int unsigned fetch_line;
  int unsigned fetch_lines_done;
  int unsigned fetch_target;
  int          id_line           [ ReadIds];
  int unsigned id_beat           [ ReadIds];

  function automatic int unsigned line_beats();
    return (width * 20 + AxiDataBits - 1) / AxiDataBits;
  endfunction

  // A line is packed as one bit stream of 80-bit groups, 256 bits a beat.
  function automatic frc_data_t pack_beat(lb_line line, int unsigned beat);
    frc_data_t data;
    data = '0;
    for (int unsigned i = 0; i < AxiDataBits; i++) begin
      int unsigned bit_index;
      bit_index = beat * AxiDataBits + i;
      if (bit_index / GroupBits < line.groups.size()) begin
        logic [GroupBits-1:0] flat;
        flat    = line.groups[bit_index/GroupBits];
        data[i] = flat[bit_index%GroupBits];
      end
    end
    return data;
  endfunction

  function automatic void unpack_beat(int unsigned target, int unsigned line, int unsigned beat,
                                      frc_data_t data);
    int unsigned groups;
    groups = width / GroupPixels;
    for (int unsigned i = 0; i < AxiDataBits; i++) begin
      int unsigned bit_index;
      bit_index = beat * AxiDataBits + i;
      if (bit_index / GroupBits < groups) begin
        logic [GroupBits-1:0] flat;
        flat = display[target][line*groups+bit_index/GroupBits];
        flat[bit_index%GroupBits] = data[i];
        display[target][line*groups+bit_index/GroupBits] = flat;
      end
    end
  endfunction

  function automatic logic [39:0] line_addr(int unsigned buffer, int unsigned line);
    return fb_base + 40'(buffer) * FrameStride + 40'(line) * LineStride;
  endfunction

  function automatic int newest_listed();
    int pick;
    pick = -1;
    for (int b = 0; b < NumBuffers; b++)
    if (listed[b] && (pick < 0 || frame_of_buffer[b] > frame_of_buffer[pick])) pick = b;
    return pick;
  endfunction

  always @(posedge clk_core_i or negedge rst_core_ni) begin
    if (!rst_core_ni) begin
      m_axi_awvalid_o <= 1'b0;
      m_axi_wvalid_o  <= 1'b0;
      m_axi_arvalid_o <= 1'b0;
      m_axi_bready_o  <= 1'b0;
      m_axi_rready_o  <= 1'b0;
      probe_state = frc_tb_arg_int("+LB_PROBE", 1) ? LB_PROBE_WRITE : LB_PROBE_DONE;
      probe_round++;
      ProbeData      = {8{32'hC0DE_0000 + 32'(probe_round)}};
      wr_line        = null;
      wr_in_data     = 1'b0;
      wr_aw_done     = 1'b0;
      wr_beat        = 0;
      fetch_active   = 1'b0;
      reading_buffer = -1;
      desc_seq    <= '0;
      desc_frames <= '0;
      foreach (b_buffer[i]) b_buffer[i].delete();
      for (int b = 0; b < NumBuffers; b++) begin
        pending_b[b] = 0;
        listed[b]    = 1'b0;
        lines_written[b] = 0;
      end
      line_q.delete();
      foreach (id_line[i]) id_line[i] = -1;
      display[0]  = new[MaxWidth / GroupPixels * 256];
      display[1]  = new[MaxWidth / GroupPixels * 256];
      display_ok  = '{1'b0, 1'b0};
      shown_valid = 1'b0;
      end_seen_q  = frame_end_toggle;
    end else begin
      m_axi_bready_o  <= 1'b1;
      m_axi_rready_o  <= 1'b1;
      m_axi_awsize_o  <= 3'd5;
      m_axi_awburst_o <= 2'b01;
      m_axi_awlock_o  <= 1'b0;
      m_axi_awcache_o <= 4'b0011;
      m_axi_awprot_o  <= 3'b000;
      m_axi_awqos_o   <= 4'hF;
      m_axi_arsize_o  <= 3'd5;
      m_axi_arburst_o <= 2'b01;
      m_axi_arlock_o  <= 1'b0;
      m_axi_arcache_o <= 4'b0011;
      m_axi_arprot_o  <= 3'b000;
      m_axi_arqos_o   <= 4'h8;

      // Handshakes of the previous cycle
      if (m_axi_awvalid_o && m_axi_awready_i) begin
        m_axi_awvalid_o <= 1'b0;
        wr_aw_done = 1'b1;
      end
      if (m_axi_arvalid_o && m_axi_arready_i) begin
        m_axi_arvalid_o <= 1'b0;
        if (probe_state == LB_PROBE_OLD) probe_ar_before_b = !probe_b_seen;
      end
      if (m_axi_wvalid_o && m_axi_wready_i) begin
        m_axi_wvalid_o <= 1'b0;
        wr_beat++;
      end

      // Write responses
      if (m_axi_bvalid_i && m_axi_bready_o) begin
        if (m_axi_bid_i == 6'h3F) probe_b_seen = 1'b1;
        else if (b_buffer[m_axi_bid_i%WriteIds].size() != 0) begin
          automatic int unsigned buffer = b_buffer[m_axi_bid_i%WriteIds].pop_front();
          pending_b[buffer]--;
          if (m_axi_bresp_i != 2'b00) begin
            if (!bad_write[buffer]) count(FRC_EV_IN_DROP_WRESP);
            bad_write[buffer] = 1'b1;
          end
        end
      end

      // Read data
      if (m_axi_rvalid_i && m_axi_rready_o) begin
        if (m_axi_rid_i == 6'h3F) begin
          probe_checks++;
          if (probe_state == LB_PROBE_OLD) begin
            if (probe_ar_before_b && m_axi_rdata_i == ProbeData) probe_errors++;
            probe_state = LB_PROBE_WAIT_B;
          end else if (probe_state == LB_PROBE_NEW) begin
            if (m_axi_rdata_i != ProbeData) probe_errors++;
            probe_state = LB_PROBE_DONE;
          end
        end else if (id_line[m_axi_rid_i%ReadIds] >= 0) begin
          automatic int unsigned id = m_axi_rid_i % ReadIds;
          unpack_beat(fetch_target, id_line[id], id_beat[id], m_axi_rdata_i);
          if (m_axi_rresp_i != 2'b00) begin
            if (display_ok[fetch_target]) count(FRC_EV_CACHE_RRESP_ERR);
            display_ok[fetch_target] = 1'b0;
          end
          id_beat[id]++;
          if (m_axi_rlast_i) begin
            id_line[id] = -1;
            fetch_lines_done++;
            if (fetch_lines_done == height) begin
              fetch_active   = 1'b0;
              reading_buffer = -1;
            end
          end
        end
      end

      // Write burst finished
      if (wr_in_data && wr_aw_done && wr_beat == wr_burst_end) begin
        wr_in_data = 1'b0;
        if (wr_line != null && wr_beat == line_beats()) begin
          lines_written[wr_line.buffer]++;
          wr_line = null;
        end
      end

      // Probe of the model's write visibility rule
      case (probe_state)
        LB_PROBE_WRITE: begin
          if (!wr_in_data) begin
            m_axi_awvalid_o <= 1'b1;
            m_axi_awid_o    <= 6'h3F;
            m_axi_awaddr_o  <= ProbeAddr;
            m_axi_awlen_o   <= '0;
            wr_aw_done    = 1'b0;
            wr_in_data    = 1'b1;
            wr_beat       = 0;
            wr_burst_end  = 1;
            probe_b_seen  = 1'b0;
            probe_ar_sent = 1'b0;
            probe_state   = LB_PROBE_OLD;
          end
        end
        LB_PROBE_OLD: begin
          if (!wr_in_data && !probe_ar_sent) begin
            m_axi_arvalid_o <= 1'b1;
            m_axi_arid_o    <= 6'h3F;
            m_axi_araddr_o  <= ProbeAddr;
            m_axi_arlen_o   <= '0;
            probe_ar_sent = 1'b1;
          end
        end
        LB_PROBE_WAIT_B: begin
          if (probe_b_seen) begin
            m_axi_arvalid_o <= 1'b1;
            m_axi_arid_o    <= 6'h3F;
            m_axi_araddr_o  <= ProbeAddr;
            m_axi_arlen_o   <= '0;
            probe_state = LB_PROBE_NEW;
          end
        end
        default: ;
      endcase

      // Line writes
      if (probe_state == LB_PROBE_DONE && !wr_in_data) begin
        if (wr_line == null && line_q.size() != 0) begin
          wr_line = line_q.pop_front();
          wr_beat = 0;
          if (wr_line.line == 0) lines_written[wr_line.buffer] = 0;
        end
        if (wr_line != null) begin
          automatic
          int unsigned
          burst = (line_beats() - wr_beat > 16) ? 16 : line_beats() - wr_beat;
          automatic logic [39:0] addr = line_addr(wr_line.buffer, wr_line.line) + 40'(wr_beat * 32);
          if (cross_4k && wr_line.line == 1 && wr_beat == 0) addr = {addr[39:12], 12'hFE0};
          m_axi_awvalid_o <= 1'b1;
          m_axi_awid_o    <= 6'(wr_id);
          m_axi_awaddr_o  <= addr;
          m_axi_awlen_o   <= 8'(burst - 1);
          b_buffer[wr_id].push_back(wr_line.buffer);
          pending_b[wr_line.buffer]++;
          wr_id        = (wr_id + 1) % WriteIds;
          wr_burst_end = wr_beat + burst;
          wr_in_data   = 1'b1;
          wr_aw_done   = 1'b0;
        end
      end

      // W beats follow their AW
      if (wr_in_data && wr_aw_done && wr_beat < wr_burst_end &&
          !(m_axi_wvalid_o && !m_axi_wready_i)) begin
        m_axi_wvalid_o <= 1'b1;
        m_axi_wdata_o  <= (wr_line == null) ? ProbeData : pack_beat(wr_line, wr_beat);
        m_axi_wstrb_o  <= '1;
        m_axi_wlast_o  <= (wr_beat + 1 == wr_burst_end);
      end

      // Listing of fully written clean frames
      for (int b = 0; b < NumBuffers; b++) begin
        if (closed[b] && !listed[b] && pending_b[b] == 0 && lines_written[b] == height &&
            !bad_write[b]) begin
          listed[b] = 1'b1;
          lines_written[b] = 0;
        end
      end

      // Show the fetched frame and fetch the newest at a frame boundary
      if (frame_end_toggle != end_seen_q) begin
        end_seen_q = frame_end_toggle;
        count(FRC_EV_OUT_FRAME);
        if (!fetch_active && display_ok[(shown+1)%2]) begin
          shown++;
          shown_valid = 1'b1;
        end
        desc_seq    <= desc_seq + 1;
        desc_frames <= shown_valid ? display_frame[shown%2] : '1;
        if (!fetch_active && newest_listed() >= 0) begin
          fetch_target                = (shown + 1) % 2;
          reading_buffer              = newest_listed();
          display_frame[fetch_target] = frame_of_buffer[reading_buffer];
          display_ok[fetch_target]    = 1'b1;
          fetch_active                = 1'b1;
          fetch_line                  = 0;
          fetch_lines_done            = 0;
        end
      end
      if (fetch_active && fetch_line < height && !m_axi_arvalid_o &&
          probe_state == LB_PROBE_DONE && id_line[fetch_line%ReadIds] < 0) begin
        m_axi_arvalid_o <= 1'b1;
        m_axi_arid_o    <= 6'(fetch_line % ReadIds);
        m_axi_araddr_o  <= line_addr(reading_buffer, fetch_line);
        m_axi_arlen_o   <= 8'(line_beats() - 1);
        id_line[fetch_line%ReadIds] = fetch_line;
        id_beat[fetch_line%ReadIds] = 0;
        fetch_line++;
      end
    end
  end

  // ==========================================================================
  // Output raster
  // ==========================================================================
  // Raster values are taken at each frame start while enabled, so the
  // timing carries on through a core reset.
  int unsigned rs_h_total;
  int unsigned rs_h_active;
  int unsigned rs_h_sync_start;
  int unsigned rs_h_sync_end;
  int unsigned rs_v_total;
  int unsigned rs_v_active;
  int unsigned rs_v_sync_start;
  int unsigned rs_v_sync_end;
  bit          rs_hsync_high;
  bit          rs_vsync_high;

  function automatic void latch_raster();
    rs_h_total      = h_total;
    rs_h_active     = h_active;
    rs_h_sync_start = h_sync_start;
    rs_h_sync_end   = h_sync_end;
    rs_v_total      = v_total;
    rs_v_active     = v_active;
    rs_v_sync_start = v_sync_start;
    rs_v_sync_end   = v_sync_end;
    rs_hsync_high   = hsync_high;
    rs_vsync_high   = vsync_high;
  endfunction

  int unsigned out_x;
  int unsigned out_line;
  int unsigned out_frame;
  int unsigned out_v_total;
  bit          out_running;

  always @(posedge clk_out_i or negedge rst_out_ni) begin
    if (!rst_out_ni) begin
      vid_de_o    <= 1'b0;
      vid_hsync_o <= 1'b0;
      vid_vsync_o <= 1'b0;
      vid_data_o  <= '0;
      out_running = 1'b0;
    end else begin
      automatic int unsigned groups;
      automatic int unsigned x_start;
      automatic int unsigned x_end;
      automatic bit de;
      if (!out_running && enable && h_total != 0) begin
        latch_raster();
        out_running = 1'b1;
        out_x       = 0;
        out_line    = rs_v_active;
        out_v_total = rs_v_total;
        out_frame   = 0;
      end
      groups  = rs_h_active / GroupPixels;
      x_start = rs_h_sync_start / GroupPixels;
      x_end   = rs_h_sync_end / GroupPixels;
      if (out_running) begin
        de = out_line < rs_v_active && out_x < groups;
        vid_de_o <= de;
        vid_hsync_o <= ((out_x >= x_start && out_x < x_end) ~^ rs_hsync_high);
        vid_vsync_o <= ((out_line >= rs_v_sync_start && out_line < rs_v_sync_end) ~^ rs_vsync_high);
        if (glitch_frame != 0 && out_frame == glitch_frame && out_line == 3 && out_x == 2)
          vid_hsync_o <= rs_hsync_high;
        vid_data_o <= de && rst_core_ni ? display[shown%2][out_line*groups+out_x] : '0;

        // Advance, with the frame boundary at the end of the last active line
        out_x++;
        if (out_x == rs_h_total / GroupPixels) begin
          out_x = 0;
          out_line++;
          if (out_line == rs_v_active) frame_end_toggle = !frame_end_toggle;
          if (out_line == out_v_total) begin
            out_line = 0;
            out_frame++;
            if (enable && rst_core_ni) latch_raster();
            out_v_total = vtrim ? rs_v_total + (out_frame % 2) : rs_v_total;
          end
        end
      end
    end
  end

endmodule
