// ita_ing_pf: row prefetch of one ingress source (core clock).
//
// Function: extends a packet FIFO's first-word-fall-through output by one register, so that
// the row reader sees the source's oldest row (o_vld0/o_data0) and the row after it
// (o_vld1/o_data1) and can take up to two rows of one source in a cycle: the last row of one
// frame and the first row of the next. The register holds the older row; it is filled from
// the FIFO output whenever it is empty (or emptied by a single pop) and the FIFO has a row.
// Rows in the register are not in the FIFO's level; o_held reports them.
// Source reset (i_src_rst): the register is emptied; the FIFO empties itself.
// Handshakes: i_pop = number of rows taken this cycle (0 to 2, at most the valid rows);
// FIFO side valid/ready (o_f_pop).
// Latency: none; a row that enters the FIFO output is visible at once.
module ita_ing_pf #(
    parameter int unsigned W = 512
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_src_rst,
    // Packet FIFO read side
    input  logic         i_f_vld,
    input  logic [W-1:0] i_f_data,
    output logic         o_f_pop,
    // Rows towards the row reader
    output logic         o_vld0,
    output logic [W-1:0] o_data0,
    output logic         o_vld1,
    output logic [W-1:0] o_data1,
    input  logic [  1:0] i_pop,
    // A row is held here (for the source's visible-row count)
    output logic         o_held
);

  if (W < 1) begin : g_param_error
    $error("ita_ing_pf: W must be at least 1");
  end

  logic         l_vld_r;
  logic [W-1:0] l_data_r;
  logic         l_load;
  logic         l_keep;

  // Oldest row first: the register, else the FIFO output.
  assign o_vld0 = l_vld_r | i_f_vld;
  assign o_data0 = l_vld_r ? l_data_r : i_f_data;
  assign o_vld1 = l_vld_r & i_f_vld;
  assign o_data1 = i_f_data;
  assign o_held = l_vld_r;

  // The register takes the FIFO's row when it is empty and nothing is taken, or when its
  // own row is the one taken; it stays full when nothing is taken.
  assign l_keep = l_vld_r & (i_pop == 2'd0);
  assign l_load  = i_f_vld & ~i_src_rst &
      ((~l_vld_r & (i_pop == 2'd0)) | (l_vld_r & (i_pop == 2'd1)));
  // The FIFO's row leaves when it is taken or moves into the register.
  assign o_f_pop = i_f_vld & (l_load | (~l_vld_r & (i_pop != 2'd0)) | (i_pop == 2'd2));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      l_vld_r <= 1'b0;
    end else begin
      l_vld_r <= (l_keep | l_load) & ~i_src_rst;
    end
  end

  always_ff @(posedge i_clk) begin
    if (l_load) begin
      l_data_r <= i_f_data;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_pop <= 2'd2) && ((i_pop == 2'd0) || o_vld0) && ((i_pop != 2'd2) || o_vld1))
  else $error("ita_ing_pf: more rows taken than held");

  a_rows_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      l_vld_r && !i_src_rst && i_pop == 2'd0 |=> l_vld_r && $stable(
      l_data_r
  ))
  else $error("ita_ing_pf: held row lost without a pop");

endmodule : ita_ing_pf
