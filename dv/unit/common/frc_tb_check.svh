// ============================================================================
// frc_tb_check.svh : pass and fail counting for unit testbenches
// ============================================================================

`ifndef FRC_TB_CHECK_SVH
`define FRC_TB_CHECK_SVH

// Each testbench module declares int passes and int fails. A failure prints
// the module path and the message, and the top sums both counts.
`define TB_CHECK(COND, MSG) \
  begin \
    if (COND) begin \
      passes++; \
    end else begin \
      fails++; \
      $display("%0t %m FAIL: %s", $time, MSG); \
    end \
  end

`endif
