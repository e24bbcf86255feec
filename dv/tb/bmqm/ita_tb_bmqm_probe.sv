// ita_tb_bmqm_probe: checks the bank rule and the bank organization of the buffer manager on
// its bank RAM enables (specification, chapter "Buffer manager", Function, RAMs and Hazards).
//
// Function: a bank is four 128-bit one-port RAMs side by side, one cell per address (RAM s
// holds bytes 16s to 16s+15 of each cell); a core word of a cell is the RAMs of its bytes
// (Edge-switch: all four, Lab-min: one). Every cycle it classifies the accesses of the two
// banks (cell read, cell write, table access) and checks: a new read goes at once, at its cell
// on the RAMs of its word, or is queued and goes in the next cycle; a cell write is one access
// of a whole cell on the RAMs of its first words from RAM 0, on a bank with a free cell, never
// on the bank of a read of its cycle except a write held back in the previous cycle that may
// use only that bank (the read is then queued); a write with no read in its cycle goes to the
// bank that had more free cells in the previous cycle; a held write goes in the next cycle
// unless the queued read or a table access takes every bank it may use; a write is held back
// only when every bank it may use is taken; a table access uses one RAM, and takes a bank from
// the write or a new read only after TA_WAIT cycles since its request. The writer's request,
// the table-access grant and the free counts come from the unit, the rest from the RAM ports,
// the read request and the table-access bus. Violations are counted, the first ones printed.
// Latency: checks the cycle just ended at each rising edge.
module ita_tb_bmqm_probe
  import ita_cfg_pkg::*;
  import ita_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE,
    // Cycles a table access waits before it may claim a bank (the chapter's figure, 16)
    parameter int unsigned TA_WAIT = 16,
    // 128-bit RAMs side by side in a bank (the chapter's figure, 4)
    parameter int unsigned NRAM = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    // Bank RAM ports: enable, write, cell index, and the RAMs of the bank that take part
    input logic [1:0] i_bk_ce,
    input logic [1:0] i_bk_we,
    input logic [$clog2(CFG.NCELLS)-2:0] i_bk_addr[2],
    input logic [NRAM-1:0] i_bk_sub[2],
    // Cell read request of the cycle
    input cell_rd_req_t i_rd_req,
    // Writer: a whole cell wants a bank
    input logic i_w_req,
    // Table access granted on a bank
    input logic i_t_go,
    input logic i_t_bank,
    // Free cells per bank
    input logic [$clog2(CFG.NCELLS)-1:0] i_fl_count[2],
    // Table-access requests (to see when a cell access was asked for)
    input ta_req_t i_ta_req,
    // Counters
    output int unsigned o_err,
    output int unsigned o_wr_beside_rd,
    output int unsigned o_held,
    output int unsigned o_held_max,  // longest run of held cycles of a write
    output int unsigned o_held_win,
    output int unsigned o_queued,
    output int unsigned o_pref,
    output int unsigned o_short,  // cells written with fewer words than a cell
    output int unsigned o_writes,
    output int unsigned o_ta_claims
);

  // Cell pointer bits (the top one the bank), cell index bits, core words per cell, RAMs per
  // core word
  localparam int unsigned CPW = $clog2(CFG.NCELLS);
  localparam int unsigned BIW = CPW - 1;
  localparam int unsigned BAW = BIW;
  localparam int unsigned WPC = CELL_B * 8 / CFG.CORE_W;
  localparam int unsigned SPW = NRAM / WPC;

  if ((WPC * CFG.CORE_W != CELL_B * 8) || (SPW * WPC != NRAM)) begin : g_cfg_error
    $error("ita_tb_bmqm_probe: configuration not supported");
  end

  // Previous cycle
  logic                   p_rd_vld;
  logic                   p_rd_bank;
  logic        [ BAW-1:0] p_rd_addr;
  logic                   p_rd_went;
  logic                   p_held;
  logic        [   BIW:0] p_cnt              [2];
  logic        [NRAM-1:0] p_rd_sub;

  int unsigned            n_err = 0;
  int unsigned            n_wr_beside_rd = 0;
  int unsigned            n_held = 0;
  int unsigned            held_run = 0;
  int unsigned            held_max = 0;
  int unsigned            n_held_win = 0;
  int unsigned            n_queued = 0;
  int unsigned            n_pref = 0;
  int unsigned            n_short = 0;
  int unsigned            n_writes = 0;
  int unsigned            n_ta_claims = 0;
  // Cycle count and the cycle of the pending TBL_BM_CELL request
  longint                 p_cyc = 0;
  longint                 ta_t = 0;

  assign o_err          = n_err;
  assign o_wr_beside_rd = n_wr_beside_rd;
  assign o_held         = n_held;
  assign o_held_max     = held_max;
  assign o_held_win     = n_held_win;
  assign o_queued       = n_queued;
  assign o_pref         = n_pref;
  assign o_short        = n_short;
  assign o_writes       = n_writes;
  assign o_ta_claims    = n_ta_claims;

  function automatic void fail(string msg);
    n_err++;
    if (n_err <= 20) $display("BMQM PROBE ERROR at %0t: %s", $time, msg);
  endfunction

  function automatic logic [BAW-1:0] rd_addr(cell_rd_req_t r);
    return BAW'(r.cell_ptr[BIW-1:0]);
  endfunction

  // The RAMs of word w of a cell.
  function automatic logic [NRAM-1:0] word_rams(int unsigned w);
    return NRAM'(((1 << SPW) - 1) << (SPW * w));
  endfunction

  // The RAMs of a cell's first k words (k = 1 to WPC): a cell write's RAMs.
  function automatic bit cell_rams(logic [NRAM-1:0] m, output int unsigned k);
    for (k = 1; k <= WPC; k++) begin
      if (m == NRAM'((1 << (SPW * k)) - 1)) return 1;
    end
    k = 0;
    return 0;
  endfunction

  always @(posedge i_clk) begin
    logic        [     1:0] tab;
    logic        [     1:0] rd_acc;
    logic        [     1:0] wr_acc;
    logic                   n_vld;
    logic                   n_bank;
    logic        [ BAW-1:0] n_addr;
    logic        [NRAM-1:0] n_sub;
    int unsigned            nw;
    logic                   q_vld;
    logic                   n_went;
    logic                   wrote;
    logic                   wb;
    logic        [     1:0] may;
    logic        [     1:0] q_busy;
    logic        [     1:0] n_busy;
    logic                   only_wb;
    logic                   ta_aged;
    p_cyc++;
    if (!i_rst_n) begin
      held_run = 0;
      p_rd_vld <= 1'b0;
      p_held   <= 1'b0;
      p_cnt[0] <= '0;
      p_cnt[1] <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        tab[b]    = i_t_go && (i_t_bank == 1'(b));
        rd_acc[b] = i_bk_ce[b] && !i_bk_we[b] && !tab[b];
        wr_acc[b] = i_bk_ce[b] && i_bk_we[b] && !tab[b];
      end
      n_vld  = i_rd_req.vld;
      n_bank = i_rd_req.cell_ptr[CPW-1];
      n_addr = rd_addr(i_rd_req);
      n_sub  = word_rams(32'(i_rd_req.word) % WPC);
      // A request replaces a pending one; a cell access seen now is the latest request's.
      if (i_ta_req.vld && (i_ta_req.table_id == TBL_BM_CELL)) ta_t = p_cyc;
      ta_aged = (p_cyc - ta_t >= longint'(TA_WAIT));
      q_vld = p_rd_vld && !p_rd_went;
      q_busy = q_vld ? (2'b01 << p_rd_bank) : 2'b00;
      n_busy = n_vld ? (2'b01 << n_bank) : 2'b00;
      n_went  = n_vld && rd_acc[n_bank] && (i_bk_addr[n_bank] == n_addr) &&
          (i_bk_sub[n_bank] == n_sub) && !q_busy[n_bank];
      // The queued read goes now.
      if (q_vld && !(rd_acc[p_rd_bank] && (i_bk_addr[p_rd_bank] == p_rd_addr) &&
                     (i_bk_sub[p_rd_bank] == p_rd_sub))) begin
        fail($sformatf("read queued last cycle not served on bank %0d", p_rd_bank));
      end
      if (n_vld && rd_acc[n_bank] && !q_busy[n_bank] && !n_went) begin
        fail($sformatf(
             "read of bank %0d at cell %0d RAMs %b, the request's cell %0d RAMs %b",
             n_bank,
             i_bk_addr[n_bank],
             i_bk_sub[n_bank],
             n_addr,
             n_sub
             ));
      end
      for (int b = 0; b < 2; b++) begin
        if (tab[b] && !$onehot(i_bk_sub[b])) begin
          fail($sformatf("table access on bank %0d with RAMs %b (one quarter)", b, i_bk_sub[b]));
        end
      end
      for (int b = 0; b < 2; b++) begin
        if (rd_acc[b] && !q_busy[b] && !(n_went && (n_bank == 1'(b)))) begin
          fail($sformatf("bank %0d read without a read request", b));
        end
      end
      wrote = |wr_acc;
      wb    = wr_acc[1];
      if (wr_acc == 2'b11) fail("cell writes on both banks in one cycle");
      if (wrote && !i_w_req) fail("bank write without a cell write request");
      // Banks the write may use: every write is a whole new cell, on a bank with a free cell.
      for (int b = 0; b < 2; b++) begin
        may[b] = (i_fl_count[b] != '0);
      end
      if (wrote) begin
        n_writes++;
        if (q_busy[wb]) fail($sformatf("cell write on bank %0d beside its queued read", wb));
        if (n_busy[wb]) begin
          // Only a write held back last cycle that can use no other bank takes the bank of
          // a new read; the read is queued.
          only_wb = !(may[!wb] && !q_busy[!wb] && !tab[!wb]);
          if (!(p_held && only_wb)) begin
            fail($sformatf("cell write on bank %0d, the bank of this cycle's read", wb));
          end else begin
            n_held_win++;
          end
        end else if (n_vld || q_vld) begin
          n_wr_beside_rd++;
        end
        if (!may[wb]) fail($sformatf("cell write on bank %0d without a free cell", wb));
        if (!cell_rams(i_bk_sub[wb], nw)) begin
          fail($sformatf(
               "cell write on bank %0d with RAMs %b (not a cell's first words)", wb, i_bk_sub[wb]));
        end else if (nw < WPC) begin
          n_short++;
        end
        if (!n_vld && !q_vld && (tab == 2'b00) && (p_cnt[0] != p_cnt[1])) begin
          // No read: the bank that had more free cells in the previous cycle.
          n_pref++;
          if ((wb != (p_cnt[1] > p_cnt[0])) && may[p_cnt[1]>p_cnt[0]]) begin
            fail($sformatf(
                 "new cell on bank %0d with free counts %0d/%0d, no read", wb, p_cnt[0], p_cnt[1]));
          end
        end
      end
      if (i_w_req && !wrote) begin
        held_run++;
        if (held_run > held_max) held_max = held_run;
      end else begin
        held_run = 0;
      end
      if (i_w_req && !wrote) begin
        n_held++;
        // Held back only when every bank it may use is taken by a read or a table access;
        // a table access goes before the write only after its wait.
        for (int b = 0; b < 2; b++) begin
          if (may[b] && !q_busy[b] && !n_busy[b] && !tab[b]) begin
            fail($sformatf("cell write held back with bank %0d free", b));
          end
          if (may[b] && !q_busy[b] && !n_busy[b] && tab[b]) begin
            n_ta_claims++;
            if (!ta_aged) begin
              fail($sformatf(
                   "table access took bank %0d from the write after %0d cycles", b, p_cyc - ta_t));
            end
          end
        end
        if (p_held) begin
          // A write held last cycle yields only to the queued read or a table access.
          for (int b = 0; b < 2; b++) begin
            if (may[b] && !q_busy[b] && !tab[b]) begin
              fail($sformatf("held write held again, bank %0d free of the queued read", b));
            end
          end
        end
      end
      if (n_vld && !n_went) begin
        n_queued++;
        if (!(q_busy[n_bank] || tab[n_bank] || (wrote && (wb == n_bank)))) begin
          fail($sformatf("read of bank %0d held back with the bank idle", n_bank));
        end
        if (tab[n_bank] && !q_busy[n_bank]) begin
          n_ta_claims++;
          if (!ta_aged) begin
            fail($sformatf(
                 "table access took bank %0d from a new read after %0d cycles", n_bank, p_cyc - ta_t
                 ));
          end
        end
      end
      p_rd_vld  <= n_vld;
      p_rd_bank <= n_bank;
      p_rd_addr <= n_addr;
      p_rd_sub  <= n_sub;
      p_rd_went <= n_went;
      p_held    <= i_w_req && !wrote;
      p_cnt[0]  <= i_fl_count[0];
      p_cnt[1]  <= i_fl_count[1];
    end
  end

endmodule : ita_tb_bmqm_probe
