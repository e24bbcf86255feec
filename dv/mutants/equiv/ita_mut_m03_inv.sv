// Invariant proof of the deliberate test bug m03 (dv/mutants/mutants.tsv). The fault removes
// the reset branch of a counter bank's last-write valid (last_vld_r of ita_obs_cnt_bank), so
// that after a reset it keeps any value until the first write of the pipeline's S3 sets it,
// as the RTL as written does; from that write on both hold 1 until the next reset. The
// last-write index and data have no reset in either, and the valid feeds only the S1 forward
// of the last write (fwd_last1), which picks the S1 base; the base is used only by an
// operation that does not add to zero (zb) and has no operation on its entry one or two
// ahead (fwd_y1, fwd_z1: S2 and S3 then take their forwards instead). So the mutated copy is
// equivalent to the RTL as written when, in every cycle after a reset in which the valid is
// still low, an operation in S1 that does not add to zero has an operation on its entry in S2
// or S3. This checker runs one bank of the RTL as written (u_gold) from a reset in the first
// cycle on, every input free but for the bank's handshake (an access issues only while the
// bank is ready, with its index below DEPTH), and o_ok is low in a cycle after the first
// where that property or one of the invariants below fails; the proof (m03.sby, k-induction)
// asserts o_ok for each bank of both configurations.
module ita_mut_m03_inv
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_obs_pkg::*;
#(
    parameter  bit          EDGE  = 1'b0,                       // the Edge-switch, else Lab-min
    parameter  int unsigned BANK  = 0,                          // obs_bank_e
    localparam cfg_t        CFG   = EDGE ? CFG_EDGE : CFG_LAB,
    localparam int unsigned DEPTH = bank_depth(CFG, BANK),
    localparam int unsigned AW    = idx_w(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  obs_evt_t          i_evt,
    input  logic              i_snap_req,
    input  logic              i_acc_pend,
    input  logic              i_acc_claim,
    input  logic     [AW-1:0] i_acc_idx,
    input  logic              i_acc_clr,
    input  logic              i_acc_snap,
    input  logic              i_acc_go,
    output logic              o_ok
);
  // The proof's only initial value: reset is forced in the first cycle, the check starts in
  // the second. Every other register starts from any value.
  logic          started_r = 1'b0;
  logic          rst_n;
  logic          ready;
  logic          acc_go;
  logic [AW-1:0] acc_idx;

  assign rst_n   = i_rst_n && started_r;
  assign acc_idx = (32'(i_acc_idx) < DEPTH) ? i_acc_idx : '0;
  assign acc_go  = i_acc_go && ready;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  ita_obs_cnt_bank #(
      .CFG       (CFG),
      .DEPTH     (DEPTH),
      .EVT_PKT_W (bank_pkt_w(BANK)),
      .EVT_BYTE_W(bank_byte_w(BANK)),
      .HAS_BYTES (bank_has_bytes(BANK))
  ) u_gold (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n),
      .o_init_done(),
      .i_evt      (i_evt),
      .i_snap_req (i_snap_req),
      .o_copy_busy(),
      .i_acc_pend (i_acc_pend),
      .i_acc_claim(i_acc_claim),
      .i_acc_idx  (acc_idx),
      .i_acc_clr  (i_acc_clr),
      .i_acc_snap (i_acc_snap),
      .o_acc_ready(ready),
      .i_acc_go   (acc_go),
      .o_acc_s3   (),
      .o_acc_ram  (),
      .o_acc_val  (),
      .o_acc_done ()
  );

  // Entries of the operations in S1, S2 and S3
  logic [DEPTH-1:0] in_pipe;

  always_comb begin
    in_pipe = '0;
    if (u_gold.s1_r.vld) in_pipe[u_gold.s1_r.idx] = 1'b1;
    if (u_gold.s2_r.vld) in_pipe[u_gold.s2_r.idx] = 1'b1;
    if (u_gold.s3_r.vld) in_pipe[u_gold.s3_r.idx] = 1'b1;
  end

  // While the last-write valid is low after a reset (no write yet): the bank is in init;
  // every entry not pending is the entry of an operation in S1 to S3 (only an operation
  // clears a pending flag, and one that has reached S3 has written); an operation in S1 that
  // does not add to zero found its entry not pending, so an operation on it is one or two
  // ahead (the property). Always: the pipeline's, the drain candidate's and the walk's
  // entries are below DEPTH.
  logic inv_init;
  logic inv_pend;
  logic inv_prop;
  logic inv_range;

  assign inv_init = u_gold.last_vld_r || u_gold.init_r;
  assign inv_pend = u_gold.last_vld_r || ((~u_gold.u_snap.pend_r & ~in_pipe) == '0);
  assign inv_prop = u_gold.last_vld_r || !u_gold.s1_r.vld || u_gold.s1_r.zb ||
      (u_gold.s2_r.vld && (u_gold.s2_r.idx == u_gold.s1_r.idx)) ||
      (u_gold.s3_r.vld && (u_gold.s3_r.idx == u_gold.s1_r.idx));
  assign inv_range = (!u_gold.s1_r.vld || (32'(u_gold.s1_r.idx) < DEPTH)) &&
      (!u_gold.s2_r.vld || (32'(u_gold.s2_r.idx) < DEPTH)) &&
      (!u_gold.s3_r.vld || (32'(u_gold.s3_r.idx) < DEPTH)) &&
      (!u_gold.drn_vld_r || (32'(u_gold.drn_idx_r) < DEPTH)) &&
      (!u_gold.u_snap.walk_r || (32'(u_gold.u_snap.ptr_r) < DEPTH));

  assign o_ok = !started_r || (inv_init && inv_pend && inv_prop && inv_range);
endmodule
