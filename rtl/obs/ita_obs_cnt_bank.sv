// ita_obs_cnt_bank: one bank of 64-bit packet and byte counters with its update pipeline.
//
// Function: DEPTH entries of obs_cnt_t in a one-read one-write RAM. Each event (one per
// cycle at most) adds one packet and its bytes to entry i_evt.idx; an access reads an entry
// and, with clear, writes it back as zero in the same pipeline pass (atomic against events).
// Pipeline: S0 read issue, S1 RAM data, forwarding of the last write and the increment
// (the event plus a deferred event of the entry), S2 low 32-bit halves, S3 high halves with
// the registered carry and write back; newer values of an entry still in S2 or S3 or written
// in the cycle of the read are forwarded, so back-to-back operations on one entry all count.
// Slots: an event takes the read port in its cycle. An access takes a cycle without an event,
// or, once i_acc_claim is high, a cycle whose event is deferred: its bytes go into a
// per-entry store and a flag marks the entry. The next operation on that entry (an event, an
// access or a drain in an idle cycle) takes the deferred event along; a cycle whose event
// finds its entry marked is never given to an access. No flag is set while an access waits,
// so a claim waits at most one cycle per marked entry. o_acc_ready says the access can issue;
// the controller issues it (i_acc_go) in all banks of the access in one cycle.
// Latency: access issue (i_acc_go) to o_acc_done: 4 cycles.
// Init: while i_sweep is high the bank writes zero at i_sweep_addr and issues nothing.
// Handshakes: i_acc_go only while o_acc_ready (asserted); o_acc_done is a one-cycle pulse;
// events are never refused (an event whose slot is claimed is deferred).
module ita_obs_cnt_bank
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_obs_pkg::*;
#(
    parameter  cfg_t        CFG   = CFG_EDGE,
    parameter  int unsigned DEPTH = 32,
    localparam int unsigned AW    = idx_w(DEPTH)
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // Init sweep: write zero at i_sweep_addr (entries at or above DEPTH are skipped)
    input  logic                     i_sweep,
    input  logic     [CNT_IDX_W-1:0] i_sweep_addr,
    // Counter events (index below DEPTH; asserted)
    input  cnt_evt_t                 i_evt,
    // Access: pending level, claim level, entry, clear, tag
    input  logic                     i_acc_pend,
    input  logic                     i_acc_claim,
    input  logic     [       AW-1:0] i_acc_idx,
    input  logic                     i_acc_clr,
    input  logic     [ TA_TAG_W-1:0] i_acc_tag,
    output logic                     o_acc_ready,   // the access can issue this cycle
    input  logic                     i_acc_go,      // issue it (only while ready)
    output logic                     o_acc_done,    // its value, before any clear (pulse)
    output logic     [ TA_TAG_W-1:0] o_acc_tag,
    output obs_cnt_t                 o_acc_data
);

  localparam int unsigned HW = CNT_HALF_W;
  localparam int unsigned INC_W = LEN_W + 1;  // increment: up to two events' bytes
  // Drain selection in two levels (groups of 8 entries) to keep its depth short.
  localparam int unsigned GRP_W = 8;
  localparam int unsigned NGRP = (DEPTH + GRP_W - 1) / GRP_W;

  if (DEPTH < 2 || DEPTH > (1 << CNT_IDX_W)) begin : g_param_error
    $error("ita_obs_cnt_bank: DEPTH must be 2 to 2**CNT_IDX_W (the event index range)");
  end
  if (!cfg_check(CFG)) begin : g_cfg_error
    $error("ita_obs_cnt_bank: configuration CFG fails cfg_check");
  end
  if (INC_W > HW) begin : g_inc_error
    $error("ita_obs_cnt_bank: the increment must fit one 32-bit half");
  end

  // One pipeline operation in S0 and S1: an event (add), an access (read, or read and
  // clear) or a drain (a deferred event alone); def: take the entry's deferred event along.
  typedef struct packed {
    logic                vld;
    logic                acc;    // access, not an event
    logic                clr;    // access: write back zero
    logic                def;    // add the entry's deferred event
    logic [TA_TAG_W-1:0] tag;    // access tag
    logic [AW-1:0]       idx;
    len_t                bytes;  // event: bytes to add
    logic                pkt;    // event: one packet to add
  } op_t;

  // The operation in S2: increments resolved
  typedef struct packed {
    logic                vld;
    logic                acc;
    logic                clr;
    logic [TA_TAG_W-1:0] tag;
    logic [AW-1:0]       idx;
    logic [INC_W-1:0]    inc_b;  // bytes to add
    logic [1:0]          inc_p;  // packets to add (0 to 2)
  } op2_t;

  // The operation in S3, where the increments have been added
  typedef struct packed {
    logic                vld;
    logic                acc;
    logic                clr;
    logic [TA_TAG_W-1:0] tag;
    logic [AW-1:0]       idx;
  } op3_t;

  // -----------------------------------------------------------------------------------------
  // S0: slot selection and read issue
  // -----------------------------------------------------------------------------------------
  op_t              evt_op;
  op_t              acc_op;
  op_t              drn_op;
  op_t              s0;
  logic             evt_ok;  // an event to count this cycle
  logic             evt_def;  // its entry has a deferred event: it takes it along
  logic             acc_go;  // the access issues this cycle
  logic             defer;  // the event of this cycle is deferred (its slot was claimed)
  logic             drn_go;  // a drain issues this cycle
  logic [DEPTH-1:0] def_r;  // entry has a deferred event
  logic [DEPTH-1:0] def_nxt;
  logic             drn_vld_r;  // drain candidate (one cycle old: checked against def_r)
  logic [   AW-1:0] drn_idx_r;

  assign evt_ok  = i_evt.vld && !i_sweep && (32'(i_evt.idx) < DEPTH);
  assign evt_def = evt_ok && def_r[AW'(i_evt.idx)];

  always_comb begin : p_ops
    evt_op       = '0;
    evt_op.vld   = evt_ok;
    evt_op.def   = evt_def;
    evt_op.idx   = AW'(i_evt.idx);
    evt_op.bytes = i_evt.bytes;
    evt_op.pkt   = 1'b1;
    acc_op       = '0;
    acc_op.vld   = 1'b1;
    acc_op.acc   = 1'b1;
    acc_op.clr   = i_acc_clr;
    acc_op.def   = def_r[i_acc_idx];
    acc_op.tag   = i_acc_tag;
    acc_op.idx   = i_acc_idx;
    drn_op       = '0;
    drn_op.vld   = 1'b1;
    drn_op.def   = 1'b1;
    drn_op.idx   = drn_idx_r;
  end

  // An access takes a cycle without an event, or claims one whose event can be deferred; a
  // cycle whose event takes a deferred one along is never claimed, so that at most one
  // deferred event per entry exists. A drain uses a cycle that nothing else wants.
  assign o_acc_ready = i_acc_pend && !i_sweep && !evt_def && (!evt_ok || i_acc_claim);
  assign acc_go      = i_acc_go;
  assign defer       = acc_go && evt_ok;
  assign drn_go      = !acc_go && !evt_ok && !i_sweep && drn_vld_r && def_r[drn_idx_r];

  always_comb begin : p_slot
    if (acc_go) begin
      s0 = acc_op;
    end else if (evt_ok) begin
      s0 = evt_op;
    end else if (drn_go) begin
      s0 = drn_op;
    end else begin
      s0 = '0;
    end
  end

  // Deferred-event flags: the operation issued takes its entry's flag; a deferral sets the
  // flag of the event's entry (clear then set: the deferred event is newer than the access).
  always_comb begin : p_def
    def_nxt = def_r;
    if (s0.vld && s0.def) def_nxt[s0.idx] = 1'b0;
    if (defer) def_nxt[AW'(i_evt.idx)] = 1'b1;
    if (i_sweep) def_nxt = '0;
  end

  // Drain candidate: the lowest flagged entry other than the current candidate, found in
  // groups of eight and registered; it is used only if still flagged.
  logic [NGRP*GRP_W-1:0] drn_req;
  logic [      NGRP-1:0] grp_any;
  logic [           2:0] grp_low     [NGRP];
  logic                  drn_vld_nxt;
  logic [        AW-1:0] drn_idx_nxt;

  always_comb begin : p_drn_req
    drn_req = '0;
    drn_req[DEPTH-1:0] = def_r;
    if (drn_vld_r) drn_req[drn_idx_r] = 1'b0;
  end

  always_comb begin : p_drn_grp
    for (int unsigned g = 0; g < NGRP; g++) begin
      grp_any[g] = |drn_req[g*GRP_W+:GRP_W];
      grp_low[g] = '0;
      for (int i = GRP_W - 1; i >= 0; i--) begin
        if (drn_req[g*GRP_W+i]) grp_low[g] = 3'(i);
      end
    end
  end

  always_comb begin : p_drn_sel
    drn_vld_nxt = |grp_any;
    drn_idx_nxt = '0;
    for (int g = NGRP - 1; g >= 0; g--) begin
      if (grp_any[g]) drn_idx_nxt = AW'(g * GRP_W + int'(grp_low[g]));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      def_r     <= '0;
      drn_vld_r <= 1'b0;
    end else begin
      def_r     <= def_nxt;
      drn_vld_r <= drn_vld_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (drn_vld_nxt) drn_idx_r <= drn_idx_nxt;
  end

  // -----------------------------------------------------------------------------------------
  // Pipeline registers
  // -----------------------------------------------------------------------------------------
  op_t                  s1_r;
  op2_t                 s2_r;
  op3_t                 s3_r;
  obs_cnt_t             rdata;  // RAM data of the S1 operation
  len_t                 def_rdata;  // deferred bytes of the S1 operation's entry
  obs_cnt_t             base1;  // S1: RAM data or the entry written last cycle
  logic                 fwd_last1;  // S1: the last write is this entry
  logic                 fwd_y1;  // S1: the operation now in S2 is this entry
  logic                 fwd_z1;  // S1: the operation now in S3 is this entry
  logic     [INC_W-1:0] inc_b1;  // S1: bytes to add
  logic     [      1:0] inc_p1;  // S1: packets to add
  obs_cnt_t             base2_r;
  logic                 fwd_y2_r;  // S2: the operation now in S3 is this entry
  logic                 fwd_z2_r;  // S2: the last write is this entry
  logic     [   HW-1:0] lo_base_p;
  logic     [   HW-1:0] lo_base_b;
  logic     [     HW:0] lo_sum_p;
  logic     [     HW:0] lo_sum_b;
  logic     [   HW-1:0] hi_base2_p;
  logic     [   HW-1:0] hi_base2_b;
  logic     [   HW-1:0] s3_lo_p_r;
  logic     [   HW-1:0] s3_lo_b_r;
  logic                 s3_cy_p_r;
  logic                 s3_cy_b_r;
  logic     [   HW-1:0] s3_hi_base_p_r;
  logic     [   HW-1:0] s3_hi_base_b_r;
  logic                 fwd_y3_r;  // S3: the last write is this entry
  logic     [   HW-1:0] s3_wlo_p;  // S3 low halves as written (zero for a clear)
  logic     [   HW-1:0] s3_wlo_b;
  logic     [   HW-1:0] hi_p;
  logic     [   HW-1:0] hi_b;
  obs_cnt_t             s3_val;  // S3: the entry after the operation, before a clear
  obs_cnt_t             s3_wdata;  // S3: the entry as written

  // Last write: index and data of the entry written in the previous cycle (or earlier; it
  // always equals the RAM's content for that index once written).
  logic                 last_vld_r;
  logic     [   AW-1:0] last_idx_r;
  obs_cnt_t             last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_r.vld <= 1'b0;
      s2_r.vld <= 1'b0;
      s3_r.vld <= 1'b0;
    end else begin
      s1_r.vld <= s0.vld;
      s2_r.vld <= s1_r.vld;
      s3_r.vld <= s2_r.vld;
    end
  end

  // Operation fields travel without reset, loaded with a valid operation and read only with
  // their stage's vld (the forwarding compares of S1 included).
  always_ff @(posedge i_clk) begin
    if (s0.vld) begin
      s1_r.acc   <= s0.acc;
      s1_r.clr   <= s0.clr;
      s1_r.def   <= s0.def;
      s1_r.tag   <= s0.tag;
      s1_r.idx   <= s0.idx;
      s1_r.bytes <= s0.bytes;
      s1_r.pkt   <= s0.pkt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_r.vld) begin
      s2_r.acc   <= s1_r.acc;
      s2_r.clr   <= s1_r.clr;
      s2_r.tag   <= s1_r.tag;
      s2_r.idx   <= s1_r.idx;
      s2_r.inc_b <= inc_b1;
      s2_r.inc_p <= inc_p1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_r.vld) begin
      s3_r.acc <= s2_r.acc;
      s3_r.clr <= s2_r.clr;
      s3_r.tag <= s2_r.tag;
      s3_r.idx <= s2_r.idx;
    end
  end

  // -----------------------------------------------------------------------------------------
  // RAMs: the counters, and the bytes of the deferred events
  // -----------------------------------------------------------------------------------------
  logic              ram_we;
  logic     [AW-1:0] ram_waddr;
  obs_cnt_t          ram_wdata;

  // The enables are gated by reset: in the first reset cycle the pipeline flops still hold
  // their power-up state, which must not reach the RAM as an access (out of range included).
  logic              ram_re;
  logic              def_re;
  logic              def_we;

  assign ram_re = s0.vld && i_rst_n;
  assign def_re = s0.vld && s0.def && i_rst_n;
  assign def_we = defer && i_rst_n;

  always_comb begin : p_ram_wr
    if (i_sweep) begin
      ram_we    = i_rst_n && (32'(i_sweep_addr) < DEPTH);
      ram_waddr = AW'(i_sweep_addr);
      ram_wdata = '0;
    end else begin
      ram_we    = i_rst_n && s3_r.vld;
      ram_waddr = s3_r.idx;
      ram_wdata = s3_wdata;
    end
  end

  ita_ram_1r1w #(
      .W($bits(obs_cnt_t)),
      .D(DEPTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_re   (ram_re),
      .i_raddr(s0.idx),
      .o_rdata(rdata),
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata)
  );

  // Deferred bytes: written when an event is deferred, read by the next operation on the
  // entry. That read is never in the cycle of the write to the same entry: a deferral needs
  // the entry unflagged, and the access issued with it then does not read the store.
  ita_ram_1r1w #(
      .W(LEN_W),
      .D(DEPTH)
  ) u_def_ram (
      .i_clk  (i_clk),
      .i_re   (def_re),
      .i_raddr(s0.idx),
      .o_rdata(def_rdata),
      .i_we   (def_we),
      .i_waddr(AW'(i_evt.idx)),
      .i_wdata(i_evt.bytes)
  );

  // -----------------------------------------------------------------------------------------
  // S1: RAM data, forwarding of the last write; match flags for S2 and S3; increments
  // -----------------------------------------------------------------------------------------
  assign fwd_last1 = last_vld_r && (last_idx_r == s1_r.idx);
  assign fwd_y1    = s2_r.vld && (s2_r.idx == s1_r.idx);
  assign fwd_z1    = s3_r.vld && (s3_r.idx == s1_r.idx);
  assign base1     = fwd_last1 ? last_r : rdata;
  assign inc_b1    = INC_W'(s1_r.bytes) + (s1_r.def ? INC_W'(def_rdata) : '0);
  assign inc_p1    = 2'(s1_r.pkt) + 2'(s1_r.def);

  always_ff @(posedge i_clk) begin
    if (s1_r.vld) begin
      base2_r  <= base1;
      fwd_y2_r <= fwd_y1;
      fwd_z2_r <= fwd_z1;
    end
  end

  // -----------------------------------------------------------------------------------------
  // S2: low halves. The operation one ahead (now in S3) has its low halves registered; the
  // one two ahead has just been written (last write).
  // -----------------------------------------------------------------------------------------
  always_comb begin : p_s2
    if (fwd_y2_r) begin
      lo_base_p = s3_wlo_p;
      lo_base_b = s3_wlo_b;
    end else if (fwd_z2_r) begin
      lo_base_p = last_r.pkts[HW-1:0];
      lo_base_b = last_r.bytes[HW-1:0];
    end else begin
      lo_base_p = base2_r.pkts[HW-1:0];
      lo_base_b = base2_r.bytes[HW-1:0];
    end
    hi_base2_p = fwd_z2_r ? last_r.pkts[CNT_W-1:HW] : base2_r.pkts[CNT_W-1:HW];
    hi_base2_b = fwd_z2_r ? last_r.bytes[CNT_W-1:HW] : base2_r.bytes[CNT_W-1:HW];
    lo_sum_p   = {1'b0, lo_base_p} + (HW + 1)'(s2_r.inc_p);
    lo_sum_b   = {1'b0, lo_base_b} + (HW + 1)'(s2_r.inc_b);
  end

  always_ff @(posedge i_clk) begin
    if (s2_r.vld) begin
      s3_lo_p_r      <= lo_sum_p[HW-1:0];
      s3_lo_b_r      <= lo_sum_b[HW-1:0];
      s3_cy_p_r      <= lo_sum_p[HW];
      s3_cy_b_r      <= lo_sum_b[HW];
      s3_hi_base_p_r <= hi_base2_p;
      s3_hi_base_b_r <= hi_base2_b;
      fwd_y3_r       <= fwd_y2_r;
    end
  end

  // -----------------------------------------------------------------------------------------
  // S3: high halves with the carry; the operation one ahead has just been written.
  // -----------------------------------------------------------------------------------------
  assign s3_wlo_p = s3_r.clr ? '0 : s3_lo_p_r;
  assign s3_wlo_b = s3_r.clr ? '0 : s3_lo_b_r;

  always_comb begin : p_s3
    hi_p         = (fwd_y3_r ? last_r.pkts[CNT_W-1:HW] : s3_hi_base_p_r) + HW'(s3_cy_p_r);
    hi_b         = (fwd_y3_r ? last_r.bytes[CNT_W-1:HW] : s3_hi_base_b_r) + HW'(s3_cy_b_r);
    s3_val.pkts  = {hi_p, s3_lo_p_r};
    s3_val.bytes = {hi_b, s3_lo_b_r};
    s3_wdata     = s3_r.clr ? '0 : s3_val;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_vld_r <= 1'b0;
    end else if (i_sweep) begin
      last_vld_r <= 1'b0;
    end else if (s3_r.vld) begin
      last_vld_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s3_r.vld) begin
      last_idx_r <= s3_r.idx;
      last_r     <= s3_wdata;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Access result
  // -----------------------------------------------------------------------------------------
  logic                    done_r;
  logic                    done_nxt;
  logic     [TA_TAG_W-1:0] done_tag_r;
  obs_cnt_t                done_data_r;

  assign done_nxt = s3_r.vld && s3_r.acc;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
    end else begin
      done_r <= done_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (done_nxt) begin
      done_tag_r  <= s3_r.tag;
      done_data_r <= s3_val;
    end
  end

  assign o_acc_done = done_r;
  assign o_acc_tag  = done_tag_r;
  assign o_acc_data = done_data_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  // Every event is issued in its cycle or deferred: none is lost.
  a_evt_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      evt_ok |-> (s0 == evt_op) || (defer && def_nxt[AW'(i_evt.idx)]))
  else $error("ita_obs_cnt_bank: event lost");
  // A deferral never overwrites a deferred event of the same entry.
  a_defer_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) defer |-> !def_r[AW'(i_evt.idx)])
  else $error("ita_obs_cnt_bank: deferred event overwritten");
  // Every operation on an entry with a deferred event takes it along, so the deferred event
  // is counted before anything later on that entry.
  a_def_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s0.vld && def_r[s0.idx] |-> s0.def)
  else $error("ita_obs_cnt_bank: operation passed a deferred event of its entry");
  // Only an access makes room for itself by deferring an event.
  a_defer_by_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) defer |-> acc_go && (s0 == acc_op))
  else $error("ita_obs_cnt_bank: event deferred without an access");
  a_evt_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_evt.vld |-> (32'(i_evt.idx) < DEPTH))
  else $error("ita_obs_cnt_bank: event index %0d out of range %0d", i_evt.idx, DEPTH);
  // The sweep runs before any unit accepts traffic, so no event arrives during it.
  a_no_evt_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sweep |-> !i_evt.vld)
  else $error("ita_obs_cnt_bank: event during the init sweep");
  a_no_op_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sweep |-> !(s1_r.vld || s2_r.vld || s3_r.vld || (def_r != '0)))
  else $error("ita_obs_cnt_bank: pipeline busy during the init sweep");
  a_acc_idx_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) acc_go |-> (32'(i_acc_idx) < DEPTH))
  else $error("ita_obs_cnt_bank: access index out of range");
  a_go_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_acc_go |-> o_acc_ready)
  else $error("ita_obs_cnt_bank: access issued while the bank is not ready");
  a_drn_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drn_vld_r |-> (32'(drn_idx_r) < DEPTH))
  else $error("ita_obs_cnt_bank: drain candidate out of range");

endmodule : ita_obs_cnt_bank
