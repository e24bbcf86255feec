// ita_credit_cnt: credit counter between a sender and a receiver.
//
// Function: starts at MAX credits after reset; i_take consumes one (the sender used a slot),
// i_give returns one (the receiver freed a slot); both may happen in one cycle. o_avail is
// high while at least one credit is held.
// Handshakes: i_take only while o_avail (asserted); the count never exceeds MAX (asserted).
// Latency: o_count and o_avail change on the edge after the take or give.
module ita_credit_cnt #(
    parameter int unsigned MAX = 8,
    parameter int unsigned CW  = $clog2(MAX + 1)
) (
    // Clock and reset
    input  logic          i_clk,
    input  logic          i_rst_n,
    // Credit used by the sender, credit returned by the receiver
    input  logic          i_take,
    input  logic          i_give,
    // Credits held
    output logic          o_avail,
    output logic [CW-1:0] o_count
);

  if (MAX < 1 || CW < $clog2(MAX + 1)) begin : g_param_error
    $error("ita_credit_cnt: MAX must be at least 1 and CW at least $clog2(MAX + 1)");
  end

  logic [CW-1:0] count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= CW'(MAX);
    end else if (i_take && !i_give) begin
      count_r <= count_r - 1'b1;
    end else if (i_give && !i_take) begin
      count_r <= count_r + 1'b1;
    end
  end

  assign o_count = count_r;
  assign o_avail = (count_r != '0);

  a_no_take_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_avail)
  else $error("ita_credit_cnt: credit taken with none left");

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_give && !i_take |-> (count_r < CW'(MAX)))
  else $error("ita_credit_cnt: credit returned above the maximum");

endmodule : ita_credit_cnt
