// ita_skid_buf_fv: formal wrapper of the skid buffer ita_skid_buf.
//
// Function: instantiates ita_skid_buf with free inputs. An occupancy count of the wrapper and
// a two-slot tracker (as for the synchronous FIFO: the solver marks any accepted item with
// i_mark, the tracker records it and the item after it and counts the items ahead of each)
// check the buffer. Properties (each one clocked 'assert property' of a single expression,
// read by the proof and run as concurrent SVA by the Verilator bench dv/tb/common_fv):
//   p_count      the buffer never holds more than two items
//   p_ready      o_ready is high exactly while fewer than two are held (a consumer that is
//                always ready never stalls the producer)
//   p_valid      o_valid is high exactly while an item is held (one cycle from in to out)
//   p_hold       an offered item that was not taken is offered again with the same data
//   p_first      the first tracked item, when at the head, is offered with its data
//   p_second     the second tracked item, when at the head, is offered with its data
//   p_behind     while both are held, the second is exactly one item behind the first
// No assumptions: every input sequence is legal (an item offered while o_ready is low is
// simply not taken; the producer's duty to hold it is not needed by the cell).
module ita_skid_buf_fv #(
    parameter int unsigned W = 4
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         i_valid,
    input logic [W-1:0] i_data,
    input logic         i_ready,
    input logic         i_mark
);

`ifdef FORMAL
  // The proof starts in reset; from then on reset may come at any time.
  logic fv_first_r = 1'b1;
  always_ff @(posedge i_clk) fv_first_r <= 1'b0;
  a_start_in_reset :
  assume property (@(posedge i_clk) !fv_first_r || !i_rst_n);
`endif

  logic         ready;
  logic         valid;
  logic [W-1:0] data;

  ita_skid_buf #(
      .W(W)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .o_ready(ready),
      .i_data (i_data),
      .o_valid(valid),
      .i_ready(i_ready),
      .o_data (data)
  );

  logic in_take;
  logic out_take;

  assign in_take  = i_valid && ready;
  assign out_take = valid && i_ready;

  // Occupancy and the last cycle's output, as the environment sees them
  logic [  1:0] occ_r;
  logic         hold_r;  // the last cycle offered an item that was not taken
  logic [W-1:0] hold_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occ_r  <= '0;
      hold_r <= 1'b0;
    end else begin
      occ_r  <= occ_r + 2'(in_take) - 2'(out_take);
      hold_r <= valid && !i_ready;
    end
    hold_data_r <= data;
  end

  // Two-slot tracker
  logic         t1_in_r;
  logic         t1_done_r;
  logic [W-1:0] t1_data_r;
  logic [  1:0] t1_ahead_r;
  logic         t2_in_r;
  logic         t2_done_r;
  logic [W-1:0] t2_data_r;
  logic [  1:0] t2_ahead_r;
  logic         rec1;
  logic         rec2;

  assign rec1 = in_take && i_mark && !t1_done_r;
  assign rec2 = in_take && t1_done_r && !t2_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t1_in_r   <= 1'b0;
      t1_done_r <= 1'b0;
      t2_in_r   <= 1'b0;
      t2_done_r <= 1'b0;
    end else begin
      if (rec1) begin
        t1_in_r    <= 1'b1;
        t1_done_r  <= 1'b1;
        t1_data_r  <= i_data;
        t1_ahead_r <= occ_r - 2'(out_take);
      end else if (t1_in_r && out_take) begin
        if (t1_ahead_r == '0) t1_in_r <= 1'b0;
        else t1_ahead_r <= t1_ahead_r - 1'b1;
      end
      if (rec2) begin
        t2_in_r    <= 1'b1;
        t2_done_r  <= 1'b1;
        t2_data_r  <= i_data;
        t2_ahead_r <= occ_r - 2'(out_take);
      end else if (t2_in_r && out_take) begin
        if (t2_ahead_r == '0) t2_in_r <= 1'b0;
        else t2_ahead_r <= t2_ahead_r - 1'b1;
      end
    end
  end

  p_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) occ_r <= 2'd2);

  p_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ready == (occ_r < 2'd2));

  p_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid == (occ_r != '0));

  p_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !hold_r || (valid && (data == hold_data_r)));

  p_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(t1_in_r && (t1_ahead_r == '0)) || (valid && (data == t1_data_r)));

  p_second :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(t2_in_r && (t2_ahead_r == '0)) || (valid && (data == t2_data_r)));

  p_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(t1_in_r && t2_in_r) || (t2_ahead_r == t1_ahead_r + 1'b1));

  // Reachability (cover task of the proof script)
  c_two :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) occ_r == 2'd2);
  c_pass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) occ_r == 2'd1 && out_take && in_take);
  c_pair_out :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) t2_done_r && !t2_in_r);

endmodule : ita_skid_buf_fv
