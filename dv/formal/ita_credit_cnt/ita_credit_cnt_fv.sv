// ita_credit_cnt_fv: formal wrapper of the credit counter ita_credit_cnt.
//
// Function: instantiates ita_credit_cnt with free take and give inputs under the input
// contract of its header, stated as assumptions on an independent model of the credits in
// flight (taken by the sender, not yet returned by the receiver):
//   a_take_avail  a credit is taken only while o_avail
//   a_give_owed   a credit is returned only while one is in flight
// Properties (each one clocked 'assert property' of a single expression, read by the proof
// and run as concurrent SVA by the Verilator bench dv/tb/common_fv):
//   p_conserve    o_count plus the credits in flight is always MAX (no loss, no creation)
//   p_range       o_count never exceeds MAX (no overflow; with p_conserve no underflow)
//   p_avail       o_avail is high exactly while o_count is not zero
//   p_step        o_count moves by at most one per cycle, in the direction of the net event
module ita_credit_cnt_fv #(
    parameter int unsigned MAX = 5,
    parameter int unsigned CW  = $clog2(MAX + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_take,
    input logic i_give
);

`ifdef FORMAL
  // The proof starts in reset; from then on reset may come at any time.
  logic fv_first_r = 1'b1;
  always_ff @(posedge i_clk) fv_first_r <= 1'b0;
  a_start_in_reset :
  assume property (@(posedge i_clk) !fv_first_r || !i_rst_n);
`endif

  logic          avail;
  logic [CW-1:0] count;

  ita_credit_cnt #(
      .MAX(MAX),
      .CW (CW)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_take (i_take),
      .i_give (i_give),
      .o_avail(avail),
      .o_count(count)
  );

  // Credits in flight, counted by the environment itself.
  logic [CW-1:0] owed_r;
  logic [CW-1:0] count_q;  // o_count of the previous cycle
  logic          take_q;
  logic          give_q;
  logic          past_r;  // the previous cycle was out of reset

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= '0;
      past_r <= 1'b0;
    end else begin
      owed_r <= owed_r + CW'(i_take) - CW'(i_give);
      past_r <= 1'b1;
    end
    count_q <= count;
    take_q  <= i_take;
    give_q  <= i_give;
  end

  a_take_avail :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !i_take || avail);

  a_give_owed :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !i_give || (owed_r != '0));

  p_conserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (32'(count) + 32'(owed_r)) == MAX);

  p_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count) <= MAX);

  p_avail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) avail == (count != '0));

  p_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !past_r || (count == (count_q - CW'(take_q) + CW'(give_q))));

  // Reachability (cover task of the proof script): all credits used, and a take and a give
  // in one cycle with none left in reserve.
  c_empty :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) count == '0);
  c_take_give_one :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_take && i_give && (count == CW'(1)));

endmodule : ita_credit_cnt_fv
