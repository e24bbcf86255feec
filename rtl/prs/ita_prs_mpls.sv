// ita_prs_mpls: parser stage for one MPLS label stack entry (IDX 0: first, IDX 1: second).
//
// Function: for each packet whose next header is MPLS (EtherType 0x8847 or 0x8848, or a first
// entry without bottom of stack), takes the 4-byte entry and the byte after it. Below a
// bottom-of-stack entry the payload is IPv4 or IPv6 by its first nibble (4 or 6), else the
// chain ends. A second entry without bottom of stack means a deeper stack than supported: the
// parse stops (parse_stop). Other packets pass unchanged (bypass). One extractor set for both
// packets of a word; o_coll on a same-type collision.
// Latency: combinational. Handshakes: i_adv commits the bytes captured in this word.
module ita_prs_mpls
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_prs_pkg::*;
#(
    parameter cfg_t        CFG = CFG_EDGE,
    parameter int unsigned IDX = 0          // 0: first entry, 1: second entry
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
  localparam int unsigned STG = (IDX == 0) ? STG_MPLS0 : STG_MPLS1;
  localparam off_set_t OFFS = hdr_offs(STG);
  localparam bit COLL_OK = coll_possible(CFG, OFFS, HI_MPLS);
  // The head packet's header can be finished in its first word (else the stage waits).
  localparam bit HEAD_DONE = head_done_possible(CFG, OFFS, HI_MPLS);
  localparam logic [FB_MAX-1:0] FMASK = byte_mask(HI_MPLS + 1);

  logic    mine_t;
  logic    mine_h;
  logic    need_t;
  logic    need_h;
  rpos_t   r_t;
  rpos_t   r_h;
  /* verilator lint_off UNUSEDSIGNAL */
  // Header bytes past 4 and the capture outputs are not read by this stage.
  hbytes_t byte_t;
  hbytes_t byte_w;
  hbytes_t cap;
  /* verilator lint_on UNUSEDSIGNAL */

  assign r_t = i_rec.t.nxt_r;
  assign r_h = i_rec.h.nxt_r;
  assign mine_t = i_rec.vld & i_rec.t.act & i_rec.t.nxt_vld & (i_rec.t.nxt_type == NT_MPLS);
  assign mine_h = i_rec.vld & i_rec.h.act & i_rec.h.nxt_vld & (i_rec.h.nxt_type == NT_MPLS);
  assign need_t = mine_t & (r_t <= rpos_t'(i_rec.t_end)) & (r_t >= rpos_t'(-int'(HI_MPLS)));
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
    logic      [31:0] lse;
    logic             bos;
    logic      [ 3:0] nib;
    o   = s;
    lse = {b[0], b[1], b[2], b[3]};
    bos = b[2][0];
    nib = b[4][7:4];
    if (mine) begin
      if (past_frame(s, hsum_t'(MPLS_LSE_B))) begin
        o = slot_trunc(s);
      end else if (s.nxt_r >= rpos_t'(WB - int'(HI_MPLS))) begin
        o = slot_wait(s);
      end else if (!done_ok) begin
        o = slot_wait(s);
      end else begin
        if (IDX == 0) begin
          o.res.present[HDR_MPLS0] = 1'b1;
          o.res.off.mpls0 = hdr_off_t'(s.nxt_h);
          o.res.mpls0 = lse;
        end else begin
          o.res.present[HDR_MPLS1] = 1'b1;
          o.res.off.mpls1 = hdr_off_t'(s.nxt_h);
          o.res.mpls1 = lse;
        end
        if (!bos) begin
          if (IDX == 0) begin
            o = slot_next(o, NT_MPLS, 8'd0, hsum_t'(MPLS_LSE_B));
          end else begin
            o = slot_stop(o);
          end
        end else if (past_frame(s, hsum_t'(MPLS_LSE_B + 1))) begin
          o = slot_next(o, NT_NONE, 8'd0, hsum_t'(MPLS_LSE_B));
        end else if (nib == IPV4_VERSION) begin
          o = slot_next(o, NT_IPV4, 8'd0, hsum_t'(MPLS_LSE_B));
        end else if (nib == IPV6_VERSION) begin
          o = slot_next(o, NT_IPV6, 8'd0, hsum_t'(MPLS_LSE_B));
        end else begin
          o = slot_next(o, NT_NONE, 8'd0, hsum_t'(MPLS_LSE_B));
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
    $error("ita_prs_mpls: IDX must be 0 or 1");
  end

  a_coll_impossible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) COLL_OK || !(need_t && need_h))
  else $error("ita_prs_mpls: collision where the position sets exclude one");

  // Where the head packet's header cannot be finished in its first word, leaving out the
  // finishing branch for that slot changes nothing.
  a_head_done_unreachable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) HEAD_DONE || (o_rec.h == parse(
      i_rec.h, mine_h, byte_w, 1'b1
  )))
  else $error("ita_prs_mpls: head packet finished a header the position analysis excludes");

endmodule : ita_prs_mpls
