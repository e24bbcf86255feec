// ita_ped: packet editor and dispatcher.
//
// Function: per-port read contexts (ita_ped_rdctx) take the dequeue responses; a round robin
// over the contexts that can read issues at most one cell read (or bubble slot) per cycle to
// BM; the read tag pipeline reads the next hop's rewrite half (TBL_PED_NHOP) and forms each
// frame's edit plan; BM's words pass the editor (ita_ped_edit) and the dispatcher
// (ita_ped_disp) into each port's egress path (ita_ped_eport: FIFO, gearbox, transmit FIFO
// into the port clock, AXI4-Stream; the CPU port's ends in ctrl_clk with the trap header).
// Discarded frames (disabled port) are read and counted as DROP_TX_DISABLED. Frames are
// counted at the transmit side: the event merge (ita_ped_txev) turns each port's transmit
// records into o_evt_tx or drop events (DROP_TX_ABORT_BAD, DROP_TX_ABORT_RESET) and makes the
// transmit trace records; trace taps o_trc_edit, o_trc_tx for traced frames.
// Latency (idle): dequeue response to read request 1, read to data BM_RD_LAT, editor 3,
// dispatcher 1: first egress FIFO write 5 + BM_RD_LAT after the response (plus the distance
// to the second read for a frame delayed by one word).
// Handshakes: no ready towards QM (scheduler credits) or BM (one read per cycle); BM's
// i_rd_hold: no read granted in its cycle; tready on every egress stream; o_evt_drop held
// while busy.
// Resets: i_rst_n (core), i_tx_rst_n (per MAC port), i_ctrl_rst_n, synchronous resets of
// their domains; any of them may be asserted at any time.
module ita_ped
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_ped_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE,
    // Cycles from o_rd_req to i_rd_rsp / i_rd_data: BM's ita_bm_pkg::BM_RD_LAT, which the top
    // passes in
    parameter int unsigned BM_RD_LAT = 3,
    // Cycles from one BM read hold (i_rd_hold) to the next, at least: BM's
    // ita_bm_pkg::BM_HOLD_GAP (the rate rule counts one lost read cycle per hold)
    parameter int unsigned BM_HOLD_GAP = 32,
    localparam int unsigned NP = all_ports(CFG),
    localparam int unsigned NM = CFG.NPORTS
) (
    // Core clock and reset
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    // Dequeue responses from the queue manager
    input  deq_rsp_t                            i_deq_rsp,
    // To the scheduler: descriptor slot freed (credit) and pause level, per port
    output logic         [        NP-1:0]       o_credit_ret,
    output logic         [        NP-1:0]       o_pause,
    // Cell reads to BM and their responses
    output cell_rd_req_t                        o_rd_req,
    input  cell_rd_rsp_t                        i_rd_rsp,
    input  logic         [CFG.CORE_W-1:0]       i_rd_data,
    // BM asks for a cycle without a read (pulse): no grant in this cycle
    input  logic                                i_rd_hold,
    // Transmit enable per MAC port (CTL register)
    input  logic         [        NM-1:0]       i_tx_enable,
    // Router MAC (CTL register, quasi-static)
    input  mac_t                                i_router_mac,
    // The next-hop table's reset sweep is done
    output logic                                o_init_done,
    // Table access
    input  ta_req_t                             i_ta_req,
    output ta_rsp_t                             o_ta_rsp,
    // Timestamp (core cycles, CTL) for the transmit trace records
    input  ts_t                                 i_ts,
    // Events: transmitted frames; DROP_TX_DISABLED and aborted frames (held while busy)
    output cnt_evt_t                            o_evt_tx,
    output cnt_evt_t                            o_evt_drop,
    input  logic                                i_evt_drop_busy,
    // Interrupt event: transmit underrun (never expected)
    output logic                                o_irq_underrun,
    // Packet-trace taps: editor (trc_edit_t) and transmit (trc_tx_t, last = 1)
    output trc_tap_t                            o_trc_edit,
    output trc_tap_t                            o_trc_tx,
    // MAC egress ports (tx_clk per port)
    input  logic         [        NM-1:0]       i_tx_clk,
    input  logic         [        NM-1:0]       i_tx_rst_n,
    output logic         [        NM-1:0]       o_tx_tvalid,
    input  logic         [        NM-1:0]       i_tx_tready,
    output logic         [        NM-1:0][63:0] o_tx_tdata,
    output logic         [        NM-1:0][ 7:0] o_tx_tkeep,
    output logic         [        NM-1:0]       o_tx_tlast,
    output logic         [        NM-1:0]       o_tx_tuser,
    input  logic         [        NM-1:0]       i_tx_pause,
    // CPU trap stream (ctrl_clk)
    input  logic                                i_ctrl_clk,
    input  logic                                i_ctrl_rst_n,
    output logic                                o_trap_tvalid,
    input  logic                                i_trap_tready,
    output logic         [          63:0]       o_trap_tdata,
    output logic         [           7:0]       o_trap_tkeep,
    output logic                                o_trap_tlast,
    output logic                                o_trap_tuser
);

  localparam int unsigned PIW = (NP > 1) ? $clog2(NP) : 1;
  localparam int unsigned LAT = BM_RD_LAT;
  localparam bit CUT = cut_through(CFG, BM_RD_LAT);
  localparam bit RATE_OK = hold_rate_ok(CFG, BM_RD_LAT, BM_HOLD_GAP);
  localparam bit HOLD_OK = (BM_HOLD_GAP >= 2) && (!CUT || RATE_OK);
  localparam int unsigned PLAN_E = plan_frames(BM_RD_LAT);

  if (!cfg_check(CFG)) begin : g_cfg_error
    $error("ita_ped: configuration CFG fails cfg_check");
  end
  // The next-hop read and the plan take read tag stages 0 and 1 (the plan is in stage 2).
  if (BM_RD_LAT < 2 || BM_RD_LAT > 8) begin : g_lat_error
    $error("ita_ped: BM_RD_LAT must be 2 to 8");
  end
  if (words_per_cell(CFG) > 4) begin : g_wpc_error
    $error("ita_ped: at most four core words per cell (cell_rd_req_t.word)");
  end
  // A cut-through port must stay ahead of its MAC with one read cycle lost per hold.
  if (!HOLD_OK) begin : g_hold_error
    $error("ita_ped: BM_HOLD_GAP too small for the rate rule");
  end

  // -----------------------------------------------------------------------------------------
  // Read contexts
  // -----------------------------------------------------------------------------------------
  logic [NP-1:0] slot_free;
  logic [NP-1:0] eg_avail;
  logic drop_room;
  logic [NP-1:0] req;
  cell_ptr_t [NP-1:0] req_ptr;
  logic [NP-1:0][1:0] req_word;
  logic [NP-1:0] req_free;
  logic [NP-1:0] req_last;
  ped_rd_tag_t [NP-1:0] req_tag;
  logic [NP-1:0] gnt;
  logic [PIW-1:0] gnt_idx;
  logic gnt_vld;
  logic [NP-1:0] nxt_arrive;
  ped_rd_tag_t tag_q[LAT+1];  // tag_q[k]: tag of the read issued k cycles ago
  // plan_ip_q[k], k >= 2: the plan's IP field positions and bubbles, with a first read
  ped_plan_ip_t plan_ip_q[LAT+1];
  logic [NP-1:0] plan_vld;
  // Side RAM entries of the dequeue responses, per port in turn (ita_ped_side); the
  // descriptor of a first read in read tag stage 1 with its side fields joined
  logic [NP-1:0][SIDE_IDX_W-1:0] side_widx_r;
  ped_desc_t pkt1;

  for (genvar p = 0; p < NP; p++) begin : g_ctx
    logic tx_en;
    if (p < NM) begin : g_mac
      assign tx_en = i_tx_enable[p];
    end else begin : g_cpu
      assign tx_en = 1'b1;
    end

    ita_ped_rdctx #(
        .CFG   (CFG),
        .PORT  (p),
        .PLAN_E(PLAN_E)
    ) u_ctx (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_dq_vld    (i_deq_rsp.vld && (i_deq_rsp.port == port_t'(p))),
        .i_dq_pkt    (i_deq_rsp.pkt),
        .i_dq_sidx   (side_widx_r[p]),
        .o_slot_free (slot_free[p]),
        .i_tx_enable (tx_en),
        .i_eg_avail  (eg_avail[p]),
        .i_drop_room (drop_room),
        .o_req       (req[p]),
        .o_ptr       (req_ptr[p]),
        .o_word      (req_word[p]),
        .o_free      (req_free[p]),
        .o_last      (req_last[p]),
        .o_tag       (req_tag[p]),
        .i_gnt       (gnt[p]),
        .i_nxt_arrive(nxt_arrive[p]),
        .i_nxt_ptr   (i_rd_rsp.next),
        .i_plan_vld  (plan_vld[p]),
        .i_plan_bub  (plan_ip_q[2].bubbles)
    );

    assign nxt_arrive[p] = tag_q[LAT].w.vld && tag_q[LAT].want_next &&
                           (tag_q[LAT].w.port == port_t'(p));
    // The plan of a frame that is sent goes back to its context with the first read.
    assign plan_vld[p] = tag_q[2].w.vld && tag_q[2].w.sop && !tag_q[2].w.discard &&
                         (tag_q[2].w.port == port_t'(p));
  end

  // -----------------------------------------------------------------------------------------
  // Cell read arbitration: one read per cycle, round robin over the ports that can read. In a
  // cycle of BM's read hold no context takes part: nothing is granted, so o_rd_req carries no
  // read in the next cycle, and the round robin keeps its turn.
  // -----------------------------------------------------------------------------------------
  // A table read of the next-hop RAM that has waited its claim time keeps every frame's first
  // read out of one cycle's arbitration (reads inside frames go on), so that the next-hop
  // read port is free in the following cycle.
  logic [NP-1:0] arb_req;
  logic [NP-1:0] first_req;
  logic          ta_claim;

  for (genvar p = 0; p < NP; p++) begin : g_first
    assign first_req[p] = req_tag[p].w.sop && !req_tag[p].w.bubble;
  end

  assign arb_req = i_rd_hold ? '0 : (ta_claim ? (req & ~first_req) : req);

  ita_rr_arb #(
      .N (NP),
      .IW(PIW)
  ) u_rd_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (arb_req),
      .i_take   (1'b1),
      .o_gnt    (gnt),
      .o_gnt_idx(gnt_idx),
      .o_gnt_vld(gnt_vld)
  );

  cell_rd_req_t rd_req_r;
  cell_rd_req_t sel_req;
  ped_rd_tag_t  sel_tag;

  // One-hot select of the granted context's read.
  always_comb begin
    sel_req = '0;
    sel_tag = '0;
    for (int unsigned p = 0; p < NP; p++) begin
      if (gnt[p]) begin
        sel_req.cell_ptr = sel_req.cell_ptr | req_ptr[p];
        sel_req.word     = sel_req.word | req_word[p];
        sel_req.free     = sel_req.free | req_free[p];
        sel_req.last     = sel_req.last | req_last[p];
        sel_tag          = sel_tag | req_tag[p];
      end
    end
    // A bubble is a slot without a read; a multicast copy's final read dereferences the
    // frame's head cell.
    sel_req.vld   = gnt_vld && !sel_tag.w.bubble;
    sel_req.port  = port_t'(gnt_idx);
    sel_req.deref = sel_req.last && sel_tag.w.pkt.mcast && !sel_tag.w.bubble;
    sel_req.head  = sel_req.deref ? sel_tag.w.pkt.head : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_req_r.vld   <= 1'b0;
      tag_q[0].w.vld <= 1'b0;
    end else begin
      rd_req_r.vld   <= sel_req.vld;
      tag_q[0].w.vld <= gnt_vld;
    end
  end

  always_ff @(posedge i_clk) begin
    if (gnt_vld) begin
      rd_req_r.port       <= sel_req.port;
      rd_req_r.cell_ptr   <= sel_req.cell_ptr;
      rd_req_r.word       <= sel_req.word;
      rd_req_r.free       <= sel_req.free;
      rd_req_r.last       <= sel_req.last;
      rd_req_r.deref      <= sel_req.deref;
      rd_req_r.head       <= sel_req.head;
      tag_q[0].w.bad      <= 1'b0;
      tag_q[0].w.port     <= sel_tag.w.port;
      tag_q[0].w.bubble   <= sel_tag.w.bubble;
      tag_q[0].w.bub_last <= sel_tag.w.bub_last;
      tag_q[0].w.olen     <= '0;
      tag_q[0].w.sop      <= sel_tag.w.sop;
      tag_q[0].w.eop      <= sel_tag.w.eop;
      tag_q[0].w.discard  <= sel_tag.w.discard;
      tag_q[0].w.last_b   <= sel_tag.w.last_b;
      tag_q[0].w.pidx     <= sel_tag.w.pidx;
      tag_q[0].w.pkt      <= sel_tag.w.pkt;
      tag_q[0].want_next  <= sel_tag.want_next;
    end
  end

  assign o_rd_req = rd_req_r;

  // Tags follow the reads to BM's response.
  for (genvar k = 1; k <= LAT; k++) begin : g_tag
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        tag_q[k].w.vld <= 1'b0;
      end else begin
        tag_q[k].w.vld <= tag_q[k-1].w.vld;
      end
    end

    // The descriptor check (cell count against length) takes the first stage: it is off the
    // request path, which has the whole cycle for the arbitration.
    always_ff @(posedge i_clk) begin
      if (tag_q[k-1].w.vld) begin
        tag_q[k].w.port     <= tag_q[k-1].w.port;
        tag_q[k].w.bubble   <= tag_q[k-1].w.bubble;
        tag_q[k].w.bub_last <= tag_q[k-1].w.bub_last;
        tag_q[k].w.olen     <= tag_q[k-1].w.olen;
        tag_q[k].w.sop      <= tag_q[k-1].w.sop;
        tag_q[k].w.eop      <= tag_q[k-1].w.eop;
        tag_q[k].w.discard  <= tag_q[k-1].w.discard;
        tag_q[k].w.bad      <= (k == 1) ? desc_bad(tag_q[k-1].w.pkt) : tag_q[k-1].w.bad;
        tag_q[k].w.last_b   <= tag_q[k-1].w.last_b;
        tag_q[k].w.pidx     <= tag_q[k-1].w.pidx;
        // The side fields join a first read's descriptor in stage 1 (into stage 2).
        tag_q[k].w.pkt      <= (k == 2) ? pkt1 : tag_q[k-1].w.pkt;
        tag_q[k].want_next  <= tag_q[k-1].want_next;
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // Next-hop rewrite half (TBL_PED_NHOP): two RAMs (each split at the register-file tile width
  // where the table is small, ita_ped_nh_ram), read in read tag stage 0 for a routed
  // frame's first read (data in stage 1, where the edit plan is formed), or by a table read
  // in a cycle without such a read; written by table access and by the reset sweep.
  // -----------------------------------------------------------------------------------------
  localparam int unsigned NH = CFG.NHOPS;
  localparam int unsigned NHA = (NH > 1) ? $clog2(NH) : 1;
  localparam port_t CPU = port_t'(cpu_port(CFG));

  if (NH < 2 || NH > MAX_NHOPS || (1 << NHA) != NH) begin : g_nh_error
    $error("ita_ped: NHOPS must be a power of two from 2 to MAX_NHOPS");
  end

  logic                         nh_ed_re;  // the editor reads in this cycle
  logic                         nh_re;
  logic        [       NHA-1:0] nh_raddr;
  ped_nh_mac_t                  nh_mac;
  ped_nh_lbl_t                  nh_lbl;
  logic                         nh_mac_we;
  logic                         nh_lbl_we;
  logic        [       NHA-1:0] nh_waddr;
  logic        [  NH_MAC_W-1:0] nh_mac_wdata;
  logic        [  NH_LBL_W-1:0] nh_lbl_wdata;
  logic        [         NHA:0] sweep_r;  // next entry of the reset sweep; NH when done
  logic                         sweeping;
  // Table read waiting for the read port
  logic                         ta_pend_r;
  logic                         ta_half_r;
  logic        [       NHA-1:0] ta_idx_r;
  logic        [           4:0] ta_wait_r;
  logic                         ta_rd_go;  // the table read takes the read port now
  logic                         ta_rd_half_q;  // ... it did in the previous cycle, this half
  logic                         ta_urgent;
  logic                         ta_direct;  // a write or an error, answered in the next cycle
  logic        [ TA_DATA_W-1:0] ta_rd_data;
  logic                         ta_rsp_vld;
  logic        [  TA_TAG_W-1:0] ta_rsp_tag;
  logic                         ta_rsp_err;
  logic        [ TA_DATA_W-1:0] ta_rsp_rdata;
  // Table request decode
  logic                         ta_hit;
  logic                         ta_in_range;
  logic        [TA_INDEX_W-1:0] ta_nh_index;

  assign nh_ed_re = tag_q[0].w.vld && tag_q[0].w.sop && !tag_q[0].w.bubble &&
                    !tag_q[0].w.discard && tag_q[0].w.pkt.rw.routed && (tag_q[0].w.port != CPU);
  assign ta_rd_go = ta_pend_r && !nh_ed_re;
  assign nh_re = nh_ed_re || ta_rd_go;
  assign nh_raddr = nh_ed_re ? tag_q[0].w.pkt.rw.nhop[NHA-1:0] : ta_idx_r;
  assign ta_claim = ta_pend_r && ta_urgent && !ta_rd_go;

  assign ta_hit = i_ta_req.vld && (i_ta_req.table_id == TBL_PED_NHOP);
  assign ta_nh_index = i_ta_req.index >> 1;
  assign ta_in_range = (ta_nh_index < TA_INDEX_W'(NH));
  assign sweeping = (sweep_r != (NHA + 1)'(NH));

  // Writes: the sweep after reset, then table writes in their request cycle (the write
  // port has no other user).
  always_comb begin
    nh_waddr     = sweeping ? sweep_r[NHA-1:0] : ta_nh_index[NHA-1:0];
    nh_mac_wdata = sweeping ? '0 : i_ta_req.wdata[NH_MAC_W-1:0];
    nh_lbl_wdata = sweeping ? '0 : i_ta_req.wdata[NH_LBL_W-1:0];
    nh_mac_we    = sweeping || (ta_hit && i_ta_req.wr && ta_in_range && !i_ta_req.index[0]);
    nh_lbl_we    = sweeping || (ta_hit && i_ta_req.wr && ta_in_range && i_ta_req.index[0]);
    // (a table access during the sweep is answered with err and has no effect)
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r <= '0;
    end else if (sweeping) begin
      sweep_r <= sweep_r + 1'b1;
    end
  end

  assign o_init_done = !sweeping;

  ita_ped_nh_ram #(
      .W     (NH_MAC_W),
      .D     (NH),
      .LANE_W(NH_LANE_W)
  ) u_nh_mac (
      .i_clk  (i_clk),
      .i_re   (nh_re),
      .i_raddr(nh_raddr),
      .o_rdata(nh_mac),
      .i_we   (nh_mac_we),
      .i_waddr(nh_waddr),
      .i_wdata(nh_mac_wdata)
  );

  ita_ped_nh_ram #(
      .W     (NH_LBL_W),
      .D     (NH),
      .LANE_W(NH_LANE_W)
  ) u_nh_lbl (
      .i_clk  (i_clk),
      .i_re   (nh_re),
      .i_raddr(nh_raddr),
      .o_rdata(nh_lbl),
      .i_we   (nh_lbl_we),
      .i_waddr(nh_waddr),
      .i_wdata(nh_lbl_wdata)
  );

  // -----------------------------------------------------------------------------------------
  // Side RAM (ita_ped_side): the side fields of each dequeue response at the port's next
  // entry, read by the frame's first read in read tag stage 0, joined to its descriptor in
  // stage 1.
  // -----------------------------------------------------------------------------------------
  ita_ped_side #(
      .CFG(CFG)
  ) u_side (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_deq_rsp (i_deq_rsp),
      .o_widx    (side_widx_r),
      .i_re      (tag_q[0].w.vld && tag_q[0].w.sop && !tag_q[0].w.bubble),
      .i_rport   (tag_q[0].w.port),
      .i_ridx    (tag_q[0].w.pkt.sidx),
      .i_pkt     (tag_q[1].w.pkt),
      .i_pkt_port(tag_q[1].w.port),
      .o_pkt     (pkt1)
  );

  // Edit plan in read tag stage 1: written into the editor's plan RAM at the frame's entry
  // (a discarded frame has none); its IP field positions and bubble count are carried with
  // the first read from stage 2 on.
  ped_plan_t plan1;
  logic      plan_we;

  assign plan1 = edit_plan(
      CFG,
      pkt1,
      tag_q[1].w.port == CPU,
      tag_q[1].w.discard,
      tag_q[1].w.bad,
      tag_q[1].w.last_b,
      nh_mac,
      nh_lbl
  );
  assign plan_we = tag_q[1].w.vld && tag_q[1].w.sop && !tag_q[1].w.discard;

  always_ff @(posedge i_clk) begin
    if (tag_q[1].w.vld && tag_q[1].w.sop) begin
      plan_ip_q[2] <= plan_ip(plan1);
    end
  end

  for (genvar k = 3; k <= LAT; k++) begin : g_plan
    always_ff @(posedge i_clk) begin
      if (tag_q[k-1].w.vld && tag_q[k-1].w.sop) begin
        plan_ip_q[k] <= plan_ip_q[k-1];
      end
    end
  end

  // Final read of a discarded frame: its DROP_TX_DISABLED event (and trace record) go to the
  // transmit event merge's drop event queue.
  logic drop_push;

  assign drop_push = gnt_vld && sel_tag.w.discard && sel_tag.w.eop && !sel_tag.w.bubble;

  // -----------------------------------------------------------------------------------------
  // Editor and dispatcher
  // -----------------------------------------------------------------------------------------
  ped_word_t                    ed_w;
  logic        [CFG.CORE_W-1:0] ed_data;
  logic        [        NP-1:0] eg_wvalid;
  ped_eg_ctl_t                  eg_wctl;
  logic        [CFG.CORE_W-1:0] eg_wdata;
  logic                         hdr_vld;
  logic        [TRAP_HDR_W-1:0] hdr;

  logic        [        NP-1:0] slot_ret;
  logic                         eg_wtrc;
  trace_id_t                    eg_wtid;

  ita_ped_edit #(
      .CFG   (CFG),
      .PLAN_E(PLAN_E)
  ) u_edit (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_plan_we   (plan_we),
      .i_plan_port (tag_q[1].w.port),
      .i_plan_idx  (tag_q[1].w.pidx),
      .i_plan      (plan1),
      .i_w         (tag_q[LAT].w),
      .i_plan_ip   (plan_ip_q[LAT]),
      .i_data      (i_rd_data),
      .i_router_mac(i_router_mac),
      .o_w         (ed_w),
      .o_data      (ed_data),
      .o_slot_ret  (slot_ret),
      .o_trc       (o_trc_edit)
  );

  ita_ped_disp #(
      .CFG(CFG)
  ) u_disp (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_w      (ed_w),
      .i_data   (ed_data),
      .o_wvalid (eg_wvalid),
      .o_wctl   (eg_wctl),
      .o_wdata  (eg_wdata),
      .o_hdr_vld(hdr_vld),
      .o_hdr    (hdr),
      .o_wtrc   (eg_wtrc),
      .o_wtid   (eg_wtid)
  );

  // -----------------------------------------------------------------------------------------
  // Egress paths
  // -----------------------------------------------------------------------------------------
  logic     [NP-1:0] rd_take;
  logic     [NP-1:0] underrun;
  logic     [NP-1:0] ev_vld;
  ped_txe_e [NP-1:0] ev_kind;
  len_t     [NP-1:0] ev_bytes;
  logic     [NP-1:0] ev_take;

  for (genvar p = 0; p < NP; p++) begin : g_eport
    assign rd_take[p] = gnt[p] && !req_tag[p].w.discard;

    if (p < NM) begin : g_mac
      ita_ped_eport #(
          .CFG      (CFG),
          .IS_CPU   (1'b0),
          .BM_RD_LAT(BM_RD_LAT)
      ) u_eport (
          .i_clk     (i_clk),
          .i_rst_n   (i_rst_n),
          .i_rd_take (rd_take[p]),
          .i_slot_ret(slot_ret[p]),
          .o_eg_avail(eg_avail[p]),
          .i_wvalid  (eg_wvalid[p]),
          .i_wctl    (eg_wctl),
          .i_wdata   (eg_wdata),
          .i_hdr_vld (1'b0),
          .i_hdr     ('0),
          .o_ev_vld  (ev_vld[p]),
          .o_ev_kind (ev_kind[p]),
          .o_ev_bytes(ev_bytes[p]),
          .i_ev_take (ev_take[p]),
          .o_pause   (o_pause[p]),
          .o_underrun(underrun[p]),
          .i_tx_clk  (i_tx_clk[p]),
          .i_tx_rst_n(i_tx_rst_n[p]),
          .o_tvalid  (o_tx_tvalid[p]),
          .i_tready  (i_tx_tready[p]),
          .o_tdata   (o_tx_tdata[p]),
          .o_tkeep   (o_tx_tkeep[p]),
          .o_tlast   (o_tx_tlast[p]),
          .o_tuser   (o_tx_tuser[p]),
          .i_tx_pause(i_tx_pause[p])
      );
    end else begin : g_cpu
      ita_ped_eport #(
          .CFG      (CFG),
          .IS_CPU   (1'b1),
          .BM_RD_LAT(BM_RD_LAT)
      ) u_eport (
          .i_clk     (i_clk),
          .i_rst_n   (i_rst_n),
          .i_rd_take (rd_take[p]),
          .i_slot_ret(slot_ret[p]),
          .o_eg_avail(eg_avail[p]),
          .i_wvalid  (eg_wvalid[p]),
          .i_wctl    (eg_wctl),
          .i_wdata   (eg_wdata),
          .i_hdr_vld (hdr_vld),
          .i_hdr     (hdr),
          .o_ev_vld  (ev_vld[p]),
          .o_ev_kind (ev_kind[p]),
          .o_ev_bytes(ev_bytes[p]),
          .i_ev_take (ev_take[p]),
          .o_pause   (o_pause[p]),
          .o_underrun(underrun[p]),
          .i_tx_clk  (i_ctrl_clk),
          .i_tx_rst_n(i_ctrl_rst_n),
          .o_tvalid  (o_trap_tvalid),
          .i_tready  (i_trap_tready),
          .o_tdata   (o_trap_tdata),
          .o_tkeep   (o_trap_tkeep),
          .o_tlast   (o_trap_tlast),
          .o_tuser   (o_trap_tuser),
          .i_tx_pause(1'b0)
      );
    end
  end

  // -----------------------------------------------------------------------------------------
  // Transmit event merge, drop event queue, transmit trace records (ita_ped_txev)
  // -----------------------------------------------------------------------------------------
  ita_ped_txev #(
      .CFG      (CFG),
      .BM_RD_LAT(BM_RD_LAT)
  ) u_txev (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_wvalid       (eg_wvalid),
      .i_wsop         (eg_wctl.sop),
      .i_wtrc         (eg_wtrc),
      .i_wtid         (eg_wtid),
      .i_ev_vld       (ev_vld),
      .i_ev_kind      (ev_kind),
      .i_ev_bytes     (ev_bytes),
      .o_ev_take      (ev_take),
      .i_disc_vld     (drop_push),
      .i_disc_port    (sel_tag.w.port),
      .i_disc_len     (sel_tag.w.pkt.len),
      .i_disc_trc     (sel_tag.w.pkt.trace),
      .i_disc_tid     (sel_tag.w.pkt.trace_id),
      .o_drop_room    (drop_room),
      .i_ts           (i_ts),
      .o_evt_tx       (o_evt_tx),
      .o_evt_drop     (o_evt_drop),
      .i_evt_drop_busy(i_evt_drop_busy),
      .o_trc_tx       (o_trc_tx)
  );

  // -----------------------------------------------------------------------------------------
  // Credits to the scheduler, interrupt event
  // -----------------------------------------------------------------------------------------
  logic [NP-1:0] credit_ret_r;
  logic          irq_underrun_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_ret_r   <= '0;
      irq_underrun_r <= 1'b0;
    end else begin
      credit_ret_r   <= slot_free;
      irq_underrun_r <= (underrun != '0);
    end
  end

  assign o_credit_ret = credit_ret_r;
  assign o_irq_underrun = irq_underrun_r;

  // -----------------------------------------------------------------------------------------
  // Table access to TBL_PED_NHOP: index = next hop x 2 + half. A write is done in its
  // request cycle and answered in the next; a read waits for the read port (claiming it
  // after TA_CLAIM_WAIT cycles) and is answered 2 cycles after its read cycle. An index out
  // of range is answered with err at once. Front end: ita_ta_front.
  // -----------------------------------------------------------------------------------------
  assign ta_direct = i_ta_req.wr || !ta_in_range || sweeping;
  assign ta_rd_data = ta_rd_half_q ? TA_DATA_W'(nh_lbl) : TA_DATA_W'(nh_mac);

  ita_ta_front #(
      .TGW   (TA_TAG_W),
      .FW    (NHA + 1),
      .SW    (1),
      .RW    (TA_DATA_W),
      .CLAIM (ita_common_pkg::CLAIM_LEVEL),
      .WAIT  (TA_CLAIM_WAIT),
      .DIRECT(1'b1),
      .CW    (5)
  ) u_ta_front (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_own         (ta_hit),
      .i_tag         (i_ta_req.tag),
      .i_wr          (i_ta_req.wr),
      .i_fields      ({i_ta_req.index[0], ta_nh_index[NHA-1:0]}),
      .i_direct      (ta_direct),
      .i_direct_err  (!ta_in_range || sweeping),
      .i_direct_rdata('0),
      .o_pend        (ta_pend_r),
      /* verilator lint_off PINCONNECTEMPTY */
      // Only reads wait.
      .o_wr          (),
      /* verilator lint_on PINCONNECTEMPTY */
      .o_fields      ({ta_half_r, ta_idx_r}),
      .i_active      (1'b1),
      .i_serve       (ta_rd_go),
      .i_err         (1'b0),
      .i_s1_fields   (ta_half_r),
      .o_s1_fields   (ta_rd_half_q),
      .i_rdata       (ta_rd_data),
      .o_claim       (ta_urgent),
      .o_wait        (ta_wait_r),
      .o_rsp_vld     (ta_rsp_vld),
      .o_rsp_tag     (ta_rsp_tag),
      .o_rsp_err     (ta_rsp_err),
      .o_rsp_rdata   (ta_rsp_rdata)
  );

  assign o_ta_rsp = '{vld: ta_rsp_vld, tag: ta_rsp_tag, err: ta_rsp_err, rdata: ta_rsp_rdata};

  logic unused_in;
  assign unused_in = ^{i_ta_req.clr, i_ta_req.index, i_ta_req.wdata, i_deq_rsp.queue,
                       i_rd_rsp.last};

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
  // BM answers every read exactly BM_RD_LAT cycles later, for the same port.
  a_rsp_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_rsp.vld == (tag_q[LAT].w.vld && !tag_q[LAT].w.bubble))
  else $error("ita_ped: cell read response out of step with the requests");

  a_rsp_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_rsp.vld |-> (i_rd_rsp.port == tag_q[LAT].w.port))
  else $error("ita_ped: cell read response for another port");

  a_deq_port_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_deq_rsp.vld |-> (int'(i_deq_rsp.port) < NP))
  else $error("ita_ped: dequeue response for a port out of range");

  a_rd_ptr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_req.vld |-> (int'(o_rd_req.cell_ptr) < CFG.NCELLS))
  else $error("ita_ped: cell read outside the buffer");

  // The read contexts keep the configuration's bits of the head cell, length and next-cell
  // pointer (ita_ped_pkg::ped_desc): the values at the inputs are within them. (A wrong cell
  // count is the frame known bad; one beyond its bits stays wrong there.)
  a_deq_in_cfg :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_deq_rsp.vld |-> (int'(i_deq_rsp.pkt.head) < CFG.NCELLS) &&
      (int'(i_deq_rsp.pkt.len) <= CFG.MAX_FRAME_B))
  else
    $error(
        "ita_ped: dequeue response beyond the buffer or the largest frame (head %0d, len %0d)",
        i_deq_rsp.pkt.head,
        i_deq_rsp.pkt.len
    );

  a_next_in_cfg :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (nxt_arrive != '0) |-> (int'(i_rd_rsp.next) < CFG.NCELLS))
  else $error("ita_ped: next-cell pointer outside the buffer");

  a_gnt_idx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gnt_vld |-> gnt[gnt_idx])
  else $error("ita_ped: grant index and grant vector disagree");

  // BM's read hold: no read goes to BM in the next cycle.
  a_hold_no_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_hold |=> !o_rd_req.vld)
  else $error("ita_ped: cell read issued in the cycle after BM's read hold");

  // The premises of the rate rule: a context that requests is granted within all_ports - 1
  // cycles without a hold (the round robin lets every other context go at most once before
  // it, and a hold cycle moves nobody's turn), and holds come at least BM_HOLD_GAP cycles
  // apart. Counters for the assertions only: simulation keeps them, synthesis has no use for
  // them.
`ifndef SYNTHESIS
  logic        [7:0] wait_sh_r  [NP];
  int unsigned       since_sh_r;

  always_ff @(posedge i_clk) begin
    for (int unsigned p = 0; p < NP; p++) begin
      if (!i_rst_n || !req[p] || gnt[p]) begin
        wait_sh_r[p] <= '0;
      end else if (!i_rd_hold && !ta_claim) begin
        wait_sh_r[p] <= wait_sh_r[p] + 8'd1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_sh_r <= BM_HOLD_GAP;
    end else if (i_rd_hold) begin
      since_sh_r <= 1;
    end else if (since_sh_r < BM_HOLD_GAP) begin
      since_sh_r <= since_sh_r + 1;
    end
  end

  for (genvar p = 0; p < NP; p++) begin : g_wait_check
    a_rd_wait_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        req[p] && !gnt[p] && !i_rd_hold && !ta_claim |-> (32'(wait_sh_r[p]) < NP - 1))
    else $error("ita_ped: read request of port %0d waited %0d cycles", p, wait_sh_r[p]);
  end

  // A table read is served within its claim time and two cycles.
  a_ta_read_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ta_pend_r |-> (ta_wait_r <= 5'(TA_CLAIM_WAIT + 2)))
  else $error("ita_ped: next-hop table read waited %0d cycles", ta_wait_r);

  // One table access at a time (the control unit's rule): a new one never meets a waiting
  // read.
  a_ta_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ta_hit |-> !ta_pend_r)
  else $error("ita_ped: table access while a next-hop read waits");

  a_hold_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_hold |-> (since_sh_r >= BM_HOLD_GAP))
  else $error("ita_ped: BM read hold %0d cycles after the previous one", since_sh_r);
`endif

endmodule : ita_ped
