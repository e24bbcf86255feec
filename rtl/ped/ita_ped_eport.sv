// ita_ped_eport: egress path of one port after the dispatcher.
//
// Function: the core-side egress FIFO (eg_words() core words; its free entries are the read
// credits of the port's read context), the trap header FIFO (CPU port), the gearbox to 64-bit
// beats, the transmit FIFO (ita_async_fifo in packet mode) into the port clock and the
// AXI4-Stream master. Pause: i_tx_pause (tx_clk level) holds a new frame's first beat on the
// transmit side (no crossing), and crosses into core_clk for the scheduler through the one
// two-flop synchronizer of the port (MAC ports; the CPU port has no pause). The transmit
// side's underrun toggle crosses into core_clk as a one-cycle pulse.
// Latency: dispatcher write in cycle t, first beat into the transmit FIFO in t+2 (FIFO
// read t+1, gearbox register), visible to the port clock 3 to 4 of its cycles after the
// commit; o_pause 2 to 3 core cycles after i_tx_pause.
// Credits: i_rd_take (a read or bubble for this port granted) takes one, the gearbox taking
// a word returns one and so does the editor for a slot that writes no word (i_slot_ret), so
// the core-side FIFO never overflows (asserted).
module ita_ped_eport
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_ped_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE,
    parameter bit IS_CPU = 1'b0,
    parameter int unsigned BM_RD_LAT = 3
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // Read credits
    input  logic                         i_rd_take,
    input  logic                         i_slot_ret,
    output logic                         o_eg_avail,
    // Dispatcher write
    input  logic                         i_wvalid,
    input  ped_eg_ctl_t                  i_wctl,
    input  logic        [CFG.CORE_W-1:0] i_wdata,
    input  logic                         i_hdr_vld,   // CPU port: the frame's trap header
    input  logic        [TRAP_HDR_W-1:0] i_hdr,
    // To the scheduler and the interrupt (core_clk)
    output logic                         o_pause,
    output logic                         o_underrun,
    // Port clock domain
    input  logic                         i_tx_clk,
    input  logic                         i_tx_rst_n,
    output logic                         o_tvalid,
    input  logic                         i_tready,
    output logic        [          63:0] o_tdata,
    output logic        [           7:0] o_tkeep,
    output logic                         o_tlast,
    output logic                         o_tuser,
    input  logic                         i_tx_pause
);

  localparam int unsigned EGW = eg_words(CFG);
  localparam bit CUT = cut_through(CFG, BM_RD_LAT);
  localparam int unsigned TAW = tx_aw(CFG, BM_RD_LAT, IS_CPU);
  localparam int unsigned EG_ENTRY_W = $bits(ped_eg_ctl_t) + CFG.CORE_W;

  // -----------------------------------------------------------------------------------------
  // Core-side egress FIFO and its credits
  // -----------------------------------------------------------------------------------------
  logic                         eg_wready;
  logic                         eg_rvalid;
  logic                         eg_pop;
  ped_eg_ctl_t                  eg_ctl;
  logic        [CFG.CORE_W-1:0] eg_data;
  logic        [ $clog2(EGW):0] eg_count;
  logic        [ $clog2(EGW):0] cred_count;

  ita_sync_fifo #(
      .W(EG_ENTRY_W),
      .D(EGW)
  ) u_eg_fifo (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_wvalid(i_wvalid),
      .o_wready(eg_wready),
      .i_wdata ({i_wctl, i_wdata}),
      .o_rvalid(eg_rvalid),
      .i_rready(eg_pop),
      .o_rdata ({eg_ctl, eg_data}),
      .o_count (eg_count)
  );

  // Credit counter with two returns per cycle (gearbox, editor) and one take.
  logic [$clog2(EGW):0] cred_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cred_r <= ($clog2(EGW) + 1)'(EGW);
    end else begin
      cred_r <= cred_r - ($clog2(EGW) + 1)'(i_rd_take) + ($clog2(EGW) + 1)'(eg_pop) +
          ($clog2(EGW) + 1)'(i_slot_ret);
    end
  end

  assign cred_count = cred_r;
  assign o_eg_avail = (cred_r != '0);

  a_no_take_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_take |-> o_eg_avail)
  else $error("ita_ped_eport: read credit taken with none left");

  // -----------------------------------------------------------------------------------------
  // Trap header FIFO (CPU port)
  // -----------------------------------------------------------------------------------------
  logic                  hdr_vld;
  logic                  hdr_pop;
  logic [TRAP_HDR_W-1:0] hdr;

  if (IS_CPU) begin : g_hdr
    logic                 hdr_wready;
    logic [$clog2(EGW):0] hdr_count;
    logic                 unused_hdr_count;

    ita_sync_fifo #(
        .W(TRAP_HDR_W),
        .D(EGW)
    ) u_hdr_fifo (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_wvalid(i_hdr_vld),
        .o_wready(hdr_wready),
        .i_wdata (i_hdr),
        .o_rvalid(hdr_vld),
        .i_rready(hdr_pop),
        .o_rdata (hdr),
        .o_count (hdr_count)
    );

    assign unused_hdr_count = ^hdr_count;

    // Each frame has at least one word in the egress FIFO or the gearbox until its header
    // is taken, so the header FIFO (as deep as the egress FIFO) never overflows.
    a_hdr_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hdr_vld |-> hdr_wready)
    else $error("ita_ped_eport: trap header FIFO overflow");
  end else begin : g_no_hdr
    logic unused_hdr;
    assign hdr_vld    = 1'b0;
    assign hdr        = '0;
    assign unused_hdr = ^{i_hdr_vld, i_hdr, hdr_pop};
  end

  // -----------------------------------------------------------------------------------------
  // Gearbox and transmit FIFO
  // -----------------------------------------------------------------------------------------
  logic              tf_wvalid;
  ped_beat_t         tf_wbeat;
  logic              tf_commit;
  logic              tf_wfull;
  logic      [TAW:0] tf_wfree;
  logic              tf_rvalid;
  ped_beat_t         tf_rbeat;
  logic              tf_rready;
  logic      [TAW:0] tf_rlevel;

  ita_ped_gearbox #(
      .CFG   (CFG),
      .IS_CPU(IS_CPU),
      .CUT   (CUT)
  ) u_gearbox (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_vld    (eg_rvalid),
      .i_ctl    (eg_ctl),
      .i_data   (eg_data),
      .o_pop    (eg_pop),
      .i_hdr_vld(hdr_vld),
      .i_hdr    (hdr),
      .o_hdr_pop(hdr_pop),
      .o_wvalid (tf_wvalid),
      .o_wbeat  (tf_wbeat),
      .o_commit (tf_commit),
      .i_wfull  (tf_wfull)
  );

  ita_async_fifo #(
      .W  ($bits(ped_beat_t)),
      .AW (TAW),
      .PKT(1'b1)
  ) u_tx_fifo (
      .i_wclk   (i_clk),
      .i_wrst_n (i_rst_n),
      .i_wvalid (tf_wvalid),
      .i_wdata  (tf_wbeat),
      .o_wfull  (tf_wfull),
      .o_wfree  (tf_wfree),
      .i_wcommit(tf_commit),
      .i_wrewind(1'b0),
      .i_rclk   (i_tx_clk),
      .i_rrst_n (i_tx_rst_n),
      .o_rvalid (tf_rvalid),
      .o_rdata  (tf_rbeat),
      .i_rready (tf_rready),
      .o_rlevel (tf_rlevel)
  );

  // -----------------------------------------------------------------------------------------
  // Transmit side (port clock)
  // -----------------------------------------------------------------------------------------
  logic underrun_tgl;
  logic underrun_tgl_core;
  logic underrun_tgl_q;

  ita_ped_tx u_tx (
      .i_clk         (i_tx_clk),
      .i_rst_n       (i_tx_rst_n),
      .i_core_rst_n  (i_rst_n),
      .i_pause       (i_tx_pause),
      .i_rvalid      (tf_rvalid),
      .i_rbeat       (tf_rbeat),
      .o_rready      (tf_rready),
      .o_tvalid      (o_tvalid),
      .i_tready      (i_tready),
      .o_tdata       (o_tdata),
      .o_tkeep       (o_tkeep),
      .o_tlast       (o_tlast),
      .o_tuser       (o_tuser),
      .o_underrun_tgl(underrun_tgl)
  );

  ita_sync_2ff #(
      .W      (1),
      .RST_VAL(1'b0)
  ) u_underrun_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (underrun_tgl),
      .o_q    (underrun_tgl_core)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      underrun_tgl_q <= 1'b0;
    end else begin
      underrun_tgl_q <= underrun_tgl_core;
    end
  end

  assign o_underrun = underrun_tgl_core ^ underrun_tgl_q;

  if (IS_CPU) begin : g_no_pause
    assign o_pause = 1'b0;
  end else begin : g_pause
    ita_sync_2ff #(
        .W      (1),
        .RST_VAL(1'b0)
    ) u_pause_sync (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_d    (i_tx_pause),
        .o_q    (o_pause)
    );
  end

  logic unused_levels;
  assign unused_levels = ^{eg_count, cred_count, tf_wfree, tf_rlevel};

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
  a_eg_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wvalid |-> eg_wready)
  else $error("ita_ped_eport: core-side egress FIFO overflow");

  // Credits held plus words in the FIFO never exceed its depth (reads in flight fill the gap).
  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (32'(cred_count) + 32'(eg_count)) <= EGW)
  else $error("ita_ped_eport: read credits out of step with the egress FIFO");

  // In cut-through, the FIFO holds twice the start threshold; in store-and-forward, a whole
  // frame.
  if (CUT) begin : g_ct_check
    if ((1 << TAW) < 2 * CT_START_BEATS) begin : g_aw_error
      $error("ita_ped_eport: transmit FIFO smaller than twice the cut-through threshold");
    end
  end else begin : g_saf_check
    if ((1 << TAW) * BEAT_B < CFG.MAX_FRAME_B + (IS_CPU ? TRAP_HDR_B : EDIT_GROW_B))
    begin : g_aw_error
      $error("ita_ped_eport: transmit FIFO smaller than the largest frame");
    end
  end

endmodule : ita_ped_eport
