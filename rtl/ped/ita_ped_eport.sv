// ita_ped_eport: egress path of one port after the dispatcher.
//
// Function: the core-side egress FIFO (eg_words() words, the read credits), the trap header
// FIFO (CPU port), the gearbox to 64-bit beats, the transmit FIFO (ita_async_fifo, packet
// mode) into the port clock and the AXI4-Stream master. Pause: i_tx_pause holds a new frame's
// first beat on the transmit side and crosses into core_clk for the scheduler (MAC ports).
// The transmit side's underrun toggle crosses into core_clk as a one-cycle pulse.
// Transmit events: each frame whose first beat enters the transmit FIFO gets exactly one
// event (o_ev_*, taken with i_ev_take): sent or sent with the abort, from its transmit record
// (crossing back from the port clock in an ita_async_fifo), or lost to a port-clock reset
// (every frame outstanding when the reset is seen in core_clk, and every one whose first beat
// is written during it), in the order of the frames' first-word writes.
// Latency: dispatcher write in cycle t, first beat into the transmit FIFO in t+1 from a flop
// FIFO, t+2 from the RAM FIFO (beats are selected from the FIFO head), visible to the port
// clock 3 to 4 of its cycles after the commit; o_pause 2 to 3 core cycles after i_tx_pause.
// Credits: i_rd_take takes one, the gearbox's pop (a word's last beat) and the editor's
// i_slot_ret (a slot without a word) return one, so the FIFO never overflows (asserted).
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
    // Transmit event of the port's oldest frame without one, to the event merge
    output logic                         o_ev_vld,
    output ped_txe_e                     o_ev_kind,
    output len_t                         o_ev_bytes,
    input  logic                         i_ev_take,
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

  // A RAM array where the egress FIFO has EG_RAM_WORDS words (Lab-min), whose read register
  // is the head the gearbox selects its beats from; flops otherwise.
  if (EGW >= EG_RAM_WORDS) begin : g_eg_ram
    ita_ram_fifo #(
        .W       (EG_ENTRY_W),
        .D       (EGW),
        .HEAD_RAM(1'b1)
    ) u_eg_fifo (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_push     (i_wvalid),
        .i_push_data({i_wctl, i_wdata}),
        .o_head_vld (eg_rvalid),
        .o_head     ({eg_ctl, eg_data}),
        .i_pop      (eg_pop),
        .o_count    (eg_count),
        /* verilator lint_off PINCONNECTEMPTY */
        // A FIFO without the fill sweep is ready at once.
        .o_init_done()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    assign eg_wready = (32'(eg_count) < EGW) || eg_pop;
  end else begin : g_eg_flops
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
  end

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
    localparam int unsigned HD = hdr_slots(CFG);
    logic                hdr_wready;
    logic [$clog2(HD):0] hdr_count;
    logic                unused_hdr_count;

    ita_sync_fifo #(
        .W(TRAP_HDR_W),
        .D(HD)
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

    // Each frame has at least one word (four on Lab-min) in the egress FIFO or the gearbox
    // until its header is taken, so the header FIFO (hdr_slots()) never overflows.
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
  logic              port_up;  // the port clock's domain is out of reset: a core_clk register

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
      .i_wrst_n (i_rst_n && port_up),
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
  logic        rec_wvld;
  logic        rec_wfull;
  ped_tx_rec_t rec_wdata;
  logic        underrun_tgl;
  logic        underrun_tgl_core;
  logic        underrun_tgl_q;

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
      .o_rec_vld     (rec_wvld),
      .o_rec         (rec_wdata),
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

  // -----------------------------------------------------------------------------------------
  // Transmit records and events
  // -----------------------------------------------------------------------------------------
  // The port's reset as core_clk sees it. It asserts out of ita_reset_sync without a clock,
  // so its fall would reach out_r and owed_r below, which only the core reset clears, at
  // different points of the period (the frames outstanding could become owed twice or not at
  // all). Its level selects them, the records and the events only after two flops of
  // core_clk (port_up), so all of them take it at the same edge.
  // The transmit FIFO's write side is reset by port_up and by the FIFO's own synchronizer of
  // the port's reset, which asserts at once, two or three edges before port_up falls, and
  // releases at least one edge before port_up rises. So the write side leaves reset when
  // port_up rises: a first beat written while port_up is high reaches the FIFO and is
  // outstanding, one written while it is low is lost and owed. A first beat written in the
  // cycles between the assertion and the fall of port_up is lost with the FIFO's reset,
  // counted as outstanding, and becomes owed with the others when port_up falls. The record
  // crossing's read side resets at the first or second edge: a record taken before that is
  // one of a frame that left, counted once as sent; a record not taken is lost with the
  // crossing and its frame owed. Records come only from frames written after port_up rose
  // (a_rec_port_up).
  logic port_rst_in_core_n;

  ita_reset_sync u_port_rst (
      .i_clk  (i_clk),
      .i_rst_n(i_tx_rst_n),
      .o_rst_n(port_rst_in_core_n)
  );

  ita_sync_2ff #(
      .W      (1),
      .RST_VAL(1'b0)
  ) u_port_up_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (port_rst_in_core_n),
      .o_q    (port_up)
  );

  // Record crossing from the port clock: one record per frame that left.
  logic                      rec_rvld;
  ped_tx_rec_t               rec_rdata;
  logic                      rec_pop;
  logic        [TX_REC_AW:0] rec_wfree;
  logic        [TX_REC_AW:0] rec_rlevel;

  ita_async_fifo #(
      .W  ($bits(ped_tx_rec_t)),
      .AW (TX_REC_AW),
      .PKT(1'b0)
  ) u_rec_fifo (
      .i_wclk   (i_tx_clk),
      .i_wrst_n (i_tx_rst_n),
      .i_wvalid (rec_wvld),
      .i_wdata  (rec_wdata),
      .o_wfull  (rec_wfull),
      .o_wfree  (rec_wfree),
      .i_wcommit(1'b0),
      .i_wrewind(1'b0),
      .i_rclk   (i_clk),
      .i_rrst_n (i_rst_n),
      .o_rvalid (rec_rvld),
      .o_rdata  (rec_rdata),
      .i_rready (rec_pop),
      .o_rlevel (rec_rlevel)
  );

  // Frames outstanding (first beat written with the port up, no event yet) and frames owed as
  // lost to a port reset. When the port's reset is seen, the outstanding ones become owed
  // (cut, or flushed from the transmit FIFO), and so does every first beat written during it.
  // A record that finds nothing outstanding belongs to a frame from before a core reset (its
  // last beat waited in the output slice through the reset): it is dropped.
  localparam int unsigned OW = TX_SEQ_W;

  logic          sop_w;  // a frame's first beat is written into the transmit FIFO
  logic [OW-1:0] out_r;
  logic [OW-1:0] owed_r;
  logic          take_rst;
  logic          take_rec;
  logic          rec_stale;

  assign sop_w     = tf_wvalid && !tf_wfull && tf_wbeat.sop;
  assign rec_stale = port_up && rec_rvld && (out_r == '0);
  assign take_rst  = i_ev_take && (owed_r != '0);
  assign take_rec  = i_ev_take && (owed_r == '0);
  assign rec_pop   = take_rec || rec_stale;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_r  <= '0;
      owed_r <= '0;
    end else if (!port_up) begin
      out_r  <= '0;
      owed_r <= owed_r + out_r + OW'(sop_w) - OW'(take_rst);
    end else begin
      out_r  <= out_r + OW'(sop_w) - OW'(take_rec);
      owed_r <= owed_r - OW'(take_rst);
    end
  end

  always_comb begin
    o_ev_vld   = (owed_r != '0) || (port_up && rec_rvld && (out_r != '0));
    o_ev_kind  = (owed_r != '0) ? TXE_RESET : (rec_rdata.bad ? TXE_BAD : TXE_SENT);
    o_ev_bytes = (owed_r != '0) ? '0 : rec_rdata.bytes;
  end

  a_ev_take_vld :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ev_take |-> o_ev_vld)
  else $error("ita_ped_eport: transmit event taken with none shown");

  a_owed_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (32'(owed_r) + 32'(out_r) + 1) < (1 << OW))
  else $error("ita_ped_eport: frames owed a transmit event beyond the counter");

  // No record is visible while port_up is low: the crossing's read side is in reset from the
  // second edge of the port's reset on, and a record comes only from a frame written after
  // port_up rose.
  a_rec_port_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rec_rvld |-> port_up)
  else $error("ita_ped_eport: transmit record while the port's reset is seen");

  // The core side takes a record within a few cycles of its arrival (the merge serves each
  // port within all_ports cycles), far sooner than frames of six or more beats end.
  a_rec_no_overflow :
  assert property (@(posedge i_tx_clk) disable iff (!i_tx_rst_n) rec_wvld |-> !rec_wfull)
  else $error("ita_ped_eport: transmit record crossing overflow");

  logic unused_levels;
  assign unused_levels = ^{eg_count, cred_count, tf_wfree, tf_rlevel, rec_wfree, rec_rlevel};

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
