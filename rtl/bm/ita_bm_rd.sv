// ita_bm_rd: cell read pipeline of the buffer manager, fixed latency BM_RD_LAT = 3.
//
// Function: a request in cycle t reads the link RAM in cycle t and its bank in cycle t (the
// bank arbiter lets it go) or t+1 (held back for a write: the one-entry read queue, which is
// this module's first stage). Data read in t is kept one cycle in a delay register, data read
// in t+1 is taken straight from the bank, so both reach the output register at the end of
// t+2: o_rd_rsp and o_rd_data are valid in cycle t+3. A bank holds one cell per address in
// four 128-bit RAMs; a read enables the RAMs of its word (o_n_sub, o_q_sub: one on Lab-min,
// all four on Edge-switch), and the word is selected from the bank's row by the word index
// kept with the request. A request with free set returns its cell to the bank's free list in
// cycle t+1, after the bank read has been issued; the cell goes to the tail of the free list
// and cannot be written before t+3.
// Handshakes: one request per cycle, no ready (cell_rd_req_t.vld); the response is a
// one-cycle pulse per request, in request order.
module ita_bm_rd
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_bm_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    // Requests from the editor (deref and head are the reference count's, ita_bm_ref)
    /* verilator lint_off UNUSEDSIGNAL */
    input  cell_rd_req_t                              i_rd_req,
    /* verilator lint_on UNUSEDSIGNAL */
    // Bank arbiter
    output logic                                      o_n_bank,
    output logic         [          baddr_w(CFG)-1:0] o_n_addr,
    output logic         [             nsub(CFG)-1:0] o_n_sub,
    input  logic                                      i_n_go,
    output logic                                      o_q_vld,
    output logic                                      o_q_bank,
    output logic         [          baddr_w(CFG)-1:0] o_q_addr,
    output logic         [             nsub(CFG)-1:0] o_q_sub,
    // Link RAM read data (the read of the request made in the previous cycle)
    input  logic         [           cptr_w(CFG)-1:0] i_link_rdata,
    // Bank read data: the cell rows of the two banks (each RAM holds its last read)
    input  logic         [nsub(CFG)*BM_QUARTER_W-1:0] i_bank_rdata[2],
    // Free list push of read cells
    output logic         [                       1:0] o_free_push,
    output logic         [           bidx_w(CFG)-1:0] o_free_idx,
    // Responses
    output cell_rd_rsp_t                              o_rd_rsp,
    output logic         [            CFG.CORE_W-1:0] o_rd_data
);

  localparam int unsigned WPC = words_per_cell(CFG);
  localparam int unsigned CPW = cptr_w(CFG);
  localparam int unsigned BIW = bidx_w(CFG);
  localparam int unsigned BAW = baddr_w(CFG);
  localparam int unsigned NSUB = nsub(CFG);
  localparam int unsigned SPW = subs_per_word(CFG);
  localparam int unsigned CW = CFG.CORE_W;
  localparam int unsigned WW = (WPC > 1) ? $clog2(WPC) : 1;

  if (!cfg_check(CFG) || (WPC * SPW != NSUB)) begin : g_cfg_error
    $error("ita_bm_rd: configuration not supported");
  end

  // Stage 1 (cycle t+1): the request, and the read queue when it did not go in cycle t.
  logic                          r1_vld_r;
  logic                          r1_early_r;
  port_t                         r1_port_r;
  logic         [       CPW-1:0] r1_cell_r;
  logic         [       BAW-1:0] r1_addr_r;
  logic                          r1_free_r;
  logic                          r1_last_r;
  logic         [        WW-1:0] r1_word;  // word of the cell (a register on Lab-min)
  // Stage 2 (cycle t+2)
  logic                          r2_vld_r;
  logic                          r2_early_r;
  logic                          r2_bank_r;
  port_t                         r2_port_r;
  logic                          r2_last_r;
  logic         [       CPW-1:0] r2_next_r;
  logic         [        WW-1:0] r2_word;
  logic         [CFG.CORE_W-1:0] early_data_r;
  // Output (cycle t+3)
  cell_rd_rsp_t                  rsp_r;
  logic         [CFG.CORE_W-1:0] data_r;

  logic         [       CPW-1:0] n_cell;
  logic         [        WW-1:0] n_word;

  assign n_cell   = i_rd_req.cell_ptr[CPW-1:0];
  assign o_n_bank = n_cell[CPW-1];
  assign o_n_addr = n_cell[BIW-1:0];
  if (WPC > 1) begin : g_word
    assign n_word = i_rd_req.word[WW-1:0];
  end else begin : g_no_word
    assign n_word = '0;
  end
  // The word of a request in stages 1 and 2: with one word per cell there is none to keep.
  if (WPC > 1) begin : g_word_regs
    logic [WW-1:0] word1_r;
    logic [WW-1:0] word2_r;

    always_ff @(posedge i_clk) begin
      if (i_rd_req.vld) begin
        word1_r <= n_word;
      end
      if (r1_vld_r) begin
        word2_r <= word1_r;
      end
    end
    assign r1_word = word1_r;
    assign r2_word = word2_r;
  end else begin : g_no_word_regs
    assign r1_word = '0;
    assign r2_word = '0;
  end

  // The RAMs of the word: SPW of them, side by side (the new request's and the queued one's).
  for (genvar s = 0; s < NSUB; s++) begin : g_sub
    assign o_n_sub[s] = ((s / SPW) == 32'(n_word));
    assign o_q_sub[s] = ((s / SPW) == 32'(r1_word));
  end

  assign o_q_vld  = r1_vld_r && !r1_early_r;
  assign o_q_bank = r1_cell_r[CPW-1];
  assign o_q_addr = r1_addr_r;

  // The requested core word of a bank row.
  function automatic logic [CW-1:0] row_word(logic [NSUB*BM_QUARTER_W-1:0] row, logic [WW-1:0] w);
    row_word = row[CW-1:0];
    for (int k = 1; k < WPC; k++) begin
      if (32'(w) == k) row_word = row[k*CW+:CW];
    end
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r1_vld_r <= 1'b0;
      r2_vld_r <= 1'b0;
      rsp_r    <= '0;
    end else begin
      r1_vld_r  <= i_rd_req.vld;
      r2_vld_r  <= r1_vld_r;
      rsp_r.vld <= r2_vld_r;
      if (r2_vld_r) begin
        rsp_r.port <= r2_port_r;
        rsp_r.next <= cell_ptr_t'(r2_next_r);
        rsp_r.last <= r2_last_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_req.vld) begin
      r1_early_r <= i_n_go;
      r1_port_r  <= i_rd_req.port;
      r1_cell_r  <= n_cell;
      r1_addr_r  <= o_n_addr;
      r1_free_r  <= i_rd_req.free;
      r1_last_r  <= i_rd_req.last;
    end
    if (r1_vld_r) begin
      r2_early_r <= r1_early_r;
      r2_bank_r  <= r1_cell_r[CPW-1];
      r2_port_r  <= r1_port_r;
      r2_last_r  <= r1_last_r;
      r2_next_r  <= i_link_rdata;
    end
    if (r1_vld_r && r1_early_r) begin
      early_data_r <= row_word(i_bank_rdata[r1_cell_r[CPW-1]], r1_word);
    end
    if (r2_vld_r) begin
      data_r <= r2_early_r ? early_data_r : row_word(i_bank_rdata[r2_bank_r], r2_word);
    end
  end

  always_comb begin
    o_free_push = 2'b00;
    if (r1_vld_r && r1_free_r) begin
      o_free_push[r1_cell_r[CPW-1]] = 1'b1;
    end
  end
  assign o_free_idx = r1_cell_r[BIW-1:0];

  assign o_rd_rsp   = rsp_r;
  assign o_rd_data  = data_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  a_cell_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_req.vld |-> (32'(i_rd_req.cell_ptr) < CFG.NCELLS))
  else $error("ita_bm_rd: cell pointer %0d out of range", i_rd_req.cell_ptr);
  a_word_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_req.vld |-> (32'(i_rd_req.word) < WPC))
  else $error("ita_bm_rd: word %0d out of range", i_rd_req.word);
  a_fixed_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_req.vld |-> ##BM_RD_LAT o_rd_rsp.vld)
  else $error("ita_bm_rd: response not at the fixed latency");

endmodule : ita_bm_rd
