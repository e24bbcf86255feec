// ita_prs_ext: parser stage for one IPv6 extension header (IDX 0: first, IDX 1: second).
//
// Function: for each packet whose next header is an extension header (hop-by-hop 0, routing
// 43, fragment 44, destination options 60, authentication 51), takes the next-header and
// length bytes and, for a fragment header, the fragment offset word. Size: 8 * (length + 1)
// bytes, 8 for a fragment header, (length + 2) * 4 for AH. A fragment header marks the frame
// fragmented; a non-first fragment has no transport header. A header past the frame end is
// truncated (malformed); else one that crosses the window end is not reported and stops the
// parse (parse_stop); one that ends exactly at the window end, or that a third extension
// header follows, is reported and stops the parse. Other packets pass unchanged (bypass).
// One extractor set for both packets of a word; o_coll on a same-type collision.
// Latency: combinational. Handshakes: i_adv commits the bytes captured in this word.
module ita_prs_ext
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_prs_pkg::*;
#(
    parameter cfg_t        CFG = CFG_EDGE,
    parameter int unsigned IDX = 0          // 0: first extension header, 1: second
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
  localparam int unsigned STG = (IDX == 0) ? STG_EXT0 : STG_EXT1;
  localparam off_set_t OFFS = hdr_offs(STG);
  localparam bit COLL_OK = coll_possible(CFG, OFFS, HI_EXT);
  // The head packet's header can be finished in its first word (else the stage waits).
  localparam bit HEAD_DONE = head_done_possible(CFG, OFFS, HI_EXT);
  localparam logic [FB_MAX-1:0] FMASK = byte_mask(HI_EXT + 1);

  logic    mine_t;
  logic    mine_h;
  logic    need_t;
  logic    need_h;
  rpos_t   r_t;
  rpos_t   r_h;
  /* verilator lint_off UNUSEDSIGNAL */
  // Header bytes past 3 and the capture outputs are not read by this stage.
  hbytes_t byte_t;
  hbytes_t byte_w;
  hbytes_t cap;
  /* verilator lint_on UNUSEDSIGNAL */

  assign r_t = i_rec.t.nxt_r;
  assign r_h = i_rec.h.nxt_r;
  assign mine_t = i_rec.vld & i_rec.t.act & i_rec.t.nxt_vld & (i_rec.t.nxt_type == NT_EXT);
  assign mine_h = i_rec.vld & i_rec.h.act & i_rec.h.nxt_vld & (i_rec.h.nxt_type == NT_EXT);
  assign need_t = mine_t & (r_t <= rpos_t'(i_rec.t_end)) & (r_t >= rpos_t'(-int'(HI_EXT)));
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
    logic      [ 7:0] kind;
    logic      [ 7:0] nh;
    hsum_t            var_sz;
    logic             cut;  // the header ends past the frame
    logic             over_win;  // the header ends past the window end
    logic             at_end;  // the header ends at or past the window end
    logic      [12:0] foff;
    logic             frag;
    nxt_type_e        nt;
    o    = s;
    kind = s.nxt_proto;
    nh   = b[0];
    frag = (kind == PROTO_FRAGMENT);
    foff = {b[2], b[3][7:3]};
    // Size 8 + var_sz: (length + 2) * 4 for AH, 8 for a fragment header, (length + 1) * 8.
    if (kind == PROTO_AH) begin
      var_sz = hsum_t'(b[1]) << $clog2(IP_WORD_B);
    end else if (frag) begin
      var_sz = '0;
    end else begin
      var_sz = hsum_t'(b[1]) << $clog2(EXT_UNIT_B);
    end
    // End nxt_h + 8 + var_sz against the frame length and the window: compares with room
    // values from registered fields, no add behind the byte multiplexer.
    cut    = exceeds(16'(var_sz), room_frame(s, EXT_HDR_MIN_B));
    over_win = exceeds(16'(var_sz), room_win(s, EXT_HDR_MIN_B));
    at_end = exceeds(16'(var_sz), room_win(s, EXT_HDR_MIN_B + 1));
    // A header is checked against the frame end first, then against the window; a header
    // that crosses the window end is not reported and the parse stops before it.
    if (mine) begin
      if (past_frame(s, hsum_t'(EXT_HDR_MIN_B))) begin
        o = slot_trunc(s);
      end else if (past_window(s, hsum_t'(EXT_HDR_MIN_B))) begin
        o = slot_stop(s);
      end else if (s.nxt_r >= rpos_t'(WB - int'(HI_EXT))) begin
        o = slot_wait(s);
      end else if (!done_ok) begin
        o = slot_wait(s);
      end else if (cut) begin
        o = slot_trunc(s);
      end else if (over_win) begin
        o = slot_stop(s);
      end else begin
        if (IDX == 0) begin
          o.res.present[HDR_EXT0] = 1'b1;
          o.res.off.ext0 = hdr_off_t'(s.nxt_h);
        end else begin
          o.res.present[HDR_EXT1] = 1'b1;
          o.res.off.ext1 = hdr_off_t'(s.nxt_h);
        end
        o.res.ip_proto = nh;
        if (frag) begin
          o.res.fragmented = 1'b1;
        end
        nt = proto_next(nh);
        if (frag && (foff != '0)) begin
          nt = NT_NONE;
        end
        // The header ends at the window end (what follows starts past it), or a third
        // extension header follows: the parse stops after this header.
        if (at_end || ((nt == NT_EXT) && (IDX != 0))) begin
          o = slot_stop(o);
        end else begin
          o = slot_next_kv(o, nt, nh, hsum_t'(EXT_HDR_MIN_B), var_sz);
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

  if (IDX > 1) begin : g_param_error
    $error("ita_prs_ext: IDX must be 0 or 1");
  end

  a_coll_impossible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) COLL_OK || !(need_t && need_h))
  else $error("ita_prs_ext: collision where the position sets exclude one");

  // Where the head packet's header cannot be finished in its first word, leaving out the
  // finishing branch for that slot changes nothing.
  a_head_done_unreachable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) HEAD_DONE || (o_rec.h == parse(
      i_rec.h, mine_h, byte_w, 1'b1
  )))
  else $error("ita_prs_ext: head packet finished a header the position analysis excludes");

endmodule : ita_prs_ext
