// ita_ing_port: receive side of one MAC port of the ingress aggregator.
//
// Function: in i_rx_clk, the frame writer (ita_ing_wr) fills the port's packet FIFO (rows of
// CFG.CORE_W bits, committed per frame), its status FIFO (one entry per committed frame) and
// its drop event FIFO; the core side reads the three FIFOs in i_core_clk. Receive enable and
// init done cross as levels (two-flop synchronizers) and apply at frame boundaries: a frame
// that starts while either is low is dropped as DROP_RX_DISABLED. The largest frame length
// crosses through a handshake that repeats continuously, and is held clamped to
// MIN_FRAME..CFG.MAX_FRAME_B (CFG.MAX_FRAME_B until the first transfer arrives).
// After a reset the port waits for an idle cycle or a last beat before it takes a frame, so
// the tail of a frame cut by the reset is not taken as a frame.
// Resets: the rx-side logic is reset by the port's reset and by the core reset (through a
// reset synchronizer), like the write sides of the FIFOs.
// Latency: a committed frame is visible to the core side 3 to 4 core cycles after its last
// row crossed; rows cross one per i_rx_clk cycle after the commit.
// Handshakes: no tready on the MAC side; FIFO read sides valid/ready (first word fall
// through).
module ita_ing_port
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_ing_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE,
    localparam int unsigned RAW = port_row_aw(CFG),
    localparam int unsigned SAW = st_aw(CFG, port_row_aw(CFG))
) (
    // MAC receive clock domain
    input  logic                     i_rx_clk,
    input  logic                     i_rx_rst_n,
    input  logic                     i_rx_tvalid,
    input  logic    [MAC_DATA_W-1:0] i_rx_tdata,
    input  logic    [MAC_KEEP_W-1:0] i_rx_tkeep,
    input  logic                     i_rx_tlast,
    input  logic                     i_rx_tuser,
    // Core clock domain: configuration
    input  logic                     i_core_clk,
    input  logic                     i_core_rst_n,
    input  logic                     i_rx_enable,
    input  len_t                     i_max_len,
    input  logic                     i_init_done,
    // Core clock domain: packet FIFO read side
    output logic                     o_pkt_rvalid,
    output logic    [CFG.CORE_W-1:0] o_pkt_rdata,
    input  logic                     i_pkt_rready,
    output logic    [         RAW:0] o_pkt_rlevel,
    // Core clock domain: status FIFO read side
    output logic                     o_st_rvalid,
    output ing_st_t                  o_st_rdata,
    input  logic                     i_st_rready,
    output logic    [         SAW:0] o_st_rlevel,
    // Core clock domain: drop event FIFO read side
    output logic                     o_ev_rvalid,
    output ing_ev_t                  o_ev_rdata,
    input  logic                     i_ev_rready,
    // Core clock domain: a drop event was lost (sticky, synchronized)
    output logic                     o_evt_lost,
    // Core clock domain: the port's FIFOs are (or were just) in reset (synchronized level)
    output logic                     o_src_rst
);

  localparam len_t MAX_B = len_t'(CFG.MAX_FRAME_B);
  localparam len_t MIN_B = len_t'(MIN_FRAME);

  // -----------------------------------------------------------------------------------------
  // Resets and level crossings into i_rx_clk
  // -----------------------------------------------------------------------------------------
  logic core_rst_in_rx_n;
  // The reset also enters the reset synchronizers of the FIFO and handshake cells, the one
  // place where a reset acts asynchronously; every register here uses it synchronously.
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic rx_en_sync;
  logic init_sync;

  ita_reset_sync u_core_rst_sync (
      .i_clk  (i_rx_clk),
      .i_rst_n(i_core_rst_n),
      .o_rst_n(core_rst_in_rx_n)
  );

  assign rst_n = i_rx_rst_n & core_rst_in_rx_n;

  ita_sync_2ff #(
      .W      (2),
      .RST_VAL(2'b00)
  ) u_lvl_sync (
      .i_clk  (i_rx_clk),
      .i_rst_n(rst_n),
      .i_d    ({i_rx_enable, i_init_done}),
      .o_q    ({rx_en_sync, init_sync})
  );

  // -----------------------------------------------------------------------------------------
  // Largest frame length: repeated handshake from the core domain, clamped in rx_clk
  // -----------------------------------------------------------------------------------------
  logic max_src_rdy;
  logic max_dst_vld;
  len_t max_dst_data;
  logic max_seen_r;
  len_t max_len_r;
  len_t max_len_nxt;
  len_t max_m1_r;

  ita_cdc_handshake #(
      .W(LEN_W)
  ) u_max_cdc (
      .i_src_clk  (i_core_clk),
      .i_src_rst_n(i_core_rst_n),
      .i_src_vld  (1'b1),
      .o_src_rdy  (max_src_rdy),
      .i_src_data (i_max_len),
      .i_dst_clk  (i_rx_clk),
      .i_dst_rst_n(rst_n),
      .o_dst_vld  (max_dst_vld),
      .o_dst_data (max_dst_data)
  );

  always_comb begin
    max_len_nxt = MAX_B;
    if (max_seen_r) begin
      if (max_dst_data < MIN_B) begin
        max_len_nxt = MIN_B;
      end else if (max_dst_data < MAX_B) begin
        max_len_nxt = max_dst_data;
      end
    end
  end

  always_ff @(posedge i_rx_clk) begin
    if (!rst_n) begin
      max_seen_r <= 1'b0;
      max_len_r  <= MAX_B;
      max_m1_r   <= MAX_B - 1'b1;
    end else begin
      if (max_dst_vld) begin
        max_seen_r <= 1'b1;
      end
      max_len_r <= max_len_nxt;
      max_m1_r  <= max_len_nxt - 1'b1;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Frame boundary tracking after reset, start-of-frame drop decision
  // -----------------------------------------------------------------------------------------
  logic         aligned_r;  // beats are frame-aligned (seen idle or a last beat since reset)
  logic         beat_vld;
  drop_reason_e start_drop;

  always_ff @(posedge i_rx_clk) begin
    if (!rst_n) begin
      aligned_r <= 1'b0;
    end else if (!i_rx_tvalid || i_rx_tlast) begin
      aligned_r <= 1'b1;
    end
  end

  assign beat_vld   = i_rx_tvalid & aligned_r;
  // The length handshake must have delivered the configured maximum too.
  assign start_drop = (rx_en_sync && init_sync && max_seen_r) ? DROP_NONE : DROP_RX_DISABLED;

  // -----------------------------------------------------------------------------------------
  // Frame writer and FIFOs
  // -----------------------------------------------------------------------------------------
  logic                     row_we;
  logic    [CFG.CORE_W-1:0] row_data;
  logic                     commit;
  logic                     rewind;
  logic                     row_full;
  logic    [         RAW:0] row_free;
  logic                     st_we;
  ing_st_t                  st_wdata;
  logic                     st_full;
  logic    [         SAW:0] st_free;
  logic                     ev_we;
  ing_ev_t                  ev_wdata;
  logic                     ev_full;
  logic    [      EVT_AW:0] ev_free;
  logic    [      EVT_AW:0] ev_level;
  logic                     ev_lost;
  logic                     discard;
  logic                     lost_r;

  ita_ing_wr #(
      .CFG(CFG)
  ) u_wr (
      .i_clk       (i_rx_clk),
      .i_rst_n     (rst_n),
      .i_vld       (beat_vld),
      .i_data      (i_rx_tdata),
      .i_keep      (i_rx_tkeep),
      .i_last      (i_rx_tlast),
      .i_err       (i_rx_tuser),
      .i_hdr       (1'b0),
      .i_start_drop(start_drop),
      .i_max_len   (max_len_r),
      .i_max_m1    (max_m1_r),
      .o_row_we    (row_we),
      .o_row_data  (row_data),
      .o_commit    (commit),
      .o_rewind    (rewind),
      .i_row_full  (row_full),
      .o_st_we     (st_we),
      .o_st        (st_wdata),
      .i_st_full   (st_full),
      .o_ev_we     (ev_we),
      .o_ev        (ev_wdata),
      .i_ev_full   (ev_full),
      .o_ev_lost   (ev_lost),
      .o_discard   (discard)
  );

  ita_async_fifo #(
      .W  (CFG.CORE_W),
      .AW (RAW),
      .PKT(1'b1)
  ) u_pkt_fifo (
      .i_wclk   (i_rx_clk),
      .i_wrst_n (rst_n),
      .i_wvalid (row_we),
      .i_wdata  (row_data),
      .o_wfull  (row_full),
      .o_wfree  (row_free),
      .i_wcommit(commit),
      .i_wrewind(rewind),
      .i_rclk   (i_core_clk),
      .i_rrst_n (i_core_rst_n),
      .o_rvalid (o_pkt_rvalid),
      .o_rdata  (o_pkt_rdata),
      .i_rready (i_pkt_rready),
      .o_rlevel (o_pkt_rlevel)
  );

  ita_async_fifo #(
      .W  ($bits(ing_st_t)),
      .AW (SAW),
      .PKT(1'b0)
  ) u_st_fifo (
      .i_wclk   (i_rx_clk),
      .i_wrst_n (rst_n),
      .i_wvalid (st_we),
      .i_wdata  (st_wdata),
      .o_wfull  (st_full),
      .o_wfree  (st_free),
      .i_wcommit(1'b0),
      .i_wrewind(1'b0),
      .i_rclk   (i_core_clk),
      .i_rrst_n (i_core_rst_n),
      .o_rvalid (o_st_rvalid),
      .o_rdata  (o_st_rdata),
      .i_rready (i_st_rready),
      .o_rlevel (o_st_rlevel)
  );

  ita_async_fifo #(
      .W  ($bits(ing_ev_t)),
      .AW (EVT_AW),
      .PKT(1'b0)
  ) u_ev_fifo (
      .i_wclk   (i_rx_clk),
      .i_wrst_n (rst_n),
      .i_wvalid (ev_we),
      .i_wdata  (ev_wdata),
      .o_wfull  (ev_full),
      .o_wfree  (ev_free),
      .i_wcommit(1'b0),
      .i_wrewind(1'b0),
      .i_rclk   (i_core_clk),
      .i_rrst_n (i_core_rst_n),
      .o_rvalid (o_ev_rvalid),
      .o_rdata  (o_ev_rdata),
      .i_rready (i_ev_rready),
      .o_rlevel (ev_level)
  );

  // Lost drop events: sticky in rx_clk, read as a level in the core domain.
  always_ff @(posedge i_rx_clk) begin
    if (!rst_n) begin
      lost_r <= 1'b0;
    end else if (ev_lost) begin
      lost_r <= 1'b1;
    end
  end

  ita_sync_2ff #(
      .W      (1),
      .RST_VAL(1'b0)
  ) u_lost_sync (
      .i_clk  (i_core_clk),
      .i_rst_n(i_core_rst_n),
      .i_d    (lost_r),
      .o_q    (o_evt_lost)
  );

  // -----------------------------------------------------------------------------------------
  // Source reset as the core side sees it: the FIFOs' read sides are reset while the reset
  // of this side is asserted (they synchronize it themselves); the core side learns it
  // through a reset synchronizer (the low level lasts at least two core cycles) and a
  // two-flop synchronizer, a few cycles later, and aborts the frames it had scheduled.
  // -----------------------------------------------------------------------------------------
  logic src_rst_in_core_n;
  logic src_rst_n_sync;

  ita_reset_sync u_src_rst_sync (
      .i_clk  (i_core_clk),
      .i_rst_n(rst_n),
      .o_rst_n(src_rst_in_core_n)
  );

  ita_sync_2ff #(
      .W      (1),
      .RST_VAL(1'b0)
  ) u_src_rst_lvl (
      .i_clk  (i_core_clk),
      .i_rst_n(i_core_rst_n),
      .i_d    (src_rst_in_core_n),
      .o_q    (src_rst_n_sync)
  );

  assign o_src_rst = ~src_rst_n_sync;

  // Unused FIFO outputs: free counts (the writer uses the full flags) and the event level.
  logic unused;
  assign unused = ^{row_free, st_free, ev_free, ev_level, discard, max_src_rdy};

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
  a_max_in_range :
  assert property (@(posedge i_rx_clk) disable iff (!rst_n)
      (max_len_r >= MIN_B) && (max_len_r <= MAX_B))
  else $error("ita_ing_port: effective maximum length out of range");

  a_max_m1 :
  assert property (@(posedge i_rx_clk) disable iff (!rst_n) max_m1_r == max_len_r - 1'b1)
  else $error("ita_ing_port: maximum minus one out of step");

  // The core side pops the event FIFO in every cycle that it holds an event, faster than
  // this clock writes it, so no drop event finds the FIFO full (chapter "Observability
  // unit", event path).
  a_no_lost_event :
  assert property (@(posedge i_rx_clk) disable iff (!rst_n) !ev_lost)
  else $error("ita_ing_port: drop event lost (event FIFO full)");

endmodule : ita_ing_port
