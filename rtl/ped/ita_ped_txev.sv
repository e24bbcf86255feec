// ita_ped_txev: transmit event merge, drop event queue and transmit trace record of ita_ped.
//
// Function: a round robin takes one port's transmit event per cycle: a sent frame to
// o_evt_tx, an aborted one through a staging register into the drop event queue, which also
// takes each discarded frame's DROP_TX_DISABLED event at its final read. The transmit trace
// table holds every frame's trace flag and id from the dispatcher's first-word write to its
// transmit event, one entry per frame in flight, so every traced frame gets its o_trc_tx.
// Latency: o_evt_tx and o_trc_tx 1 cycle after the merge takes the event; a discarded traced
// frame's o_trc_tx 2 cycles after its final read's grant (1 after the read is on o_rd_req).
// Handshakes: i_ev_vld / o_ev_take per port (take in the cycle of the grant); o_evt_drop held
// while i_evt_drop_busy; i_disc_vld only with o_drop_room (the read context waits for it).
module ita_ped_txev
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_ped_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE,
    parameter int unsigned BM_RD_LAT = 3,
    localparam int unsigned NP = all_ports(CFG)
) (
    // Core clock and reset
    input  logic               i_clk,
    input  logic               i_rst_n,
    // Dispatcher writes: a frame's first word carries its trace flag and id
    input  logic      [NP-1:0] i_wvalid,
    input  logic               i_wsop,
    input  logic               i_wtrc,
    input  trace_id_t          i_wtid,
    // Transmit event of each port's oldest frame without one (ita_ped_eport)
    input  logic      [NP-1:0] i_ev_vld,
    input  ped_txe_e  [NP-1:0] i_ev_kind,
    input  len_t      [NP-1:0] i_ev_bytes,
    output logic      [NP-1:0] o_ev_take,
    // Final read of a discarded frame (transmit disabled), in its grant cycle
    input  logic               i_disc_vld,
    input  port_t              i_disc_port,
    input  len_t               i_disc_len,
    input  logic               i_disc_trc,
    input  trace_id_t          i_disc_tid,
    output logic               o_drop_room,      // the drop event queue takes an event now
    // Timestamp (core cycles) for the transmit trace records
    input  ts_t                i_ts,
    // Events: frames sent; DROP_TX_DISABLED and aborted frames (held while busy)
    output cnt_evt_t           o_evt_tx,
    output cnt_evt_t           o_evt_drop,
    input  logic               i_evt_drop_busy,
    // Packet-trace tap of the transmit side (trc_tx_t, last = 1)
    output trc_tap_t           o_trc_tx
);

  localparam int unsigned PIW = (NP > 1) ? $clog2(NP) : 1;
  // Transmit trace table: SD entries per port, the port's entries at port x SD.
  localparam int unsigned SD = trc_seq_depth(CFG, BM_RD_LAT);
  localparam int unsigned SDW = $clog2(SD);
  localparam int unsigned TD = NP * SD;
  localparam int unsigned TAW = PIW + SDW;

  if (SD < 2 || SD > (1 << (TX_SEQ_W - 1))) begin : g_sd_error
    $error("ita_ped_txev: transmit trace table depth outside 2 to 2^(TX_SEQ_W-1) per port");
  end
  if ($clog2(TD) != TAW) begin : g_taw_error
    $error("ita_ped_txev: transmit trace table address is not port and sequence number");
  end

  // -----------------------------------------------------------------------------------------
  // DROP_TX_DISABLED events: queued at the final read of a discarded frame (a discarded frame
  // takes its final read only with room here), emitted while the merge is not busy
  // -----------------------------------------------------------------------------------------
  // The queue also takes the aborted frames of the transmit event merge (below), from a
  // one-entry staging register, in cycles without a discarded frame's push: the merge itself
  // never waits on this cycle's read grant (which comes late in the cycle).
  typedef struct packed {
    drop_reason_e reason;
    len_t         bytes;
  } ped_drop_t;

  logic                                 drop_push;
  logic                                 drop_wr;
  ped_drop_t                            drop_wdata;
  logic                                 drop_vld;
  ped_drop_t                            drop_rdata;
  logic                                 mg_drop;  // the merge takes an aborted frame's event
  ped_drop_t                            mg_drop_data;
  logic                                 ab_vld_r;  // staged aborted frame's event
  ped_drop_t                            ab_r;
  logic                                 ab_wr;  // ... written into the queue now
  logic                                 drop_room;
  logic      [$clog2(DROP_EVT_SLOTS):0] drop_count;

  assign drop_push   = i_disc_vld;
  assign ab_wr       = ab_vld_r && !drop_push && drop_room;
  assign drop_wr     = drop_push || ab_wr;
  assign o_drop_room = drop_room;

  always_comb begin
    drop_wdata.reason = DROP_TX_DISABLED;
    drop_wdata.bytes  = i_disc_len;
    if (!drop_push) begin
      drop_wdata = ab_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ab_vld_r <= 1'b0;
    end else begin
      ab_vld_r <= (ab_vld_r && !ab_wr) || mg_drop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (mg_drop) begin
      ab_r <= mg_drop_data;
    end
  end

  ita_sync_fifo #(
      .W($bits(ped_drop_t)),
      .D(DROP_EVT_SLOTS)
  ) u_drop_fifo (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_wvalid(drop_wr),
      .o_wready(drop_room),
      .i_wdata (drop_wdata),
      .o_rvalid(drop_vld),
      .i_rready(drop_vld && !i_evt_drop_busy),
      .o_rdata (drop_rdata),
      .o_count (drop_count)
  );

  always_comb begin
    o_evt_drop       = '0;
    o_evt_drop.vld   = drop_vld;
    o_evt_drop.idx   = 8'(drop_rdata.reason);
    o_evt_drop.bytes = drop_rdata.bytes;
  end

  // -----------------------------------------------------------------------------------------
  // Transmit event merge: one port's event per cycle, round robin. A sent frame goes to
  // o_evt_tx (registered; the bus slot has no other source); an aborted one into the staging
  // register of the drop event queue, when it is free (it waits there for room and for a
  // cycle without a discarded frame's push). In a cycle in which a traced discarded frame's
  // transmit record (staged one cycle after its final read) takes the tap, nothing is merged
  // (one record per cycle on the tap). A port's events stay in its record crossing meanwhile.
  // Every input of the merge's round robin comes from a register.
  // -----------------------------------------------------------------------------------------
  logic      [ NP-1:0] mg_req;
  logic      [ NP-1:0] mg_gnt;
  logic      [PIW-1:0] mg_idx;
  logic                mg_vld;
  logic                mg_block;  // a traced discarded frame's record takes the tap
  // Transmit record of a traced discarded frame, staged at its final read's grant
  logic                trd_vld_r;
  trc_tx_t             trd_r;
  trace_id_t           trd_id_r;
  ped_txe_e            mg_kind;
  len_t                mg_bytes;

  assign mg_block = trd_vld_r;

  for (genvar p = 0; p < NP; p++) begin : g_mg_req
    assign mg_req[p] = !mg_block && i_ev_vld[p] && ((i_ev_kind[p] == TXE_SENT) || !ab_vld_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trd_vld_r <= 1'b0;
    end else begin
      trd_vld_r <= drop_push && i_disc_trc;
    end
  end

  always_ff @(posedge i_clk) begin
    if (drop_push && i_disc_trc) begin
      trd_r         <= '0;
      trd_r.port    <= i_disc_port;
      trd_r.len     <= i_disc_len;
      trd_r.aborted <= 1'b1;
      trd_r.cause   <= TXC_TX_DISABLED;
      trd_id_r      <= i_disc_tid;
    end
  end

  ita_rr_arb #(
      .N (NP),
      .IW(PIW)
  ) u_ev_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (mg_req),
      .i_take   (1'b1),
      .o_gnt    (mg_gnt),
      .o_gnt_idx(mg_idx),
      .o_gnt_vld(mg_vld)
  );

  assign o_ev_take = mg_gnt;

  always_comb begin
    mg_kind  = TXE_SENT;
    mg_bytes = '0;
    for (int unsigned p = 0; p < NP; p++) begin
      if (mg_gnt[p]) begin
        mg_kind  = i_ev_kind[p];
        mg_bytes = i_ev_bytes[p];
      end
    end
    mg_drop             = mg_vld && (mg_kind != TXE_SENT);
    mg_drop_data.reason = (mg_kind == TXE_BAD) ? DROP_TX_ABORT_BAD : DROP_TX_ABORT_RESET;
    mg_drop_data.bytes  = mg_bytes;
  end

  cnt_evt_t evt_tx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_tx_r.vld <= 1'b0;
    end else begin
      evt_tx_r.vld <= mg_vld && (mg_kind == TXE_SENT);
    end
  end

  always_ff @(posedge i_clk) begin
    if (mg_vld) begin
      evt_tx_r.idx   <= CNT_IDX_W'(mg_idx);
      evt_tx_r.bytes <= mg_bytes;
    end
  end

  assign o_evt_tx = evt_tx_r;

  // -----------------------------------------------------------------------------------------
  // Transmit trace table: per port, the frames in the order of their first-word writes get
  // sequence numbers, and their transmit events come in the same order, one per frame (the
  // egress path keeps the order, a port reset included). Every frame's first word writes
  // {trace flag, trace id} at (port, write sequence number mod SD); the merge reads the
  // entry at (port, event sequence number mod SD) in the cycle it takes the event. A port has
  // at most tx_frames() < SD frames in flight (asserted), so an entry is not overwritten
  // before its event; the write of a frame precedes its event by at least two cycles (egress
  // FIFO, then its first beat into the transmit FIFO), so a read never meets the write of
  // its own entry.
  // -----------------------------------------------------------------------------------------
  typedef struct packed {
    logic      trc;
    trace_id_t id;
  } trc_ent_t;

  logic [NP-1:0][TX_SEQ_W-1:0] wseq_r;  // sequence number of the port's next frame written
  logic [NP-1:0][TX_SEQ_W-1:0] eseq_r;  // ... of its next event taken
  logic [PIW-1:0] wport;
  logic [TX_SEQ_W-1:0] wseq;
  logic [TX_SEQ_W-1:0] eseq;
  logic tt_we;
  logic [TAW-1:0] tt_waddr;
  trc_ent_t tt_wdata;
  logic [TAW-1:0] tt_raddr;
  trc_ent_t tt_rdata;

  // One-hot selects of the written port's and the merged port's sequence numbers.
  always_comb begin
    wport = '0;
    wseq  = '0;
    eseq  = '0;
    for (int unsigned p = 0; p < NP; p++) begin
      if (i_wvalid[p]) begin
        wport = wport | PIW'(p);
        wseq  = wseq | wseq_r[p];
      end
      if (mg_gnt[p]) begin
        eseq = eseq | eseq_r[p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned p = 0; p < NP; p++) begin
      if (!i_rst_n) begin
        wseq_r[p] <= '0;
        eseq_r[p] <= '0;
      end else begin
        if (i_wvalid[p] && i_wsop) begin
          wseq_r[p] <= wseq_r[p] + 1'b1;
        end
        if (mg_gnt[p]) begin
          eseq_r[p] <= eseq_r[p] + 1'b1;
        end
      end
    end
  end

  assign tt_we        = (i_wvalid != '0) && i_wsop;
  assign tt_waddr     = {wport, wseq[SDW-1:0]};
  assign tt_wdata.trc = i_wtrc;
  assign tt_wdata.id  = i_wtid;
  assign tt_raddr     = {mg_idx, eseq[SDW-1:0]};

  ita_ram_1r1w #(
      .W ($bits(trc_ent_t)),
      .D (TD),
      .AW(TAW)
  ) u_trc_table (
      .i_clk  (i_clk),
      .i_re   (mg_vld),
      .i_raddr(tt_raddr),
      .o_rdata(tt_rdata),
      .i_we   (tt_we),
      .i_waddr(tt_waddr),
      .i_wdata(tt_wdata)
  );

  // Transmit trace record: a traced frame's event (its flag and id from the table, read in
  // the merge cycle, in the cycle of its o_evt_tx), or a traced frame discarded at its final
  // read (transmit disabled). The record's fields other than the id are registered with the
  // merge; the table's word (a register or a macro's output) only selects the id and the
  // valid flag.
  trc_tx_t   trc_tx_nxt;
  logic      trc_tx_go;
  logic      trc_ev_r;  // the record is a merged event's (valid if its frame is traced)
  logic      trc_blk_r;  // the record is a discarded frame's
  trc_tap_t  trc_tx_r;
  trace_id_t trc_blk_id_r;

  assign trc_tx_go = mg_block || mg_vld;

  always_comb begin
    trc_tx_nxt = '0;
    if (mg_block) begin
      trc_tx_nxt = trd_r;
    end else begin
      trc_tx_nxt.port = port_t'(mg_idx);
      trc_tx_nxt.len = mg_bytes;
      trc_tx_nxt.aborted = (mg_kind != TXE_SENT);
      trc_tx_nxt.cause   = (mg_kind == TXE_BAD) ? TXC_BAD :
                           ((mg_kind == TXE_RESET) ? TXC_PORT_RESET : 2'd0);
    end
    trc_tx_nxt.ts = i_ts;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trc_ev_r  <= 1'b0;
      trc_blk_r <= 1'b0;
    end else begin
      trc_ev_r  <= mg_vld;
      trc_blk_r <= mg_block;
    end
  end

  always_ff @(posedge i_clk) begin
    if (trc_tx_go) begin
      trc_tx_r.vld  <= 1'b1;
      trc_tx_r.id   <= '0;
      trc_tx_r.last <= 1'b1;
      trc_tx_r.data <= TRC_DATA_W'(trc_tx_nxt);
      trc_blk_id_r  <= trd_id_r;
    end
  end

  always_comb begin
    o_trc_tx     = trc_tx_r;
    o_trc_tx.vld = trc_blk_r || (trc_ev_r && tt_rdata.trc);
    o_trc_tx.id  = trc_blk_r ? trc_blk_id_r : tt_rdata.id;
  end

  logic unused_count;
  assign unused_count = ^drop_count;

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
  a_drop_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop_wr |-> drop_room)
  else $error("ita_ped_txev: drop event queue overflow");

  a_drop_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(drop_push && ab_wr))
  else $error("ita_ped_txev: discarded and aborted frame events written in one cycle");

  a_ab_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mg_drop |-> !ab_vld_r)
  else $error("ita_ped_txev: aborted frame's event merged onto a staged one");

  a_ev_gnt_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_ev_take))
  else $error("ita_ped_txev: more than one transmit event merged in a cycle");

  a_ev_take_vld :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_ev_take & ~i_ev_vld) == '0)
  else $error("ita_ped_txev: transmit event taken from a port without one");

  a_drop_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_evt_drop.vld && i_evt_drop_busy |=> o_evt_drop.vld && $stable(
      o_evt_drop
  ))
  else $error("ita_ped_txev: drop event changed while the merge was busy");

  a_wvalid_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_wvalid))
  else $error("ita_ped_txev: dispatcher writes to more than one port in a cycle");

  // The table holds every frame in flight: a first-word write finds fewer than SD frames of
  // its port without their event.
  for (genvar p = 0; p < NP; p++) begin : g_tt_check
    a_tt_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_wvalid[p] && i_wsop |-> (32'(TX_SEQ_W'(wseq_r[p] - eseq_r[p])) < SD))
    else
      $error(
          "ita_ped_txev: port %0d has %0d frames in flight, trace table of %0d",
          p,
          TX_SEQ_W'(wseq_r[p] - eseq_r[p]),
          SD
      );

    // An event is taken only for a frame written before it.
    a_tt_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) mg_gnt[p] |-> (wseq_r[p] != eseq_r[p]))
    else $error("ita_ped_txev: port %0d transmit event without a frame written", p);
  end

  a_tt_no_same :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(tt_we && mg_vld && (tt_waddr == tt_raddr)))
  else $error("ita_ped_txev: trace table entry read in the cycle of its write");

endmodule : ita_ped_txev
