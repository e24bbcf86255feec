// ita_ped_edit: stage boundary of the packet editor, a pass-through register in this release.
//
// Function: takes the stage record of each word read from BM (port, frame marks, descriptor)
// with its data and hands both on unchanged. The editor stages (MAC rewrite, VLAN push, pop
// and rewrite, MPLS push, pop and swap, TTL and hop-limit decrement, incremental IPv4
// checksum) and the realigning shifter take the place of this register; they keep its input
// and output: one record per cycle in, one out, in order, fixed latency.
// Latency: 1 cycle.
// Handshakes: none (the read path has no back-pressure: credits were taken at the read).
module ita_ped_edit
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_ped_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // Word read from BM
    input  ped_word_t                  i_w,
    input  logic      [CFG.CORE_W-1:0] i_data,
    // Word to the dispatcher
    output ped_word_t                  o_w,
    output logic      [CFG.CORE_W-1:0] o_data
);

  logic                       vld_r;
  ped_word_t                  w_r;
  logic      [CFG.CORE_W-1:0] data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vld_r <= 1'b0;
    end else begin
      vld_r <= i_w.vld;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_w.vld) begin
      w_r    <= i_w;
      data_r <= i_data;
    end
  end

  always_comb begin
    o_w     = w_r;
    o_w.vld = vld_r;
  end
  assign o_data = data_r;

  a_vld_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> (o_w.vld == $past(
      i_w.vld
  )))
  else $error("ita_ped_edit: record lost or duplicated");

endmodule : ita_ped_edit
