// ita_sch_sp_group: strict-priority group of one port's queue stage.
//
// Function: among the queues of the group that hold a packet (i_elig), selects the one with
// the highest index (queue N-1 has the highest priority, as traffic class 7 is the highest).
// o_vld is high when any queue is eligible.
// Latency: combinational; the queue stage registers the result.
// Handshakes: none.
module ita_sch_sp_group #(
    parameter int unsigned N  = 8,
    parameter int unsigned IW = (N > 1) ? $clog2(N) : 1
) (
    input  logic [ N-1:0] i_elig,  // queues of the group holding a packet
    output logic          o_vld,   // some queue is eligible
    output logic [IW-1:0] o_idx,   // highest eligible queue
    output logic [ N-1:0] o_sel    // the same, one-hot
);

  if (N < 1) begin : g_param_error
    $error("ita_sch_sp_group: N must be at least 1");
  end

  always_comb begin
    o_idx = '0;
    o_sel = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (i_elig[i]) begin
        o_idx = IW'(i);
      end
    end
    if (i_elig != '0) begin
      o_sel[o_idx] = 1'b1;
    end
  end

  assign o_vld = (i_elig != '0);

endmodule : ita_sch_sp_group
