// ita_prs_vlan: parser stage for one VLAN tag (IDX 0: outer, IDX 1: inner).
//
// Function: for each packet whose next header is a tag, takes the TCI and the EtherType that
// follows it (4 bytes). The outer tag has TPID 0x8100 or 0x88A8; an inner tag follows an outer
// one when its EtherType is 0x8100 (an inner 0x88A8 ends the chain as an unknown EtherType).
// A tag after the inner one exceeds the supported stack: the parse stops (parse_stop). Other
// packets pass unchanged (bypass). One extractor set for both packets of a word; o_coll on a
// same-type collision (never possible for the inner tag on the shipped cores, see the package
// function coll_possible).
// Latency: combinational. Handshakes: i_adv commits the bytes captured in this word.
module ita_prs_vlan
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_prs_pkg::*;
#(
    parameter cfg_t        CFG = CFG_EDGE,
    parameter int unsigned IDX = 0          // 0: outer tag, 1: inner tag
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
  localparam int unsigned STG = (IDX == 0) ? STG_VLAN0 : STG_VLAN1;
  localparam off_set_t OFFS = hdr_offs(STG);
  localparam bit COLL_OK = coll_possible(CFG, OFFS, HI_VLAN);
  // The head packet's header can be finished in its first word (else the stage waits).
  localparam bit HEAD_DONE = head_done_possible(CFG, OFFS, HI_VLAN);
  localparam logic [FB_MAX-1:0] FMASK = byte_mask(VLAN_TAG_B);

  localparam int unsigned H0 = off_first(OFFS);  // the tag's only frame offset
  // Where no collision is possible, the packet to serve is chosen by position alone, so the
  // byte multiplexers do not wait for the previous stage's decision (the inner tag follows
  // the outer one without a register on the shipped mask).
  localparam bit SERVE_POS = !COLL_OK;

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
  // Header bytes past 3 and the capture outputs are not read by this stage.
  hbytes_t byte_t;
  hbytes_t byte_w;
  hbytes_t cap;
  /* verilator lint_on UNUSEDSIGNAL */

  assign w_t = i_rec.t.wofs;
  assign r_h = i_rec.h.nxt_r;
  assign mine_t = i_rec.vld & i_rec.t.act & i_rec.t.nxt_vld & (i_rec.t.nxt_type == NT_VLAN);
  assign mine_h = i_rec.vld & i_rec.h.act & i_rec.h.nxt_vld & (i_rec.h.nxt_type == NT_VLAN);
  // The tail packet's tag position H0 - wofs: bytes 0..HI_VLAN overlap positions 0..t_end.
  assign pos_t = i_rec.vld & i_rec.t.act & (w_t <= rpos_t'(int'(H0) + int'(HI_VLAN))) &
      (w_t >= rpos_t'(H0) - rpos_t'(i_rec.t_end));
  assign need_t = mine_t & pos_t;
  // The head packet's tag starts in this word (located by the word offset: no add of an
  // earlier stage in front of the compare).
  assign need_h = mine_h & (i_rec.h.wofs > rpos_t'(int'(H0) - WB));
  // Served by position, the extractors read (and capture) the frame's bytes H0.. whatever the
  // type; that is the tag's content whenever the tag is there, and unused otherwise.
  assign ok_t = SERVE_POS ? pos_t : need_t;
  assign ok_h = (SERVE_POS ? (i_rec.vld & i_rec.h.act) : mine_h) & ~ok_t;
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
  function automatic prs_slot_t parse(prs_slot_t s, logic mine, hbytes_t b, bit done_ok);
    prs_slot_t o;
    logic [15:0] tci;
    logic [15:0] et;
    o   = s;
    tci = {b[0], b[1]};
    et  = {b[2], b[3]};
    // The tag is at frame offset H0 (position H0 - wofs): the checks compare the word offset
    // and the frame length with constants.
    if (mine) begin
      if (s.res.meta.len < LEN_W'(H0 + VLAN_TAG_B)) begin
        o = slot_trunc(s);
      end else if (s.wofs <= rpos_t'(int'(H0) + int'(HI_VLAN) - WB)) begin
        o = slot_wait(s);
      end else if (!done_ok) begin
        o = slot_wait(s);
      end else begin
        o.res.ethertype = et;
        if (IDX == 0) begin
          o.res.present[HDR_VLAN0] = 1'b1;
          o.res.off.vlan0 = hdr_off_t'(H0);
          o.res.vlan0_tci = tci;
          if (et == ETYPE_VLAN) begin
            o = slot_next_at(o, NT_VLAN, hofs_t'(H0 + VLAN_TAG_B));
          end else begin
            o = slot_next_at(o, etype_next(et), hofs_t'(H0 + VLAN_TAG_B));
          end
        end else begin
          o.res.present[HDR_VLAN1] = 1'b1;
          o.res.off.vlan1 = hdr_off_t'(H0);
          o.res.vlan1_tci = tci;
          if ((et == ETYPE_VLAN) || (et == ETYPE_QINQ)) begin
            o = slot_stop(o);
          end else begin
            o = slot_next_at(o, etype_next(et), hofs_t'(H0 + VLAN_TAG_B));
          end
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
    $error("ita_prs_vlan: IDX must be 0 or 1");
  end
  if (off_count(OFFS) != 1) begin : g_offs_error
    $error("ita_prs_vlan: a tag has one frame offset");
  end

  // Position alone chooses the served packet where no collision can happen: the tail's tag
  // positions and a head's tag in the same word never meet.
  a_coll_impossible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      COLL_OK || !((SERVE_POS ? pos_t : need_t) && need_h))
  else $error("ita_prs_vlan: collision where the position sets exclude one");

  // The tag is where the word offset says: the record's header offset and position agree.
  a_fixed_offset_t :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mine_t |-> (i_rec.t.nxt_h == hofs_t'(H0)) && (i_rec.t.nxt_r == rpos_t'(H0) - w_t))
  else $error("ita_prs_vlan: tail tag not at its fixed offset");

  a_fixed_offset_h :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mine_h |-> (i_rec.h.nxt_h == hofs_t'(H0)) && (r_h == rpos_t'(H0) - i_rec.h.wofs))
  else $error("ita_prs_vlan: head tag not at its fixed offset");

  // Where the head packet's header cannot be finished in its first word, leaving out the
  // finishing branch for that slot changes nothing.
  a_head_done_unreachable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) HEAD_DONE || (o_rec.h == parse(
      i_rec.h, mine_h, byte_w, 1'b1
  )))
  else $error("ita_prs_vlan: head packet finished a header the position analysis excludes");

endmodule : ita_prs_vlan
