// ita_bm_write: allocates cells for the cell words of the aligner, links them, and records
// each written frame for admission.
//
// Function: a cell word that starts a cell takes a cell from the free list of the bank that
// the bank arbiter grants and writes the link entry of the frame's previous cell (the link
// RAM holds cell -> next cell); the other words of a multi-word cell go to the same cell.
// When no bank has a free cell at the start of a cell, the frame is marked exhausted and the
// rest of its cell words are discarded (taken without a write). The frame's last cell word
// pushes a frame record (head, cells, exhaustion, frame information) into the record FIFO.
// Latency: combinational; the write, the pop, the link write and the record push all happen
// in the cycle the arbiter grants the write.
// Handshakes: o_w_req/i_w_go with the bank arbiter; o_cw_take back to the aligner; a last
// cell word waits while the record FIFO is full; i_stall holds the writer for one cycle
// (a table access that claims the link RAM write port).
module ita_bm_write
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_bm_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // Cell words from the aligner
    input  logic                         i_cw_vld,
    input  logic                         i_cw_first,
    input  logic                         i_cw_last,
    input  bm_finfo_t                    i_cw_info,
    output logic                         o_cw_take,
    // Free lists of the two banks
    input  logic      [             1:0] i_fl_head_vld,
    input  logic      [ bidx_w(CFG)-1:0] i_fl_head    [2],
    input  logic                         i_no_free,         // both free lists are empty
    output logic      [             1:0] o_fl_pop,
    // Bank arbiter
    output logic                         o_w_req,
    output logic                         o_w_new,           // needs a new cell (bank free)
    output logic                         o_w_fix_bank,      // bank of the cell, when not new
    input  logic                         i_w_go,
    input  logic                         i_w_bank,
    output logic      [baddr_w(CFG)-1:0] o_w_addr,          // address within the granted bank
    // Link RAM write port
    output logic                         o_link_we,
    output logic      [ cptr_w(CFG)-1:0] o_link_waddr,
    output logic      [ cptr_w(CFG)-1:0] o_link_wdata,
    input  logic                         i_stall,
    // Frame records
    input  logic                         i_rec_full,
    output logic                         o_rec_push,
    output bm_rec_t                      o_rec
);

  localparam int unsigned WPC = words_per_cell(CFG);
  localparam int unsigned WW = (WPC > 1) ? $clog2(WPC) : 1;
  localparam int unsigned CPW = cptr_w(CFG);
  localparam int unsigned BIW = bidx_w(CFG);

  if (!cfg_check(CFG) || (WPC != 1 && WPC != 4)) begin : g_cfg_error
    $error("ita_bm_write: configuration not supported");
  end

  // Frame in progress
  logic              ex_r;  // frame exhausted
  logic [    WW-1:0] wic_r;  // next word within the current cur_cell
  logic [CELL_W-1:0] nc_r;  // cells allocated
  logic [   CPW-1:0] head_r;  // first cur_cell
  logic [   CPW-1:0] prev_r;  // last cell allocated (the current cell)

  // This cell word, with the frame state reset at a frame's first word
  logic              eff_ex;
  logic [    WW-1:0] eff_wic;
  logic [CELL_W-1:0] eff_nc;
  logic              need_new;
  logic              discard;
  logic              blocked;
  logic [   CPW-1:0] new_cell;
  logic [   BIW-1:0] cur_idx;
  logic              ex_nxt;
  logic [CELL_W-1:0] nc_nxt;

  assign eff_ex = i_cw_first ? 1'b0 : ex_r;
  assign eff_wic = i_cw_first ? '0 : wic_r;
  assign eff_nc = i_cw_first ? '0 : nc_r;
  assign need_new = (eff_wic == '0);

  assign discard = eff_ex || (need_new && i_no_free);
  assign blocked = (i_cw_last && i_rec_full) || i_stall;

  assign o_w_req = i_cw_vld && !discard && !blocked;
  assign o_w_new = need_new;
  assign o_w_fix_bank = prev_r[CPW-1];
  assign o_cw_take = i_cw_vld && !blocked && (discard || i_w_go);

  assign new_cell = {i_w_bank, i_fl_head[i_w_bank]};
  assign cur_idx = need_new ? new_cell[BIW-1:0] : prev_r[BIW-1:0];

  if (WPC > 1) begin : g_addr_words
    assign o_w_addr = {cur_idx, eff_wic};
  end else begin : g_addr_cell
    assign o_w_addr = cur_idx;
  end

  always_comb begin
    o_fl_pop = 2'b00;
    if (i_w_go && need_new) begin
      o_fl_pop[i_w_bank] = 1'b1;
    end
  end

  // The frame's previous cell points to the new one.
  assign o_link_we    = i_w_go && need_new && (eff_nc != '0);
  assign o_link_waddr = prev_r;
  assign o_link_wdata = new_cell;

  assign ex_nxt = eff_ex || (need_new && i_no_free);
  assign nc_nxt = eff_nc + {{(CELL_W - 1) {1'b0}}, (i_w_go && need_new)};

  assign o_rec_push = o_cw_take && i_cw_last;
  always_comb begin
    o_rec           = '0;
    o_rec.head      = (eff_nc == '0) ? cell_ptr_t'(new_cell) : cell_ptr_t'(head_r);
    o_rec.ncells    = nc_nxt;
    o_rec.exhausted = ex_nxt;
    o_rec.info      = i_cw_info;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ex_r  <= 1'b0;
      wic_r <= '0;
      nc_r  <= '0;
    end else if (o_cw_take) begin
      ex_r <= ex_nxt;
      nc_r <= nc_nxt;
      if (i_w_go) begin
        // Words of a cell wrap at the cell size (one word per cell: always 0).
        wic_r <= (WPC > 1) ? WW'(32'(eff_wic) + 1) : '0;
      end
      if (i_cw_last) begin
        wic_r <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_w_go && need_new) begin
      prev_r <= new_cell;
      if (eff_nc == '0) begin
        head_r <= new_cell;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  a_go_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_w_go |-> o_w_req)
  else $error("ita_bm_write: write granted without a request");
  a_go_bank_new :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_w_go && need_new |-> i_fl_head_vld[i_w_bank])
  else $error("ita_bm_write: new cell from a bank without a free head");
  a_go_bank_fix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_w_go && !need_new |-> (i_w_bank == prev_r[CPW-1]))
  else $error("ita_bm_write: word of a cell written to the other bank");
  a_first_new :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cw_vld && i_cw_first |-> need_new)
  else $error("ita_bm_write: frame does not start a new cell");
  a_ncells_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rec_push |-> (32'(o_rec.ncells) * CELL_B <= CFG.MAX_FRAME_B + CELL_B - 1))
  else $error("ita_bm_write: frame has more cells than its largest length needs");

endmodule : ita_bm_write
