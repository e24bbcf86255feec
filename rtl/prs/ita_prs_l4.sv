// ita_prs_l4: parser stage for the transport header, TCP or UDP.
//
// Function: for each packet whose next header is TCP or UDP, takes the port numbers and, for
// TCP, the data offset and the flags; the header size is 4 * data offset for TCP (a data
// offset below 5 counts as 5) and 8 for UDP, and the payload starts after it. A header past
// the frame end is truncated (malformed); else a header that crosses the window end is not
// reported, one that ends exactly at it is, and both stop the parse (parse_stop). Other
// packets pass unchanged (bypass).
// One extractor set for both packets of a word; o_coll on a same-type collision.
// Latency: combinational. Handshakes: i_adv commits the bytes captured in this word.
module ita_prs_l4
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
  localparam off_set_t OFFS = hdr_offs(STG_L4);
  localparam bit COLL_OK = coll_possible(CFG, OFFS, HI_L4);
  localparam int HI_UDP = 3;  // UDP and TCP ports: bytes 0..3
  // The head packet's header can be finished in its first word (else the stage waits).
  localparam bit HEAD_DONE = head_done_possible(CFG, OFFS, HI_UDP);
  // Ports, data offset and flags.
  localparam logic [FB_MAX-1:0] FMASK = byte_mask(HI_UDP + 1) | (FB_MAX'(2'b11) << TCP_DOFF_OFS);

  logic    mine_t;
  logic    mine_h;
  logic    need_t;
  logic    need_h;
  rpos_t   r_t;
  rpos_t   r_h;
  /* verilator lint_off UNUSEDSIGNAL */
  // Header bytes 4..11 and past 13, and the capture outputs, are not read by this stage.
  hbytes_t byte_t;
  hbytes_t byte_w;
  hbytes_t cap;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic is_l4(nxt_type_e t);
    return (t == NT_TCP) || (t == NT_UDP);
  endfunction

  assign r_t = i_rec.t.nxt_r;
  assign r_h = i_rec.h.nxt_r;
  assign mine_t = i_rec.vld & i_rec.t.act & i_rec.t.nxt_vld & is_l4(i_rec.t.nxt_type);
  assign mine_h = i_rec.vld & i_rec.h.act & i_rec.h.nxt_vld & is_l4(i_rec.h.nxt_type);
  assign need_t = mine_t & (r_t <= rpos_t'(i_rec.t_end)) &
      (r_t >= ((i_rec.t.nxt_type == NT_TCP) ? rpos_t'(-int'(HI_L4)) : rpos_t'(-HI_UDP)));
  assign need_h = mine_h & (r_h < RWB);
  assign o_coll = COLL_OK & need_t & need_h;

  ita_prs_hdr_bytes #(
      .CFG  (CFG),
      .OFFS (OFFS),
      .FMASK(FMASK)
  ) u_bytes (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_data  (i_rec.data[CFG.CORE_W-1:0]),
      .i_r_t   (r_t),
      .i_w_t   (i_rec.t.wofs),
      .i_ok_t  (need_t),
      .i_r_h   (r_h),
      .i_w_h   (i_rec.h.wofs),
      .i_ok_h  (mine_h & ~need_t),
      .i_cap   (i_adv & i_rec.vld),
      .o_byte_t(byte_t),
      .o_byte_w(byte_w),
      .o_cap   (cap)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  // The header byte array is wider than the bytes this stage reads.
  function automatic prs_slot_t parse(prs_slot_t s, logic mine, hbytes_t b, bit done_ok);
    prs_slot_t       o;
    logic            tcp;
    hsum_t           minsz;
    hsum_t           sz;
    logic      [3:0] doff;
    o     = s;
    tcp   = (s.nxt_type == NT_TCP);
    minsz = tcp ? hsum_t'(TCP_HDR_MIN_B) : hsum_t'(UDP_HDR_B);
    doff  = b[TCP_DOFF_OFS][7:4];
    if (!tcp) begin
      sz = hsum_t'(UDP_HDR_B);
    end else if (doff < 4'(TCP_DOFF_MIN)) begin
      sz = hsum_t'(TCP_HDR_MIN_B);
    end else begin
      sz = hsum_t'({doff, 2'b00});
    end
    if (mine) begin
      // Checked against the frame end first, then against the window; a header that crosses
      // the window end is not reported and the parse stops before it.
      if (past_frame(s, minsz)) begin
        o = slot_trunc(s);
      end else if (past_window(s, minsz)) begin
        o = slot_stop(s);
      end else if (s.nxt_r >= (tcp ? rpos_t'(WB - int'(HI_L4)) : rpos_t'(WB - HI_UDP))) begin
        o = slot_wait(s);
      end else if (!done_ok) begin
        o = slot_wait(s);
      end else if (exceeds(16'(sz), room_frame(s, 0))) begin
        o = slot_trunc(s);
      end else if (exceeds(16'(sz), room_win(s, 0))) begin
        o = slot_stop(s);
      end else begin
        if (tcp) begin
          o.res.present[HDR_TCP] = 1'b1;
          o.res.tcp_flags = b[TCP_FLAGS_OFS];
        end else begin
          o.res.present[HDR_UDP] = 1'b1;
        end
        o.res.off.l4   = hdr_off_t'(s.nxt_h);
        o.res.l4_sport = {b[0], b[1]};
        o.res.l4_dport = {b[2], b[3]};
        // A header ending at the window end is reported; the payload offset (256) is not.
        if (exceeds(16'(sz), room_win(s, 1))) begin
          o = slot_stop(o);
        end else begin
          o = slot_next(o, NT_NONE, 8'd0, sz);
        end
      end
    end
    return o;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    o_rec   = i_rec;
    o_rec.t = parse(i_rec.t, mine_t, byte_t, 1'b1);
    o_rec.h = parse(i_rec.h, mine_h, byte_w, HEAD_DONE);
  end

  a_coll_impossible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) COLL_OK || !(need_t && need_h))
  else $error("ita_prs_l4: collision where the position sets exclude one");

  // Where the head packet's header cannot be finished in its first word, leaving out the
  // finishing branch for that slot changes nothing.
  a_head_done_unreachable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) HEAD_DONE || (o_rec.h == parse(
      i_rec.h, mine_h, byte_w, 1'b1
  )))
  else $error("ita_prs_l4: head packet finished a header the position analysis excludes");

endmodule : ita_prs_l4
