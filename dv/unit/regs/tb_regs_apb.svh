// ============================================================================
// tb_regs_apb.svh : APB4 master tasks for the register testbenches
// ============================================================================
// Included inside a testbench module that declares clk, the APB signals and
// the counters passed and failed. Inputs change on the falling edge and
// outputs are sampled on the rising edge.

// ----------------------------------------------------------------------------
// Transfer monitor
// ----------------------------------------------------------------------------
logic               mon_done;
logic        [31:0] mon_rdata;
logic               mon_err;
int unsigned        mon_waits;
bit                 apb_abort = 1'b0;

always @(posedge clk) begin
  mon_done <= 1'b0;
  if (psel && penable) begin
    if (pready) begin
      mon_done  <= 1'b1;
      mon_rdata <= prdata;
      mon_err   <= pslverr;
    end else begin
      mon_waits <= mon_waits + 1;
    end
  end
end

// ----------------------------------------------------------------------------
// Checks
// ----------------------------------------------------------------------------
function automatic void check(bit ok, string what);
  if (ok) begin
    passed++;
  end else begin
    failed++;
    $display("FAIL %0t: %s", $time, what);
  end
endfunction

// ----------------------------------------------------------------------------
// Transfers
// ----------------------------------------------------------------------------
// Called at a falling edge, returns at the falling edge after completion.
task automatic apb_xfer(input bit write, input logic [11:0] addr, input logic [31:0] data,
                        input logic [3:0] strb, output logic [31:0] rdata, output bit err);
  psel    = 1'b1;
  penable = 1'b0;
  pwrite  = write;
  paddr   = addr;
  pwdata  = data;
  pstrb   = write ? strb : 4'h0;
  @(negedge clk);
  penable = 1'b1;
  do begin
    @(negedge clk);
  end while (!mon_done && !apb_abort);
  rdata   = mon_rdata;
  err     = mon_err;
  psel    = 1'b0;
  penable = 1'b0;
  pwrite  = 1'b0;
  paddr   = $urandom();
  pwdata  = $urandom();
  pstrb   = 4'h0;
endtask

task automatic apb_write(input logic [11:0] addr, input logic [31:0] data,
                         input logic [3:0] strb = 4'hF, output bit err);
  logic [31:0] unused;
  apb_xfer(1'b1, addr, data, strb, unused, err);
endtask

task automatic apb_read(input logic [11:0] addr, output logic [31:0] data, output bit err);
  apb_xfer(1'b0, addr, '0, 4'h0, data, err);
endtask

// Write that must complete without an error
task automatic wr(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb = 4'hF);
  bit err;
  apb_write(addr, data, strb, err);
  check(!err, $sformatf("write 0x%03h completes without PSLVERR", addr));
endtask

// Read that must complete without an error
task automatic rd(input logic [11:0] addr, output logic [31:0] data);
  bit err;
  apb_read(addr, data, err);
  check(!err, $sformatf("read 0x%03h completes without PSLVERR", addr));
endtask
