// ============================================================================
// frc_memport_arb.sv : QoS priority arbiter, round robin on ties
// ============================================================================

`include "frc_assert.svh"

module frc_memport_arb #(
    parameter int unsigned NumClients = 3,
    parameter int unsigned QosBits    = 4
) (
    input  logic                               clk_i,
    // Assertions sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                               enable_i,
    input  logic [NumClients-1:0]              req_i,
    input  logic [NumClients-1:0][QosBits-1:0] qos_i,
    output logic [NumClients-1:0]              grant_o
);

  localparam int unsigned IndexBits = NumClients > 1 ? $clog2(NumClients) : 1;

  typedef logic [IndexBits-1:0] index_t;

  // ==========================================================================
  // Highest requested QoS
  // ==========================================================================
  logic [   QosBits-1:0] top_qos;
  logic [NumClients-1:0] tied;

  always_comb begin
    top_qos = '0;
    for (int unsigned i = 0; i < NumClients; i++) begin
      if (req_i[i] && qos_i[i] > top_qos) begin
        top_qos = qos_i[i];
      end
    end
    for (int unsigned i = 0; i < NumClients; i++) begin
      tied[i] = req_i[i] && (qos_i[i] == top_qos);
    end
  end

  // ==========================================================================
  // Round robin among the tied clients
  // ==========================================================================
  // The search starts just after the client granted last.
  index_t               last_q;
  index_t               winner;
  logic   [IndexBits:0] probe;

  always_comb begin
    winner  = last_q;
    grant_o = '0;
    for (int unsigned step = NumClients; step >= 1; step--) begin
      probe = {1'b0, last_q} + (IndexBits + 1)'(step);
      if (probe >= (IndexBits + 1)'(NumClients)) begin
        probe = probe - (IndexBits + 1)'(NumClients);
      end
      if (tied[probe[IndexBits-1:0]]) begin
        winner = probe[IndexBits-1:0];
      end
    end
    if (enable_i && tied != '0) begin
      grant_o[winner] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= index_t'(NumClients - 1);
    end else if (grant_o != '0) begin
      last_q <= winner;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `FRC_ASSERT(GrantOneHot, $onehot0(grant_o))
  `FRC_ASSERT(GrantRequested, (grant_o & ~req_i) == '0)
  `FRC_ASSERT(GrantWhenAsked, (enable_i && req_i != '0) == (grant_o != '0))
  `FRC_ASSERT(LastInRange, 32'(last_q) < NumClients)

endmodule
