// ita_bm_write: collects the cell words of the aligner into cells, writes each cell in one
// bank access, links the cells of a frame, and records each written frame for admission.
//
// Function: the words of a cell before its last one (Lab-min: words 0 to 2 of a 64-byte cell
// of four 128-bit words) are kept in the collect registers, taken without a bank access. The
// cell's last word (or the frame's last word) asks the bank arbiter for a whole-cell write:
// the arbiter grants a bank with a free cell that no read uses, the cell is taken from that
// bank's free list, the collected words and this word are written in one access, and the link
// entry of the frame's previous cell is written (the link RAM holds cell -> next cell). When
// no bank has a free cell at a cell's write, the frame is marked exhausted and the rest of its
// cell words are discarded (taken without a write). The frame's last cell word pushes a frame
// record (head, cells, exhaustion, frame information) into the record FIFO.
// Latency: combinational; the write, the pop, the link write and the record push all happen
// in the cycle the arbiter grants the write. A word that does not end its cell is taken in
// its own cycle.
// Handshakes: o_w_req/i_w_go with the bank arbiter; o_cw_take back to the aligner; a last
// cell word waits while the record FIFO is full; i_stall holds a cell write for one cycle
// (a table access that claims the link RAM write port).
module ita_bm_write
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_bm_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    // Cell words from the aligner
    input  logic                                   i_cw_vld,
    input  logic                                   i_cw_first,
    input  logic                                   i_cw_last,
    input  bm_finfo_t                              i_cw_info,
    input  logic      [            CFG.CORE_W-1:0] i_cw_data,
    output logic                                   o_cw_take,
    // Free lists of the two banks
    input  logic      [                       1:0] i_fl_head_vld,
    input  logic      [           bidx_w(CFG)-1:0] i_fl_head    [2],
    input  logic                                   i_no_free,         // both free lists are empty
    output logic      [                       1:0] o_fl_pop,
    // Bank arbiter and the bank write: one whole cell per write
    output logic                                   o_w_req,
    input  logic                                   i_w_go,
    input  logic                                   i_w_bank,
    output logic      [          baddr_w(CFG)-1:0] o_w_addr,          // cell index in the bank
    output logic      [             nsub(CFG)-1:0] o_w_sub,           // RAMs of the cell's words
    output logic      [nsub(CFG)*BM_QUARTER_W-1:0] o_w_row,           // the cell
    // Link RAM write port
    output logic                                   o_link_we,
    output logic      [           cptr_w(CFG)-1:0] o_link_waddr,
    output logic      [           cptr_w(CFG)-1:0] o_link_wdata,
    input  logic                                   i_stall,
    // Frame records
    input  logic                                   i_rec_full,
    output logic                                   o_rec_push,
    output bm_rec_t                                o_rec
);

  localparam int unsigned WPC = words_per_cell(CFG);
  localparam int unsigned WW = (WPC > 1) ? $clog2(WPC) : 1;
  localparam int unsigned CPW = cptr_w(CFG);
  localparam int unsigned BIW = bidx_w(CFG);
  localparam int unsigned NSUB = nsub(CFG);
  localparam int unsigned SPW = subs_per_word(CFG);
  localparam int unsigned CW = CFG.CORE_W;

  localparam bit CFG_VALID = cfg_check(CFG);
  localparam bit CFG_OK = CFG_VALID && (WPC == 1 || WPC == 4) && (WPC * SPW == NSUB) &&
      (WPC * CW == NSUB * BM_QUARTER_W);

  if (!CFG_OK) begin : g_cfg_error
    $error("ita_bm_write: configuration not supported");
  end

  // Frame in progress
  logic              ex_r;  // frame exhausted
  logic [    WW-1:0] wic_r;  // next word within the current cell
  logic [CELL_W-1:0] nc_r;  // cells written
  logic [   CPW-1:0] head_r;  // first cell
  logic [   CPW-1:0] prev_r;  // last cell written

  // This cell word, with the frame state reset at a frame's first word
  logic              eff_ex;
  logic [    WW-1:0] eff_wic;
  logic [CELL_W-1:0] eff_nc;
  logic              cell_end;  // the word ends its cell: the whole cell is written now
  logic              discard;
  logic              blocked;
  logic [   CPW-1:0] new_cell;
  logic              ex_nxt;
  logic [CELL_W-1:0] nc_nxt;

  assign eff_ex = i_cw_first ? 1'b0 : ex_r;
  assign eff_wic = i_cw_first ? '0 : wic_r;
  assign eff_nc = i_cw_first ? '0 : nc_r;
  assign cell_end = i_cw_last || (32'(eff_wic) == WPC - 1);

  assign discard = eff_ex || (cell_end && i_no_free);
  // Only a cell write uses the link write port and pushes a record.
  assign blocked = cell_end && ((i_cw_last && i_rec_full) || i_stall);

  assign o_w_req = i_cw_vld && cell_end && !discard && !blocked;
  assign o_cw_take = i_cw_vld && !blocked && (!cell_end || discard || i_w_go);

  assign new_cell = {i_w_bank, i_fl_head[i_w_bank]};
  assign o_w_addr = new_cell[BIW-1:0];

  // ---------------------------------------------------------------------------------------
  // Collect registers and the cell row: the words collected so far and this word in its
  // place. The RAMs of the words past a frame's last word are left out of the write.
  // ---------------------------------------------------------------------------------------
  for (genvar s = 0; s < NSUB; s++) begin : g_sub_en
    if (s / SPW == 0) begin : g_first
      // Every cell has its first word.
      assign o_w_sub[s] = 1'b1;
    end else begin : g_later
      assign o_w_sub[s] = (32'(eff_wic) >= s / SPW);
    end
  end

  if (WPC > 1) begin : g_collect
    logic [CW-1:0] col_r[WPC-1];

    for (genvar k = 0; k < WPC - 1; k++) begin : g_word
      assign o_w_row[k*CW+:CW] = (32'(eff_wic) == k) ? i_cw_data : col_r[k];

      always_ff @(posedge i_clk) begin
        if (o_cw_take && !cell_end && (32'(eff_wic) == k)) begin
          col_r[k] <= i_cw_data;
        end
      end
    end
    assign o_w_row[(WPC-1)*CW+:CW] = i_cw_data;
  end else begin : g_no_collect
    assign o_w_row = i_cw_data;
  end

  always_comb begin
    o_fl_pop = 2'b00;
    if (i_w_go) begin
      o_fl_pop[i_w_bank] = 1'b1;
    end
  end

  // The frame's previous cell points to the new one.
  assign o_link_we    = i_w_go && (eff_nc != '0);
  assign o_link_waddr = prev_r;
  assign o_link_wdata = new_cell;

  assign ex_nxt       = eff_ex || (cell_end && i_no_free);
  assign nc_nxt       = eff_nc + {{(CELL_W - 1) {1'b0}}, i_w_go};

  assign o_rec_push   = o_cw_take && i_cw_last;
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
      ex_r  <= ex_nxt;
      nc_r  <= nc_nxt;
      // A cell's last word (and a frame's) starts the next cell; one word per cell: always 0.
      wic_r <= (cell_end || (WPC == 1)) ? '0 : WW'(32'(eff_wic) + 1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_w_go) begin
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
  a_go_bank_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_w_go |-> i_fl_head_vld[i_w_bank])
  else $error("ita_bm_write: new cell from a bank without a free head");
  a_cell_end_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cw_take && cell_end && !discard |-> i_w_go)
  else $error("ita_bm_write: last word of a cell taken without the cell's write");
  a_ncells_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rec_push |-> (32'(o_rec.ncells) * CELL_B <= CFG.MAX_FRAME_B + CELL_B - 1))
  else $error("ita_bm_write: frame has more cells than its largest length needs");

  // Shadow of the collect registers, for the assertions only (simulation): a word position
  // is filled when its word is collected and emptied when its cell is written or discarded,
  // or when a new frame starts. Each collected word is written exactly once, with its cell:
  // no position is filled twice, a cell write finds every earlier word of its cell collected,
  // and a cell of four words is written only with its fourth word.
`ifndef SYNTHESIS
  if (WPC > 1) begin : g_col_check
    logic [WPC-2:0] col_sh_r;
    logic [WPC-2:0] col_need;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        col_sh_r <= '0;
      end else if (o_cw_take) begin
        if (cell_end) begin
          col_sh_r <= '0;
        end else begin
          col_sh_r <= (i_cw_first ? '0 : col_sh_r) | ((WPC - 1)'(1) << eff_wic);
        end
      end
    end

    always_comb begin
      for (int k = 0; k < WPC - 1; k++) begin
        col_need[k] = (k < 32'(eff_wic));
      end
    end

    a_collect_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_cw_take && !cell_end && !i_cw_first |-> !col_sh_r[eff_wic])
    else $error("ita_bm_write: word %0d of a cell collected twice", eff_wic);
    a_cell_complete :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_w_go && !i_cw_first |-> (col_sh_r == col_need))
    else $error("ita_bm_write: cell written without all its earlier words");
    a_cell_full :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_w_go && !i_cw_last |-> (32'(eff_wic) == WPC - 1))
    else $error("ita_bm_write: cell written before its last word");
  end
`endif

endmodule : ita_bm_write
