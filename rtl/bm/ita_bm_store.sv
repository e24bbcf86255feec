// ita_bm_store: cell storage of the buffer manager: the two banks, the free lists and the
// link RAM (specification, chapter "Buffer manager").
//
// Function: per bank NSUB one-port RAMs of 128 bits side by side, one cell per address; RAM
// s holds bytes 16s to 16s+15 of every cell of the bank. A bank takes one access per cycle,
// the one ita_bm_arb granted: the queued cell read, the new cell read, the cell write or the
// table access, in that order (a cell write takes the RAMs of its words, a cell read those
// of its word, a table access the RAM of its quarter). A free list per bank (ita_ram_fifo
// with its fill sweep) holds the bank's free cells; a cell freed by a read has its push
// port first, the walker pushes in the other cycles. The link RAM holds cell -> next cell of
// its frame: its read port serves a cell read request first (every request reads the link
// of its cell in its own cycle), then a table access, then the walker; its write port the
// writer, or a table write in a cycle the writer leaves free.
// Latency: bank and link read data the cycle after the access; a free-list push is at the
// head the next cycle when the list was empty.
// Handshakes: none; every access of a cycle is granted by the unit (asserted: one source
// per push port, one link writer).
module ita_bm_store
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_bm_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE,
    localparam int unsigned DB = cells_per_bank(CFG),
    localparam int unsigned CPW = cptr_w(CFG),
    localparam int unsigned BIW = bidx_w(CFG),
    localparam int unsigned BAW = baddr_w(CFG),
    localparam int unsigned NSUB = nsub(CFG),
    localparam int unsigned SW = $clog2(NSUB),
    localparam int unsigned ROW_W = NSUB * BM_QUARTER_W
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // Free lists: pops of the writer, pushes of the reads and of the walker
    input  logic [             1:0] i_fl_pop,
    output logic [             1:0] o_fl_head_vld,
    output logic [         BIW-1:0] o_fl_head    [2],
    output logic [           BIW:0] o_fl_count   [2],
    output logic [             1:0] o_fl_done,
    input  logic [             1:0] i_rd_push,
    input  logic [         BIW-1:0] i_rd_push_idx,
    input  logic [             1:0] i_wk_push,
    input  logic [         BIW-1:0] i_wk_push_idx,
    // Bank accesses granted in this cycle: queued read, new read, cell write, table access
    input  logic                    i_q_vld,
    input  logic                    i_q_bank,
    input  logic [         BAW-1:0] i_q_addr,
    input  logic [        NSUB-1:0] i_q_sub,
    input  logic                    i_n_vld,
    input  logic                    i_n_bank,
    input  logic [         BAW-1:0] i_n_addr,
    input  logic [        NSUB-1:0] i_n_sub,
    input  logic                    i_w_go,
    input  logic                    i_w_bank,
    input  logic [         BAW-1:0] i_w_addr,
    input  logic [        NSUB-1:0] i_w_sub,
    input  logic [       ROW_W-1:0] i_w_row,
    input  logic                    i_t_go,
    input  logic                    i_t_bank,
    input  logic                    i_t_we,
    input  logic [         BAW-1:0] i_t_addr,
    input  logic [          SW-1:0] i_t_sub,
    input  logic [BM_QUARTER_W-1:0] i_t_wdata,
    output logic [       ROW_W-1:0] o_bk_rdata   [2],
    // The bank access of the cycle: RAM enable, write, address, RAMs taken
    output logic [             1:0] o_bk_ce,
    output logic [             1:0] o_bk_we,
    output logic [         BAW-1:0] o_bk_addr    [2],
    output logic [        NSUB-1:0] o_bk_sub     [2],
    // Link RAM: reads of a cell read request, of a table access and of the walker; writes of
    // the writer and of a table access
    input  logic                    i_rd_vld,
    input  logic [         CPW-1:0] i_rd_cell,
    input  logic                    i_tl_re,
    input  logic [         CPW-1:0] i_tl_raddr,
    input  logic                    i_wk_re,
    input  logic [         CPW-1:0] i_wk_raddr,
    input  logic                    i_wl_we,
    input  logic [         CPW-1:0] i_wl_waddr,
    input  logic [         CPW-1:0] i_wl_wdata,
    input  logic                    i_tl_we,
    input  logic [         CPW-1:0] i_tl_waddr,
    input  logic [         CPW-1:0] i_tl_wdata,
    output logic [         CPW-1:0] o_lk_rdata,
    // The unit's init sweep is done (assertions)
    input  logic                    i_init_done
);

  logic [      1:0] fl_push;
  logic [  BIW-1:0] fl_push_data[2];
  logic [      1:0] bk_ce;
  logic [      1:0] bk_we;
  logic [  BAW-1:0] bk_addr     [2];
  logic [ NSUB-1:0] bk_sub      [2];
  logic [ROW_W-1:0] bk_wdata    [2];
  logic             lk_re;
  logic [  CPW-1:0] lk_raddr;
  logic             lk_we;
  logic [  CPW-1:0] lk_waddr;
  logic [  CPW-1:0] lk_wdata;

  // ---------------------------------------------------------------------------------------
  // Free lists, one per bank, filled with every cell index by the init sweep
  // ---------------------------------------------------------------------------------------
  for (genvar b = 0; b < 2; b++) begin : g_fl
    // A cell freed by a read has the push port first; the walker pushes in the other cycles.
    assign fl_push[b]      = i_rd_push[b] || i_wk_push[b];
    assign fl_push_data[b] = i_rd_push[b] ? i_rd_push_idx : i_wk_push_idx;

    ita_ram_fifo #(
        .W   (BIW),
        .D   (DB),
        .FILL(1'b1)
    ) u_free_list (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_push     (fl_push[b]),
        .i_push_data(fl_push_data[b]),
        .o_head_vld (o_fl_head_vld[b]),
        .o_head     (o_fl_head[b]),
        .i_pop      (i_fl_pop[b]),
        .o_count    (o_fl_count[b]),
        .o_init_done(o_fl_done[b])
    );
  end

  // ---------------------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------------------
  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic q_here;
    logic n_here;
    logic w_here;
    logic t_here;

    assign q_here   = i_q_vld && (i_q_bank == 1'(b));
    assign n_here   = i_n_vld && (i_n_bank == 1'(b));
    assign w_here   = i_w_go && (i_w_bank == 1'(b));
    assign t_here   = i_t_go && (i_t_bank == 1'(b));

    assign bk_ce[b] = q_here || n_here || w_here || t_here;
    assign bk_we[b] = w_here || (t_here && i_t_we);
    always_comb begin
      if (q_here) begin
        bk_addr[b] = i_q_addr;
      end else if (n_here) begin
        bk_addr[b] = i_n_addr;
      end else if (w_here) begin
        bk_addr[b] = i_w_addr;
      end else begin
        bk_addr[b] = i_t_addr;
      end
    end
    always_comb begin
      if (q_here) begin
        bk_sub[b] = i_q_sub;
      end else if (n_here) begin
        bk_sub[b] = i_n_sub;
      end else if (w_here) begin
        bk_sub[b] = i_w_sub;
      end else begin
        bk_sub[b] = NSUB'(1) << i_t_sub;
      end
    end
    assign bk_wdata[b] = w_here ? i_w_row : {NSUB{i_t_wdata}};

    for (genvar s = 0; s < NSUB; s++) begin : g_sub
      logic sub_ce;
      assign sub_ce = bk_ce[b] && bk_sub[b][s];

      ita_ram_1p #(
          .W(BM_QUARTER_W),
          .D(DB)
      ) u_ram (
          .i_clk  (i_clk),
          .i_ce   (sub_ce),
          .i_we   (bk_we[b]),
          .i_addr (bk_addr[b]),
          .i_wdata(bk_wdata[b][s*BM_QUARTER_W+:BM_QUARTER_W]),
          .o_rdata(o_bk_rdata[b][s*BM_QUARTER_W+:BM_QUARTER_W])
      );
    end
  end

  assign o_bk_ce = bk_ce;
  assign o_bk_we = bk_we;
  assign o_bk_addr = bk_addr;
  assign o_bk_sub = bk_sub;

  // ---------------------------------------------------------------------------------------
  // Link RAM
  // ---------------------------------------------------------------------------------------
  assign lk_re = i_rd_vld || i_tl_re || i_wk_re;
  always_comb begin
    if (i_rd_vld) begin
      lk_raddr = i_rd_cell;
    end else if (i_tl_re) begin
      lk_raddr = i_tl_raddr;
    end else begin
      lk_raddr = i_wk_raddr;
    end
  end
  assign lk_we    = i_wl_we || i_tl_we;
  assign lk_waddr = i_wl_we ? i_wl_waddr : i_tl_waddr;
  assign lk_wdata = i_wl_we ? i_wl_wdata : i_tl_wdata;

  ita_ram_1r1w #(
      .W(CPW),
      .D(CFG.NCELLS)
  ) u_link (
      .i_clk  (i_clk),
      .i_re   (lk_re),
      .i_raddr(lk_raddr),
      .o_rdata(o_lk_rdata),
      .i_we   (lk_we),
      .i_waddr(lk_waddr),
      .i_wdata(lk_wdata)
  );

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (32'(o_fl_count[0]) <= DB) && (32'(o_fl_count[1]) <= DB))
  else $error("ita_bm_store: free count above the bank size");
  a_link_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_wl_we && i_tl_we))
  else $error("ita_bm_store: two link writes in one cycle");
  // Every bank access takes at least one of the bank's RAMs; a cell write takes the first.
  for (genvar b = 0; b < 2; b++) begin : g_bank_check
    a_bank_sub :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        bk_ce[b] |-> (bk_sub[b] != '0) && (!(i_w_go && (i_w_bank == 1'(b))) || bk_sub[b][0]))
    else $error("ita_bm_store: access of bank %0d without a RAM of the bank", b);
  end
  a_push_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_rd_push & i_wk_push) == 2'b00)
  else $error("ita_bm_store: read free and walker push on one bank in one cycle");

  // Shadow state of every cell, for the assertions only: simulation keeps it, synthesis
  // has no use for it. A cell is allocated from its pop until it is freed.
`ifndef SYNTHESIS
  logic alloc_sh_r[CFG.NCELLS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < CFG.NCELLS; c++) begin
        alloc_sh_r[c] <= 1'b0;
      end
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (fl_push[b]) begin
          alloc_sh_r[{1'(b), fl_push_data[b]}] <= 1'b0;
        end
      end
      for (int b = 0; b < 2; b++) begin
        if (i_fl_pop[b]) begin
          alloc_sh_r[{1'(b), o_fl_head[b]}] <= 1'b1;
        end
      end
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_sh_check
    a_alloc_free_cell :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fl_pop[b] |-> !alloc_sh_r[{
      1'(b), o_fl_head[b]
    }])
    else $error("ita_bm_store: cell %0d of bank %0d allocated twice", o_fl_head[b], b);
    a_free_allocated :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        fl_push[b] && i_init_done |-> alloc_sh_r[{
      1'(b), fl_push_data[b]
    }])
    else $error("ita_bm_store: cell %0d of bank %0d freed twice", fl_push_data[b], b);
  end
  a_read_allocated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_vld |-> alloc_sh_r[i_rd_cell])
  else $error("ita_bm_store: read of free cell %0d", i_rd_cell);
`endif

endmodule : ita_bm_store
