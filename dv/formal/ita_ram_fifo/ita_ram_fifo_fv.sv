// ita_ram_fifo_fv: formal wrapper of the RAM FIFO ita_ram_fifo (free lists, RAM queues).
//
// Function: instantiates ita_ram_fifo (either head) with free pushes, data and pops that
// keep the cell's handshake rules (assumptions: a pop only with o_head_vld, a push only
// below D entries or with a pop, no push during the fill sweep). The wrapper counts the
// pushes (the sweep's included: with FILL, each cycle before o_init_done pushes the next
// value 0, 1, ...) and the pops; the solver marks any one push (i_mark), whose data and
// position are kept.
// Properties (each one clocked 'assert property' of a single expression, read by the proof
// and run as concurrent SVA by the Verilator bench dv/tb/common_fv, beside the restated
// properties of ita_fv_sva_ram_fifo):
//   p_count   o_count equals the pushes minus the pops of the previous cycles
//   p_bound   o_count never exceeds D
//   p_head    o_head_vld is high exactly while o_count is not zero (HEAD_RAM = 0), only
//             then (HEAD_RAM = 1: the head is the RAM's read register, a cycle later)
//   p_data    the marked entry, when it is the oldest held, is at the head with its data
//             (ordering: any position leaves with its data, none lost or duplicated)
//   p_fill    o_init_done rises exactly D cycles after reset with FILL, at once without
module ita_ram_fifo_fv #(
    parameter int unsigned W        = 3,
    parameter int unsigned D        = 4,
    parameter bit          FILL     = 1'b0,
    parameter bit          HEAD_RAM = 1'b0,
    parameter int unsigned AW       = $clog2(D)
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         i_push,
    input logic [W-1:0] i_push_data,
    input logic         i_pop,
    input logic         i_mark
);

  localparam int unsigned CW = AW + 2;  // position counters, modulo 2**CW

`ifdef FORMAL
  // The proof starts in reset; from then on reset may come at any time.
  logic fv_first_r = 1'b1;
  always_ff @(posedge i_clk) fv_first_r <= 1'b0;
  a_start_in_reset :
  assume property (@(posedge i_clk) !fv_first_r || !i_rst_n);
`endif

  logic         head_vld;
  logic [W-1:0] head;
  logic [ AW:0] count;
  logic         init_done;

  ita_ram_fifo #(
      .W   (W),
      .D   (D),
      .FILL(FILL),
      .HEAD_RAM(HEAD_RAM),
      .AW  (AW)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (i_push),
      .i_push_data(i_push_data),
      .o_head_vld (head_vld),
      .o_head     (head),
      .i_pop      (i_pop),
      .o_count    (count),
      .o_init_done(init_done)
  );

  // Handshake rules of the cell
  a_pop_rule :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !i_pop || head_vld);
  a_push_rule :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !i_push || i_pop || (32'(count) < D));
  a_fill_rule :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !i_push || init_done);

  // Pushes as the environment sees them: the fill sweep's values, then the user's.
  logic          push;
  logic [ W-1:0] push_data;
  logic [  AW:0] fill_r;  // values pushed by the sweep so far
  logic [  AW:0] occ_r;
  logic [CW-1:0] pushes_r;
  logic [CW-1:0] pops_r;
  logic          mark_r;
  logic          mark_out_r;
  logic [CW-1:0] mark_pos_r;
  logic [ W-1:0] mark_data_r;
  logic          filling;

  assign filling   = FILL && (32'(fill_r) < D);
  assign push      = filling || i_push;
  assign push_data = filling ? W'(fill_r) : i_push_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r     <= '0;
      occ_r      <= '0;
      pushes_r   <= '0;
      pops_r     <= '0;
      mark_r     <= 1'b0;
      mark_out_r <= 1'b0;
    end else begin
      if (filling) fill_r <= fill_r + 1'b1;
      occ_r    <= occ_r + (AW + 1)'(push) - (AW + 1)'(i_pop);
      pushes_r <= pushes_r + CW'(push);
      pops_r   <= pops_r + CW'(i_pop);
      if (push && i_mark && !mark_r) begin
        mark_r      <= 1'b1;
        mark_pos_r  <= pushes_r;
        mark_data_r <= push_data;
      end
      if (i_pop && mark_r && (pops_r == mark_pos_r)) mark_out_r <= 1'b1;
    end
  end

  p_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count == occ_r);

  p_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count) <= D);

  p_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      HEAD_RAM ? (!head_vld || (count != '0)) : (head_vld == (count != '0)));

  p_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(mark_r && !mark_out_r && (pops_r == mark_pos_r) && head_vld) || (head == mark_data_r));

  p_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_done == !filling);

  // Reachability (cover task): a full FIFO, the marked entry popped.
  c_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count) == D);
  c_mark_out :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) mark_out_r && (count == '0));

endmodule : ita_ram_fifo_fv
