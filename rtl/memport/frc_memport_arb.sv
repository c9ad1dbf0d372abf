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
  // Round robin distance
  // ==========================================================================
  // A client's distance counts from the one just after the client granted
  // last, so the last winner is always furthest.
  index_t                               last_q;
  index_t [NumClients-1:0]              distance;
  logic   [NumClients-1:0][IndexBits:0] offset;

  always_comb begin
    for (int unsigned c = 0; c < NumClients; c++) begin
      offset[c] = (IndexBits + 1)'(c) + (IndexBits + 1)'(NumClients) - {1'b0, last_q} -
          (IndexBits + 1)'(1);
      if (offset[c] >= (IndexBits + 1)'(NumClients)) begin
        offset[c] = offset[c] - (IndexBits + 1)'(NumClients);
      end
      distance[c] = offset[c][IndexBits-1:0];
    end
  end

  // ==========================================================================
  // Precedence
  // ==========================================================================
  // beats[o][c] holds when client o goes before client c if both request.
  // It depends on the QoS values and last_q only, so the requests pass
  // through just one AND-OR level to the grant. Two distances are equal
  // only for a last_q out of range, and the client index then decides, so
  // the order stays strict and the grant one-hot from any state.
  logic [NumClients-1:0][NumClients-1:0] beats;
  logic [NumClients-1:0][NumClients-1:0] nearer;

  always_comb begin
    for (int unsigned o = 0; o < NumClients; o++) begin
      for (int unsigned c = 0; c < NumClients; c++) begin
        nearer[o][c] = distance[o] < distance[c] || (distance[o] == distance[c] && o < c);
        beats[o][c]  = (o != c) && (qos_i[o] > qos_i[c] || (qos_i[o] == qos_i[c] && nearer[o][c]));
      end
    end
  end

  // ==========================================================================
  // Grant
  // ==========================================================================
  logic   [NumClients-1:0] wins;
  index_t                  winner;

  always_comb begin
    for (int unsigned c = 0; c < NumClients; c++) begin
      wins[c] = req_i[c];
      for (int unsigned o = 0; o < NumClients; o++) begin
        if (req_i[o] && beats[o][c]) begin
          wins[c] = 1'b0;
        end
      end
    end
    grant_o = enable_i ? wins : '0;
  end

  always_comb begin
    winner = '0;
    for (int unsigned c = 0; c < NumClients; c++) begin
      if (wins[c]) begin
        winner = index_t'(c);
      end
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
