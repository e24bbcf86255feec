// ita_ing: ingress aggregator of Itasca-ESW.
//
// Function: per MAC port (ita_ing_port, i_rx_clk[p]) and for the CPU inject stream
// (ita_ing_inj, i_ctrl_clk), a frame writer fills a dual-clock store-and-forward packet FIFO
// of core-width rows, a per-frame status FIFO and a drop event FIFO. In i_core_clk, a row
// prefetch per source (ita_ing_pf) shows each source's oldest two rows, a frame scheduler
// (ita_ing_pick) picks round robin among the sources holding a complete frame, a row reader
// (ita_ing_rdr) reads the picked frames' rows, up to two a cycle at a frame boundary, and the
// packer (ita_ing_pack) places them on the core bus with aligned starts on 8-byte lanes and
// shared words, SOP metadata and end and error marks (ita_pkg::core_ctl_t). Drop events of
// all sources are counted in per-source slots and sent as bulk events on o_evt_drop_ing
// (ita_ing_evt), so no drop rate loses one; ita_ing_tbl serves TBL_ING_PORT.
// Latency: a frame's first word leaves 6 core cycles after its status entry and rows are
// visible in the core domain (idle aggregator, core bus ready).
// Handshakes: MAC streams without tready (the aggregator drops on overflow); CPU inject
// stream valid/ready; core bus valid/ready (o_core_vld, i_core_rdy), one word per cycle.
// Resets: i_core_rst_n, i_rx_rst_n[p], i_ctrl_rst_n are the synchronized resets of their
// domains; a core reset also resets the source-side logic, a source reset empties its FIFOs.
module ita_ing
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_ing_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE
) (
    // Core clock domain. The resets also enter the reset synchronizers of the FIFO and
    // handshake cells, the one place where a reset acts asynchronously.
    input  logic                                           i_core_clk,
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                           i_core_rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // MAC ingress AXI4-Stream per port (i_rx_clk[p]), no tready
    input  logic          [CFG.NPORTS-1:0]                 i_rx_clk,
    input  logic          [CFG.NPORTS-1:0]                 i_rx_rst_n,
    input  logic          [CFG.NPORTS-1:0]                 i_rx_tvalid,
    input  logic          [CFG.NPORTS-1:0][MAC_DATA_W-1:0] i_rx_tdata,
    input  logic          [CFG.NPORTS-1:0][MAC_KEEP_W-1:0] i_rx_tkeep,
    input  logic          [CFG.NPORTS-1:0]                 i_rx_tlast,
    input  logic          [CFG.NPORTS-1:0]                 i_rx_tuser,
    // CPU inject AXI4-Stream slave (i_ctrl_clk); each frame starts with the inject header
    input  logic                                           i_ctrl_clk,
    input  logic                                           i_ctrl_rst_n,
    input  logic                                           i_inj_tvalid,
    output logic                                           o_inj_tready,
    input  logic          [MAC_DATA_W-1:0]                 i_inj_tdata,
    input  logic          [MAC_KEEP_W-1:0]                 i_inj_tkeep,
    input  logic                                           i_inj_tlast,
    // Configuration and status from the control unit (core clock, quasi-static)
    input  logic          [CFG.NPORTS-1:0]                 i_rx_enable,
    input  len_t          [CFG.NPORTS-1:0]                 i_max_len,
    input  logic                                           i_init_done,
    input  ts_t                                            i_ts,
    // Table-access bus
    input  ta_req_t                                        i_ta_req,
    output ta_rsp_t                                        o_ta_rsp,
    // Core bus towards the parser
    output logic                                           o_core_vld,
    input  logic                                           i_core_rdy,
    output logic          [CFG.CORE_W-1:0]                 o_core_data,
    output core_ctl_t                                      o_core_ctl,
    // Packet-trace tap (aggregator stage): a traced frame's start on the core bus, or the
    // drop of a traced inject frame
    output trc_tap_t                                       o_trc,
    // Events and interrupt pulse
    output cnt_evt_t                                       o_evt_rx,
    output cnt_bulk_evt_t                                  o_evt_drop_ing,
    output logic                                           o_irq_drop
);

  localparam int unsigned NP = CFG.NPORTS;
  localparam int unsigned NS = num_src(CFG);
  localparam int unsigned LVW = lvl_w(CFG);
  localparam int unsigned PRAW = port_row_aw(CFG);
  localparam int unsigned PSAW = st_aw(CFG, port_row_aw(CFG));
  localparam int unsigned CRAW = cpu_row_aw(CFG);
  localparam int unsigned CSAW = st_aw(CFG, cpu_row_aw(CFG));
  localparam int unsigned LW = $clog2(core_lanes(CFG));
  localparam int unsigned RB = $clog2(core_bytes(CFG));

  if (!ing_cfg_check(CFG)) begin : g_cfg_error
    $error("ita_ing: configuration fails ing_cfg_check");
  end

  // -----------------------------------------------------------------------------------------
  // Sources: MAC ports 0..NP-1, CPU inject port NP
  // -----------------------------------------------------------------------------------------
  logic     [NS-1:0]                 pkt_vld;
  logic     [NS-1:0][CFG.CORE_W-1:0] pkt_data;
  logic     [NS-1:0]                 pkt_pop;
  logic     [NS-1:0][       LVW-1:0] pkt_lvl;
  logic     [NS-1:0]                 row_vld0;
  logic     [NS-1:0][CFG.CORE_W-1:0] row_data0;
  logic     [NS-1:0]                 row_vld1;
  logic     [NS-1:0][CFG.CORE_W-1:0] row_data1;
  logic     [NS-1:0][           1:0] row_pop;
  logic     [NS-1:0]                 row_held;
  logic     [NS-1:0][       LVW-1:0] src_rows;
  logic     [NS-1:0]                 st_vld;
  ing_frm_t [NS-1:0]                 st_frm;
  logic     [NS-1:0]                 st_pop;
  logic     [NS-1:0][          15:0] st_lvl;
  logic     [NS-1:0]                 ev_vld;
  ing_ev_t  [NS-1:0]                 ev_data;
  logic     [NS-1:0]                 ev_pop;
  logic     [NS-1:0]                 src_rx_en;
  logic     [NS-1:0]                 src_lost;
  logic     [NS-1:0]                 src_rst;
  // The CPU source's drop events with their frames' inject fields (packet tracer)
  logic                              cpu_ev_vld;
  ing_inj_t                          cpu_ev_inj;
  logic                              trc_hold_vld_r;
  logic     [NS-1:0]                 fq_push;
  logic     [NS-1:0]                 st_held;
  logic     [NS-1:0][          15:0] frames;

  for (genvar p = 0; p < NP; p++) begin : g_port
    logic    [PRAW:0] lvl;
    ing_st_t          st;
    logic    [PSAW:0] slvl;

    ita_ing_port #(
        .CFG(CFG)
    ) u_port (
        .i_rx_clk    (i_rx_clk[p]),
        .i_rx_rst_n  (i_rx_rst_n[p]),
        .i_rx_tvalid (i_rx_tvalid[p]),
        .i_rx_tdata  (i_rx_tdata[p]),
        .i_rx_tkeep  (i_rx_tkeep[p]),
        .i_rx_tlast  (i_rx_tlast[p]),
        .i_rx_tuser  (i_rx_tuser[p]),
        .i_core_clk  (i_core_clk),
        .i_core_rst_n(i_core_rst_n),
        .i_rx_enable (i_rx_enable[p]),
        .i_max_len   (i_max_len[p]),
        .i_init_done (i_init_done),
        .o_pkt_rvalid(pkt_vld[p]),
        .o_pkt_rdata (pkt_data[p]),
        .i_pkt_rready(pkt_pop[p]),
        .o_pkt_rlevel(lvl),
        .o_st_rvalid (st_vld[p]),
        .o_st_rdata  (st),
        .i_st_rready (st_pop[p]),
        .o_st_rlevel (slvl),
        .o_ev_rvalid (ev_vld[p]),
        .o_ev_rdata  (ev_data[p]),
        .i_ev_rready (ev_pop[p]),
        .o_evt_lost  (src_lost[p]),
        .o_src_rst   (src_rst[p])
    );

    assign pkt_lvl[p]    = LVW'(lvl);
    assign st_lvl[p]     = 16'(slvl);
    assign st_frm[p].src = port_t'(p);
    assign st_frm[p].inj = '0;
    assign st_frm[p].st  = st;
    assign src_rx_en[p]  = i_rx_enable[p];
  end

  begin : g_cpu
    logic [CRAW:0] lvl;
    ing_cpu_st_t st;
    logic [CSAW:0] slvl;

    ita_ing_inj #(
        .CFG(CFG)
    ) u_inj (
        .i_ctrl_clk  (i_ctrl_clk),
        .i_ctrl_rst_n(i_ctrl_rst_n),
        .i_inj_tvalid(i_inj_tvalid),
        .o_inj_tready(o_inj_tready),
        .i_inj_tdata (i_inj_tdata),
        .i_inj_tkeep (i_inj_tkeep),
        .i_inj_tlast (i_inj_tlast),
        .i_core_clk  (i_core_clk),
        .i_core_rst_n(i_core_rst_n),
        .i_init_done (i_init_done),
        .o_pkt_rvalid(pkt_vld[NP]),
        .o_pkt_rdata (pkt_data[NP]),
        .i_pkt_rready(pkt_pop[NP]),
        .o_pkt_rlevel(lvl),
        .o_st_rvalid (st_vld[NP]),
        .o_st_rdata  (st),
        .i_st_rready (st_pop[NP]),
        .o_st_rlevel (slvl),
        .o_ev_rvalid (cpu_ev_vld),
        .o_ev_rdata  (ev_data[NP]),
        .o_ev_inj    (cpu_ev_inj),
        .i_ev_rready (ev_pop[NP]),
        .o_src_rst   (src_rst[NP])
    );

    assign pkt_lvl[NP]    = LVW'(lvl);
    assign st_lvl[NP]     = 16'(slvl);
    assign st_frm[NP].src = port_t'(NP);
    assign st_frm[NP].inj = st.inj;
    assign st_frm[NP].st  = st.st;
    // The CPU port has no receive enable and never loses a drop event (back-pressure).
    assign src_rx_en[NP]  = 1'b1;
    assign src_lost[NP]   = 1'b0;
  end

  // -----------------------------------------------------------------------------------------
  // Row prefetch per source: the oldest two rows for the row reader
  // -----------------------------------------------------------------------------------------
  for (genvar s = 0; s < NS; s++) begin : g_pf
    ita_ing_pf #(
        .W(CFG.CORE_W)
    ) u_pf (
        .i_clk    (i_core_clk),
        .i_rst_n  (i_core_rst_n),
        .i_src_rst(src_rst[s]),
        .i_f_vld  (pkt_vld[s]),
        .i_f_data (pkt_data[s]),
        .o_f_pop  (pkt_pop[s]),
        .o_vld0   (row_vld0[s]),
        .o_data0  (row_data0[s]),
        .o_vld1   (row_vld1[s]),
        .o_data1  (row_data1[s]),
        .i_pop    (row_pop[s]),
        .o_held   (row_held[s])
    );

    // Rows of the source visible to the core side: FIFO level and the prefetch register.
    assign src_rows[s] = pkt_lvl[s] + LVW'(row_held[s]);
  end

  // -----------------------------------------------------------------------------------------
  // Core side: scheduler, row reader, packer
  // -----------------------------------------------------------------------------------------
  logic                       fq_vld;
  ing_frm_t                   fq;
  logic                       fq_rdy;
  logic                       adv;
  logic                       flush_ok;
  logic                       row_vld;
  logic      [CFG.CORE_W-1:0] row_data;
  logic                       row_first;
  logic                       row_last;
  logic      [        LW-1:0] row_lanes_m1;
  logic      [        RB-1:0] row_end_byte;
  logic                       row_err;
  logic                       row_trunc;
  sop_meta_t                  row_meta;
  logic                       row2_vld;
  logic      [CFG.CORE_W-1:0] row2_data;
  logic                       row2_last;
  logic      [        RB-1:0] row2_end_byte;
  logic                       row2_err;
  logic                       row2_trunc;
  sop_meta_t                  row2_meta;
  logic      [        LW-1:0] row_ptr;

  ita_ing_pick #(
      .CFG(CFG)
  ) u_pick (
      .i_clk      (i_core_clk),
      .i_rst_n    (i_core_rst_n),
      .i_init_done(i_init_done),
      .i_st_vld   (st_vld),
      .i_st       (st_frm),
      .o_st_pop   (st_pop),
      .i_lvl      (src_rows),
      .i_row_pop  (row_pop),
      .i_src_rst  (src_rst),
      .o_held     (st_held),
      .o_fq_vld   (fq_vld),
      .o_fq       (fq),
      .i_fq_rdy   (fq_rdy),
      .o_push     (fq_push)
  );

  ita_ing_rdr #(
      .CFG(CFG)
  ) u_rdr (
      .i_clk          (i_core_clk),
      .i_rst_n        (i_core_rst_n),
      .i_adv          (adv),
      .i_flush_ok     (flush_ok),
      .i_fq_vld       (fq_vld),
      .i_fq           (fq),
      .o_fq_rdy       (fq_rdy),
      .i_pkt_vld      (row_vld0),
      .i_pkt_data     (row_data0),
      .i_pkt_vld1     (row_vld1),
      .i_pkt_data1    (row_data1),
      .o_row_pop      (row_pop),
      .i_src_rst      (src_rst),
      .i_push         (fq_push),
      .o_row_vld      (row_vld),
      .o_row_data     (row_data),
      .o_row_first    (row_first),
      .o_row_last     (row_last),
      .o_row_lanes_m1 (row_lanes_m1),
      .o_row_end_byte (row_end_byte),
      .o_row_err      (row_err),
      .o_row_trunc    (row_trunc),
      .o_row_meta     (row_meta),
      .o_row2_vld     (row2_vld),
      .o_row2_data    (row2_data),
      .o_row2_last    (row2_last),
      .o_row2_end_byte(row2_end_byte),
      .o_row2_err     (row2_err),
      .o_row2_trunc   (row2_trunc),
      .o_row2_meta    (row2_meta),
      .o_row_ptr      (row_ptr)
  );

  ita_ing_pack #(
      .CFG(CFG)
  ) u_pack (
      .i_clk          (i_core_clk),
      .i_rst_n        (i_core_rst_n),
      .i_ts           (i_ts),
      .o_adv          (adv),
      .i_row_vld      (row_vld),
      .i_row_data     (row_data),
      .i_row_first    (row_first),
      .i_row_last     (row_last),
      .i_row_lanes_m1 (row_lanes_m1),
      .i_row_end_byte (row_end_byte),
      .i_row_err      (row_err),
      .i_row_trunc    (row_trunc),
      .i_row_meta     (row_meta),
      .i_row2_vld     (row2_vld),
      .i_row2_data    (row2_data),
      .i_row2_last    (row2_last),
      .i_row2_end_byte(row2_end_byte),
      .i_row2_err     (row2_err),
      .i_row2_trunc   (row2_trunc),
      .i_row2_meta    (row2_meta),
      .i_row_ptr      (row_ptr),
      .o_flush_ok     (flush_ok),
      .o_core_vld     (o_core_vld),
      .i_core_rdy     (i_core_rdy),
      .o_core_data    (o_core_data),
      .o_core_ctl     (o_core_ctl),
      .o_evt_rx       (o_evt_rx)
  );

  // -----------------------------------------------------------------------------------------
  // Drop events and table
  // -----------------------------------------------------------------------------------------
  ita_ing_evt #(
      .CFG(CFG)
  ) u_evt (
      .i_clk         (i_core_clk),
      .i_rst_n       (i_core_rst_n),
      .i_ev_vld      (ev_vld),
      .i_ev          (ev_data),
      .o_ev_pop      (ev_pop),
      .o_evt_drop_ing(o_evt_drop_ing),
      .o_irq_drop    (o_irq_drop)
  );

  // -----------------------------------------------------------------------------------------
  // Packet-trace tap (chapter "Packet tracer"), registered once: a traced frame's first word
  // taken on the core bus, or the drop event of a traced inject frame (the CPU port is the
  // only traced source). A drop record that meets a start record waits in the hold register;
  // while it waits, a further traced drop event of the CPU source is not popped (its valid is
  // masked), which the inject stream absorbs by back-pressure through its event FIFO, so no
  // record is lost. A start record never waits.
  // -----------------------------------------------------------------------------------------
  trc_tap_t trc_sop;
  trc_tap_t trc_drop;
  localparam int unsigned TRW = $bits(trc_tap_t) - 1;  // a tap's record without its vld
  logic [TRW-1:0] trc_hold_r;
  logic           trc_vld;
  logic [TRW-1:0] trc_rec;

  assign ev_vld[NP] = cpu_ev_vld && !(trc_hold_vld_r && cpu_ev_inj.trace);

  always_comb begin : p_trc
    trc_ing_t rec_s;
    trc_ing_t rec_d;
    rec_s.src_port    = o_core_ctl.meta.src_port;
    rec_s.inj_mode    = o_core_ctl.meta.inj_mode;
    rec_s.inj_port    = o_core_ctl.meta.inj_port;
    rec_s.inj_queue   = o_core_ctl.meta.inj_queue;
    rec_s.len         = o_core_ctl.meta.len;
    rec_s.drop_reason = DROP_NONE;
    rec_s.ts          = o_core_ctl.meta.ts[23:0];
    trc_sop.vld       = o_core_vld && i_core_rdy && o_core_ctl.sop && o_core_ctl.meta.trace;
    trc_sop.id        = o_core_ctl.meta.trace_id;
    trc_sop.last      = 1'b0;
    trc_sop.data      = TRC_DATA_W'(rec_s);
    rec_d.src_port    = port_t'(NP);
    rec_d.inj_mode    = cpu_ev_inj.mode;
    rec_d.inj_port    = cpu_ev_inj.port;
    rec_d.inj_queue   = cpu_ev_inj.tx_queue;
    rec_d.len         = ev_data[NP].bytes;
    rec_d.drop_reason = ev_data[NP].reason;
    rec_d.ts          = '0;
    trc_drop.vld      = ev_vld[NP] && ev_pop[NP] && cpu_ev_inj.trace;
    trc_drop.id       = cpu_ev_inj.trace_id;
    trc_drop.last     = 1'b1;
    trc_drop.data     = TRC_DATA_W'(rec_d);
  end

  // A frame start and a drop record in one cycle: the drop waits in the hold register and
  // leaves in the next cycle without a frame start.
  always_ff @(posedge i_core_clk) begin
    if (!i_core_rst_n) begin
      trc_hold_vld_r <= 1'b0;
    end else begin
      if (trc_sop.vld && trc_drop.vld) trc_hold_vld_r <= 1'b1;
      else if (!trc_sop.vld) trc_hold_vld_r <= 1'b0;
    end
  end

  always_ff @(posedge i_core_clk) begin
    if (trc_sop.vld && trc_drop.vld) trc_hold_r <= trc_drop[TRW-1:0];
  end

  // The tap, registered once (ita_tap_reg): the frame start first, then the held drop.
  ita_tap_reg #(
      .W(TRW),
      .N(3)
  ) u_trc (
      .i_clk  (i_core_clk),
      .i_rst_n(i_core_rst_n),
      .i_vld  ({trc_drop.vld, trc_hold_vld_r, trc_sop.vld}),
      .i_rec  ({trc_drop[TRW-1:0], trc_hold_r, trc_sop[TRW-1:0]}),
      .o_vld  (trc_vld),
      .o_rec  (trc_rec)
  );

  assign o_trc = trc_tap_t'({trc_vld, trc_rec});

  // Frames waiting: status entries in the FIFOs and in the scheduler's head registers.
  for (genvar s = 0; s < NS; s++) begin : g_frames
    assign frames[s] = st_lvl[s] + 16'(st_held[s]);
  end

  ita_ing_tbl #(
      .CFG(CFG)
  ) u_tbl (
      .i_clk      (i_core_clk),
      .i_rst_n    (i_core_rst_n),
      .i_ta_req   (i_ta_req),
      .o_ta_rsp   (o_ta_rsp),
      .i_rows     (src_rows),
      .i_frames   (frames),
      .i_rx_enable(src_rx_en),
      .i_evt_lost (src_lost)
  );

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
  // A traced drop event is popped only with the hold register free.
  a_trc_hold :
  assert property (@(posedge i_core_clk) disable iff (!i_core_rst_n)
      !(trc_drop.vld && trc_hold_vld_r))
  else $error("ita_ing: packet-trace drop record while one waits");
  a_row_pop_valid :
  assert property (@(posedge i_core_clk) disable iff (!i_core_rst_n) (pkt_pop & ~pkt_vld) == '0)
  else $error("ita_ing: packet FIFO popped while empty");

  a_push_onehot :
  assert property (@(posedge i_core_clk) disable iff (!i_core_rst_n) $onehot0(fq_push))
  else $error("ita_ing: more than one frame queued in a cycle");

  // A frame is scheduled from a source only while that source is out of reset.
  a_no_pick_in_reset :
  assert property (@(posedge i_core_clk) disable iff (!i_core_rst_n) (st_pop & src_rst) == '0)
  else $error("ita_ing: frame scheduled from a source in reset");

  a_rx_event_with_start :
  assert property (@(posedge i_core_clk) disable iff (!i_core_rst_n)
      o_evt_rx.vld |-> 32'(o_evt_rx.idx) < NS)
  else $error("ita_ing: receive event for an unknown source");

endmodule : ita_ing
