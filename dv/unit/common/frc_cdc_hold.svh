// ============================================================================
// frc_cdc_hold.svh : one-sided reset model and output hold
// ============================================================================

`ifndef FRC_CDC_HOLD_SVH
`define FRC_CDC_HOLD_SVH

// ============================================================================
// Reset model
// ============================================================================
// A half enters reset at once on its own reset, and on the third edge of its
// own clock after the other side's reset asserts. It is down from then until
// both resets are high again. Call SIDE_follows then SIDE_release last in
// the half's clock process, so the checks of an edge still see the state
// before it. DST_FLUSH runs when the destination's own reset falls.
`define TB_CDC_HALF(SIDE, OWN_RST_N, OTHER_RST_N) \
  function automatic bit SIDE``_follows(); \
    if (SIDE``_following && ++SIDE``_follow_edges == 3) begin \
      SIDE``_following = 1'b0; \
      SIDE``_down = 1'b1; \
      return 1'b1; \
    end \
    return 1'b0; \
  endfunction \
  function automatic void SIDE``_release(); \
    if (SIDE``_down && OWN_RST_N && OTHER_RST_N) begin \
      SIDE``_down = 1'b0; \
    end \
  endfunction

`define TB_CDC_RESET_MODEL(SRC_RST_N, DST_RST_N, DST_FLUSH) \
  bit src_down = 1'b1; \
  bit dst_down = 1'b1; \
  bit src_following = 1'b0; \
  bit dst_following = 1'b0; \
  int src_follow_edges = 0; \
  int dst_follow_edges = 0; \
  always @(negedge SRC_RST_N) begin \
    src_down = 1'b1; \
    dst_following = 1'b1; \
    dst_follow_edges = 0; \
  end \
  always @(negedge DST_RST_N) begin \
    dst_down = 1'b1; \
    src_following = 1'b1; \
    src_follow_edges = 0; \
    DST_FLUSH(); \
  end \
  `TB_CDC_HALF(src, SRC_RST_N, DST_RST_N) \
  `TB_CDC_HALF(dst, DST_RST_N, SRC_RST_N)

// ============================================================================
// Output hold
// ============================================================================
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

// Hold checks met on both sides
`define TB_CDC_HOLD_COVERED(SRC_NAME, DST_NAME) \
  `TB_CHECK(SRC_NAME``_checks > 10 && DST_NAME``_checks > 10, \
            $sformatf("only %0d and %0d resets of one side met the other half between edges", \
                      SRC_NAME``_checks, DST_NAME``_checks))

`endif
