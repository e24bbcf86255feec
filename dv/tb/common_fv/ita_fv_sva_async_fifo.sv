// ita_fv_sva_async_fifo: the properties of the dual-clock FIFO's formal wrapper
// (ita_async_fifo_fv, dv/formal) restated as concurrent SVA, each at the clock of the side
// it concerns, bound into the wrapper by the Verilator bench; order and data are checked with
// its own queues of the writes (speculative since the last commit, and committed).
//   s_occ_w, s_occ_r   entries held never exceed 2**AW + 1, at either side's edges
//   s_valid            o_rvalid only while an entry is held
//   s_wfree            o_wfree never shows more room than the RAM has
//   s_rlevel           o_rlevel never shows more entries than are committed
//   s_hold             an offered entry stays, with its data, until taken
//   s_order            the offered entry is the oldest committed and not yet read (queue)
module ita_fv_sva_async_fifo #(
    parameter int unsigned W   = 2,
    parameter int unsigned AW  = 2,
    parameter bit          PKT = 1'b0,
    parameter int unsigned CW  = AW + 2
) (
    input logic          i_wclk,
    input logic          i_rclk,
    input logic          i_rst_n,
    input logic          i_check,   // both sides live (the wrapper's)
    input logic          i_wr,      // the write, commit and rewind the FIFO takes
    input logic [ W-1:0] i_wdata,
    input logic          i_commit,
    input logic          i_rewind,
    input logic          i_pop,
    input logic          i_rd,      // the FIFO's i_rready
    input logic          i_rvalid,
    input logic [ W-1:0] i_rdata,
    input logic [  AW:0] i_wfree,
    input logic [  AW:0] i_rlevel,
    input logic [CW-1:0] i_occ,
    input logic [CW-1:0] i_spec
);
  localparam int unsigned DEPTH = 1 << AW;

  logic [W-1:0] spec_q  [$];
  logic [W-1:0] q       [$];
  logic         head_ok;

  always_ff @(posedge i_wclk) begin
    if (!i_rst_n) begin
      spec_q.delete();
      q.delete();
    end else if (!PKT) begin
      if (i_wr) q.push_back(i_wdata);
    end else if (i_rewind) begin
      spec_q.delete();
    end else begin
      if (i_wr) spec_q.push_back(i_wdata);
      if (i_commit) begin
        while (spec_q.size() != 0) q.push_back(spec_q.pop_front());
      end
    end
  end

  always_ff @(posedge i_rclk) begin
    if (i_rst_n && i_pop && q.size() != 0) void'(q.pop_front());
  end

  assign head_ok = (q.size() != 0) && (i_rdata == q[0]);

  s_occ_w :
  assert property (@(posedge i_wclk) disable iff (!i_rst_n) i_check |-> 32'(i_occ) <= DEPTH + 1);
  s_occ_r :
  assert property (@(posedge i_rclk) disable iff (!i_rst_n) i_check |-> 32'(i_occ) <= DEPTH + 1);
  s_valid :
  assert property (@(posedge i_rclk) disable iff (!i_rst_n) i_check && i_rvalid |-> i_occ != '0);
  s_wfree :
  assert property (@(posedge i_wclk) disable iff (!i_rst_n)
      i_check |-> 32'(i_wfree) + 32'(i_occ) + 32'(i_spec) <= DEPTH + 32'(i_rvalid));
  s_rlevel :
  assert property (@(posedge i_rclk) disable iff (!i_rst_n)
      i_check |-> i_rlevel <= (AW + 1)'(i_occ));
  s_hold :
  assert property (@(posedge i_rclk) disable iff (!i_rst_n)
      i_check && i_rvalid && !i_rd |=> i_rvalid && $stable(
      i_rdata
  ));
  s_order :
  assert property (@(posedge i_rclk) disable iff (!i_rst_n) i_check && i_rvalid |-> head_ok);
endmodule : ita_fv_sva_async_fifo
