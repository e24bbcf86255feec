// ita_qm_desc: descriptor RAM of the queue manager: NPDS packets in qm_desc_banks(CFG) banks of
// one-port RAM (descriptor d in bank d mod banks, at address d / banks), a write buffer and a
// pipelined read with forwarding from the write buffer.
//
// Function: a write (from the queue manager's registered enqueue stage) goes to its bank in
// the cycle it arrives, or waits in the write buffer; a read has the bank in its access cycle,
// so a write to that bank waits. Per cycle at most two writes leave, the two oldest pending
// ones (buffer entries first, then the arriving write), each to a bank without a read and the
// second only to a bank other than the first's; a write never passes an older write to the
// same bank. A read that finds its descriptor in the buffer takes the newest such entry.
// o_wb_busy (WB_TH or more entries) asks for reads to stop; they stop within three cycles,
// so the buffer never holds more than WB_TH + 3 = WB_D entries (asserted).
// Latency: i_rd_vld in cycle c: address and bank registered, the bank read in c+1, o_rd_pkt
// valid in c+2 from the bank's read data (selected by a registered bank index) or from the
// forwarding register; it holds until the data of the next read.
// Handshakes: none; one read and one write per cycle, never refused.
module ita_qm_desc
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_qm_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // Write: a descriptor of the enqueue stage
    input  logic                     i_wr_vld,
    input  logic    [pdp_w(CFG)-1:0] i_wr_pd,
    input  qm_pkt_t                  i_wr_pkt,
    // Read request; data two cycles later
    input  logic                     i_rd_vld,
    input  logic    [pdp_w(CFG)-1:0] i_rd_pd,
    output qm_pkt_t                  o_rd_pkt,
    // The write buffer holds WB_TH entries or more: no reads, please
    output logic                     o_wb_busy
);

  localparam int unsigned PDW = pdp_w(CFG);
  localparam int unsigned NB = qm_desc_banks(CFG);
  localparam int unsigned BKW = $clog2(NB);
  localparam int unsigned BD = CFG.NPDS / NB;
  localparam int unsigned BAW = $clog2(BD);
  localparam int unsigned PKTW = $bits(qm_pkt_t);
  localparam int unsigned CW = $clog2(WB_D + 1);

  if ((NB < 2) || ((NB & (NB - 1)) != 0) || (BD < 2) || (BD * NB != CFG.NPDS)) begin : g_cfg_error
    $error("ita_qm_desc: the descriptor pool must split into two or more power-of-two banks");
  end

  typedef logic [PDW-1:0] pdp_t;
  typedef logic [BKW-1:0] bank_t;
  typedef logic [BAW-1:0] baddr_t;

  /* verilator lint_off UNUSEDSIGNAL */
  // The bank is the descriptor's low bits; the others are its address in the bank.
  function automatic bank_t bank_of(pdp_t pd);
    return bank_t'(pd);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic baddr_t baddr_of(pdp_t pd);
    return baddr_t'(pd >> BKW);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  // Write buffer: entries 0 .. wb_cnt_r-1, oldest first
  logic    [  CW-1:0] wb_cnt_r;
  pdp_t    [WB_D-1:0] wb_pd_r;
  qm_pkt_t [WB_D-1:0] wb_pkt_r;
  logic    [  CW-1:0] wb_cnt_nxt;
  // The pending writes in age order: the buffer's entries, then the arriving write
  logic    [  WB_D:0] pend_vld;
  pdp_t    [  WB_D:0] pend_pd;
  qm_pkt_t [  WB_D:0] pend_pkt;
  logic    [  WB_D:0] pend_go;  // written this cycle (one of the two oldest)
  // Read access stage
  logic               r1_vld_r;
  pdp_t               r1_pd_r;
  bank_t              r2_bank_r;
  logic               fwd_vld_r;
  qm_pkt_t            fwd_pkt_r;
  logic               fwd_hit;
  qm_pkt_t            fwd_pkt;
  // Write ports of this cycle: A the oldest pending write, B the next one
  logic               wa_go;
  logic               wb_go;
  pdp_t               wa_pd;
  pdp_t               wb_pd;
  qm_pkt_t            wa_pkt;
  qm_pkt_t            wb_pkt;
  // Banks
  qm_pkt_t [  NB-1:0] bank_rdata;

  // ---------------------------------------------------------------------------------------
  // Read: address registered, bank read in the access cycle
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r1_vld_r <= 1'b0;
    end else begin
      r1_vld_r <= i_rd_vld;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_vld) begin
      r1_pd_r <= i_rd_pd;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Pending writes and the two write ports
  // ---------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned i = 0; i <= WB_D; i++) begin
      if (i < WB_D) begin
        pend_vld[i] = (32'(wb_cnt_r) > i);
        pend_pd[i]  = wb_pd_r[i];
        pend_pkt[i] = wb_pkt_r[i];
      end else begin
        pend_vld[i] = 1'b0;
        pend_pd[i]  = '0;
        pend_pkt[i] = '0;
      end
    end
    // The arriving write follows the buffer's entries.
    pend_vld[wb_cnt_r] = i_wr_vld;
    pend_pd[wb_cnt_r]  = i_wr_pd;
    pend_pkt[wb_cnt_r] = i_wr_pkt;
  end

  // Port A takes the oldest pending write, port B the second oldest; a port writes unless the
  // read of this cycle has its bank, and B also needs a bank other than the oldest write's
  // (so a write never passes an older one to its bank).
  assign wa_pd = pend_pd[0];
  assign wa_pkt = pend_pkt[0];
  assign wb_pd = pend_pd[1];
  assign wb_pkt = pend_pkt[1];
  assign wa_go = pend_vld[0] && !(r1_vld_r && (bank_of(r1_pd_r) == bank_of(wa_pd)));
  assign wb_go = pend_vld[1] && !(r1_vld_r && (bank_of(
      r1_pd_r
  ) == bank_of(
      wb_pd
  ))) && (bank_of(
      wb_pd
  ) != bank_of(
      wa_pd
  ));

  always_comb begin
    pend_go    = '0;
    pend_go[0] = wa_go;
    pend_go[1] = wb_go;
  end

  // The entries not written stay, in age order, at the front of the buffer.
  always_comb begin
    int unsigned n;
    n = 0;
    for (int unsigned i = 0; i <= WB_D; i++) begin
      if (pend_vld[i] && !pend_go[i]) begin
        n++;
      end
    end
    wb_cnt_nxt = CW'(n);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_cnt_r <= '0;
    end else begin
      wb_cnt_r <= wb_cnt_nxt;
    end
  end

  // Compaction: entry i takes pending write i, i+1 or i+2, as the writes of this cycle left
  // 0, 1 or 2 older ones out (only entries 0 and 1 can leave).
  always_ff @(posedge i_clk) begin
    for (int unsigned i = 0; i < WB_D; i++) begin
      if (!i_wr_vld && !wa_go && !wb_go) begin
        // nothing arrives, nothing leaves: the entries keep their places
      end else if (!pend_go[0] && !pend_go[1]) begin
        wb_pd_r[i]  <= pend_pd[i];
        wb_pkt_r[i] <= pend_pkt[i];
      end else if (pend_go[0] && pend_go[1]) begin
        wb_pd_r[i]  <= pend_pd[i+2>WB_D?WB_D : i+2];
        wb_pkt_r[i] <= pend_pkt[i+2>WB_D?WB_D : i+2];
      end else if (i == 0 && pend_go[1]) begin
        wb_pd_r[i]  <= pend_pd[0];
        wb_pkt_r[i] <= pend_pkt[0];
      end else begin
        wb_pd_r[i]  <= pend_pd[i+1];
        wb_pkt_r[i] <= pend_pkt[i+1];
      end
    end
  end

  assign o_wb_busy = (32'(wb_cnt_r) >= WB_TH);

  // ---------------------------------------------------------------------------------------
  // Forwarding: a read of a descriptor that waits in the buffer takes the newest entry
  // ---------------------------------------------------------------------------------------
  always_comb begin
    fwd_hit = 1'b0;
    fwd_pkt = wb_pkt_r[0];
    for (int unsigned i = 0; i < WB_D; i++) begin
      if ((32'(wb_cnt_r) > i) && (wb_pd_r[i] == r1_pd_r)) begin
        fwd_hit = 1'b1;
        fwd_pkt = wb_pkt_r[i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (r1_vld_r) begin
      r2_bank_r <= bank_of(r1_pd_r);
      fwd_vld_r <= fwd_hit;
    end
    if (r1_vld_r && fwd_hit) begin
      fwd_pkt_r <= fwd_pkt;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Banks: per bank, the read of the access cycle, else a write of port A or B
  // ---------------------------------------------------------------------------------------
  for (genvar b = 0; b < NB; b++) begin : g_bank
    logic    rd;
    logic    wa;
    logic    wb;
    logic    ce;
    baddr_t  addr;
    qm_pkt_t wdata;

    assign rd = r1_vld_r && (bank_of(r1_pd_r) == bank_t'(b));
    assign wa = wa_go && (bank_of(wa_pd) == bank_t'(b));
    assign wb = wb_go && (bank_of(wb_pd) == bank_t'(b));
    assign ce = rd || wa || wb;
    assign addr = rd ? baddr_of(r1_pd_r) : wa ? baddr_of(wa_pd) : baddr_of(wb_pd);
    assign wdata = wa ? wa_pkt : wb_pkt;

    ita_ram_1p #(
        .W(PKTW),
        .D(BD)
    ) u_ram (
        .i_clk  (i_clk),
        .i_ce   (ce),
        .i_we   (!rd),
        .i_addr (addr),
        .i_wdata(wdata),
        .o_rdata(bank_rdata[b])
    );

    a_one_access :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(rd) + 32'(wa) + 32'(wb) <= 1)
    else $error("ita_qm_desc: two accesses to bank %0d in one cycle", b);
  end

  assign o_rd_pkt = fwd_vld_r ? fwd_pkt_r : bank_rdata[r2_bank_r];

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  a_wb_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wb_cnt_nxt) <= WB_D)
  else $error("ita_qm_desc: write buffer overflow");
  a_wb_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wb_go && !wa_go |-> bank_of(
      wa_pd
  ) != bank_of(
      wb_pd
  ))
  else $error("ita_qm_desc: a write passed an older write to its bank");

endmodule : ita_qm_desc
