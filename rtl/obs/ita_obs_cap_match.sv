// ita_obs_cap_match: trigger compares of the capture buffer, parse side and join side.
//
// Function: P1 compares the parse-side fields of every parse result with every trigger word
// (masked compare, one match bit per word) and registers them with the port the frame acts
// as and the low bits of its ingress timestamp (o_p_*, valid in P2, into the frame ring of
// ita_obs_cap_store). At each join of the buffer manager the tap is registered (J0 to J1)
// with the join's drop reason; in J1 every word's decision-side fields are compared
// (o_j_dmatch).
// Latency: parse result to o_p_vld 1 cycle; join to o_j_vld 1 cycle.
// Handshakes: none; one parse result and one join per cycle.
module ita_obs_cap_match
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_obs_pkg::*;
#(
    parameter  cfg_t        CFG = CFG_EDGE,
    localparam int unsigned NT  = cap_trig_words(CFG)
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    // Trigger words (registers of ita_obs_cap)
    input  cap_trig_t     [          NT-1:0] i_trig,
    // Parse results (PRS to RSV)
    input  logic                             i_res_vld,
    // The trigger reads only some of the parsed fields, and only the join part of the tap.
    /* verilator lint_off UNUSEDSIGNAL */
    input  parse_result_t                    i_res,
    // Capture tap of the buffer manager (joins)
    input  cap_tap_t                         i_tap,
    /* verilator lint_on UNUSEDSIGNAL */
    // Parse-side match of a frame (P2)
    output logic                             o_p_vld,
    output logic          [          NT-1:0] o_p_match,
    output port_t                            o_p_port,
    output logic          [CAP_TS_CHK_W-1:0] o_p_ts,
    // Joined frame: its decision-side match per word and its fields (J1)
    output logic                             o_j_vld,
    output logic          [          NT-1:0] o_j_dmatch,
    output cap_join_t                        o_j
);

  if (!cfg_check(CFG) || NT > CAP_TRIG_MAX || NT < 1) begin : g_cfg_error
    $error("ita_obs_cap_match: trigger words out of range");
  end

  // Masked compare: every bit under the mask equal.
  function automatic logic fld_eq(logic [127:0] v, logic [127:0] m, logic [127:0] x);
    return ((v ^ x) & m) == '0;
  endfunction

  // -----------------------------------------------------------------------------------------
  // P1: parse-side compare
  // -----------------------------------------------------------------------------------------
  logic                     p1_vld_r;
  logic  [          NT-1:0] p1_match_r;
  port_t                    p1_port_r;
  logic  [CAP_TS_CHK_W-1:0] p1_ts_r;
  logic  [          NT-1:0] p1_match;

  always_comb begin : p_p1_match
    for (int unsigned w = 0; w < NT; w++) begin
      logic [7:0] eq;  // one bit per parse-side field
      cap_trig_t t;
      t           = i_trig[w];
      eq[0]       = fld_eq(128'(t.sm_val.ip_proto), 128'(t.sm_msk.ip_proto), 128'(i_res.ip_proto));
      eq[1]       = fld_eq(128'(t.sm_val.l4_sport), 128'(t.sm_msk.l4_sport), 128'(i_res.l4_sport));
      eq[2]       = fld_eq(128'(t.sm_val.l4_dport), 128'(t.sm_msk.l4_dport), 128'(i_res.l4_dport));
      eq[3]       = fld_eq(128'(t.sm_val.present), 128'(t.sm_msk.present), 128'(i_res.present));
      eq[4]       = fld_eq(128'(t.mac_val.da), 128'(t.mac_msk.da), 128'(i_res.mac_da));
      eq[5]       = fld_eq(128'(t.mac_val.sa), 128'(t.mac_msk.sa), 128'(i_res.mac_sa));
      eq[6]       = fld_eq(t.ips_val, t.ips_msk, i_res.ip_src);
      eq[7]       = fld_eq(t.ipd_val, t.ipd_msk, i_res.ip_dst);
      p1_match[w] = &eq;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_vld_r <= 1'b0;
    end else begin
      p1_vld_r <= i_res_vld;
    end
  end

  // The port the frame acts as, as the resolver puts it into the descriptor.
  always_ff @(posedge i_clk) begin
    if (i_res_vld) begin
      p1_match_r <= p1_match;
      p1_port_r  <= (i_res.meta.inj_mode == INJ_PIPELINE) ? i_res.meta.inj_port :
          i_res.meta.src_port;
      p1_ts_r <= i_res.meta.ts[CAP_TS_CHK_W-1:0];
    end
  end

  assign o_p_vld   = p1_vld_r;
  assign o_p_match = p1_match_r;
  assign o_p_port  = p1_port_r;
  assign o_p_ts    = p1_ts_r;

  // -----------------------------------------------------------------------------------------
  // J0 to J1: the join registered, with the join's drop reason (precedence of the buffer
  // manager's join: error mark, descriptor drop, exhaustion)
  // -----------------------------------------------------------------------------------------
  logic      j_vld_r;
  cap_join_t j_r;
  cap_join_t j_nxt;

  always_comb begin : p_join
    j_nxt.src_port = i_tap.desc.src_port;
    j_nxt.dst_port = i_tap.desc.dst_port;
    j_nxt.group    = i_tap.desc.group;
    j_nxt.action   = i_tap.desc.action;
    j_nxt.trap     = i_tap.desc.trap_reason;
    j_nxt.vid      = i_tap.desc.vid;
    j_nxt.len      = i_tap.desc.len;
    j_nxt.cnt_len  = i_tap.len;
    j_nxt.ts       = i_tap.desc.ts;
    j_nxt.trace_id = i_tap.desc.trace_id;
    j_nxt.trace    = i_tap.desc.trace;
    if (i_tap.err && i_tap.err_trunc) begin
      j_nxt.drop = DROP_OVERSIZE;
    end else if (i_tap.err) begin
      j_nxt.drop = DROP_MAC_ERROR;
    end else if (i_tap.desc.action == ACT_DROP) begin
      j_nxt.drop = i_tap.desc.drop_reason;
    end else if (i_tap.exhausted) begin
      j_nxt.drop = DROP_BUF_EXHAUSTED;
    end else begin
      j_nxt.drop = DROP_NONE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      j_vld_r <= 1'b0;
    end else begin
      j_vld_r <= i_tap.joined;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_tap.joined) begin
      j_r <= j_nxt;
    end
  end

  // -----------------------------------------------------------------------------------------
  // J1: decision-side compare, combined with the frame's parse-side match bits
  // -----------------------------------------------------------------------------------------
  // The join's decision fields in the small-field layout; the parse fields above stay zero.
  /* verilator lint_off UNUSEDSIGNAL */
  cap_small_t j_small;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin : p_j_small
    j_small          = '0;
    j_small.src_port = j_r.src_port;
    j_small.dst_port = j_r.dst_port;
    j_small.group    = j_r.group;
    j_small.action   = j_r.action;
    j_small.drop     = j_r.drop;
    j_small.trap     = j_r.trap;
    j_small.vid      = j_r.vid;
  end

  // The decision fields are the low bits of the small-field layout (src_port to vid), the
  // parse fields the bits above (ip_proto to present).
  localparam int unsigned DEC_W = PORT_W + PORT_W + GROUP_W + 2 + 6 + 4 + VID_W;

  if (DEC_W + 8 + 16 + 16 + NUM_HDR != CAP_SMALL_W) begin : g_layout_error
    $error("ita_obs_cap_match: decision fields are not the low bits of cap_small_t");
  end

  always_comb begin : p_j_dmatch
    for (int unsigned w = 0; w < NT; w++) begin
      o_j_dmatch[w] = fld_eq(
        128'(i_trig[w].sm_val[DEC_W-1:0]),
        128'(i_trig[w].sm_msk[DEC_W-1:0]),
        128'(j_small[DEC_W-1:0])
      );
    end
  end

  assign o_j_vld = j_vld_r;
  assign o_j     = j_r;

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
  a_join_action :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tap.joined |->
      (i_tap.desc.action inside {ACT_FORWARD, ACT_GROUP, ACT_DROP}))
  else $error("ita_obs_cap_match: joined descriptor with an action outside action_e");
  a_join_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tap.joined |-> !$isunknown(
      {i_tap.desc.src_port, i_tap.desc.ts, i_tap.len}
  ))
  else $error("ita_obs_cap_match: joined descriptor with unknown port, timestamp or length");

endmodule : ita_obs_cap_match
