// ita_obs_wm: occupancy watermarks of the observability unit (TBL_OBS_WM).
//
// Function: the occupancy in cells of every global queue (i_q_cells, saturated at the 16-bit
// field's maximum; copies of a multicast frame can take a queue past it) and of the whole
// buffer (i_buf_used) is registered once; every cycle each entry's highest occupancy takes the
// registered one when it is larger, once i_en is high (every unit's init sweep done: the
// occupancies of a unit in its sweep are not those of its traffic). A read (i_rd, entry i_idx: queue ids 0..NQ-1, NQ the
// buffer) returns {occupancy now, highest} in the cycle after; with i_clr the highest is set
// to the registered occupancy in the cycle of the read, which wins over that cycle's compare.
// Latency: one cycle from i_q_cells to the compare; answer data one cycle after i_rd.
// Handshakes: none; one read per cycle at most.
module ita_obs_wm
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_obs_pkg::*;
#(
    parameter  cfg_t        CFG = CFG_EDGE,
    localparam int unsigned NQ  = total_queues(CFG),
    localparam int unsigned NE  = NQ + 1,             // entries: queues, then the buffer
    localparam int unsigned EW  = idx_w(NE)
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    // Watermarks follow the occupancy (every unit's init sweep done)
    input  logic                i_en,
    // Occupancy in cells per global queue and of the whole buffer
    input  adm_cells_t [NQ-1:0] i_q_cells,
    input  cell_cnt_t           i_buf_used,
    // Read (and clear) of one entry; data in the next cycle
    input  logic                i_rd,
    input  logic                i_clr,
    input  logic       [EW-1:0] i_idx,
    output logic       [  31:0] o_rdata
);

  if (!cfg_check(CFG)) begin : g_cfg_error
    $error("ita_obs_wm: configuration CFG fails cfg_check");
  end
  if (OCC_W > 16) begin : g_width_error
    $error("ita_obs_wm: an occupancy must fit a 16-bit field of the table data");
  end
  if ($bits(adm_cells_t) < OCC_W || $bits(cell_cnt_t) > OCC_W) begin : g_occ_width_error
    $error("ita_obs_wm: occupancy inputs do not fit the saturation to the field");
  end

  localparam int unsigned OCC_MAX = (1 << OCC_W) - 1;

  occ_t [NE-1:0] occ_r;  // registered occupancy
  occ_t [NE-1:0] max_r;  // highest occupancy since the last clear
  occ_t [NE-1:0] max_nxt;
  logic [  31:0] rdata_r;

  // A queue's occupancy above the field's maximum reads as the maximum; the buffer's is at
  // most CFG.NCELLS and fits (a_occ_range).
  occ_t [NE-1:0] occ_in;

  for (genvar q = 0; q < NQ; q++) begin : g_occ_sat
    assign occ_in[q] = (i_q_cells[q] > adm_cells_t'(OCC_MAX)) ? occ_t'(OCC_MAX) :
        occ_t'(i_q_cells[q]);
  end
  assign occ_in[NQ] = occ_t'(i_buf_used);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occ_r <= '0;
    end else begin
      occ_r <= occ_in;
    end
  end

  // The highest occupancy a read returns: the compare of its cycle included, before a clear.
  occ_t rd_max;

  assign rd_max = (i_en && (occ_r[i_idx] > max_r[i_idx])) ? occ_r[i_idx] : max_r[i_idx];

  always_comb begin : p_max
    for (int unsigned e = 0; e < NE; e++) begin
      max_nxt[e] = (i_en && (occ_r[e] > max_r[e])) ? occ_r[e] : max_r[e];
      if (i_rd && i_clr && (32'(i_idx) == e)) max_nxt[e] = occ_r[e];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      max_r <= '0;
    end else begin
      max_r <= max_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd) begin
      rdata_r                    <= '0;
      rdata_r[WM_MAX_LSB+:OCC_W] <= rd_max;
      rdata_r[WM_CUR_LSB+:OCC_W] <= occ_r[i_idx];
    end
  end

  assign o_rdata = rdata_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  a_idx_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd |-> (32'(i_idx) < NE))
  else $error("ita_obs_wm: read of an entry outside the table");
  a_occ_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(i_buf_used) <= CFG.NCELLS)
  else $error("ita_obs_wm: buffer occupancy above the buffer's cells");

endmodule : ita_obs_wm
