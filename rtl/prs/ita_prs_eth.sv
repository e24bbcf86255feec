// ita_prs_eth: parser stage for the Ethernet header (destination, source, EtherType).
//
// Function: for each packet of the word whose next header is Ethernet, takes bytes 0..13 of
// the frame as they appear on the bus (the header spreads over two words when the frame
// starts in the last lane), and once the EtherType is known hands the next header type
// (tag, MPLS, IPv4, IPv6 or none) and offset 14 to the next stage. Every other packet passes
// unchanged (bypass). Both packets of a word share one set of extractors; when both need
// them in one word (same-type collision) o_coll asks for a second pass of the head packet.
// Latency: combinational. Handshakes: i_adv commits the bytes captured in this word.
module ita_prs_eth
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_prs_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE
) (
    input  logic     i_clk,
    input  logic     i_rst_n,
    // Pipeline record in and out
    input  prs_rec_t i_rec,
    output prs_rec_t o_rec,
    // Segment control
    input  logic     i_adv,
    output logic     o_coll
);

  localparam int WB = int'(core_bytes(CFG));
  localparam rpos_t RWB = rpos_t'(WB);
  localparam off_set_t OFFS = hdr_offs(STG_ETH);
  localparam bit COLL_OK = coll_possible(CFG, OFFS, HI_ETH);
  localparam logic [FB_MAX-1:0] FMASK = byte_mask(ETH_HDR_B);

  logic    mine_t;
  logic    mine_h;
  logic    pos_t;
  logic    need_t;
  logic    need_h;
  logic    ok_t;
  logic    ok_h;
  rpos_t   r_h;
  rpos_t   w_t;
  /* verilator lint_off UNUSEDSIGNAL */
  // Header bytes past 13 and the capture outputs are not read by this stage.
  hbytes_t byte_t;
  hbytes_t byte_w;
  hbytes_t cap;
  /* verilator lint_on UNUSEDSIGNAL */

  assign w_t = i_rec.t.wofs;
  assign r_h = i_rec.h.nxt_r;
  assign mine_t = i_rec.vld & i_rec.t.act & i_rec.t.nxt_vld & (i_rec.t.nxt_type == NT_ETH);
  assign mine_h = i_rec.vld & i_rec.h.act & i_rec.h.nxt_vld & (i_rec.h.nxt_type == NT_ETH);
  // The tail packet has header bytes in its part of the word (header at frame offset 0, at
  // position -wofs): bytes 0..HI_ETH overlap positions 0..t_end.
  assign pos_t = i_rec.vld & i_rec.t.act & (w_t <= rpos_t'(HI_ETH)) &
      (w_t >= -rpos_t'(i_rec.t_end));
  assign need_t = mine_t & pos_t;
  assign need_h = mine_h & (r_h < RWB);
  assign ok_t = need_t;
  assign ok_h = mine_h & ~need_t;
  assign o_coll = COLL_OK & need_t & need_h;

  ita_prs_hdr_bytes #(
      .CFG  (CFG),
      .OFFS (OFFS),
      .FMASK(FMASK)
  ) u_bytes (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_data  (i_rec.data[CFG.CORE_W-1:0]),
      .i_r_t   (i_rec.t.nxt_r),
      .i_w_t   (w_t),
      .i_ok_t  (ok_t),
      .i_r_h   (r_h),
      .i_w_h   (i_rec.h.wofs),
      .i_ok_h  (ok_h),
      .i_cap   (i_adv & i_rec.vld),
      .o_byte_t(byte_t),
      .o_byte_w(byte_w),
      .o_cap   (cap)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  // The header byte array is wider than the bytes this stage reads.
  function automatic prs_slot_t parse(prs_slot_t s, logic mine, hbytes_t b);
    prs_slot_t o;
    logic [15:0] et;
    o  = s;
    et = {b[ETH_TYPE_OFS], b[ETH_TYPE_OFS+1]};
    // The header is at frame offset 0 (position -wofs).
    if (mine) begin
      if (s.res.meta.len < LEN_W'(ETH_HDR_B)) begin
        o = slot_trunc(s);
      end else if (s.wofs <= rpos_t'(int'(HI_ETH) - WB)) begin
        o = slot_wait(s);
      end else begin
        o.res.present[HDR_ETH] = 1'b1;
        o.res.mac_da = {b[0], b[1], b[2], b[3], b[4], b[5]};
        o.res.mac_sa = {b[6], b[7], b[8], b[9], b[10], b[11]};
        o.res.ethertype = et;
        if ((et == ETYPE_VLAN) || (et == ETYPE_QINQ)) begin
          o = slot_next_at(o, NT_VLAN, hofs_t'(ETH_HDR_B));
        end else begin
          o = slot_next_at(o, etype_next(et), hofs_t'(ETH_HDR_B));
        end
      end
    end
    return o;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    o_rec   = i_rec;
    o_rec.t = parse(i_rec.t, mine_t, byte_t);
    o_rec.h = parse(i_rec.h, mine_h, byte_w);
  end

  a_coll_impossible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) COLL_OK || !(need_t && need_h))
  else $error("ita_prs_eth: collision where the position sets exclude one");

  a_fixed_offset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (!mine_t || (i_rec.t.nxt_r == -w_t)) &&
                                    (!mine_h || (r_h == -i_rec.h.wofs)))
  else $error("ita_prs_eth: header position and word offset disagree");

endmodule : ita_prs_eth
