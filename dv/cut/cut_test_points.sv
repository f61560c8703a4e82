module cut_test_points
  import cut_pkg::*;
  import cut_tp_pkg::*;
#(
    parameter int unsigned UNIT  = 0,
    parameter int unsigned WIDTH = 1
) (
    input  logic [TP_COUNT-1:0] tp_en,
    input  logic [   WIDTH-1:0] state_q,
    output logic [   WIDTH-1:0] state_seen,
    input  logic [   WIDTH-1:0] state_d,
    output logic [   WIDTH-1:0] state_next,
    output logic [TP_COUNT-1:0] tp_obs
);

  // The points sit on the functional side of the flops only, so the scan path
  // keeps the real state whatever dom_tp_en holds.
  always_comb begin
    state_seen = state_q;
    state_next = state_d;
    for (int k = 0; k < TP_COUNT; k++) begin
      if (CONTROL_UNIT[k] == UNIT) begin
        if (CONTROL_ON_D[k]) begin
          if (CONTROL_VALUE[k]) state_next[CONTROL_BIT[k]%WIDTH] = state_d[CONTROL_BIT[k]%WIDTH] | tp_en[k];
          else state_next[CONTROL_BIT[k]%WIDTH] = state_d[CONTROL_BIT[k]%WIDTH] & ~tp_en[k];
        end else begin
          if (CONTROL_VALUE[k]) state_seen[CONTROL_BIT[k]%WIDTH] = state_q[CONTROL_BIT[k]%WIDTH] | tp_en[k];
          else state_seen[CONTROL_BIT[k]%WIDTH] = state_q[CONTROL_BIT[k]%WIDTH] & ~tp_en[k];
        end
      end
    end
  end

  always_comb begin
    tp_obs = '0;
    for (int k = 0; k < TP_COUNT; k++) begin
      if (OBSERVE_UNIT[k] == UNIT) begin
        tp_obs[k] = OBSERVE_ON_D[k] ? state_next[OBSERVE_BIT[k]%WIDTH] : state_seen[OBSERVE_BIT[k]%WIDTH];
      end
    end
  end

endmodule
