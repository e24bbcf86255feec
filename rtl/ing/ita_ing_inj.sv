// ita_ing_inj: CPU inject source of the ingress aggregator.
//
// Function: in i_ctrl_clk, takes the CPU inject AXI4-Stream, decodes the 16-byte inject
// header (two beats) of each frame into its inject fields and strips it; the frame writer
// (ita_ing_wr) fills the CPU packet FIFO, status FIFO (status and inject fields) and drop
// event FIFO like a MAC port. A header with a mode other than INJ_PIPELINE or INJ_DIRECTED,
// a port out of range (pipeline: not a MAC port; directed: above the CPU port), a queue
// out of range (directed), or a frame that ends within the header's first beat drops the
// frame as DROP_INJECT_HEADER. Payload bytes are limited to CFG.MAX_FRAME_B (truncated and
// marked in error above it); a payload shorter than MIN_FRAME is a runt.
// Handshakes: the stream is back-pressured (tready low) instead of dropped: tready is high
// while the core is initialized and the packet, status and event FIFOs all have room, or
// while the rest of a dropped frame is discarded.
// Resets: the ctrl-side logic is reset by the ctrl reset and by the core reset (through a
// reset synchronizer), like the write sides of the FIFOs. The first beat after a reset
// starts a frame.
// Latency: as ita_ing_port.
module ita_ing_inj
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_ing_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE,
    localparam int unsigned RAW = cpu_row_aw(CFG),
    localparam int unsigned SAW = st_aw(CFG, cpu_row_aw(CFG))
) (
    // CPU inject stream, control clock domain
    input  logic                         i_ctrl_clk,
    input  logic                         i_ctrl_rst_n,
    input  logic                         i_inj_tvalid,
    output logic                         o_inj_tready,
    input  logic        [MAC_DATA_W-1:0] i_inj_tdata,
    input  logic        [MAC_KEEP_W-1:0] i_inj_tkeep,
    input  logic                         i_inj_tlast,
    // Core clock domain
    input  logic                         i_core_clk,
    input  logic                         i_core_rst_n,
    input  logic                         i_init_done,
    // Core clock domain: packet FIFO read side
    output logic                         o_pkt_rvalid,
    output logic        [CFG.CORE_W-1:0] o_pkt_rdata,
    input  logic                         i_pkt_rready,
    output logic        [         RAW:0] o_pkt_rlevel,
    // Core clock domain: status FIFO read side
    output logic                         o_st_rvalid,
    output ing_cpu_st_t                  o_st_rdata,
    input  logic                         i_st_rready,
    output logic        [         SAW:0] o_st_rlevel,
    // Core clock domain: drop event FIFO read side
    output logic                         o_ev_rvalid,
    output ing_ev_t                      o_ev_rdata,
    output ing_inj_t                     o_ev_inj,      // the dropped frame's inject fields
    input  logic                         i_ev_rready,
    // Core clock domain: the CPU FIFOs are (or were just) in reset (synchronized level)
    output logic                         o_src_rst
);

  localparam len_t MAX_B = len_t'(CFG.MAX_FRAME_B);

  // Header beat counter states.
  typedef enum logic [1:0] {
    HB_FIRST   = 2'd0,  // next beat is the header's first (a frame's first beat)
    HB_SECOND  = 2'd1,  // next beat is the header's second
    HB_PAYLOAD = 2'd2   // payload beats
  } hdr_beat_e;

  // -----------------------------------------------------------------------------------------
  // Resets and level crossing into i_ctrl_clk
  // -----------------------------------------------------------------------------------------
  logic core_rst_in_ctrl_n;
  // The reset also enters the reset synchronizers of the FIFO and handshake cells, the one
  // place where a reset acts asynchronously; every register here uses it synchronously.
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic init_sync;

  ita_reset_sync u_core_rst_sync (
      .i_clk  (i_ctrl_clk),
      .i_rst_n(i_core_rst_n),
      .o_rst_n(core_rst_in_ctrl_n)
  );

  assign rst_n = i_ctrl_rst_n & core_rst_in_ctrl_n;

  ita_sync_2ff #(
      .W      (1),
      .RST_VAL(1'b0)
  ) u_init_sync (
      .i_clk  (i_ctrl_clk),
      .i_rst_n(rst_n),
      .i_d    (i_init_done),
      .o_q    (init_sync)
  );

  // -----------------------------------------------------------------------------------------
  // Header decode
  // -----------------------------------------------------------------------------------------
  hdr_beat_e          hb_r;
  hdr_beat_e          hb_nxt;
  logic               beat;
  logic         [7:0] h_mode;
  logic         [7:0] h_port;
  logic         [7:0] h_queue;
  logic               mode_ok;
  logic               port_ok;
  logic               queue_ok;
  logic               hdr_bad;
  ing_inj_t           inj_dec;
  ing_inj_t           inj_r;
  drop_reason_e       start_drop;

  // Header bytes: 0 mode, 1 flags (bit 0 trace), 2 port, 3 queue, 4-5 trace id (MSB first).
  assign h_mode = i_inj_tdata[7:0];
  assign h_port = i_inj_tdata[23:16];
  assign h_queue = i_inj_tdata[31:24];
  assign mode_ok = (h_mode == 8'(INJ_PIPELINE)) | (h_mode == 8'(INJ_DIRECTED));
  assign port_ok  = (h_mode == 8'(INJ_PIPELINE)) ? (h_port < 8'(CFG.NPORTS))
                                                  : (h_port <= 8'(CFG.NPORTS));
  assign queue_ok = (h_mode != 8'(INJ_DIRECTED)) | (h_queue < 8'(CFG.NQUEUES));
  // A frame that ends on the header's first beat has no complete header.
  assign hdr_bad = ~mode_ok | ~port_ok | ~queue_ok | i_inj_tlast;

  always_comb begin
    inj_dec.mode     = inject_mode_e'(h_mode[1:0]);
    inj_dec.port     = port_t'(h_port);
    inj_dec.tx_queue = (h_mode == 8'(INJ_DIRECTED)) ? queue_t'(h_queue) : '0;
    inj_dec.trace    = i_inj_tdata[8];
    inj_dec.trace_id = {i_inj_tdata[39:32], i_inj_tdata[47:40]};
  end

  assign start_drop = hdr_bad ? DROP_INJECT_HEADER : DROP_NONE;
  assign beat       = i_inj_tvalid & o_inj_tready;

  always_comb begin
    hb_nxt = hb_r;
    if (beat) begin
      case (hb_r)
        HB_FIRST:  hb_nxt = HB_SECOND;
        HB_SECOND: hb_nxt = HB_PAYLOAD;
        default:   hb_nxt = HB_PAYLOAD;
      endcase
      if (i_inj_tlast) begin
        hb_nxt = HB_FIRST;
      end
    end
  end

  always_ff @(posedge i_ctrl_clk) begin
    if (!rst_n) begin
      hb_r <= HB_FIRST;
    end else begin
      hb_r <= hb_nxt;
    end
  end

  // Inject fields of the frame, held until its status entry is written.
  always_ff @(posedge i_ctrl_clk) begin
    if (beat && hb_r == HB_FIRST) begin
      inj_r <= inj_dec;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Frame writer and FIFOs
  // -----------------------------------------------------------------------------------------
  logic                         row_we;
  logic        [CFG.CORE_W-1:0] row_data;
  logic                         commit;
  logic                         rewind;
  logic                         row_full;
  logic        [         RAW:0] row_free;
  logic                         st_we;
  ing_st_t                      st_base;
  ing_cpu_st_t                  st_wdata;
  logic                         st_full;
  logic        [         SAW:0] st_free;
  logic                         ev_we;
  ing_ev_t                      ev_wdata;
  logic                         ev_full;
  logic        [  EVT_CPU_AW:0] ev_free;
  logic        [  EVT_CPU_AW:0] ev_level;
  logic                         ev_lost;
  logic                         discard;

  // Room for whatever the next beat may write: a row, a status entry and a drop event.
  assign o_inj_tready = init_sync & (discard | (~row_full & ~st_full & ~ev_full));

  ita_ing_wr #(
      .CFG(CFG)
  ) u_wr (
      .i_clk       (i_ctrl_clk),
      .i_rst_n     (rst_n),
      .i_vld       (beat),
      .i_data      (i_inj_tdata),
      .i_keep      (i_inj_tkeep),
      .i_last      (i_inj_tlast),
      .i_err       (1'b0),
      .i_hdr       (hb_r != HB_PAYLOAD),
      .i_start_drop(start_drop),
      .i_max_len   (MAX_B),
      .i_max_m1    (MAX_B - 1'b1),
      .o_row_we    (row_we),
      .o_row_data  (row_data),
      .o_commit    (commit),
      .o_rewind    (rewind),
      .i_row_full  (row_full),
      .o_st_we     (st_we),
      .o_st        (st_base),
      .i_st_full   (st_full),
      .o_ev_we     (ev_we),
      .o_ev        (ev_wdata),
      .i_ev_full   (ev_full),
      .o_ev_lost   (ev_lost),
      .o_discard   (discard)
  );

  assign st_wdata.inj = inj_r;
  assign st_wdata.st  = st_base;

  ita_async_fifo #(
      .W  (CFG.CORE_W),
      .AW (RAW),
      .PKT(1'b1)
  ) u_pkt_fifo (
      .i_wclk   (i_ctrl_clk),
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
      .W  ($bits(ing_cpu_st_t)),
      .AW (SAW),
      .PKT(1'b0)
  ) u_st_fifo (
      .i_wclk   (i_ctrl_clk),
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

  // A drop event carries the frame's inject fields (trace flag and id for the packet
  // tracer); a frame that ends on its header's first beat has them only in the decode.
  ing_inj_t ev_inj;

  assign ev_inj = (hb_r == HB_FIRST) ? inj_dec : inj_r;

  ita_async_fifo #(
      .W  ($bits(ing_inj_t) + $bits(ing_ev_t)),
      .AW (EVT_CPU_AW),
      .PKT(1'b0)
  ) u_ev_fifo (
      .i_wclk   (i_ctrl_clk),
      .i_wrst_n (rst_n),
      .i_wvalid (ev_we),
      .i_wdata  ({ev_inj, ev_wdata}),
      .o_wfull  (ev_full),
      .o_wfree  (ev_free),
      .i_wcommit(1'b0),
      .i_wrewind(1'b0),
      .i_rclk   (i_core_clk),
      .i_rrst_n (i_core_rst_n),
      .o_rvalid (o_ev_rvalid),
      .o_rdata  ({o_ev_inj, o_ev_rdata}),
      .i_rready (i_ev_rready),
      .o_rlevel (ev_level)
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

  logic unused;
  assign unused = ^{row_free, st_free, ev_free, ev_level, h_mode[7:2], h_port[7:PORT_W]};

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
  // Back-pressure replaces every overflow drop and every lost event on the inject port.
  a_no_overflow :
  assert property (@(posedge i_ctrl_clk) disable iff (!rst_n)
      !(ev_we && ev_wdata.reason == DROP_ING_OVERFLOW))
  else $error("ita_ing_inj: overflow drop on the back-pressured inject port");

  a_no_lost_event :
  assert property (@(posedge i_ctrl_clk) disable iff (!rst_n) !ev_lost)
  else $error("ita_ing_inj: drop event lost");

  a_tvalid_hold :
  assert property (@(posedge i_ctrl_clk) disable iff (!rst_n)
      i_inj_tvalid && !o_inj_tready |=> i_inj_tvalid)
  else $error("ita_ing_inj: tvalid dropped before tready (AXI4-Stream)");

endmodule : ita_ing_inj
