// ============================================================================
// frc_tb_apb_driver.sv : APB4 master and descriptor poller
// ============================================================================

module frc_tb_apb_driver
  import frc_reg_pkg::*;
  import frc_tb_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    output logic                   psel_o,
    output logic                   penable_o,
    output logic                   pwrite_o,
    output logic [RegAddrBits-1:0] paddr_o,
    output logic [           31:0] pwdata_o,
    output logic [            3:0] pstrb_o,
    output logic [            2:0] pprot_o,
    input  logic [           31:0] prdata_i,
    input  logic                   pready_i,
    input  logic                   pslverr_i
);

  import "DPI-C" function int frc_tb_reg_addr(input string name);

  // ==========================================================================
  // State
  // ==========================================================================
  int unsigned            max_wait = 2000;
  bit                     zero_wait = 1'b0;
  int unsigned            errors = 0;
  int unsigned            checks = 0;
  int unsigned            accesses = 0;
  int unsigned            aborts = 0;
  bit                     aborted = 1'b0;
  int unsigned            max_messages = 20;
  bit                     busy = 1'b0;
  bit                     after_reset = 1'b1;
  bit                     poll_aborted = 1'b0;
  longint unsigned        cycle_q = 0;

  // Descriptor poller
  bit                     poll_enable = 1'b0;
  int unsigned            poll_gap = 16;
  int                     desc_fd = 0;
  logic            [31:0] desc_seq = '0;
  logic            [31:0] desc_flags = '0;
  logic            [31:0] desc_frames = '0;
  logic            [63:0] desc_times          [7];
  bit                     desc_seen = 1'b0;
  int unsigned            desc_count = 0;
  event                   desc_changed;

  localparam realtime Skew = 1.0;
  localparam string DescPairs[7] = '{"S", "E", "T", "TA", "TB", "NUM", "DEN"};

  always @(posedge clk_i) cycle_q <= cycle_q + 1;

  // The first access after a reset may wait for the synchronized release.
  always @(negedge rst_ni) after_reset = 1'b1;

  initial begin
    psel_o    = 1'b0;
    penable_o = 1'b0;
    pwrite_o  = 1'b0;
    paddr_o   = '0;
    pwdata_o  = '0;
    pstrb_o   = '0;
    pprot_o   = '0;
  end

  function automatic void fail(string message);
    errors++;
    if (errors <= max_messages) $display("ERROR: apb: cycle %0d: %s", cycle_q, message);
  endfunction

  // Name of a register offset, for messages
  function automatic string name_of(logic [RegAddrBits-1:0] addr);
    frc_reg_e name;
    name = name.first();
    forever begin
      if (name == addr) return name.name();
      if (name == name.last()) break;
      name = name.next();
    end
    return $sformatf("register %h", addr);
  endfunction

  // Offset of a register by its name in the C header
  function automatic logic [RegAddrBits-1:0] addr_of(string name);
    int offset;
    offset = frc_tb_reg_addr(name);
    if (offset < 0) begin
      fail($sformatf("register %s is not in the header", name));
      return '1;
    end
    return RegAddrBits'(offset);
  endfunction

  // ==========================================================================
  // Transfers
  // ==========================================================================
  // The timed tasks live in a class, so the simulator compiles each one once
  // instead of expanding it at every call.
  class frc_tb_apb_master;

    task automatic acquire();
      while (busy) @(posedge clk_i);
      busy = 1'b1;
    endtask

    // One transfer, starting with its setup phase on the next edge. Outputs
    // change one skew after an edge with blocking assignments, because
    // the simulator can reorder nonblocking assignments made from suspended
    // tasks.
    task automatic transfer(bit write, logic [RegAddrBits-1:0] addr, logic [31:0] wdata,
                            logic [3:0] strb, logic [2:0] prot, output logic [31:0] rdata,
                            output bit slverr);
      int unsigned waited;
      #(Skew);
      psel_o    = 1'b1;
      penable_o = 1'b0;
      pwrite_o  = write;
      paddr_o   = addr;
      pwdata_o  = write ? wdata : 32'h0;
      pstrb_o   = write ? strb : 4'h0;
      pprot_o   = prot;
      @(posedge clk_i);
      #(Skew);
      penable_o = 1'b1;
      waited    = 0;
      do begin
        @(posedge clk_i);
        waited++;
      end while (!pready_i && waited < max_wait && rst_ni);
      aborted = !rst_ni;
      if (aborted) aborts++;
      else if (!pready_i) fail($sformatf("no PREADY within %0d cycles at %h", max_wait, addr));
      else if (zero_wait && waited != 1 && !after_reset)
        fail($sformatf("%0d wait states at %h", waited - 1, addr));
      // A transfer cut by the reset leaves the wait for the next one.
      if (!aborted) after_reset = 1'b0;
      rdata = prdata_i;
      slverr = pslverr_i && !aborted;
      #(Skew);
      psel_o    = 1'b0;
      penable_o = 1'b0;
      accesses++;
    endtask

    task automatic write(logic [RegAddrBits-1:0] addr, logic [31:0] data, bit expect_err = 1'b0,
                         logic [3:0] strb = 4'hF, logic [2:0] prot = 3'b000);
      logic [31:0] unused;
      bit          slverr;
      acquire();
      transfer(1'b1, addr, data, strb, prot, unused, slverr);
      busy = 1'b0;
      if (aborted) return;
      checks++;
      if (slverr != expect_err)
        fail($sformatf("write %h: PSLVERR %0d, expected %0d", addr, slverr, expect_err));
    endtask

    task automatic read(logic [RegAddrBits-1:0] addr, output logic [31:0] data,
                        input bit expect_err = 1'b0, input logic [2:0] prot = 3'b000);
      bit slverr;
      acquire();
      transfer(1'b0, addr, 32'h0, 4'h0, prot, data, slverr);
      busy = 1'b0;
      if (aborted) return;
      checks++;
      if (slverr != expect_err)
        fail($sformatf("read %h: PSLVERR %0d, expected %0d", addr, slverr, expect_err));
    endtask

    // Read and compare under a mask
    task automatic expect_reg(logic [RegAddrBits-1:0] addr, logic [31:0] expected,
                              logic [31:0] mask);
      logic [31:0] data;
      read(addr, data);
      if (aborted) return;
      checks++;
      if ((data & mask) != (expected & mask))
        fail($sformatf("%s reads %h, expected %h under mask %h", name_of(addr), data, expected, mask
             ));
    endtask

    // The descriptor is read between two reads of DESC_SEQ and kept only when
    // both agree, so a frame start in the middle cannot mix two frames.
    task automatic poll_once();
      logic            [31:0] seq;
      logic            [31:0] seq_after;
      logic            [31:0] flags;
      logic            [31:0] frames;
      logic            [31:0] low;
      logic            [31:0] high;
      logic            [63:0] times       [7];
      longint unsigned        first_cycle;
      realtime                first_time;
      acquire();
      poll_aborted = 1'b0;
      first_cycle  = cycle_q;
      first_time   = $realtime;
      poll_read(addr_of("DESC_SEQ"), seq);
      if (aborted || (desc_seen && seq == desc_seq)) begin
        busy = 1'b0;
        return;
      end
      poll_read(addr_of("DESC_FLAGS"), flags);
      poll_read(addr_of("DESC_FRAMES"), frames);
      for (int i = 0; i < 7; i++) begin
        poll_read(addr_of({"DESC_", DescPairs[i], "_LO"}), low);
        poll_read(addr_of({"DESC_", DescPairs[i], "_HI"}), high);
        times[i] = {high, low};
      end
      poll_read(addr_of("DESC_SEQ"), seq_after);
      busy = 1'b0;
      if (seq_after != seq || poll_aborted) return;
      desc_seq    = seq;
      desc_flags  = flags;
      desc_frames = frames;
      desc_times  = times;
      desc_seen   = 1'b1;
      desc_count++;
      if (desc_fd != 0)
        $fwrite(
            desc_fd,
            "%0.0f %0d %h %h %h %h %h %h %h %h %h %h\n",
            first_time,
            first_cycle,
            seq,
            flags,
            frames,
            times[0],
            times[1],
            times[2],
            times[3],
            times[4],
            times[5],
            times[6]
        );
      ->desc_changed;
    endtask

    // A reset in the middle of a snapshot skips the rest of it.
    task automatic poll_read(logic [RegAddrBits-1:0] addr, output logic [31:0] data);
      bit slverr;
      data = '0;
      if (poll_aborted) return;
      transfer(1'b0, addr, '0, '0, '0, data, slverr);
      if (aborted) poll_aborted = 1'b1;
    endtask

  endclass

  frc_tb_apb_master master = new();

  task automatic write(logic [RegAddrBits-1:0] addr, logic [31:0] data, bit expect_err = 1'b0,
                       logic [3:0] strb = 4'hF, logic [2:0] prot = 3'b000);
    master.write(addr, data, expect_err, strb, prot);
  endtask

  task automatic read(logic [RegAddrBits-1:0] addr, output logic [31:0] data,
                      input bit expect_err = 1'b0, input logic [2:0] prot = 3'b000);
    master.read(addr, data, expect_err, prot);
  endtask

  task automatic write_reg(string name, logic [31:0] data);
    master.write(addr_of(name), data);
  endtask

  task automatic read_reg(string name, output logic [31:0] data);
    master.read(addr_of(name), data);
  endtask

  task automatic expect_reg(string name, logic [31:0] expected, logic [31:0] mask = '1);
    master.expect_reg(addr_of(name), expected, mask);
  endtask

  // ==========================================================================
  // Descriptor poller
  // ==========================================================================
  function automatic void open_desc_log(string path);
    desc_fd = $fopen(path, "w");
    if (desc_fd == 0) fail($sformatf("cannot open %s", path));
    else $fwrite(desc_fd, "# read_ps core_cycle seq flags frames s e t ta tb num den\n");
  endfunction

  function automatic void close_desc_log();
    if (desc_fd != 0) $fclose(desc_fd);
    desc_fd = 0;
  endfunction

  initial begin
    forever begin
      @(posedge clk_i);
      if (poll_enable && rst_ni) begin
        master.poll_once();
        repeat (poll_gap) @(posedge clk_i);
      end
    end
  end

endmodule
