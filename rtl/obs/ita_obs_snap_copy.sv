// ita_obs_snap_copy: copy-pending flags and background copy of one counter bank's snapshot.
//
// Function: i_snap_req sets the copy-pending flag of every entry (the snapshot cycle). The
// bank's first operation on a pending entry copies it (i_op_vld, i_op_idx: the flag is
// cleared in that cycle; o_pend tells the bank whether the entry is still pending). A
// background walk in order over the entries proposes a copy (o_cp_vld, o_cp_idx) of the next
// pending one; the bank issues it in a slot of its choice (i_cp_go). Entries not pending are
// passed over without a slot. o_busy: some entry is still pending.
// Latency: flags follow the operations in the next cycle; the walk moves one entry a cycle.
// Init: reset sets every flag and starts the walk, so that the bank's first operation on
// each entry (an event or the walk's copy) initializes it (the bank's init walk).
// Handshakes: i_cp_go only while o_cp_vld (asserted).
module ita_obs_snap_copy
  import ita_cfg_pkg::*;
  import ita_obs_pkg::*;
#(
    parameter  int unsigned DEPTH = 32,
    localparam int unsigned AW    = idx_w(DEPTH)
) (
    input  logic          i_clk,
    input  logic          i_rst_n,
    // Snapshot request (one cycle): every entry becomes pending
    input  logic          i_snap_req,
    // Operation issued by the bank this cycle, and the pending state of an entry
    input  logic          i_op_vld,
    input  logic [AW-1:0] i_op_idx,
    output logic          o_op_pend,   // i_op_idx is pending (the operation copies it)
    input  logic [AW-1:0] i_acc_idx,
    output logic          o_acc_pend,  // i_acc_idx is pending
    input  logic [AW-1:0] i_evt_idx,
    output logic          o_evt_pend,  // i_evt_idx is pending
    input  logic [AW-1:0] i_drn_idx,
    output logic          o_drn_pend,  // i_drn_idx is pending
    // Background copy proposal and its issue
    output logic          o_cp_vld,
    output logic [AW-1:0] o_cp_idx,
    input  logic          i_cp_go,
    // Some entry is still pending
    output logic          o_busy
);

  logic [DEPTH-1:0] pend_r;
  logic [DEPTH-1:0] pend_nxt;
  logic             walk_r;  // the walk is running
  logic [   AW-1:0] ptr_r;  // entry the walk looks at
  logic             adv;  // the walk moves to the next entry

  assign o_op_pend  = pend_r[i_op_idx];
  assign o_acc_pend = pend_r[i_acc_idx];
  assign o_evt_pend = pend_r[i_evt_idx];
  assign o_drn_pend = pend_r[i_drn_idx];
  assign o_busy     = |pend_r;

  // The walk proposes its entry only while it is pending, and never in the request cycle
  // (its flags are the previous snapshot's).
  assign o_cp_vld   = walk_r && pend_r[ptr_r] && !i_snap_req;
  assign o_cp_idx   = ptr_r;
  assign adv        = walk_r && !i_snap_req && (!pend_r[ptr_r] || i_cp_go);

  always_comb begin : p_pend
    pend_nxt = pend_r;
    if (i_op_vld) pend_nxt[i_op_idx] = 1'b0;
    if (i_snap_req) pend_nxt = '1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r <= '1;
      walk_r <= 1'b1;
      ptr_r  <= '0;
    end else begin
      pend_r <= pend_nxt;
      if (i_snap_req) begin
        walk_r <= 1'b1;
        ptr_r  <= '0;
      end else if (adv) begin
        if (32'(ptr_r) == DEPTH - 1) walk_r <= 1'b0;
        ptr_r <= ptr_r + AW'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  a_cp_go_vld :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cp_go |-> o_cp_vld)
  else $error("ita_obs_snap_copy: copy issued without a proposal");
  a_ptr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_r |-> (32'(ptr_r) < DEPTH))
  else $error("ita_obs_snap_copy: walk pointer out of range");
  // Every entry the walk has passed is copied, so nothing is pending once it has ended.
  a_idle_after_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !walk_r |-> (pend_r == '0))
  else $error("ita_obs_snap_copy: entry pending after the walk ended");

endmodule : ita_obs_snap_copy
