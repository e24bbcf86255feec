// ita_obs_cnt_bank: one bank of 64-bit packet and byte counters with its update pipeline.
// Function: DEPTH entries of obs_cnt_t in a one-read one-write RAM. Each event (one per
// cycle at most, of EVT_PKT_W-bit packets and EVT_BYTE_W-bit bytes) adds to entry i_evt.idx;
// an access reads an entry and, with clear, writes it back as zero in the same pass. Pipeline:
// S0 read issue, S1 RAM data, forwarding of the last write, increments, S2 low 32-bit halves,
// S3 high halves and write back; newer values still in S2 or S3 are forwarded.
// Slots: an event takes the read port in its cycle; an access takes a cycle without an event
// or, once i_acc_claim is high, defers that cycle's event into a per-entry store; the next
// operation on the entry takes it along (or a drain in an idle cycle). An event on an entry
// whose deferred event is older than the last snapshot replaces it (that one is drained).
// Snapshot: i_snap_req marks every entry pending (ita_obs_snap_copy); the first operation on
// a pending entry writes its value as of the request cycle (its base, or its new value after
// an old deferred event) into the snapshot RAM in S3; a background copy fills idle cycles.
// A snapshot access returns that value, or for an entry no longer pending the snapshot RAM
// word read in S3. Result: o_acc_val in S3 (o_acc_s3), or with o_acc_ram the snapshot word on
// o_acc_val one cycle later (o_acc_done); the unit registers it. Init: reset makes every entry
// pending; until none is (o_init_done), the first operation on an entry adds to zero, not to
// the RAM word, and writes both RAMs; the walk's copies claim slots like an access: every
// event is counted, and init ends within 2 x DEPTH cycles. Latency: issue to S3 3 cycles.
// Handshakes: i_acc_go only while o_acc_ready (asserted); o_acc_s3, o_acc_done: pulses.
module ita_obs_cnt_bank
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_obs_pkg::*;
#(
    parameter  cfg_t        CFG        = CFG_EDGE,
    parameter  int unsigned DEPTH      = 32,
    parameter  int unsigned EVT_PKT_W  = 1,            // packets of one event
    parameter  int unsigned EVT_BYTE_W = LEN_W,        // bytes of one event
    parameter  bit          HAS_BYTES  = 1'b1,         // 0: the RAM keeps only the packet count
    localparam int unsigned AW         = idx_w(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    // Every entry initialized since reset
    output logic              o_init_done,
    // Counter events (index below DEPTH; asserted)
    input  obs_evt_t          i_evt,
    // Snapshot request (one cycle, the snapshot cycle) and copy state
    input  logic              i_snap_req,
    output logic              o_copy_busy,
    // Access: pending level, claim level, entry, clear, snapshot read
    input  logic              i_acc_pend,
    input  logic              i_acc_claim,
    input  logic     [AW-1:0] i_acc_idx,
    input  logic              i_acc_clr,
    input  logic              i_acc_snap,
    output logic              o_acc_ready,  // the access can issue this cycle
    input  logic              i_acc_go,     // issue it (only while ready)
    // Access result: in S3 its value before any clear (o_acc_val), unless o_acc_ram: then
    // the snapshot RAM word on o_acc_val in the next cycle (the o_acc_done cycle)
    output logic              o_acc_s3,
    output logic              o_acc_ram,
    output obs_cnt_t          o_acc_val,
    output logic              o_acc_done
);

  localparam int unsigned HW = CNT_HALF_W;
  localparam int unsigned INC_B_W = EVT_BYTE_W + 1;  // increment: up to two events' bytes
  localparam int unsigned INC_P_W = EVT_PKT_W + 1;
  // A deferred event in its store: the packets only where an event can carry more than one,
  // the bytes only where the bank counts bytes (else they are 1 and 0).
  localparam int unsigned DEF_PKT_W = (EVT_PKT_W > 1) ? EVT_PKT_W : 0;
  localparam int unsigned DEF_BYTE_W = HAS_BYTES ? EVT_BYTE_W : 0;
  localparam int unsigned DEF_W = DEF_PKT_W + DEF_BYTE_W;
  localparam int unsigned RAM_W = HAS_BYTES ? $bits(obs_cnt_t) : CNT_W;
  // Counter and snapshot RAM words (at least CNT_RAM_MIN_D; the words past DEPTH are never
  // addressed) and their address width.
  localparam int unsigned RAM_D = ram_min_depth(DEPTH);
  localparam int unsigned RAM_AW = idx_w(RAM_D);
  // Drain selection in two levels (groups of 8 entries) to keep its depth short.
  localparam int unsigned GRP_W = 8;
  localparam int unsigned NGRP = (DEPTH + GRP_W - 1) / GRP_W;

  if (DEPTH < 2 || DEPTH > (1 << OBS_IDX_W)) begin : g_param_error
    $error("ita_obs_cnt_bank: DEPTH must be 2 to 2**OBS_IDX_W (the event index range)");
  end
  if (!cfg_check(CFG)) begin : g_cfg_error
    $error("ita_obs_cnt_bank: configuration CFG fails cfg_check");
  end
  if (INC_B_W > HW || INC_P_W > HW || EVT_PKT_W > BULK_PKT_W || EVT_BYTE_W > BULK_BYTE_W) begin
    : g_inc_error
    $error("ita_obs_cnt_bank: event widths must fit the bulk event and one 32-bit half");
  end

  // One pipeline operation in S0 and S1: an event (add), an access (read, or read and
  // clear, or snapshot read), a drain (a deferred event alone) or a copy (nothing added).
  // def: take the entry's deferred event along; sdef: that event is older than the last
  // snapshot; snap: the entry is pending, write its snapshot value; zb: the entry is not yet
  // initialized, add to zero.
  typedef struct packed {
    logic                  vld;
    logic                  zb;
    logic                  acc;    // access, not an event
    logic                  clr;    // access: write back zero
    logic                  sr;     // access: snapshot read
    logic                  def;
    logic                  sdef;
    logic                  snap;
    logic [AW-1:0]         idx;
    logic [EVT_BYTE_W-1:0] bytes;  // event: bytes to add
    logic [EVT_PKT_W-1:0]  pkts;   // event: packets to add
  } op_t;

  // The operation in S2: increments resolved
  typedef struct packed {
    logic               vld;
    logic               acc;
    logic               clr;
    logic               sr;
    logic               snap;
    logic [AW-1:0]      idx;
    logic [INC_B_W-1:0] inc_b;  // bytes to add
    logic [INC_P_W-1:0] inc_p;  // packets to add
    logic               sdef;   // the snapshot value is the new value (else the base)
  } op2_t;

  // The operation in S3, where the increments have been added
  typedef struct packed {
    logic          vld;
    logic          acc;
    logic          clr;
    logic          sr;
    logic          snap;
    logic [AW-1:0] idx;
  } op3_t;

  // -----------------------------------------------------------------------------------------
  // S0: slot selection and read issue
  // -----------------------------------------------------------------------------------------
  op_t              evt_op;
  op_t              acc_op;
  op_t              drn_op;
  op_t              cp_op;
  op_t              s0;
  logic             evt_ok;  // an event to count this cycle
  logic             evt_def;  // its entry has a deferred event: it takes it along
  logic             acc_go;  // the access issues this cycle
  logic             defer;  // the event of this cycle is deferred (its slot was claimed)
  logic             redefer;  // ... or it replaces its entry's old deferred event
  logic             drn_go;  // a drain issues this cycle
  logic             iw_go;  // a copy of the init walk issues this cycle (it claims the slot)
  logic             cp_go;  // a copy (init walk or background) issues this cycle
  logic             init_r;  // some entry is not yet initialized since reset
  logic             cp_vld;
  logic [   AW-1:0] cp_idx;
  logic [DEPTH-1:0] def_r;  // entry has a deferred event
  logic [DEPTH-1:0] def_nxt;
  logic [DEPTH-1:0] sdef_r;  // ... and it is older than the last snapshot
  logic [DEPTH-1:0] sdef_nxt;
  logic             drn_vld_r;  // drain candidate (one cycle old: checked against def_r)
  logic [   AW-1:0] drn_idx_r;
  logic             evt_pend;  // copy-pending flags of the candidates
  logic             acc_pend;
  logic             drn_pend;
  logic             s0_pend;

  assign evt_ok  = i_evt.vld && (32'(i_evt.idx) < DEPTH);
  assign evt_def = evt_ok && def_r[AW'(i_evt.idx)];
  assign redefer = evt_ok && sdef_r[AW'(i_evt.idx)];

  // Until its first operation an entry's RAM words are unknown: during init an operation on a
  // pending entry adds to zero and writes both words (it writes the snapshot word, as every
  // operation on a pending entry does).
  always_comb begin : p_ops
    evt_op       = '0;
    evt_op.vld   = evt_ok;
    evt_op.def   = evt_def;
    evt_op.sdef  = sdef_r[AW'(i_evt.idx)];
    evt_op.snap  = evt_pend;
    evt_op.zb    = init_r && evt_pend;
    evt_op.idx   = AW'(i_evt.idx);
    evt_op.bytes = redefer ? '0 : EVT_BYTE_W'(i_evt.bytes);
    evt_op.pkts  = redefer ? '0 : EVT_PKT_W'(i_evt.pkts);
    acc_op       = '0;
    acc_op.vld   = 1'b1;
    acc_op.acc   = 1'b1;
    acc_op.clr   = i_acc_clr;
    acc_op.sr    = i_acc_snap;
    acc_op.def   = def_r[i_acc_idx];
    acc_op.sdef  = sdef_r[i_acc_idx];
    acc_op.snap  = acc_pend;
    acc_op.zb    = init_r && acc_pend;
    acc_op.idx   = i_acc_idx;
    drn_op       = '0;
    drn_op.vld   = 1'b1;
    drn_op.def   = 1'b1;
    drn_op.sdef  = sdef_r[drn_idx_r];
    drn_op.snap  = drn_pend;
    drn_op.zb    = init_r && drn_pend;
    drn_op.idx   = drn_idx_r;
    cp_op        = '0;
    cp_op.vld    = 1'b1;
    cp_op.def    = def_r[cp_idx];
    cp_op.sdef   = sdef_r[cp_idx];
    cp_op.snap   = 1'b1;
    cp_op.zb     = init_r;
    cp_op.idx    = cp_idx;
  end

  // An access takes a cycle without an event, or claims one whose event can be deferred; a
  // cycle whose event takes a deferred one along is never claimed, so that at most one
  // deferred event per entry exists. During init no access issues and the init walk claims
  // every cycle it can: it loses only cycles whose event takes a deferred event along, and
  // only the walk defers then, so it ends within 2 x DEPTH cycles whatever the event rate.
  // Otherwise a drain, then a copy, uses a cycle nothing else wants.
  assign o_acc_ready = i_acc_pend && !init_r && !evt_def && (!evt_ok || i_acc_claim);
  assign acc_go      = i_acc_go;
  assign iw_go       = init_r && cp_vld && !evt_def;
  assign defer       = (acc_go || iw_go) && evt_ok;
  assign drn_go      = !acc_go && !iw_go && !evt_ok && drn_vld_r && def_r[drn_idx_r];
  assign cp_go       = iw_go || (!init_r && !acc_go && !evt_ok && !drn_go && cp_vld);

  always_comb begin : p_slot
    if (acc_go) begin
      s0 = acc_op;
    end else if (iw_go) begin
      s0 = cp_op;
    end else if (evt_ok) begin
      s0 = evt_op;
    end else if (drn_go) begin
      s0 = drn_op;
    end else if (cp_go) begin
      s0 = cp_op;
    end else begin
      s0 = '0;
    end
  end

  // Deferred-event flags: the operation issued takes its entry's flag; a deferral sets the
  // flag of the event's entry (clear then set: the deferred event is newer than the access).
  // At a snapshot request every deferred event of that cycle is older than the snapshot.
  always_comb begin : p_def
    def_nxt  = def_r;
    sdef_nxt = sdef_r;
    if (s0.vld && s0.def) begin
      def_nxt[s0.idx]  = 1'b0;
      sdef_nxt[s0.idx] = 1'b0;
    end
    if (defer || redefer) def_nxt[AW'(i_evt.idx)] = 1'b1;
    if (i_snap_req) sdef_nxt = def_nxt;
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
      sdef_r    <= '0;
      drn_vld_r <= 1'b0;
    end else begin
      def_r     <= def_nxt;
      sdef_r    <= sdef_nxt;
      drn_vld_r <= drn_vld_nxt;
    end
  end

  // Init ends when no entry is pending any more (the unit requests no snapshot before).
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_r <= 1'b1;
    end else if (!o_copy_busy) begin
      init_r <= 1'b0;
    end
  end

  assign o_init_done = !init_r;

  always_ff @(posedge i_clk) begin
    if (drn_vld_nxt) drn_idx_r <= drn_idx_nxt;
  end

  // Copy-pending flags and the background copy
  ita_obs_snap_copy #(
      .DEPTH(DEPTH)
  ) u_snap (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_snap_req(i_snap_req),
      .i_op_vld  (s0.vld),
      .i_op_idx  (s0.idx),
      .o_op_pend (s0_pend),
      .i_acc_idx (i_acc_idx),
      .o_acc_pend(acc_pend),
      .i_evt_idx (AW'(i_evt.idx)),
      .o_evt_pend(evt_pend),
      .i_drn_idx (drn_idx_r),
      .o_drn_pend(drn_pend),
      .o_cp_vld  (cp_vld),
      .o_cp_idx  (cp_idx),
      .i_cp_go   (cp_go),
      .o_busy    (o_copy_busy)
  );

  // -----------------------------------------------------------------------------------------
  // Pipeline registers
  // -----------------------------------------------------------------------------------------
  op_t                       s1_r;
  op2_t                      s2_r;
  op3_t                      s3_r;
  obs_cnt_t                  rdata;  // RAM data of the S1 operation
  logic     [     RAM_W-1:0] ram_rdata;
  logic     [ EVT_PKT_W-1:0] def_pkts;
  logic     [EVT_BYTE_W-1:0] def_bytes;
  obs_cnt_t                  base1;  // S1: RAM data or the entry written last cycle
  logic                      fwd_last1;  // S1: the last write is this entry
  logic                      fwd_y1;  // S1: the operation now in S2 is this entry
  logic                      fwd_z1;  // S1: the operation now in S3 is this entry
  logic     [   INC_B_W-1:0] inc_b1;  // S1: bytes to add
  logic     [   INC_P_W-1:0] inc_p1;  // S1: packets to add
  obs_cnt_t                  base2_r;
  logic                      fwd_y2_r;  // S2: the operation now in S3 is this entry
  logic                      fwd_z2_r;  // S2: the last write is this entry
  logic     [        HW-1:0] lo_base_p;
  logic     [        HW-1:0] lo_base_b;
  logic     [          HW:0] lo_sum_p;
  logic     [          HW:0] lo_sum_b;
  logic     [        HW-1:0] hi_base2_p;
  logic     [        HW-1:0] hi_base2_b;
  logic     [        HW-1:0] s3_lo_p_r;
  logic     [        HW-1:0] s3_lo_b_r;
  logic                      s3_cy_p_r;
  logic                      s3_cy_b_r;
  logic     [        HW-1:0] s3_lob_p_r;  // S3: low halves of the base
  logic     [        HW-1:0] s3_lob_b_r;
  logic                      s3_sdef_r;  // S3: the snapshot value is the new value
  logic     [        HW-1:0] s3_hi_base_p_r;
  logic     [        HW-1:0] s3_hi_base_b_r;
  logic                      fwd_y3_r;  // S3: the last write is this entry
  logic     [        HW-1:0] s3_wlo_p;  // S3 low halves as written (zero for a clear)
  logic     [        HW-1:0] s3_wlo_b;
  logic     [        HW-1:0] hi_base3_p;
  logic     [        HW-1:0] hi_base3_b;
  obs_cnt_t                  s3_val;  // S3: the entry after the operation, before a clear
  obs_cnt_t                  s3_sval;  // S3: the entry's snapshot value
  obs_cnt_t                  s3_wdata;  // S3: the entry as written

  // Last write: index and data of the entry written in the previous cycle (or earlier; it
  // always equals the RAM's content for that index once written).
  logic                      last_vld_r;
  logic     [        AW-1:0] last_idx_r;
  obs_cnt_t                  last_r;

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
      s1_r.zb    <= s0.zb;
      s1_r.acc   <= s0.acc;
      s1_r.clr   <= s0.clr;
      s1_r.sr    <= s0.sr;
      s1_r.def   <= s0.def;
      s1_r.sdef  <= s0.sdef && s0.def;
      s1_r.snap  <= s0.snap;
      s1_r.idx   <= s0.idx;
      s1_r.bytes <= s0.bytes;
      s1_r.pkts  <= s0.pkts;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_r.vld) begin
      s2_r.acc   <= s1_r.acc;
      s2_r.clr   <= s1_r.clr;
      s2_r.sr    <= s1_r.sr;
      s2_r.snap  <= s1_r.snap;
      s2_r.idx   <= s1_r.idx;
      s2_r.inc_b <= inc_b1;
      s2_r.inc_p <= inc_p1;
      s2_r.sdef  <= s1_r.sdef;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_r.vld) begin
      s3_r.acc  <= s2_r.acc;
      s3_r.clr  <= s2_r.clr;
      s3_r.sr   <= s2_r.sr;
      s3_r.snap <= s2_r.snap;
      s3_r.idx  <= s2_r.idx;
    end
  end

  // -----------------------------------------------------------------------------------------
  // RAMs: the counters, the snapshot, and the deferred events
  // -----------------------------------------------------------------------------------------
  logic                 ram_we;
  logic     [   AW-1:0] ram_waddr;
  obs_cnt_t             ram_wdata;
  logic                 snp_we;
  logic     [   AW-1:0] snp_waddr;
  obs_cnt_t             snp_wdata;
  logic                 snp_re;
  logic     [RAM_W-1:0] snp_rdata;

  // The enables are gated by reset: in the first reset cycle the pipeline flops still hold
  // their power-up state, which must not reach the RAM as an access (out of range included).
  logic                 ram_re;

  assign ram_re = s0.vld && i_rst_n;
  assign snp_re = s3_r.vld && s3_r.sr && !s3_r.snap && i_rst_n;

  always_comb begin : p_ram_wr
    ram_we    = i_rst_n && s3_r.vld;
    ram_waddr = s3_r.idx;
    ram_wdata = s3_wdata;
    snp_we    = i_rst_n && s3_r.vld && s3_r.snap;
    snp_waddr = s3_r.idx;
    snp_wdata = s3_sval;
  end

  ita_ram_1r1w #(
      .W(RAM_W),
      .D(RAM_D)
  ) u_ram (
      .i_clk  (i_clk),
      .i_re   (ram_re),
      .i_raddr(RAM_AW'(s0.idx)),
      .o_rdata(ram_rdata),
      .i_we   (ram_we),
      .i_waddr(RAM_AW'(ram_waddr)),
      .i_wdata(ram_wdata[RAM_W-1:0])
  );

  assign rdata = obs_cnt_t'(ram_rdata);

  // Without bytes the upper half of the write data is zero and not stored.
  if (!HAS_BYTES) begin : g_no_bytes
    logic unused_hi;
    assign unused_hi = ^{ram_wdata.bytes, snp_wdata.bytes};
  end

  // Snapshot values: written by the first operation on each pending entry in its S3, read by
  // a snapshot access of an entry no longer pending in its own S3. An operation ahead of the
  // access wrote in an earlier cycle, and the access itself writes no snapshot, so the word
  // read is never one written in the cycle of the read: no forwarding.
  ita_ram_1r1w #(
      .W(RAM_W),
      .D(RAM_D)
  ) u_snp_ram (
      .i_clk  (i_clk),
      .i_re   (snp_re),
      .i_raddr(RAM_AW'(s3_r.idx)),
      .o_rdata(snp_rdata),
      .i_we   (snp_we),
      .i_waddr(RAM_AW'(snp_waddr)),
      .i_wdata(snp_wdata[RAM_W-1:0])
  );

  // Deferred events: written when an event is deferred, read by the next operation on the
  // entry. A claim's deferral needs the entry unflagged, and the access issued with it then
  // does not read the store; an event that replaces an old deferred event is written in the
  // cycle in which the drain of that cycle reads the old one from the same word, and the RAM
  // returns the old word (read before write). A bank whose events are single packets without
  // bytes stores nothing: a deferred event is then one packet.
  if (DEF_W > 0) begin : g_def_ram
    logic             def_re;
    logic             def_we;
    logic [DEF_W-1:0] def_wdata;
    logic [DEF_W-1:0] def_rdata;  // deferred event of the S1 operation's entry

    assign def_re = s0.vld && s0.def && i_rst_n;
    assign def_we = (defer || redefer) && i_rst_n;

    ita_ram_1r1w #(
        .W(DEF_W),
        .D(DEPTH)
    ) u_def_ram (
        .i_clk  (i_clk),
        .i_re   (def_re),
        .i_raddr(s0.idx),
        .o_rdata(def_rdata),
        .i_we   (def_we),
        .i_waddr(AW'(i_evt.idx)),
        .i_wdata(def_wdata)
    );

    // Store layout: {packets, bytes}, each part only where the bank keeps it.
    if (DEF_PKT_W > 0 && DEF_BYTE_W > 0) begin : g_pb
      assign def_wdata = {DEF_PKT_W'(i_evt.pkts), DEF_BYTE_W'(i_evt.bytes)};
      assign def_pkts  = def_rdata[DEF_W-1:DEF_BYTE_W];
      assign def_bytes = def_rdata[DEF_BYTE_W-1:0];
    end else if (DEF_BYTE_W > 0) begin : g_b
      assign def_wdata = DEF_BYTE_W'(i_evt.bytes);
      assign def_pkts  = EVT_PKT_W'(1);
      assign def_bytes = def_rdata;
    end else begin : g_p
      assign def_wdata = DEF_PKT_W'(i_evt.pkts);
      assign def_pkts  = def_rdata;
      assign def_bytes = '0;
    end
  end else begin : g_no_def_ram
    assign def_pkts  = EVT_PKT_W'(1);
    assign def_bytes = '0;
  end

  // -----------------------------------------------------------------------------------------
  // S1: RAM data, forwarding of the last write; match flags for S2 and S3; increments
  // -----------------------------------------------------------------------------------------
  assign fwd_last1 = last_vld_r && (last_idx_r == s1_r.idx);
  assign fwd_y1    = s2_r.vld && (s2_r.idx == s1_r.idx);
  assign fwd_z1    = s3_r.vld && (s3_r.idx == s1_r.idx);
  // An entry not yet initialized has no predecessor in flight (asserted): its base is zero.
  assign base1     = s1_r.zb ? '0 : (fwd_last1 ? last_r : rdata);
  assign inc_b1    = INC_B_W'(s1_r.bytes) + (s1_r.def ? INC_B_W'(def_bytes) : '0);
  assign inc_p1    = INC_P_W'(s1_r.pkts) + (s1_r.def ? INC_P_W'(def_pkts) : '0);

  always_ff @(posedge i_clk) begin
    if (s1_r.vld) begin
      base2_r  <= base1;
      fwd_y2_r <= fwd_y1;
      fwd_z2_r <= fwd_z1;
    end
  end

  // -----------------------------------------------------------------------------------------
  // S2: low halves of the new and the snapshot value, from one forwarded base. The operation
  // one ahead (now in S3) has its low halves registered; the one two ahead has just been
  // written (last write).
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
      s3_lob_p_r     <= lo_base_p;
      s3_lob_b_r     <= lo_base_b;
      s3_sdef_r      <= s2_r.sdef;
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
    hi_base3_p    = fwd_y3_r ? last_r.pkts[CNT_W-1:HW] : s3_hi_base_p_r;
    hi_base3_b    = fwd_y3_r ? last_r.bytes[CNT_W-1:HW] : s3_hi_base_b_r;
    s3_val.pkts   = {hi_base3_p + HW'(s3_cy_p_r), s3_lo_p_r};
    s3_val.bytes  = {hi_base3_b + HW'(s3_cy_b_r), s3_lo_b_r};
    // Snapshot value: an operation that counts an old deferred event adds nothing else (an
    // event on such an entry is deferred in its place), so its snapshot value is its new
    // value; any other operation's is its base.
    s3_sval.pkts  = s3_sdef_r ? s3_val.pkts : {hi_base3_p, s3_lob_p_r};
    s3_sval.bytes = s3_sdef_r ? s3_val.bytes : {hi_base3_b, s3_lob_b_r};
    s3_wdata      = s3_r.clr ? '0 : s3_val;
    if (!HAS_BYTES) begin
      s3_val.bytes   = '0;
      s3_sval.bytes  = '0;
      s3_wdata.bytes = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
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
  // Access result in S3: the live value, or for a snapshot read the value computed in this
  // pass (entry still pending) or the snapshot RAM word, which the RAM's read register holds
  // in the done cycle (o_acc_ram). The unit registers the result: one access is in progress
  // at a time, so one register serves every bank.
  // -----------------------------------------------------------------------------------------
  logic done_r;
  logic done_ram_r;  // the done cycle of a snapshot access served from the snapshot RAM

  assign o_acc_s3  = s3_r.vld && s3_r.acc;
  assign o_acc_ram = s3_r.sr && !s3_r.snap;
  assign o_acc_val = done_ram_r ? obs_cnt_t'(snp_rdata) : (s3_r.sr ? s3_sval : s3_val);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r     <= 1'b0;
      done_ram_r <= 1'b0;
    end else begin
      done_r     <= o_acc_s3;
      done_ram_r <= o_acc_s3 && o_acc_ram;
    end
  end

  assign o_acc_done = done_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  // Every event is issued in its cycle or deferred: none is lost.
  a_evt_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      evt_ok |-> ((s0 == evt_op) && !redefer) || ((defer || redefer) && def_nxt[AW'(i_evt.idx)]))
  else $error("ita_obs_cnt_bank: event lost");
  // An event replaces only an old deferred event of an entry still pending copy, and the
  // operation of its cycle is the drain of that deferred event on its entry.
  a_redefer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      redefer |-> evt_pend && (s0 == evt_op) && s0.def && (s0.pkts == '0) && (s0.bytes == '0))
  else $error("ita_obs_cnt_bank: old deferred event replaced outside a pending copy");
  // An operation that counts an old deferred event adds nothing else: its snapshot value is
  // its new value.
  a_sdef_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s0.vld && s0.def && s0.sdef |-> (s0.pkts == '0) && (s0.bytes == '0))
  else $error("ita_obs_cnt_bank: an old deferred event counted with an event");
  // A deferral never overwrites a deferred event of the same entry.
  a_defer_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) defer |-> !def_r[AW'(i_evt.idx)])
  else $error("ita_obs_cnt_bank: deferred event overwritten");
  // Every operation on an entry with a deferred event takes it along, so the deferred event
  // is counted before anything later on that entry.
  a_def_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s0.vld && def_r[s0.idx] |-> s0.def)
  else $error("ita_obs_cnt_bank: operation passed a deferred event of its entry");
  // Every operation on a copy-pending entry writes its snapshot value.
  a_snap_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s0.vld && s0_pend |-> s0.snap)
  else $error("ita_obs_cnt_bank: operation passed a pending snapshot copy of its entry");
  a_sdef_subset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (sdef_r & ~def_r) == '0)
  else $error("ita_obs_cnt_bank: old-deferred flag without a deferred event");
  // Only an access or a copy of the init walk makes room for itself by deferring an event.
  a_defer_by_claim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      defer |-> (acc_go && (s0 == acc_op)) || (iw_go && (s0 == cp_op)))
  else $error("ita_obs_cnt_bank: event deferred without an access or the init walk");
  a_evt_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_evt.vld |-> (32'(i_evt.idx) < DEPTH))
  else $error("ita_obs_cnt_bank: event index %0d out of range %0d", i_evt.idx, DEPTH);
  // The event's counts fit this bank's widths.
  a_evt_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_evt.vld |-> (32'(i_evt.pkts) < (1 << EVT_PKT_W)) &&
      (32'(i_evt.bytes) < (1 << EVT_BYTE_W)) && (i_evt.pkts != '0))
  else $error("ita_obs_cnt_bank: event counts outside the bank's widths");
  // Events during init are counted like any other (a_evt_kept): an entry's first operation
  // adds to zero and has no operation on its entry ahead of it, and only operations on
  // entries already written read the RAM or the forwarding.
  a_init_first_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s0.vld && init_r && s0_pend |-> s0.zb && s0.snap)
  else $error("ita_obs_cnt_bank: first operation on an entry does not initialize it");
  a_init_no_pred :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_r.vld && s1_r.zb |-> !fwd_last1 && !fwd_y1 && !fwd_z1)
  else $error("ita_obs_cnt_bank: an entry initialized behind an operation on it");
  // During init no access issues, no snapshot is requested and no deferred event is old.
  a_init_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      init_r |-> !i_acc_go && !i_snap_req && (sdef_r == '0))
  else $error("ita_obs_cnt_bank: access, snapshot request or old deferred event during init");
`ifndef SYNTHESIS
  // Init ends within 2 x DEPTH + 2 cycles of the reset, whatever the events.
  int unsigned chk_init_cyc;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) chk_init_cyc <= 0;
    else if (init_r) chk_init_cyc <= chk_init_cyc + 1;
  end

  a_init_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chk_init_cyc <= 2 * DEPTH + 2)
  else $error("ita_obs_cnt_bank: init walk longer than 2 x DEPTH cycles");
`endif  a_acc_idx_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) acc_go |-> (32'(i_acc_idx) < DEPTH))
  else $error("ita_obs_cnt_bank: access index out of range");
  a_go_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_acc_go |-> o_acc_ready)
  else $error("ita_obs_cnt_bank: access issued while the bank is not ready");
  a_snap_no_clr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_acc_go && i_acc_snap |-> !i_acc_clr)
  else $error("ita_obs_cnt_bank: snapshot read with clear");
  a_drn_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drn_vld_r |-> (32'(drn_idx_r) < DEPTH))
  else $error("ita_obs_cnt_bank: drain candidate out of range");

endmodule : ita_obs_cnt_bank
