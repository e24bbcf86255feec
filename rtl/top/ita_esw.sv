// ita_esw: top level of the Itasca-ESW shared-buffer switch pipeline.
//
// Function: eight (CFG.NPORTS) MAC-client ports in each direction, a CPU inject and trap
// port pair, an AXI4-Lite control slave and one level interrupt, around the core pipeline
// ING -> PRS -> EM/RSV -> BM -> QM <-> SCH -> PED (specification, "Architecture").
// Clock domains: i_core_clk (pipeline, register file), i_rx_clk[p] and i_tx_clk[p] (MAC
// ports), i_ctrl_clk (AXI4-Lite, CPU ports, interrupt). Every crossing is in a common cell.
// Resets: one active-low input per domain, synchronized inside, used synchronously; they may
// be asserted and released in any order.
// Handshakes: ingress MAC streams have no tready (a receive MAC cannot be stalled); egress,
// CPU and AXI4-Lite streams are valid/ready.
// Latency: each unit's header gives its own; the top adds no register between the units.
module ita_esw
  import ita_cfg_pkg::*;
  import ita_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE,
    parameter int unsigned AXI_ADDR_W = 16
) (
    // Core clock and reset
    input  logic                        i_core_clk,
    input  logic                        i_core_rst_n,
    // Control clock and reset (AXI4-Lite, CPU ports, interrupt)
    input  logic                        i_ctrl_clk,
    input  logic                        i_ctrl_rst_n,
    // MAC receive clocks and resets, one per port
    input  logic [CFG.NPORTS-1:0]       i_rx_clk,
    input  logic [CFG.NPORTS-1:0]       i_rx_rst_n,
    // MAC transmit clocks and resets, one per port
    input  logic [CFG.NPORTS-1:0]       i_tx_clk,
    input  logic [CFG.NPORTS-1:0]       i_tx_rst_n,
    // Ingress AXI4-Stream per MAC port (rx_clk), no tready
    input  logic [CFG.NPORTS-1:0]       i_rx_tvalid,
    input  logic [CFG.NPORTS-1:0][63:0] i_rx_tdata,
    input  logic [CFG.NPORTS-1:0][ 7:0] i_rx_tkeep,
    input  logic [CFG.NPORTS-1:0]       i_rx_tlast,
    input  logic [CFG.NPORTS-1:0]       i_rx_tuser,
    // Egress AXI4-Stream per MAC port (tx_clk), tuser = abort frame; pause level input
    output logic [CFG.NPORTS-1:0]       o_tx_tvalid,
    input  logic [CFG.NPORTS-1:0]       i_tx_tready,
    output logic [CFG.NPORTS-1:0][63:0] o_tx_tdata,
    output logic [CFG.NPORTS-1:0][ 7:0] o_tx_tkeep,
    output logic [CFG.NPORTS-1:0]       o_tx_tlast,
    output logic [CFG.NPORTS-1:0]       o_tx_tuser,
    input  logic [CFG.NPORTS-1:0]       i_tx_pause,
    // CPU inject AXI4-Stream slave (ctrl_clk); each frame starts with the inject header
    input  logic                        i_inj_tvalid,
    output logic                        o_inj_tready,
    input  logic [          63:0]       i_inj_tdata,
    input  logic [           7:0]       i_inj_tkeep,
    input  logic                        i_inj_tlast,
    // CPU trap AXI4-Stream master (ctrl_clk); each frame starts with the trap header
    output logic                        o_trap_tvalid,
    input  logic                        i_trap_tready,
    output logic [          63:0]       o_trap_tdata,
    output logic [           7:0]       o_trap_tkeep,
    output logic                        o_trap_tlast,
    output logic                        o_trap_tuser,
    // AXI4-Lite control slave (ctrl_clk)
    input  logic                        i_axi_awvalid,
    output logic                        o_axi_awready,
    input  logic [AXI_ADDR_W-1:0]       i_axi_awaddr,
    input  logic [           2:0]       i_axi_awprot,
    input  logic                        i_axi_wvalid,
    output logic                        o_axi_wready,
    input  logic [          31:0]       i_axi_wdata,
    input  logic [           3:0]       i_axi_wstrb,
    output logic                        o_axi_bvalid,
    input  logic                        i_axi_bready,
    output logic [           1:0]       o_axi_bresp,
    input  logic                        i_axi_arvalid,
    output logic                        o_axi_arready,
    input  logic [AXI_ADDR_W-1:0]       i_axi_araddr,
    input  logic [           2:0]       i_axi_arprot,
    output logic                        o_axi_rvalid,
    input  logic                        i_axi_rready,
    output logic [          31:0]       o_axi_rdata,
    output logic [           1:0]       o_axi_rresp,
    // Interrupt (ctrl_clk), level, active high
    output logic                        o_irq
);

  if (!cfg_check(CFG)) begin : g_cfg_error
    $error("ita_esw: configuration CFG fails cfg_check");
  end

  localparam int unsigned NP = CFG.NPORTS;
  localparam int unsigned NQ_ALL = total_queues(CFG);
  localparam int unsigned BM_RD_LAT = ita_bm_pkg::BM_RD_LAT;  // cell read request to data

  // -----------------------------------------------------------------------------------------
  // Resets: one synchronizer per domain; every unit uses the synchronized reset
  // -----------------------------------------------------------------------------------------
  logic          core_rst_n;
  logic          ctrl_rst_n;
  logic [NP-1:0] rx_rst_n;
  logic [NP-1:0] tx_rst_n;

  ita_reset_sync u_core_rst (
      .i_clk  (i_core_clk),
      .i_rst_n(i_core_rst_n),
      .o_rst_n(core_rst_n)
  );

  ita_reset_sync u_ctrl_rst (
      .i_clk  (i_ctrl_clk),
      .i_rst_n(i_ctrl_rst_n),
      .o_rst_n(ctrl_rst_n)
  );

  for (genvar p = 0; p < NP; p++) begin : g_port_rst
    ita_reset_sync u_rx_rst (
        .i_clk  (i_rx_clk[p]),
        .i_rst_n(i_rx_rst_n[p]),
        .o_rst_n(rx_rst_n[p])
    );
    ita_reset_sync u_tx_rst (
        .i_clk  (i_tx_clk[p]),
        .i_rst_n(i_tx_rst_n[p]),
        .o_rst_n(tx_rst_n[p])
    );
  end

  // -----------------------------------------------------------------------------------------
  // Nets between the units
  // -----------------------------------------------------------------------------------------
  // Control unit outputs
  ta_req_t                         ta_req;
  ta_rsp_t                         ta_rsp;
  ts_t                             ts;
  logic          [         NP-1:0] rx_enable;
  len_t          [         NP-1:0] max_len;
  logic          [         NP-1:0] tx_enable;
  mac_t                            router_mac;
  logic          [NUM_IRQ_EVT-1:0] irq_evt;
  logic                            init_done;
  // Table-access responses of the units (ORed into ta_rsp)
  ta_rsp_t                         ing_ta_rsp;
  ta_rsp_t                         rsv_ta_rsp;
  ta_rsp_t                         lpm_ta_rsp;
  ta_rsp_t                         em_ta_rsp;
  ta_rsp_t                         bm_ta_rsp;
  ta_rsp_t                         qm_ta_rsp;
  ta_rsp_t                         mcr_ta_rsp;
  ta_rsp_t                         sch_ta_rsp;
  ta_rsp_t                         ped_ta_rsp;
  ta_rsp_t                         obs_ta_rsp;
  // Init sweeps
  logic                            rsv_init_done;
  logic                            lpm_init_done;
  logic                            em_init_done;
  logic                            bm_init_done;
  logic                            qm_init_done;
  logic                            mcr_init_done;
  logic                            obs_init_done;
  logic                            ped_init_done;
  // Core bus ING -> PRS
  logic                            ing_vld;
  logic                            ing_rdy;
  logic          [ CFG.CORE_W-1:0] ing_data;
  core_ctl_t                       ing_ctl;
  // Words PRS -> BM
  logic                            prs_vld;
  logic                            prs_rdy;
  logic          [ CFG.CORE_W-1:0] prs_data;
  core_ctl_t                       prs_ctl;
  // Parse result PRS -> RSV, credits BM -> PRS
  logic                            res_vld;
  parse_result_t                   res;
  logic                            res_credit;
  logic                            res_hold;
  // Lookups RSV <-> EM
  logic                            lkp_vld;
  em_key_t                         lkp_dkey;
  em_key_t                         lkp_skey;
  logic                            lkp_learn;
  port_t                           lkp_port;
  logic                            em_vld;
  em_result_t                      em_dst;
  em_result_t                      em_src;
  logic                            em_ta_stall;
  logic                            rsv_ta_stall;
  // Prefix lookup RSV <-> LPM
  lpm_key_t                        lpm_key;
  lpm_result_t                     lpm_res;
  logic                            lpm_ta_stall;
  // Descriptor RSV -> BM
  logic                            desc_vld;
  pkt_desc_t                       desc;
  // Queueing BM -> QM <-> SCH -> PED
  enq_req_t                        enq;
  pd_cnt_t                         pd_free;
  deq_req_t                        deq_req;
  deq_rsp_t                        deq_rsp;
  pd_cnt_t       [     NQ_ALL-1:0] q_pkts;
  // Occupancy in cells: per global queue and per port for the admission, per global queue
  // for the watermarks (QM), used cells of the buffer (BM)
  adm_cells_t    [     NQ_ALL-1:0] q_cells;
  adm_cells_t    [           NP:0] port_cells;
  cell_cnt_t     [     NQ_ALL-1:0] q_cells_wm;
  cell_cnt_t                       buf_used;
  logic                            deq_hold;
  // Multicast BM <-> MCR
  mc_frame_t                       mc_frm;
  logic                            mc_frm_rdy;
  mc_copy_req_t                    mc_copy;
  logic                            mc_copy_rdy;
  mc_copy_res_t                    mc_res;
  logic          [           NP:0] credit_ret;
  logic          [           NP:0] pause;
  // Cell reads PED <-> BM
  cell_rd_req_t                    rd_req;
  cell_rd_rsp_t                    rd_rsp;
  logic          [ CFG.CORE_W-1:0] rd_data;
  logic                            rd_hold;
  // Events
  evt_bus_t                        evt;
  cnt_evt_t                        ped_evt_drop;
  logic                            ped_evt_drop_busy;
  // Packet-trace taps, one per stage (indexed by trc_stage_e), into the tracer of OBS
  trc_bus_t                        trc;
  // Capture tap of BM (realigned cell words and joins) into the capture buffer of OBS
  cap_tap_t                        cap_tap;
  logic          [ CFG.CORE_W-1:0] cap_data;
  // Interrupt event pulses
  logic                            irq_ing_drop;
  logic                            irq_prs_malformed;
  logic                            irq_bm_exhausted;
  logic                            irq_bm_no_pd;
  logic                            irq_ped_underrun;
  logic                            irq_rsv_trap;
  logic                            irq_mcr_drop;
  logic                            irq_lpm_drained;
  logic                            irq_em_learn_fail;
  logic                            irq_em_learn_ntf;
  logic                            irq_em_age_out;
  logic                            irq_obs_trace;
  logic                            irq_obs_capture;

  // -----------------------------------------------------------------------------------------
  // CTL: AXI4-Lite, register file, table access, interrupts
  // -----------------------------------------------------------------------------------------
  ita_ctl #(
      .CFG(CFG)
  ) u_ctl (
      .i_core_clk   (i_core_clk),
      .i_core_rst_n (core_rst_n),
      .i_ctrl_clk   (i_ctrl_clk),
      .i_ctrl_rst_n (ctrl_rst_n),
      .i_axi_awvalid(i_axi_awvalid),
      .o_axi_awready(o_axi_awready),
      .i_axi_awaddr (i_axi_awaddr),
      .i_axi_awprot (i_axi_awprot),
      .i_axi_wvalid (i_axi_wvalid),
      .o_axi_wready (o_axi_wready),
      .i_axi_wdata  (i_axi_wdata),
      .i_axi_wstrb  (i_axi_wstrb),
      .o_axi_bvalid (o_axi_bvalid),
      .i_axi_bready (i_axi_bready),
      .o_axi_bresp  (o_axi_bresp),
      .i_axi_arvalid(i_axi_arvalid),
      .o_axi_arready(o_axi_arready),
      .i_axi_araddr (i_axi_araddr),
      .i_axi_arprot (i_axi_arprot),
      .o_axi_rvalid (o_axi_rvalid),
      .i_axi_rready (i_axi_rready),
      .o_axi_rdata  (o_axi_rdata),
      .o_axi_rresp  (o_axi_rresp),
      .o_irq        (o_irq),
      .o_ta_req     (ta_req),
      .i_ta_rsp     (ta_rsp),
      .i_irq_evt    (irq_evt),
      .i_init_done  (init_done),
      .o_rx_enable  (rx_enable),
      .o_max_len    (max_len),
      .o_tx_enable  (tx_enable),
      .o_router_mac (router_mac),
      .o_ts         (ts)
  );

  // Exactly one unit answers an access; the others drive zeros.
  assign ta_rsp = ing_ta_rsp | rsv_ta_rsp | lpm_ta_rsp | em_ta_rsp | bm_ta_rsp | qm_ta_rsp |
      mcr_ta_rsp | sch_ta_rsp | ped_ta_rsp | obs_ta_rsp;

  assign init_done = rsv_init_done & lpm_init_done & em_init_done & bm_init_done & qm_init_done &
      mcr_init_done & obs_init_done & ped_init_done;

  always_comb begin
    irq_evt                    = '0;
    irq_evt[IRQ_ING_DROP]      = irq_ing_drop;
    irq_evt[IRQ_PRS_MALFORMED] = irq_prs_malformed;
    irq_evt[IRQ_BM_EXHAUSTED]  = irq_bm_exhausted;
    irq_evt[IRQ_BM_NO_PD]      = irq_bm_no_pd;
    irq_evt[IRQ_PED_UNDERRUN]  = irq_ped_underrun;
    irq_evt[IRQ_RSV_TRAP]      = irq_rsv_trap;
    irq_evt[IRQ_MCR_DROP]      = irq_mcr_drop;
    irq_evt[IRQ_LPM_DRAINED]   = irq_lpm_drained;
    irq_evt[IRQ_EM_LEARN_FAIL] = irq_em_learn_fail;
    irq_evt[IRQ_EM_LEARN_NTF]  = irq_em_learn_ntf;
    irq_evt[IRQ_EM_AGE_OUT]    = irq_em_age_out;
    irq_evt[IRQ_OBS_TRACE]     = irq_obs_trace;
    irq_evt[IRQ_OBS_CAPTURE]   = irq_obs_capture;
  end

  // -----------------------------------------------------------------------------------------
  // ING: ingress aggregator
  // -----------------------------------------------------------------------------------------
  ita_ing #(
      .CFG(CFG)
  ) u_ing (
      .i_core_clk    (i_core_clk),
      .i_core_rst_n  (core_rst_n),
      .i_rx_clk      (i_rx_clk),
      .i_rx_rst_n    (rx_rst_n),
      .i_rx_tvalid   (i_rx_tvalid),
      .i_rx_tdata    (i_rx_tdata),
      .i_rx_tkeep    (i_rx_tkeep),
      .i_rx_tlast    (i_rx_tlast),
      .i_rx_tuser    (i_rx_tuser),
      .i_ctrl_clk    (i_ctrl_clk),
      .i_ctrl_rst_n  (ctrl_rst_n),
      .i_inj_tvalid  (i_inj_tvalid),
      .o_inj_tready  (o_inj_tready),
      .i_inj_tdata   (i_inj_tdata),
      .i_inj_tkeep   (i_inj_tkeep),
      .i_inj_tlast   (i_inj_tlast),
      .i_rx_enable   (rx_enable),
      .i_max_len     (max_len),
      .i_init_done   (init_done),
      .i_ts          (ts),
      .i_ta_req      (ta_req),
      .o_ta_rsp      (ing_ta_rsp),
      .o_core_vld    (ing_vld),
      .i_core_rdy    (ing_rdy),
      .o_core_data   (ing_data),
      .o_core_ctl    (ing_ctl),
      .o_evt_rx      (evt.rx),
      .o_evt_drop_ing(evt.drop_ing),
      .o_trc         (trc[TRC_ING]),
      .o_irq_drop    (irq_ing_drop)
  );

  // -----------------------------------------------------------------------------------------
  // PRS: header parser
  // -----------------------------------------------------------------------------------------
  // A table access that claims a lookup slot holds the next parse result one cycle.
  assign res_hold = em_ta_stall | rsv_ta_stall | lpm_ta_stall;

  ita_prs #(
      .CFG(CFG)
  ) u_prs (
      .i_clk          (i_core_clk),
      .i_rst_n        (core_rst_n),
      .i_vld          (ing_vld),
      .o_rdy          (ing_rdy),
      .i_data         (ing_data),
      .i_ctl          (ing_ctl),
      .o_vld          (prs_vld),
      .i_rdy          (prs_rdy),
      .o_data         (prs_data),
      .o_ctl          (prs_ctl),
      .o_res_vld      (res_vld),
      .o_res          (res),
      .i_res_credit   (res_credit),
      .i_res_hold     (res_hold),
      .o_irq_malformed(irq_prs_malformed)
  );

  // -----------------------------------------------------------------------------------------
  // RSV and EM: lookups and the forwarding decision
  // -----------------------------------------------------------------------------------------
  ita_rsv #(
      .CFG(CFG)
  ) u_rsv (
      .i_clk       (i_core_clk),
      .i_rst_n     (core_rst_n),
      .i_res_vld   (res_vld),
      .i_res       (res),
      .i_router_mac(router_mac),
      .o_lkp_vld   (lkp_vld),
      .o_lkp_dkey  (lkp_dkey),
      .o_lkp_skey  (lkp_skey),
      .o_lkp_learn (lkp_learn),
      .o_lkp_port  (lkp_port),
      .i_em_vld    (em_vld),
      .i_em_dst    (em_dst),
      .i_em_src    (em_src),
      .o_lpm_key   (lpm_key),
      .i_lpm_res   (lpm_res),
      .i_ta_req    (ta_req),
      .o_ta_rsp    (rsv_ta_rsp),
      .o_ta_stall  (rsv_ta_stall),
      .o_desc_vld  (desc_vld),
      .o_desc      (desc),
      .o_trc_em    (trc[TRC_EM]),
      .o_trc_lpm   (trc[TRC_LPM]),
      .o_irq_trap  (irq_rsv_trap),
      .o_init_done (rsv_init_done)
  );

  // -----------------------------------------------------------------------------------------
  // LPM: prefix-match engine, keyed by the resolver at its stage 0
  // -----------------------------------------------------------------------------------------
  ita_lpm #(
      .CFG(CFG)
  ) u_lpm (
      .i_clk        (i_core_clk),
      .i_rst_n      (core_rst_n),
      .i_key        (lpm_key),
      .o_res        (lpm_res),
      .i_ta_req     (ta_req),
      .o_ta_rsp     (lpm_ta_rsp),
      .o_ta_stall   (lpm_ta_stall),
      .o_irq_drained(irq_lpm_drained),
      .o_init_done  (lpm_init_done)
  );

  // The learn engine and the aging sweeper sit inside EM; learning and aging are off after
  // reset (TBL_EM_CFG).
  ita_em #(
      .CFG(CFG)
  ) u_em (
      .i_clk           (i_core_clk),
      .i_rst_n         (core_rst_n),
      .i_lkp_vld       (lkp_vld),
      .i_lkp_dkey      (lkp_dkey),
      .i_lkp_skey      (lkp_skey),
      .i_lkp_learn     (lkp_learn),
      .i_lkp_port      (lkp_port),
      .o_res_vld       (em_vld),
      .o_res_dst       (em_dst),
      .o_res_src       (em_src),
      .i_ta_req        (ta_req),
      .o_ta_rsp        (em_ta_rsp),
      .o_ta_stall      (em_ta_stall),
      .o_evt_em        (evt.em),
      .o_irq_learn_fail(irq_em_learn_fail),
      .o_irq_learn_ntf (irq_em_learn_ntf),
      .o_irq_age_out   (irq_em_age_out),
      .o_init_done     (em_init_done)
  );

  // -----------------------------------------------------------------------------------------
  // BM: buffer manager
  // -----------------------------------------------------------------------------------------
  ita_bm #(
      .CFG(CFG)
  ) u_bm (
      .i_clk              (i_core_clk),
      .i_rst_n            (core_rst_n),
      .i_vld              (prs_vld),
      .o_rdy              (prs_rdy),
      .i_data             (prs_data),
      .i_ctl              (prs_ctl),
      .i_desc_vld         (desc_vld),
      .i_desc             (desc),
      .o_res_credit       (res_credit),
      .o_enq              (enq),
      .i_pd_free          (pd_free),
      .i_q_cells          (q_cells),
      .i_port_cells       (port_cells),
      .o_buf_used         (buf_used),
      .o_mc_frm           (mc_frm),
      .i_mc_frm_rdy       (mc_frm_rdy),
      .i_mc_copy          (mc_copy),
      .o_mc_copy_rdy      (mc_copy_rdy),
      .o_mc_res           (mc_res),
      .i_rd_req           (rd_req),
      .o_rd_rsp           (rd_rsp),
      .o_rd_data          (rd_data),
      .o_rd_hold          (rd_hold),
      .i_ta_req           (ta_req),
      .o_ta_rsp           (bm_ta_rsp),
      .o_evt_qdrop        (evt.qdrop),
      .o_evt_drop_core    (evt.drop_core),
      .i_evt_drop_ped     (ped_evt_drop),
      .o_evt_drop_ped_busy(ped_evt_drop_busy),
      .o_irq_exhausted    (irq_bm_exhausted),
      .o_irq_no_pd        (irq_bm_no_pd),
      .o_cap_tap          (cap_tap),
      .o_cap_data         (cap_data),
      .o_trc_bm           (trc[TRC_BM]),
      .o_trc_mcr          (trc[TRC_MCR]),
      .o_init_done        (bm_init_done)
  );

  // -----------------------------------------------------------------------------------------
  // MCR: multicast replicator (its copies reach QM through BM's enqueue stage)
  // -----------------------------------------------------------------------------------------
  ita_mcr #(
      .CFG(CFG)
  ) u_mcr (
      .i_clk      (i_core_clk),
      .i_rst_n    (core_rst_n),
      .i_frm      (mc_frm),
      .o_frm_rdy  (mc_frm_rdy),
      .o_copy     (mc_copy),
      .i_copy_rdy (mc_copy_rdy),
      .i_res      (mc_res),
      .i_ta_req   (ta_req),
      .o_ta_rsp   (mcr_ta_rsp),
      .o_evt_copy (evt.mc_copy),
      .o_evt_qdrop(evt.mc_qdrop),
      .o_evt_drop (evt.mc_drop),
      .o_irq_drop (irq_mcr_drop),
      .o_init_done(mcr_init_done)
  );

  // -----------------------------------------------------------------------------------------
  // QM: queue manager
  // -----------------------------------------------------------------------------------------
  ita_qm #(
      .CFG(CFG)
  ) u_qm (
      .i_clk       (i_core_clk),
      .i_rst_n     (core_rst_n),
      .i_ts        (ts),
      .i_enq       (enq),
      .o_pd_free   (pd_free),
      .i_deq       (deq_req),
      .o_deq_rsp   (deq_rsp),
      .o_q_pkts    (q_pkts),
      .o_q_cells   (q_cells),
      .o_port_cells(port_cells),
      .o_q_cells_wm(q_cells_wm),
      .o_deq_hold  (deq_hold),
      .o_evt_enq   (evt.enq),
      .o_evt_deq   (evt.deq),
      .i_ta_req    (ta_req),
      .o_ta_rsp    (qm_ta_rsp),
      .o_init_done (qm_init_done)
  );

  // -----------------------------------------------------------------------------------------
  // SCH: egress scheduler
  // -----------------------------------------------------------------------------------------
  ita_sch #(
      .CFG    (CFG),
      .DEQ_LAT(ita_qm_pkg::QM_DEQ_LAT)
  ) u_sch (
      .i_clk       (i_core_clk),
      .i_rst_n     (core_rst_n),
      .i_q_pkts    (q_pkts),
      .i_deq_rsp   (deq_rsp),
      .i_credit_ret(credit_ret),
      .i_pause     (pause),
      .i_deq_hold  (deq_hold),
      .o_deq_req   (deq_req),
      .i_ta_req    (ta_req),
      .o_ta_rsp    (sch_ta_rsp)
  );

  // -----------------------------------------------------------------------------------------
  // PED: dispatcher, egress FIFOs, crossings into the MAC and control clocks
  // -----------------------------------------------------------------------------------------
  ita_ped #(
      .CFG        (CFG),
      .BM_RD_LAT  (BM_RD_LAT),
      .BM_HOLD_GAP(ita_bm_pkg::BM_HOLD_GAP)
  ) u_ped (
      .i_clk          (i_core_clk),
      .i_rst_n        (core_rst_n),
      .i_deq_rsp      (deq_rsp),
      .o_credit_ret   (credit_ret),
      .o_pause        (pause),
      .o_rd_req       (rd_req),
      .i_rd_rsp       (rd_rsp),
      .i_rd_data      (rd_data),
      .i_rd_hold      (rd_hold),
      .i_tx_enable    (tx_enable),
      .i_router_mac   (router_mac),
      .o_init_done    (ped_init_done),
      .i_ta_req       (ta_req),
      .o_ta_rsp       (ped_ta_rsp),
      .i_ts           (ts),
      .o_evt_tx       (evt.tx),
      .o_evt_drop     (ped_evt_drop),
      .i_evt_drop_busy(ped_evt_drop_busy),
      .o_irq_underrun (irq_ped_underrun),
      .o_trc_edit     (trc[TRC_EDIT]),
      .o_trc_tx       (trc[TRC_TX]),
      .i_tx_clk       (i_tx_clk),
      .i_tx_rst_n     (tx_rst_n),
      .o_tx_tvalid    (o_tx_tvalid),
      .i_tx_tready    (i_tx_tready),
      .o_tx_tdata     (o_tx_tdata),
      .o_tx_tkeep     (o_tx_tkeep),
      .o_tx_tlast     (o_tx_tlast),
      .o_tx_tuser     (o_tx_tuser),
      .i_tx_pause     (i_tx_pause),
      .i_ctrl_clk     (i_ctrl_clk),
      .i_ctrl_rst_n   (ctrl_rst_n),
      .o_trap_tvalid  (o_trap_tvalid),
      .i_trap_tready  (i_trap_tready),
      .o_trap_tdata   (o_trap_tdata),
      .o_trap_tkeep   (o_trap_tkeep),
      .o_trap_tlast   (o_trap_tlast),
      .o_trap_tuser   (o_trap_tuser)
  );

  // -----------------------------------------------------------------------------------------
  // Packet-trace taps of the top-level signals (PRS, RSV, ENQ, DEQ)
  // -----------------------------------------------------------------------------------------
  ita_esw_trc u_trc (
      .i_clk     (i_core_clk),
      .i_rst_n   (core_rst_n),
      .i_ts      (ts),
      .i_res_vld (res_vld),
      .i_res     (res),
      .i_desc_vld(desc_vld),
      .i_desc    (desc),
      .i_enq     (enq),
      .i_deq_rsp (deq_rsp),
      .o_trc_prs (trc[TRC_PRS]),
      .o_trc_rsv (trc[TRC_RSV]),
      .o_trc_enq (trc[TRC_ENQ]),
      .o_trc_deq (trc[TRC_DEQ])
  );

  // -----------------------------------------------------------------------------------------
  // OBS: counter engine
  // -----------------------------------------------------------------------------------------
  ita_obs #(
      .CFG(CFG)
  ) u_obs (
      .i_clk        (i_core_clk),
      .i_rst_n      (core_rst_n),
      .i_evt        (evt),
      .i_ts         (ts),
      .i_deq_rsp    (deq_rsp),
      .i_q_cells    (q_cells_wm),
      .i_buf_used   (buf_used),
      .i_snap_req   (1'b0),
      .i_res_vld    (res_vld),
      .i_res        (res),
      .i_cap_tap    (cap_tap),
      .i_cap_data   (cap_data),
      .o_irq_capture(irq_obs_capture),
      .i_trc        (trc),
      .o_irq_trace  (irq_obs_trace),
      .i_init_done  (init_done),
      .i_ta_req     (ta_req),
      .o_ta_rsp     (obs_ta_rsp),
      .o_init_done  (obs_init_done)
  );

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
  // The responses are ORed: at most one unit may answer in a cycle.
  a_ta_rsp_onehot :
  assert property (@(posedge i_core_clk) disable iff (!core_rst_n) $onehot0(
      {
        ing_ta_rsp.vld,
        rsv_ta_rsp.vld,
        lpm_ta_rsp.vld,
        em_ta_rsp.vld,
        bm_ta_rsp.vld,
        qm_ta_rsp.vld,
        mcr_ta_rsp.vld,
        sch_ta_rsp.vld,
        ped_ta_rsp.vld,
        obs_ta_rsp.vld
      }
  ))
  else $error("ita_esw: more than one unit answered a table access in one cycle");

endmodule : ita_esw
