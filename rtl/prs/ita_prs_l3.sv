// ita_prs_l3: parser stage for the network header, IPv4 or IPv6.
//
// Function: for each packet whose next header is IPv4 or IPv6 (by EtherType, or by the first
// nibble below an MPLS stack), takes the header bytes as they appear on the bus over one or
// more words and checks, in this order, version, IHL (IPv4), the header against the frame
// end (truncated), and the total or payload length against the frame length. The IPv4
// header, options included, must have passed before the next header is handed on; its 16-bit
// lanes in each word are marked in the record for the pipelined header checksum of the
// following stages. Next header: TCP, UDP, an IPv6 extension header, or none (also for a
// non-first IPv4 fragment). Other packets pass unchanged (bypass). One extractor set (shared
// by both versions) for both packets of a word; o_coll on a same-type collision.
// Sizes read from the header are compared with room values computed from registered fields
// (ita_prs_pkg room_*), so no add follows the byte multiplexer on a decision path.
// Latency: combinational. Handshakes: i_adv commits the bytes captured in this word.
module ita_prs_l3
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
  localparam int NL = WB / 2;  // 16-bit lanes of the word
  localparam off_set_t OFFS = hdr_offs(STG_L3);
  localparam bit COLL_OK = coll_possible(CFG, OFFS, HI_L3);
  // The head packet's header can be finished in its first word (else the stage waits): an
  // IPv4 header of the least size (IPv6 needs more).
  localparam bit HEAD_DONE = head_done_possible(CFG, OFFS, IPV4_HDR_MIN_B - 1);
  // Bytes 0..39 (IPv4 uses 0..19, IPv6 0..39).
  localparam logic [FB_MAX-1:0] FMASK = byte_mask(IPV6_HDR_B);

  logic                         mine_t;
  logic                         mine_h;
  logic                         need_t;
  logic                         need_h;
  rpos_t                        r_t;
  rpos_t                        r_h;
  logic      [             3:0] ihl_cap;
  logic      [             6:0] thr_t;
  logic                         hi_here_t;
  /* verilator lint_off UNUSEDSIGNAL */
  // Header bytes past 39 are not extracted; of the capture registers only byte 0
  // (IHL) is read on its own.
  hbytes_t                      byte_t;
  hbytes_t                      byte_w;
  hbytes_t                      cap;
  /* verilator lint_on UNUSEDSIGNAL */

  // Checksum lanes of the served packet
  prs_slot_t                    xs;
  logic      [             7:0] xb0;
  logic      [             3:0] xihl;
  hsum_t                        xhl;
  rpos_t                        xend;
  logic                         x4;
  logic      [MAX_CORE_B/2-1:0] xmask;

  function automatic logic is_l3(nxt_type_e t);
    return (t == NT_IPV4) || (t == NT_IPV6);
  endfunction

  assign r_t = i_rec.t.nxt_r;
  assign r_h = i_rec.h.nxt_r;
  assign mine_t = i_rec.vld & i_rec.t.act & i_rec.t.nxt_vld & is_l3(i_rec.t.nxt_type);
  assign mine_h = i_rec.vld & i_rec.h.act & i_rec.h.nxt_vld & is_l3(i_rec.h.nxt_type);

  // The tail packet needs the extractors while the last byte it reads, hi (IPv4: 4 * IHL - 1
  // by the captured byte 0, which lies in an earlier word whenever the header started there;
  // IPv6: 39), is at position r_t + hi >= 0. For r_t in -64..-1 that is r_t[5:0] >= 64 - hi:
  // a table of the IHL and a 6-bit compare instead of an add.
  assign ihl_cap = cap[0][3:0];
  always_comb begin
    if (i_rec.t.nxt_type == NT_IPV6) begin
      thr_t = 7'(64 - (IPV6_HDR_B - 1));
    end else if (ihl_cap < 4'(IPV4_IHL_MIN)) begin
      thr_t = 7'(64 - (IPV4_HDR_MIN_B - 1));
    end else begin
      thr_t = 7'(64 + 1) - {1'b0, ihl_cap, 2'b00};
    end
  end
  assign hi_here_t = (r_t >= 0) | ((r_t[POS_W-1:6] == '1) & ({1'b0, r_t[5:0]} >= thr_t));

  assign need_t = mine_t & (r_t <= rpos_t'(i_rec.t_end)) & hi_here_t;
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
    prs_slot_t        o;
    logic      [ 3:0] ver;
    logic      [ 3:0] ihl;
    hsum_t            hl4;
    logic      [15:0] totlen;
    logic      [15:0] plen;
    logic      [12:0] foff;
    logic             mf;
    logic      [ 7:0] tc6;
    nxt_type_e        nt;
    room_t            rf;  // frame bytes from the header start
    room_t            rw;  // window bytes from the header start
    room_t            rword;  // word bytes from the header start
    o      = s;
    ver    = b[0][7:4];
    ihl    = b[0][3:0];
    hl4    = hsum_t'({ihl, 2'b00});
    totlen = {b[2], b[3]};
    plen   = {b[4], b[5]};
    foff   = {b[6][4:0], b[7]};
    mf     = b[6][5];
    tc6    = {b[0][3:0], b[1][7:4]};
    rf     = room_frame(s, 0);
    rw     = room_win(s, 0);
    rword  = room_word(s, WB, 0);
    // Causes in the order of the specification: version and IHL (byte 0), then the header
    // against the frame end (and the window); the fields are read once the header has passed.
    if (mine && (s.nxt_type == NT_IPV4)) begin
      if (s.nxt_r >= RWB) begin
        o = slot_wait(s);
      end else if (ver != IPV4_VERSION) begin
        o = slot_end(slot_mal(s, MAL_VERSION));
      end else if (ihl < 4'(IPV4_IHL_MIN)) begin
        o = slot_end(slot_mal(s, MAL_IHL));
      end else if (exceeds(16'(hl4), rf)) begin
        o = slot_trunc(s);
      end else if (exceeds(16'(hl4), rw)) begin
        o = slot_stop(s);
      end else if (exceeds(16'(hl4), rword)) begin
        // Options still to come: the checksum covers them.
        o = slot_wait(s);
      end else if (!done_ok) begin
        o = slot_wait(s);
      end else begin
        o.res.present[HDR_IPV4] = 1'b1;
        o.res.off.l3 = hdr_off_t'(s.nxt_h);
        o.res.dscp = b[1][7:2];
        o.res.ecn = b[1][1:0];
        o.res.ttl = b[8];
        o.res.ip_proto = b[9];
        o.res.ip_src = {96'd0, b[12], b[13], b[14], b[15]};
        o.res.ip_dst = {96'd0, b[16], b[17], b[18], b[19]};
        o.res.fragmented = mf | (foff != '0);
        if ((totlen < 16'(hl4)) || exceeds(totlen, rf)) begin
          o = slot_mal(o, MAL_LENGTH);
        end
        // No transport header in a non-first fragment; extension headers follow IPv6 only.
        nt = proto_next(b[9]);
        if ((nt == NT_EXT) || (foff != '0)) begin
          nt = NT_NONE;
        end
        o = slot_next(o, nt, b[9], hl4);
      end
    end else if (mine) begin
      if (s.nxt_r >= RWB) begin
        o = slot_wait(s);
      end else if (ver != IPV6_VERSION) begin
        o = slot_end(slot_mal(s, MAL_VERSION));
      end else if (past_frame(s, hsum_t'(IPV6_HDR_B))) begin
        o = slot_trunc(s);
      end else if (past_window(s, hsum_t'(IPV6_HDR_B))) begin
        o = slot_stop(s);
      end else if (s.nxt_r >= rpos_t'(WB - int'(IPV6_HDR_B - 1))) begin
        o = slot_wait(s);
      end else if (!done_ok) begin
        o = slot_wait(s);
      end else begin
        o.res.present[HDR_IPV6] = 1'b1;
        o.res.off.l3 = hdr_off_t'(s.nxt_h);
        o.res.dscp = tc6[7:2];
        o.res.ecn = tc6[1:0];
        o.res.ttl = b[7];
        o.res.ip_proto = b[6];
        for (int i = 0; i < 16; i++) begin
          o.res.ip_src[127-8*i-:8] = b[8+i];
          o.res.ip_dst[127-8*i-:8] = b[24+i];
        end
        if (exceeds(plen, room_frame(s, IPV6_HDR_B))) begin
          o = slot_mal(o, MAL_LENGTH);
        end
        o = slot_next(o, proto_next(b[6]), b[6], hsum_t'(IPV6_HDR_B));
      end
    end
    return o;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Checksum lanes: the served packet's IPv4 header between its start and its end (IHL), when
  // the header is well formed and inside the frame; at most one packet per word uses the
  // stage, so one set of lanes suffices. The mask goes straight to the boundary register.
  assign xs = need_t ? i_rec.t : i_rec.h;
  assign xb0 = need_t ? byte_t[0] : byte_w[0];
  assign xihl = xb0[3:0];
  assign xhl = hsum_t'({xihl, 2'b00});
  assign xend = radd_sz(xs.nxt_r, xhl);
  assign x4 = (need_t | mine_h) & (xs.nxt_type == NT_IPV4) & (xb0[7:4] == IPV4_VERSION) &
      (xihl >= 4'(IPV4_IHL_MIN)) & ~exceeds(
      16'(xhl), room_frame(xs, 0)
  ) & (xs.nxt_r < RWB) & exceeds(
      16'(xhl), room_word(xs, 0, 0)
  );

  always_comb begin
    xmask = '0;
    for (int q = 0; q < NL; q++) begin
      xmask[q] = (xs.nxt_r <= rpos_t'(2 * q)) & (rpos_t'(2 * q) < xend);
    end
  end

  always_comb begin
    o_rec             = i_rec;
    o_rec.t           = parse(i_rec.t, mine_t, byte_t, 1'b1);
    o_rec.h           = parse(i_rec.h, mine_h, byte_w, HEAD_DONE);
    o_rec.csum        = '0;
    o_rec.csum.vld    = x4;
    o_rec.csum.slot_h = ~need_t;
    o_rec.csum.first  = (xs.nxt_r >= 0);
    o_rec.csum.last   = (xend <= RWB);
    o_rec.csum.mask   = x4 ? xmask : '0;
  end

  a_coll_impossible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) COLL_OK || !(need_t && need_h))
  else $error("ita_prs_l3: collision where the position sets exclude one");

  // The table form of the tail's need equals r_t + hi >= 0.
  int hi_chk;
  assign hi_chk = (i_rec.t.nxt_type == NT_IPV6) ? int'(IPV6_HDR_B) - 1 :
      ((ihl_cap < 4'(IPV4_IHL_MIN)) ? int'(IPV4_HDR_MIN_B) - 1 :
      int'(IP_WORD_B) * int'(ihl_cap) - 1);

  a_need_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mine_t |-> (hi_here_t == ((int'(r_t) + hi_chk) >= 0)))
  else $error("ita_prs_l3: tail need table disagrees with the header end");

  // Where the head packet's header cannot be finished in its first word, leaving out the
  // finishing branch for that slot changes nothing.
  a_head_done_unreachable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) HEAD_DONE || (o_rec.h == parse(
      i_rec.h, mine_h, byte_w, 1'b1
  )))
  else $error("ita_prs_l3: head packet finished a header the position analysis excludes");

endmodule : ita_prs_l3
