// ita_mcr_expand: candidate issue and copy building pipeline of the multicast replicator.
//
// Function: for the frame at the head of the frame FIFO, issues its candidates one per cycle,
// in order: the replication-list entries rep_base .. rep_base + rep_len - 1 (ACT_GROUP) or the
// unicast copy (ACT_FORWARD), then the mirror copy, then the copy to the CPU port, as the
// descriptor's flags ask; the frame is popped with its last candidate, and the next frame's
// first candidate follows in the next cycle. Stages:
//   C0: candidate issue, list RAM read (a 12-bit address register counting up from rep_base);
//   C1: the list entry, exclusion (ingress port with excl_src, or a port that does not exist),
//       the copy's queue-manager packet (mcast = 1, VLAN operation from egress_vlan_op);
//   C2: the request register o_copy.
// An excluded candidate makes no request, except the frame's last, which becomes a request
// with none = 1 (empty = 1 when no candidate of the frame was a request), so that every
// frame ends with exactly one request marked last.
// Hazards: a table read may take the list RAM in any cycle C0 does not read it; C1 keeps the
// entry it read in a register after the read cycle, so a later read does not disturb it.
// Latency: frame at the FIFO head to its first request in o_copy 2 cycles.
// Handshakes: every stage advances when C2 is empty or o_copy is taken (i_copy_rdy); C0 issues
// nothing while i_stall (a claiming table read) is high.
module ita_mcr_expand
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_mcr_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    // Frame FIFO head
    input  logic                                      i_frm_vld,
    input  mc_frame_t                                 i_frm,
    output logic                                      o_frm_pop,
    // List RAM read port
    output logic                                      o_list_re,
    output logic         [idx_w(CFG.REP_ENTRIES)-1:0] o_list_raddr,
    input  mcr_entry_t                                i_list_rdata,
    input  logic                                      i_stall,
    // Copy requests to the buffer manager's enqueue stage
    output mc_copy_req_t                              o_copy,
    input  logic                                      i_copy_rdy,
    // Status
    output logic                                      o_busy
);

  localparam int unsigned RIW = idx_w(CFG.REP_ENTRIES);
  localparam logic [PORT_W-1:0] CPU = PORT_W'(cpu_port(CFG));

  if (!cfg_check(CFG) || (RIW > REP_W)) begin : g_cfg_error
    $error("ita_mcr_expand: configuration not supported");
  end

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  logic                   en;
  // C0
  logic                   first_r;  // the head frame has issued no candidate yet
  mcr_kind_e              kind_r;
  logic         [REP_W:0] rem_r;  // list entries left, the current one included
  logic         [RIW-1:0] addr_r;
  mcr_kind_e              kind;
  logic         [REP_W:0] rem;
  logic         [RIW-1:0] addr;
  mcr_kind_e              after_main;
  mcr_kind_e              nkind;
  logic                   last;
  logic                   issue;
  // C1
  logic                   c1_vld_r;
  mcr_kind_e              c1_kind_r;
  logic                   c1_last_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // The frame's valid bit is the FIFO's (i_frm_vld), not read from the stored frame.
  mc_frame_t              c1_frm_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   ent_fresh_r;
  mcr_entry_t             ent_hold_r;
  mcr_entry_t             ent;
  logic                   excl;
  logic                   any_r;  // a candidate of the frame in C1 made a request
  vid_t                   tag_vid;  // the outer ingress tag's own VID
  mc_copy_req_t           req;
  // C2
  mc_copy_req_t           c2_r;

  assign en = !c2_r.vld || i_copy_rdy;

  // ---------------------------------------------------------------------------------------
  // C0: candidate issue
  // ---------------------------------------------------------------------------------------
  always_comb begin
    if (i_frm.desc.mirror) begin
      after_main = CK_MIR;
    end else if (i_frm.desc.copy_cpu) begin
      after_main = CK_CPU;
    end else begin
      after_main = CK_DONE;
    end
  end

  always_comb begin
    kind = kind_r;
    rem  = rem_r;
    addr = addr_r;
    if (first_r) begin
      kind = (i_frm.desc.action == ACT_GROUP) ? CK_LIST : CK_UNI;
      rem  = i_frm.desc.rep_len;
      addr = RIW'(i_frm.desc.rep_base);
    end
  end

  always_comb begin
    case (kind)
      CK_LIST: nkind = (rem > (REP_W + 1)'(1)) ? CK_LIST : after_main;
      CK_UNI:  nkind = after_main;
      CK_MIR:  nkind = i_frm.desc.copy_cpu ? CK_CPU : CK_DONE;
      default: nkind = CK_DONE;
    endcase
  end

  assign last         = (nkind == CK_DONE);
  assign issue        = i_frm_vld && en && !i_stall;
  assign o_frm_pop    = issue && last;
  assign o_list_re    = issue && (kind == CK_LIST);
  assign o_list_raddr = addr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_r <= 1'b1;
      kind_r  <= CK_DONE;
    end else if (issue) begin
      first_r <= last;
      kind_r  <= nkind;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      rem_r  <= rem - 1'b1;
      addr_r <= addr + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // C1: list entry, exclusion, the copy
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c1_vld_r    <= 1'b0;
      ent_fresh_r <= 1'b0;
      any_r       <= 1'b0;
    end else begin
      ent_fresh_r <= o_list_re;
      if (en) begin
        c1_vld_r <= issue;
        if (c1_vld_r) begin
          any_r <= c1_last_r ? 1'b0 : (any_r || !excl);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (en && issue) begin
      c1_kind_r <= kind;
      c1_last_r <= last;
      c1_frm_r  <= i_frm;
    end
    // The RAM output holds the entry only until the next read: keep it.
    if (ent_fresh_r) begin
      ent_hold_r <= i_list_rdata;
    end
  end

  assign ent = ent_fresh_r ? i_list_rdata : ent_hold_r;

  assign excl = (c1_kind_r == CK_LIST) && ((c1_frm_r.desc.excl_src &&
      (ent.port == c1_frm_r.desc.src_port)) || (32'(ent.port) > CFG.NPORTS));

  // The descriptor's vid is the ingress VLAN; a priority tag (VID 0) is marked apart, so that
  // a copy to a tagged port gets the tag rewritten to the ingress VID like a unicast frame.
  assign tag_vid = c1_frm_r.desc.prio_tag ? '0 : c1_frm_r.desc.vid;

  always_comb begin
    req                 = '0;
    req.vld             = c1_vld_r && (!excl || c1_last_r);
    req.last            = c1_last_r;
    req.none            = excl;
    req.empty           = excl && !any_r;
    req.pkt.head        = c1_frm_r.head;
    req.pkt.ncells      = c1_frm_r.ncells;
    req.pkt.len         = c1_frm_r.len;
    req.pkt.mcast       = 1'b1;
    req.pkt.present     = c1_frm_r.desc.present;
    req.pkt.off         = c1_frm_r.desc.off;
    req.pkt.src_port    = c1_frm_r.desc.src_port;
    req.pkt.drop_reason = DROP_NONE;
    req.pkt.trace       = c1_frm_r.desc.trace;
    req.pkt.trace_id    = c1_frm_r.desc.trace_id;
    req.pkt.ts_in       = c1_frm_r.desc.ts;
    req.pkt.ts_enq      = '0;
    req.pkt.trap_reason = TRAP_NONE;
    req.pkt.rw          = '0;
    case (c1_kind_r)
      CK_LIST: begin
        req.port = ent.port;
        req.queue = c1_frm_r.desc.dst_queue;
        req.pkt.rw = c1_frm_r.desc.rw;
        req.pkt.rw.vlan_op =
            egress_vlan_op(c1_frm_r.desc.present[HDR_VLAN0], tag_vid, ent.untagged);
        req.pkt.rw.vlan_vid = ent.vid;
        req.pkt.rw.routed = ent.routed;
        req.pkt.rw.nhop = ent.nhop;
        req.pkt.rw.trap_hdr = (ent.port == CPU);
      end
      CK_UNI: begin
        req.port = c1_frm_r.desc.dst_port;
        req.queue = c1_frm_r.desc.dst_queue;
        req.pkt.rw = c1_frm_r.desc.rw;
        // TRAP_COPY names the copy to the CPU port, not the unicast copy.
        req.pkt.trap_reason = (c1_frm_r.desc.trap_reason == TRAP_COPY) ? TRAP_NONE :
            c1_frm_r.desc.trap_reason;
      end
      CK_MIR: begin
        req.port            = c1_frm_r.desc.mir_port;
        req.queue           = c1_frm_r.desc.mir_queue;
        req.pkt.rw.trap_hdr = (c1_frm_r.desc.mir_port == CPU);
      end
      default: begin
        req.port            = CPU;
        req.queue           = c1_frm_r.desc.dst_queue;
        req.pkt.rw.trap_hdr = 1'b1;
        req.pkt.trap_reason = c1_frm_r.desc.trap_reason;
      end
    endcase
  end

  // ---------------------------------------------------------------------------------------
  // C2: request register
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c2_r.vld <= 1'b0;
    end else if (en) begin
      c2_r.vld <= req.vld;
    end
  end

  always_ff @(posedge i_clk) begin
    if (en && req.vld) begin
      c2_r.last  <= req.last;
      c2_r.none  <= req.none;
      c2_r.empty <= req.empty;
      c2_r.port  <= req.port;
      c2_r.queue <= req.queue;
      c2_r.pkt   <= req.pkt;
    end
  end

  assign o_copy = c2_r;
  assign o_busy = !first_r || c1_vld_r || c2_r.vld;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  a_frame_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_frm_vld |-> (i_frm.desc.action == ACT_GROUP) || ((i_frm.desc.action == ACT_FORWARD) &&
      (i_frm.desc.mirror || i_frm.desc.copy_cpu)))
  else $error("ita_mcr_expand: frame of action %0d without copies", i_frm.desc.action);
  a_group_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_frm_vld && first_r && (i_frm.desc.action == ACT_GROUP) |-> (i_frm.desc.rep_len != '0))
  else $error("ita_mcr_expand: group frame with an empty replication list");
  a_kind_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_frm_vld |-> (kind != CK_DONE))
  else $error("ita_mcr_expand: candidate issue with no candidate left");
  a_req_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_copy.vld && !o_copy.none |-> (32'(o_copy.port) <= CFG.NPORTS) &&
      (32'(o_copy.queue) < CFG.NQUEUES) && o_copy.pkt.mcast)
  else $error("ita_mcr_expand: copy request out of range or without the multicast flag");
  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_copy.vld && !i_copy_rdy |=> o_copy.vld && $stable(
      o_copy
  ))
  else $error("ita_mcr_expand: copy request changed while not taken");
  a_empty_none :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_copy.vld && o_copy.empty |-> o_copy.none && o_copy.last)
  else $error("ita_mcr_expand: empty mark on a request that is not the frame's end");

endmodule : ita_mcr_expand
