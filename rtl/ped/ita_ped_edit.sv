// ita_ped_edit: packet editor and realigning shifter.
//
// Function: takes the words that BM returns (one per cycle, ports interleaved) and emits each
// frame edited as its plan says (chapter "Packet editor and dispatcher", "Editor"): IP TTL or
// hop-limit decrement with the RFC 1624 checksum update in place, the tail rotated by the
// length change (4-byte units, log2 stages of 2-to-1 multiplexers over two pipeline stages),
// merged with the frame's previous rotated word(s), and the rebuilt header (ita_ped_hdr, from
// the frame's header snapshot) laid over the bytes below p_out. A slot is a read or a bubble;
// slot s emits output word s - dly. What a frame keeps between its words is in RAMs at the
// frame's entry of its port (PLAN_E entries per port in turn, ped_word_t.pidx: plan, written
// in read tag stage 1; snapshot; previous words) or per port (IP field positions, slot
// count), each read and written in the stage that uses it, so the words of one port pass in
// order whatever lies between them.
// Trace: o_trc carries a traced frame's record (trc_edit_t) one cycle after stage B has its
// last output word.
// Latency: 3 cycles (A: IP field positions, slot count, snapshot, plan read; B: IP edits,
// first rotator stages, rebuilt header, previous-word read; C: last rotator stages, merge,
// overlay; output registered).
// Handshakes: none: one slot in per cycle, at most one word out per cycle. o_slot_ret[p]
// pulses for a slot of port p that writes no word (its egress credit goes back).
module ita_ped_edit
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_ped_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE,
    // Plan RAM entries per port (ita_ped_pkg::plan_frames)
    parameter int unsigned PLAN_E = 4,
    localparam int unsigned NP = all_ports(CFG)
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // Plan of a frame that is sent, written at its port's entry (read tag stage 1)
    input  logic                          i_plan_we,
    input  port_t                         i_plan_port,
    input  logic         [PLAN_IDX_W-1:0] i_plan_idx,
    input  ped_plan_t                     i_plan,
    // Slot from the read tag pipeline with BM's word (i_plan_ip valid with a first word)
    input  ped_word_t                     i_w,
    input  ped_plan_ip_t                  i_plan_ip,
    input  logic         [CFG.CORE_W-1:0] i_data,
    // Router MAC (quasi-static)
    input  mac_t                          i_router_mac,
    // Word to the dispatcher (o_w.vld: a word is written), credit of a slot without a word
    output ped_word_t                     o_w,
    output logic         [CFG.CORE_W-1:0] o_data,
    output logic         [        NP-1:0] o_slot_ret,
    // Trace record of a traced frame, with its last output word (trc_edit_t in o_trc.data)
    output trc_tap_t                      o_trc
);

  localparam int unsigned CB = core_bytes(CFG);
  localparam int unsigned LCB = $clog2(CB);
  localparam int unsigned CBU = CB / TAG_B;  // 4-byte units in a word
  localparam int unsigned RB = $clog2(CBU);  // rotator stages
  localparam int unsigned RB_A = (RB > 2) ? 2 : RB;  // rotator stages in stage B
  localparam bit PREV2 = (CB < HDR_SNAP_B);  // merge may need the word before the previous
  localparam int unsigned SW = 3;  // slot count, saturating
  localparam int unsigned UW = 32;  // bits of a 4-byte unit
  localparam int unsigned PIW = $clog2(NP);  // port index into the per-port state
  localparam int unsigned EW = $clog2(PLAN_E);  // plan entry of a frame within its port
  localparam int unsigned PLAN_D = 1 << (PIW + EW);  // plan RAM words: {port, entry}
  localparam int unsigned SNW = (HDR_SNAP_B + CB - 1) / CB;  // input words of the snapshot

  if (CB < 16 || CB > MAX_CORE_B) begin : g_cb_error
    $error("ita_ped_edit: core word of 16 to 64 bytes");
  end
  if (CB < EDIT_GROW_B || CB < EDIT_SHRINK_B) begin : g_grow_error
    $error("ita_ped_edit: the length change must fit one core word");
  end
  if (PLAN_E < 2 || PLAN_E > (1 << PLAN_IDX_W) || (PLAN_E & (PLAN_E - 1)) != 0)
  begin : g_plan_e_error
    $error("ita_ped_edit: PLAN_E must be a power of two from 2 to 2^PLAN_IDX_W");
  end

  typedef logic [CFG.CORE_W-1:0] word_t;
  typedef logic [SW-1:0] slot_t;

  // Rotation towards higher byte positions by 2^b units when bit b of amt is set.
  function automatic word_t rot_stages(word_t w, logic [3:0] amt, int unsigned lo, int unsigned hi);
    word_t r;
    r = w;
    for (int unsigned b = lo; b < hi; b++) begin
      if (amt[b]) begin
        r = (r << (UW * (1 << b))) | (r >> (CFG.CORE_W - UW * (1 << b)));
      end
    end
    return r;
  endfunction

  // -----------------------------------------------------------------------------------------
  // Stage A: IP field positions per port, slot count, header snapshot, plan read
  // -----------------------------------------------------------------------------------------
  ped_plan_ip_t           ip_r                                          [NP];
  slot_t                  slot_r                                        [NP];
  slot_t                  s_in;
  logic         [PIW-1:0] pi_a;  // port of the slot arriving in stage A
  logic                   a_vld_r;
  ped_word_t              a_w_r;
  slot_t                  a_s_r;
  word_t                  a_data_r;

  assign pi_a = i_w.port[PIW-1:0];
  assign s_in = i_w.sop ? '0 : ((slot_r[pi_a] == '1) ? '1 : slot_r[pi_a] + slot_t'(1));

  // Positions of the IP fields in this word, from the frame's plan (the arriving one with a
  // first word): TTL or hop limit at l3 + 8 or l3 + 7, IPv4 checksum at l3 + 10.
  ped_plan_ip_t           pl_a;
  logic         [    8:0] wofs;  // frame offset of the word
  logic         [    8:0] ttl_rel;
  logic         [    8:0] cks_rel;
  logic                   ttl_hit;
  logic                   cks_hit;
  logic                   a_ttl_hit_r;
  logic                   a_cks_hit_r;
  logic         [LCB-1:0] a_ttl_idx_r;
  logic         [LCB-3:0] a_cks_idx_r;

  assign pl_a    = i_w.sop ? i_plan_ip : ip_r[pi_a];
  assign wofs    = 9'(s_in) << LCB;
  assign ttl_rel = 9'(pl_a.l3) + (pl_a.ip_v4 ? 9'd8 : 9'd7) - wofs;
  assign cks_rel = 9'(pl_a.l3) + 9'd10 - wofs;
  assign ttl_hit = pl_a.edit && pl_a.ip_dec && !i_w.bubble && (ttl_rel < 9'(CB));
  assign cks_hit = pl_a.edit && pl_a.ip_dec && pl_a.ip_v4 && !i_w.bubble && (cks_rel < 9'(CB));

  // The bubble count is the read context's.
  logic unused_pl_a;
  assign unused_pl_a = ^{pl_a.bubbles};

  always_ff @(posedge i_clk) begin
    if (i_w.vld) begin
      slot_r[pi_a] <= s_in;
      if (i_w.sop) begin
        ip_r[pi_a] <= i_plan_ip;
      end
    end
  end

  // Plan RAM: every slot reads its frame's plan at the input for its stage B. The frame's
  // write came at least one cycle before its first read, and frame f + PLAN_E of the port
  // writes the entry only after frame f's last read (ita_ped_pkg, plan_frames()).
  logic      [PIW+EW-1:0] plan_waddr;
  logic      [PIW+EW-1:0] plan_raddr;
  ped_plan_t              pl;  // the plan of the slot in stage B

  assign plan_waddr = {i_plan_port[PIW-1:0], i_plan_idx[EW-1:0]};
  assign plan_raddr = {pi_a, i_w.pidx[EW-1:0]};

  // Bits above the port index and the entry are zero (asserted for the port).
  logic unused_plan_addr;
  assign unused_plan_addr = ^{i_plan_port, i_plan_idx};

  ita_ram_1r1w #(
      .W($bits(ped_plan_t)),
      .D(PLAN_D)
  ) u_plan_ram (
      .i_clk  (i_clk),
      .i_re   (i_w.vld),
      .i_raddr(plan_raddr),
      .o_rdata(pl),
      .i_we   (i_plan_we),
      .i_waddr(plan_waddr),
      .i_wdata(i_plan)
  );

  // Header snapshot: input bytes 0 to HDR_SNAP_B - 1, one RAM per input word that holds some
  // of them (SNW words), at the frame's entry like the plan: a frame's slot j writes part j,
  // and every slot reads all parts at the input for its stage B. A slot's own part is read in
  // the cycle of its write (the old word): stage B takes that part from the slot's word
  // itself. The parts of later words are not written yet in an earlier slot, which does not
  // use them (an edited frame's header is emitted from the slot that has all of them).
  // Discarded frames have no entry and write nothing.
  logic [8*HDR_SNAP_B-1:0] snap;  // the snapshot of the slot in stage B

  for (genvar j = 0; j < SNW; j++) begin : g_snap
    localparam int unsigned NB = ((j + 1) * CB <= HDR_SNAP_B) ? CB : HDR_SNAP_B - j * CB;
    logic [8*NB-1:0] part;

    ita_ram_1r1w #(
        .W(8 * NB),
        .D(PLAN_D)
    ) u_snap_ram (
        .i_clk  (i_clk),
        .i_re   (i_w.vld),
        .i_raddr(plan_raddr),
        .o_rdata(part),
        .i_we   (i_w.vld && !i_w.bubble && !i_w.discard && (s_in == slot_t'(j))),
        .i_waddr(plan_raddr),
        .i_wdata(i_data[8*NB-1:0])
    );

    assign snap[8*j*CB+:8*NB] = (a_s_r == slot_t'(j)) ? a_data_r[8*NB-1:0] : part;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_vld_r <= 1'b0;
    end else begin
      a_vld_r <= i_w.vld;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_w.vld) begin
      a_w_r       <= i_w;
      a_s_r       <= s_in;
      a_data_r    <= i_data;
      a_ttl_hit_r <= ttl_hit;
      a_cks_hit_r <= cks_hit;
      a_ttl_idx_r <= ttl_rel[LCB-1:0];
      a_cks_idx_r <= cks_rel[LCB-1:2];
    end
  end

  // -----------------------------------------------------------------------------------------
  // Stage B: IP edits, first rotator stages, rebuilt header, output marks
  // -----------------------------------------------------------------------------------------
  logic [8*HDR_OUT_B-1:0] hdr;
  logic ttl0_r[NP];  // the frame's TTL was 0 (checksum unchanged)
  logic [CB-1:0] ttl_oh;
  logic [CBU-1:0] cks_oh;
  logic ttl_zero;
  logic ttl_was0;
  logic [15:0] hc;
  logic [15:0] hc_new;
  logic [16:0] hc_sum;
  word_t ip_data;
  word_t rot_a;
  logic [SW:0] k_ext;  // output word index + 1 (0: the slot emits nothing)
  logic wr;
  logic osop;
  logic olast;
  logic [CB-1:0] hmask;
  logic [8*CB-1:0] hchunk;

  logic [PIW-1:0] pi_b;  // port of the slot in stage B

  assign pi_b = a_w_r.port[PIW-1:0];

  ita_ped_hdr u_hdr (
      .i_plan      (pl),
      .i_snap      (snap),
      .i_router_mac(i_router_mac),
      .o_hdr       (hdr)
  );

  // TTL or hop limit, in place; the IPv4 checksum by RFC 1624 equation 3 with ~m + m' =
  // 0xFEFF (TTL decremented by one): HC' = ~(~HC + 0xFEFF), end-around carry.
  always_comb begin
    ip_data  = a_data_r;
    ttl_zero = 1'b0;
    for (int unsigned b = 0; b < CB; b++) begin
      ttl_oh[b] = a_ttl_hit_r && (a_ttl_idx_r == LCB'(b));
      if (ttl_oh[b]) begin
        ttl_zero = (a_data_r[8*b+:8] == 8'd0);
        ip_data[8*b+:8] = (a_data_r[8*b+:8] == 8'd0) ? 8'd0 : a_data_r[8*b+:8] - 8'd1;
      end
    end
    ttl_was0 = a_ttl_hit_r ? ttl_zero : ttl0_r[pi_b];
    hc = '0;
    for (int unsigned u = 0; u < CBU; u++) begin
      cks_oh[u] = a_cks_hit_r && (a_cks_idx_r == (LCB - 2)'(u));
      if (cks_oh[u]) begin
        hc = {a_data_r[8*(4*u)+:8], a_data_r[8*(4*u+1)+:8]};
      end
    end
    hc_sum = {1'b0, ~hc} + 17'h0_FEFF;
    hc_new = ~(hc_sum[15:0] + 16'(hc_sum[16]));
    for (int unsigned u = 0; u < CBU; u++) begin
      if (cks_oh[u] && !ttl_was0) begin
        ip_data[8*(4*u)+:8]   = hc_new[15:8];
        ip_data[8*(4*u+1)+:8] = hc_new[7:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (a_vld_r && a_ttl_hit_r) begin
      ttl0_r[pi_b] <= ttl_zero;
    end
  end

  // The TTL or hop limit written into the tail, per port, for the trace record.
  logic [7:0] ttl_new;
  logic [7:0] ttl_out_r[NP];

  always_comb begin
    ttl_new = '0;
    for (int unsigned b = 0; b < CB; b++) begin
      if (ttl_oh[b]) begin
        ttl_new = ip_data[8*b+:8];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (a_vld_r && a_ttl_hit_r) begin
      ttl_out_r[pi_b] <= ttl_new;
    end
  end

  assign rot_a = rot_stages(ip_data, pl.rot, 0, RB_A);

  // Output word index of the slot and its part of the rebuilt header.
  always_comb begin
    k_ext = (a_s_r >= slot_t'(pl.dly)) ? ((SW + 1)'(a_s_r) - (SW + 1)'(pl.dly) + 1'b1) : '0;
    wr    = a_vld_r && !a_w_r.discard && (k_ext != '0);
    osop  = (k_ext == (SW + 1)'(1));
    olast = a_w_r.bubble ? a_w_r.bub_last : (a_w_r.eop && (pl.bubbles == 2'd0));
    for (int unsigned j = 0; j < CB; j++) begin
      hmask[j] = 1'b0;
      hchunk[8*j+:8] = '0;
      for (int unsigned k = 0; k * CB < HDR_OUT_B; k++) begin
        if ((k_ext == (SW + 1)'(k + 1)) && (k * CB + j < HDR_OUT_B)) begin
          hmask[j] = (6'(k * CB + j) < pl.p_out);
          hchunk[8*j+:8] = hdr[8*(k*CB+j)+:8];
        end
      end
    end
  end

  // Trace record, formed with the frame's last output word: the operations applied, the length
  // change, the edited length, the TTL written (the rebuilt part's first label where labels
  // are pushed or swapped, else the IP TTL or hop limit, else 0) and the outer VID on egress.
  trc_edit_t       trc_rec;
  logic      [7:0] lbl_ttl;
  vid_t            vid_out;
  logic            trc_vld_r;
  trc_tap_t        trc_r;

  always_comb begin
    lbl_ttl = '0;
    for (int unsigned t = 0; t <= 4; t++) begin
      if (pl.nt_out == 3'(t)) begin
        lbl_ttl = hdr[8*(ETH_MAC_B+2+TAG_B*t+3)+:8];
      end
    end
    if (pl.edit) begin
      vid_out = (pl.nt_out != '0) ? {hdr[8*14+:4], hdr[8*15+:8]} : '0;
    end else begin
      vid_out = (pl.nt_in != '0) ? {snap[8*14+:4], snap[8*15+:8]} : '0;
    end
    trc_rec          = '0;
    trc_rec.port     = a_w_r.port;
    trc_rec.routed   = pl.edit && pl.routed;
    trc_rec.vlan_op  = pl.op0_app;
    trc_rec.vlan1_op = pl.op1_app;
    trc_rec.mpls_op  = pl.mop_app;
    trc_rec.trap_hdr = (a_w_r.port == port_t'(cpu_port(CFG)));
    trc_rec.delta    = 6'(pl.olen - a_w_r.pkt.len);
    trc_rec.len_out  = pl.olen;
    if (pl.edit && pl.n_lbl != '0) begin
      trc_rec.ttl_out = lbl_ttl;
    end else if (pl.edit && pl.ip_dec) begin
      trc_rec.ttl_out = a_ttl_hit_r ? ttl_new : ttl_out_r[pi_b];
    end
    trc_rec.vid_out = vid_out;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trc_vld_r <= 1'b0;
    end else begin
      trc_vld_r <= wr && olast && a_w_r.pkt.trace;
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr && olast && a_w_r.pkt.trace) begin
      trc_r.vld  <= 1'b1;
      trc_r.id   <= a_w_r.pkt.trace_id;
      trc_r.last <= 1'b0;
      trc_r.data <= TRC_DATA_W'(trc_rec);
    end
  end

  always_comb begin
    o_trc     = trc_r;
    o_trc.vld = trc_vld_r;
  end

  logic                 b_vld_r;
  logic                 b_wr_r;
  logic                 b_ret_r;
  ped_word_t            b_w_r;
  word_t                b_data_r;
  logic      [  CB-1:0] b_hmask_r;
  logic      [8*CB-1:0] b_hdr_r;
  logic      [     3:0] b_rot_r;
  logic      [     4:0] b_mask_u_r;
  ped_msel_e            b_msel_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_vld_r <= 1'b0;
      b_wr_r  <= 1'b0;
      b_ret_r <= 1'b0;
    end else begin
      b_vld_r <= a_vld_r && !a_w_r.discard;
      b_wr_r  <= wr;
      b_ret_r <= a_vld_r && !a_w_r.discard && !wr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (a_vld_r) begin
      b_w_r        <= a_w_r;
      b_w_r.sop    <= osop;
      b_w_r.eop    <= olast;
      b_w_r.last_b <= pl.last_b;
      b_w_r.olen   <= pl.olen;
      b_data_r     <= rot_a;
      b_hmask_r    <= hmask;
      b_hdr_r      <= hchunk;
      b_rot_r      <= pl.rot;
      b_mask_u_r   <= pl.mask_u;
      b_msel_r     <= pl.msel;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Stage C: last rotator stages, merge with the previous rotated words, header overlay
  // -----------------------------------------------------------------------------------------
  // The previous rotated word (and on a core word narrower than the snapshot the one before
  // it) of each frame in flight is in the previous-word RAM, at the frame's entry like the
  // plan: read in stage B, written in stage C by every slot that is not discarded, as
  // {previous, this slot's rotated word}. A slot right behind one of its frame's (in stage C
  // when it is read) gets that slot's write through the forwarding register instead of the
  // RAM's old word. A frame's first slot reads an older frame's words; it takes from them only
  // bytes below the rebuilt part, which the header overlays.
  localparam int unsigned PVW = PREV2 ? 2 * CFG.CORE_W : CFG.CORE_W;

  logic  [   PIW-1:0] pi_c;  // port of the slot in stage C
  logic  [PIW+EW-1:0] pv_raddr;
  logic  [PIW+EW-1:0] pv_waddr;
  logic               pv_re;
  logic  [   PVW-1:0] pv_rdata;
  logic  [   PVW-1:0] pv_wdata;
  logic               pv_fwd_r;  // the slot in stage C reads the previous slot's write
  logic  [   PVW-1:0] pv_fwd_data_r;
  logic  [   PVW-1:0] pv_pair;  // {the word before the previous, the previous word}
  word_t              prev;
  word_t              prev2;
  word_t              cur;
  word_t              src_a;  // earlier word: units below mask_u
  word_t              src_b;  // later word
  word_t              merged;
  word_t              out_data;

  assign pi_c     = b_w_r.port[PIW-1:0];
  assign cur      = rot_stages(b_data_r, b_rot_r, RB_A, RB);
  assign pv_re    = a_vld_r && !a_w_r.discard;
  assign pv_raddr = {pi_b, a_w_r.pidx[EW-1:0]};
  assign pv_waddr = {pi_c, b_w_r.pidx[EW-1:0]};

  ita_ram_1r1w #(
      .W(PVW),
      .D(PLAN_D)
  ) u_prev_ram (
      .i_clk  (i_clk),
      .i_re   (pv_re),
      .i_raddr(pv_raddr),
      .o_rdata(pv_rdata),
      .i_we   (b_vld_r),
      .i_waddr(pv_waddr),
      .i_wdata(pv_wdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pv_fwd_r <= 1'b0;
    end else begin
      pv_fwd_r <= pv_re && b_vld_r && (pv_raddr == pv_waddr);
    end
  end

  always_ff @(posedge i_clk) begin
    if (pv_re && b_vld_r && (pv_raddr == pv_waddr)) begin
      pv_fwd_data_r <= pv_wdata;
    end
  end

  assign pv_pair = pv_fwd_r ? pv_fwd_data_r : pv_rdata;
  assign prev    = pv_pair[CFG.CORE_W-1:0];

  if (PREV2) begin : g_prev2
    assign prev2    = pv_pair[PVW-1:CFG.CORE_W];
    assign pv_wdata = {prev, cur};
  end else begin : g_no_prev2
    assign prev2    = '0;
    assign pv_wdata = cur;
  end

  always_comb begin
    case (b_msel_r)
      MSEL_PREV2: begin
        src_a = prev2;
        src_b = prev;
      end
      MSEL_CUR: begin
        src_a = cur;
        src_b = cur;
      end
      default: begin
        src_a = prev;
        src_b = cur;
      end
    endcase
    for (int unsigned u = 0; u < CBU; u++) begin
      merged[UW*u+:UW] = (5'(u) < b_mask_u_r) ? src_a[UW*u+:UW] : src_b[UW*u+:UW];
    end
    for (int unsigned j = 0; j < CB; j++) begin
      out_data[8*j+:8] = b_hmask_r[j] ? b_hdr_r[8*j+:8] : merged[8*j+:8];
    end
  end

  logic               c_wr_r;
  logic      [NP-1:0] c_ret_r;
  ped_word_t          c_w_r;
  word_t              c_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_wr_r  <= 1'b0;
      c_ret_r <= '0;
    end else begin
      c_wr_r <= b_wr_r;
      for (int unsigned p = 0; p < NP; p++) begin
        c_ret_r[p] <= b_ret_r && (b_w_r.port == port_t'(p));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_wr_r) begin
      c_w_r    <= b_w_r;
      c_data_r <= out_data;
    end
  end

  always_comb begin
    o_w     = c_w_r;
    o_w.vld = c_wr_r;
  end
  assign o_data     = c_data_r;
  assign o_slot_ret = c_ret_r;

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
  a_port_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_w.vld |-> (int'(i_w.port) < NP))
  else $error("ita_ped_edit: slot for a port out of range");

  // The word before the previous one is kept only where a delayed growth can happen.
  a_msel_prev2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_vld_r |-> (PREV2 || (b_msel_r != MSEL_PREV2)))
  else $error("ita_ped_edit: merge needs a word this configuration does not keep");

  a_ret_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_slot_ret))
  else $error("ita_ped_edit: more than one slot credit returned");

  a_ret_no_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_slot_ret != '0) |-> !o_w.vld)
  else $error("ita_ped_edit: slot credit returned with a word written");

  // A bubble only follows its frame's final read (the plan counts it).
  a_bubble_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_w.vld && i_w.bubble |-> !i_w.sop)
  else $error("ita_ped_edit: bubble marked as a frame's first slot");

  // Plan RAM entries in use: from the plan's write to its frame's last slot in stage B (read
  // at the input the cycle before). A write never meets an entry in use, and every slot of a
  // sent frame reads an entry in use. The flags exist in simulation only.
`ifndef SYNTHESIS
  logic [PLAN_D-1:0] plan_live_r;
  logic              plan_done;
  logic [PIW+EW-1:0] plan_done_addr;

  assign plan_done      = a_vld_r && !a_w_r.discard && olast;
  assign plan_done_addr = {pi_b, a_w_r.pidx[EW-1:0]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      plan_live_r <= '0;
    end else begin
      for (int unsigned e = 0; e < PLAN_D; e++) begin
        if (i_plan_we && (plan_waddr == (PIW + EW)'(e))) begin
          plan_live_r[e] <= 1'b1;
        end else if (plan_done && (plan_done_addr == (PIW + EW)'(e))) begin
          plan_live_r[e] <= 1'b0;
        end
      end
    end
  end

  a_plan_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_plan_we |-> !plan_live_r[plan_waddr] || (plan_done && (plan_done_addr == plan_waddr)))
  else $error("ita_ped_edit: plan of port %0d written over a frame in flight", i_plan_port);

  a_plan_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      a_vld_r && !a_w_r.discard |-> plan_live_r[plan_done_addr])
  else $error("ita_ped_edit: slot of port %0d without its plan", a_w_r.port);
`endif

endmodule : ita_ped_edit
