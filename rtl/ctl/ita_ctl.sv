// ita_ctl: control unit of Itasca-ESW: AXI4-Lite slave, register file, table-access engine,
// interrupt aggregation, configuration outputs and the core timestamp.
//
// Function: the AXI4-Lite front end (ctrl_clk) sends one register request at a time through
// a handshake synchronizer into the register file (core_clk) and gets its answer back through
// a second one. The register file drives the table-access engine (a TA_CTRL write completes
// when its access does), the interrupt aggregation (sticky status, mask, summary; the level
// crosses into ctrl_clk through a two-flop synchronizer as o_irq) and the configuration
// outputs. The init-done input is a status bit and, at its rising edge, the interrupt event
// IRQ_INIT_DONE.
// Latency: a register read takes about 4 ctrl cycles plus 4 core cycles each way of the
// synchronizers; a table access adds the owning unit's time or the timeout.
// Resets: i_core_rst_n and i_ctrl_rst_n are the synchronous resets of their domains (from the
// top's reset synchronizers); either may be asserted at any time. A core reset: a request in
// flight is answered with SLVERR. A control reset (synchronized into core_clk) also returns
// the register file's request state to idle; a table access in flight then runs to its end.
module ita_ctl
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_regs_pkg::*;
  import ita_ctl_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE
) (
    // Core clock and reset. Each reset is used synchronously in its own domain and, through
    // reset synchronizers (the crossing cells' and this unit's), asynchronously towards the
    // other one.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                        i_core_clk,
    input  logic                        i_core_rst_n,
    // Control clock and reset
    input  logic                        i_ctrl_clk,
    input  logic                        i_ctrl_rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // AXI4-Lite slave (ctrl_clk); AWPROT and ARPROT are not used
    input  logic                        i_axi_awvalid,
    output logic                        o_axi_awready,
    input  reg_addr_t                   i_axi_awaddr,
    /* verilator lint_off UNUSEDSIGNAL */  // protection is not checked
    input  logic      [            2:0] i_axi_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        i_axi_wvalid,
    output logic                        o_axi_wready,
    input  reg_data_t                   i_axi_wdata,
    input  logic      [            3:0] i_axi_wstrb,
    output logic                        o_axi_bvalid,
    input  logic                        i_axi_bready,
    output logic      [            1:0] o_axi_bresp,
    input  logic                        i_axi_arvalid,
    output logic                        o_axi_arready,
    input  reg_addr_t                   i_axi_araddr,
    /* verilator lint_off UNUSEDSIGNAL */  // protection is not checked
    input  logic      [            2:0] i_axi_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                        o_axi_rvalid,
    input  logic                        i_axi_rready,
    output reg_data_t                   o_axi_rdata,
    output logic      [            1:0] o_axi_rresp,
    // Interrupt (ctrl_clk), level, active high
    output logic                        o_irq,
    // Table-access bus (core_clk); i_ta_rsp is the OR of the units' responses
    output ta_req_t                     o_ta_req,
    input  ta_rsp_t                     i_ta_rsp,
    // Interrupt event pulses from the units (core_clk, irq_bit_e positions)
    input  logic      [NUM_IRQ_EVT-1:0] i_irq_evt,
    // Init done: AND of the units' init sweeps (core_clk)
    input  logic                        i_init_done,
    // Configuration outputs (core_clk)
    output logic      [ CFG.NPORTS-1:0] o_rx_enable,
    output len_t      [ CFG.NPORTS-1:0] o_max_len,
    output logic      [ CFG.NPORTS-1:0] o_tx_enable,
    output mac_t                        o_router_mac,
    // Free-running core-cycle timestamp (core_clk)
    output ts_t                         o_ts
);

  if (!cfg_check(CFG)) begin : g_cfg_error
    $error("ita_ctl: configuration CFG fails cfg_check");
  end
  if (NUM_IRQ_EVT != 32) begin : g_irq_error
    $error("ita_ctl: the interrupt registers hold 32 event bits");
  end

  // ---------------------------------------------------------------------------------------
  // ctrl_clk: AXI4-Lite front end
  // ---------------------------------------------------------------------------------------
  logic     core_rst_in_ctrl_n;  // core reset, asynchronous assertion (ita_reset_sync)
  logic     core_up_ctrl;  // core domain out of reset: a register of ctrl_clk
  logic     req_vld_ctrl;
  logic     req_rdy_ctrl;
  ctl_req_t req_ctrl;
  logic     rsp_vld_ctrl;
  ctl_rsp_t rsp_ctrl;

  // The core reset tells the front end when requests can cross. Out of ita_reset_sync it
  // asserts without a clock; the front end's request and response registers (busy, request
  // valid, B, R), which only the control reset clears, take its level only after two flops
  // of ctrl_clk, so that all of them see it from the same edge (else busy could clear while
  // B stays empty: a write without a response).
  // Latency: the synchronizers' control sides reset with the core reset at the first or
  // second edge after its assertion, core_up_ctrl falls at the second or third. An answer
  // delivered before that is the real answer of the request in flight; after it none can
  // come, and the request in flight is answered with SLVERR when core_up_ctrl falls: every
  // request gets one response. core_up_ctrl rises at least one edge after the request
  // synchronizer's control side leaves reset, so a request started while it is high always
  // crosses; until then requests are answered with SLVERR at once.
  ita_reset_sync u_core_rst_to_ctrl (
      .i_clk  (i_ctrl_clk),
      .i_rst_n(i_core_rst_n),
      .o_rst_n(core_rst_in_ctrl_n)
  );

  ita_sync_2ff #(
      .W      (1),
      .RST_VAL(1'b0)
  ) u_core_up_sync (
      .i_clk  (i_ctrl_clk),
      .i_rst_n(i_ctrl_rst_n),
      .i_d    (core_rst_in_ctrl_n),
      .o_q    (core_up_ctrl)
  );

  ita_ctl_axi u_axi (
      .i_clk    (i_ctrl_clk),
      .i_rst_n  (i_ctrl_rst_n),
      .i_core_up(core_up_ctrl),
      .i_awvalid(i_axi_awvalid),
      .o_awready(o_axi_awready),
      .i_awaddr (i_axi_awaddr),
      .i_wvalid (i_axi_wvalid),
      .o_wready (o_axi_wready),
      .i_wdata  (i_axi_wdata),
      .i_wstrb  (i_axi_wstrb),
      .o_bvalid (o_axi_bvalid),
      .i_bready (i_axi_bready),
      .o_bresp  (o_axi_bresp),
      .i_arvalid(i_axi_arvalid),
      .o_arready(o_axi_arready),
      .i_araddr (i_axi_araddr),
      .o_rvalid (o_axi_rvalid),
      .i_rready (i_axi_rready),
      .o_rdata  (o_axi_rdata),
      .o_rresp  (o_axi_rresp),
      .o_req_vld(req_vld_ctrl),
      .i_req_rdy(req_rdy_ctrl),
      .o_req    (req_ctrl),
      .i_rsp_vld(rsp_vld_ctrl),
      .i_rsp    (rsp_ctrl)
  );

  // ---------------------------------------------------------------------------------------
  // Crossings: request ctrl -> core, answer core -> ctrl, interrupt level core -> ctrl
  // ---------------------------------------------------------------------------------------
  logic     req_vld_core;
  ctl_req_t req_core;
  logic     rsp_vld_core;
  logic     rsp_rdy_core;
  ctl_rsp_t rsp_core;
  logic     irq_core;

  ita_cdc_handshake #(
      .W($bits(ctl_req_t))
  ) u_req_cdc (
      .i_src_clk  (i_ctrl_clk),
      .i_src_rst_n(i_ctrl_rst_n),
      .i_src_vld  (req_vld_ctrl),
      .o_src_rdy  (req_rdy_ctrl),
      .i_src_data (req_ctrl),
      .i_dst_clk  (i_core_clk),
      .i_dst_rst_n(i_core_rst_n),
      .o_dst_vld  (req_vld_core),
      .o_dst_data (req_core)
  );

  ita_cdc_handshake #(
      .W($bits(ctl_rsp_t))
  ) u_rsp_cdc (
      .i_src_clk  (i_core_clk),
      .i_src_rst_n(i_core_rst_n),
      .i_src_vld  (rsp_vld_core),
      .o_src_rdy  (rsp_rdy_core),
      .i_src_data (rsp_core),
      .i_dst_clk  (i_ctrl_clk),
      .i_dst_rst_n(i_ctrl_rst_n),
      .o_dst_vld  (rsp_vld_ctrl),
      .o_dst_data (rsp_ctrl)
  );

  ita_sync_2ff #(
      .W      (1),
      .RST_VAL(1'b0)
  ) u_irq_sync (
      .i_clk  (i_ctrl_clk),
      .i_rst_n(i_ctrl_rst_n),
      .i_d    (irq_core),
      .o_q    (o_irq)
  );

  // ---------------------------------------------------------------------------------------
  // core_clk: register file, table access, interrupts, timestamp
  // ---------------------------------------------------------------------------------------
  logic                         ctrl_rst_in_core_n;  // control reset, asynchronous assertion
  logic                         ctrl_up_core;  // control domain out of reset: a core register
  logic      [            63:0] ts64;
  logic                         ta_start;
  table_id_e                    ta_table;
  logic                         ta_wr;
  logic                         ta_clr;
  logic      [  TA_INDEX_W-1:0] ta_index;
  logic      [   TA_DATA_W-1:0] ta_wdata;
  logic      [TA_TIMEOUT_W-1:0] ta_timeout;
  logic                         ta_done;
  logic                         ta_err;
  logic                         ta_busy;
  logic      [            31:0] ta_status;
  logic      [   TA_DATA_W-1:0] ta_rdata;
  logic                         ta_irq_timeout;
  logic      [            31:0] irq_clr;
  logic      [            31:0] irq_set;
  logic      [            31:0] irq_mask_we;
  logic      [            31:0] irq_mask_wd;
  logic      [            31:0] irq_status;
  logic      [            31:0] irq_mask;
  logic      [            31:0] irq_pending;
  logic      [            31:0] irq_summary;
  logic      [            31:0] irq_evt;
  logic                         init_done_r;
  logic                         init_rise;

  // The control reset resets the register file's request state: the front end and both
  // synchronizers lose every request and answer in flight with it, so this side must not
  // answer a request from before it. Out of ita_reset_sync it asserts without a clock; the
  // request state selects registers that only the core reset clears (the sequencer's
  // execute state writes the control registers and starts table accesses, the orphan flag),
  // so its level acts only after two flops of core_clk, in one edge for all of them.
  // Latency: the synchronizers' core sides reset at the first or second edge after the
  // assertion, ctrl_up_core falls at the second or third. A request delivered before that
  // is executed and its answer is lost with the answer synchronizer (a request taken by the
  // front end before its reset); the request state is idle from the fall on. ctrl_up_core
  // rises at most five core cycles after the control reset's release, while a request needs
  // at least three control cycles and the crossing to arrive (a_req_ctrl_up).
  ita_reset_sync u_ctrl_rst_to_core (
      .i_clk  (i_core_clk),
      .i_rst_n(i_ctrl_rst_n),
      .o_rst_n(ctrl_rst_in_core_n)
  );

  ita_sync_2ff #(
      .W      (1),
      .RST_VAL(1'b0)
  ) u_ctrl_up_sync (
      .i_clk  (i_core_clk),
      .i_rst_n(i_core_rst_n),
      .i_d    (ctrl_rst_in_core_n),
      .o_q    (ctrl_up_core)
  );

  ita_ctl_ts u_ts (
      .i_clk  (i_core_clk),
      .i_rst_n(i_core_rst_n),
      .o_ts   (o_ts),
      .o_ts64 (ts64)
  );

  ita_ctl_regs #(
      .CFG(CFG)
  ) u_regs (
      .i_clk        (i_core_clk),
      .i_rst_n      (i_core_rst_n),
      .i_ctrl_up    (ctrl_up_core),
      .i_req_vld    (req_vld_core),
      .i_req        (req_core),
      .o_rsp_vld    (rsp_vld_core),
      .i_rsp_rdy    (rsp_rdy_core),
      .o_rsp        (rsp_core),
      .i_init_done  (i_init_done),
      .i_ts64       (ts64),
      .o_ta_start   (ta_start),
      .o_ta_table   (ta_table),
      .o_ta_wr      (ta_wr),
      .o_ta_clr     (ta_clr),
      .o_ta_index   (ta_index),
      .o_ta_wdata   (ta_wdata),
      .o_ta_timeout (ta_timeout),
      .i_ta_busy    (ta_busy),
      .i_ta_done    (ta_done),
      .i_ta_err     (ta_err),
      .i_ta_status  (ta_status),
      .i_ta_rdata   (ta_rdata),
      .o_irq_clr    (irq_clr),
      .o_irq_set    (irq_set),
      .o_irq_mask_we(irq_mask_we),
      .o_irq_mask_wd(irq_mask_wd),
      .i_irq_status (irq_status),
      .i_irq_mask   (irq_mask),
      .i_irq_pending(irq_pending),
      .i_irq_summary(irq_summary),
      .o_rx_enable  (o_rx_enable),
      .o_max_len    (o_max_len),
      .o_tx_enable  (o_tx_enable),
      .o_router_mac (o_router_mac)
  );

  ita_ctl_ta u_ta (
      .i_clk        (i_core_clk),
      .i_rst_n      (i_core_rst_n),
      .i_start      (ta_start),
      .i_table      (ta_table),
      .i_wr         (ta_wr),
      .i_clr        (ta_clr),
      .i_index      (ta_index),
      .i_wdata      (ta_wdata),
      .i_timeout    (ta_timeout),
      .o_done       (ta_done),
      .o_err        (ta_err),
      .o_busy       (ta_busy),
      .o_status     (ta_status),
      .o_rdata      (ta_rdata),
      .o_ta_req     (o_ta_req),
      .i_ta_rsp     (i_ta_rsp),
      .o_irq_timeout(ta_irq_timeout)
  );

  // Init done: its rising edge is an interrupt event (the input is a level from the top).
  always_ff @(posedge i_core_clk) begin
    if (!i_core_rst_n) begin
      init_done_r <= 1'b0;
    end else begin
      init_done_r <= i_init_done;
    end
  end
  assign init_rise = i_init_done && !init_done_r;

  always_comb begin : p_irq_evt
    irq_evt                 = i_irq_evt;
    irq_evt[IRQ_TA_TIMEOUT] = i_irq_evt[IRQ_TA_TIMEOUT] | ta_irq_timeout;
    irq_evt[IRQ_INIT_DONE]  = i_irq_evt[IRQ_INIT_DONE] | init_rise;
  end

  ita_ctl_irq u_irq (
      .i_clk    (i_core_clk),
      .i_rst_n  (i_core_rst_n),
      .i_evt    (irq_evt),
      .i_clr    (irq_clr),
      .i_set    (irq_set),
      .i_mask_we(irq_mask_we),
      .i_mask_wd(irq_mask_wd),
      .o_status (irq_status),
      .o_mask   (irq_mask),
      .o_pending(irq_pending),
      .o_summary(irq_summary),
      .o_irq    (irq_core)
  );

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  // A table-access request leaves only while the register file waits for it.
  a_ta_req_busy :
  assert property (@(posedge i_core_clk) disable iff (!i_core_rst_n) o_ta_req.vld |-> ta_busy)
  else $error("ita_ctl: table-access request outside an access");

endmodule : ita_ctl
