// ita_rr_arb: round-robin arbiter over N requesters.
//
// Function: o_gnt is one-hot over the requesters in i_req, chosen combinationally, starting
// the search at the requester after the last one taken. The priority pointer moves past the
// granted requester only when i_take is high, so a grant that was not used keeps its turn.
// Latency: grant in the same cycle as the request; pointer update on the next edge.
// Handshakes: none; i_take says that the grant of this cycle was used.
module ita_rr_arb #(
    parameter int unsigned N  = 4,
    parameter int unsigned IW = (N > 1) ? $clog2(N) : 1
) (
    // Clock and reset
    input  logic          i_clk,
    input  logic          i_rst_n,
    // Requests, and whether this cycle's grant is used
    input  logic [ N-1:0] i_req,
    input  logic          i_take,
    // Grant: one-hot, index, any
    output logic [ N-1:0] o_gnt,
    output logic [IW-1:0] o_gnt_idx,
    output logic          o_gnt_vld
);

  if (N < 1) begin : g_param_error
    $error("ita_rr_arb: N must be at least 1");
  end

  // mask_r has ones above the last requester taken: those are searched first.
  logic [N-1:0] mask_r;
  logic [N-1:0] req_hi;
  logic [N-1:0] gnt_hi;
  logic [N-1:0] gnt_all;

  // Lowest set bit of a vector.
  function automatic logic [N-1:0] lowest(logic [N-1:0] v);
    return v & (~v + 1'b1);
  endfunction

  assign req_hi    = i_req & mask_r;
  assign gnt_hi    = lowest(req_hi);
  assign gnt_all   = lowest(i_req);
  assign o_gnt     = (req_hi != '0) ? gnt_hi : gnt_all;
  assign o_gnt_vld = (i_req != '0);

  always_comb begin
    o_gnt_idx = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (o_gnt[i]) begin
        o_gnt_idx = IW'(i);
      end
    end
  end

  // The new mask has ones strictly above the granted requester.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '1;
    end else if (i_take && o_gnt_vld) begin
      mask_r <= ~((o_gnt << 1) - 1'b1) & ~o_gnt;
    end
  end

  a_gnt_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_gnt))
  else $error("ita_rr_arb: grant not one-hot");

  a_gnt_in_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_gnt & ~i_req) == '0)
  else $error("ita_rr_arb: grant without request");

  a_gnt_when_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_req != '0) |-> (o_gnt != '0))
  else $error("ita_rr_arb: request without grant");

endmodule : ita_rr_arb
