// ita_prs_csum_acc: second step of the pipelined IPv4 header checksum.
//
// Function: adds the carry-save partial of this word (csum.ps, csum.pc) to the sum of the
// header's earlier words (zero in the header's first word), one 3:2 level and one carry-
// propagate add, and writes the running sum to csum.acc. The running sum is kept for the
// packet whose header continues in the next word. At most one packet per word has IPv4 header
// lanes (same-type collisions are split), so one accumulator suffices.
// Latency: combinational to o_rec; the running sum moves on i_adv.
// Handshakes: i_adv commits the word; i_hmask: the head packet is not taken in this pass.
module ita_prs_csum_acc
  import ita_cfg_pkg::*;
  import ita_prs_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE
) (
    input  logic     i_clk,
    // Pipeline record in and out
    input  prs_rec_t i_rec,
    output prs_rec_t o_rec,
    // Segment control
    input  logic     i_adv,
    input  logic     i_hmask
);

  logic [CS_W-1:0] acc_r;
  logic [CS_W-1:0] base;
  logic [CS_W-1:0] s3;
  logic [CS_W-1:0] c3;
  logic [CS_W-1:0] acc_new;
  logic            take;

  assign base = i_rec.csum.first ? '0 : acc_r;
  assign s3 = i_rec.csum.ps ^ i_rec.csum.pc ^ base;
  assign c3 = ((i_rec.csum.ps & i_rec.csum.pc) | (i_rec.csum.ps & base) |
               (i_rec.csum.pc & base)) << 1;
  // The header sum stays below 2**CS_W, so the truncated carry-save sum is exact.
  assign acc_new = s3 + c3;
  // Lanes of a head packet that waits for a second pass are summed in that pass.
  assign take = i_rec.vld & i_rec.csum.vld &
      (i_rec.csum.slot_h ? (i_rec.h.act & ~i_hmask) : i_rec.t.act);

  // Datapath: read only after a first word of the same header has been taken.
  always_ff @(posedge i_clk) begin
    if (i_adv && take) begin
      acc_r <= acc_new;
    end
  end

  always_comb begin
    o_rec = i_rec;
    o_rec.csum.acc = acc_new;
  end

  if (core_bytes(CFG) < 16) begin : g_param_error
    $error("ita_prs_csum_acc: core word too narrow");
  end

endmodule : ita_prs_csum_acc
