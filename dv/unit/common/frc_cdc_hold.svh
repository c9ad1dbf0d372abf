// ============================================================================
// frc_cdc_hold.svh : output hold across the other side's reset
// ============================================================================

`ifndef FRC_CDC_HOLD_SVH
`define FRC_CDC_HOLD_SVH

// OUTS are the outputs of the half clocked by CLK. Their value settled after
// the last edge is recorded, and a reset of the other side alone must leave it
// in place a moment after the reset edge and again just before the next edge
// of CLK. The testbench asserts such resets away from the edges of CLK.
`define TB_CDC_HOLD(NAME, CLK, OWN_RST_N, OTHER_RST_N, OUTS) \
  realtime NAME``_edge = 0.0; \
  realtime NAME``_period = 0.0; \
  logic [$bits(OUTS)-1:0] NAME``_seen = '0; \
  int NAME``_checks = 0; \
  always @(posedge CLK) begin \
    NAME``_period = $realtime - NAME``_edge; \
    NAME``_edge = $realtime; \
    #0.05; \
    NAME``_seen = OUTS; \
  end \
  always @(negedge OTHER_RST_N) begin \
    if (OWN_RST_N && NAME``_period > 0.0 && $realtime > NAME``_edge + 0.05) begin \
      #0.01; \
      `TB_CHECK(OUTS == NAME``_seen, $sformatf( \
                "%s %h changed to %h at the other side's reset", `"OUTS`", NAME``_seen, OUTS)) \
      #(NAME``_edge + NAME``_period - $realtime - 0.01); \
      `TB_CHECK(OUTS == NAME``_seen, $sformatf( \
                "%s %h changed to %h before the next edge", `"OUTS`", NAME``_seen, OUTS)) \
      NAME``_checks++; \
    end \
  end

`endif
