// ita_prs_res: last step of the parser: parse results, in packet order, one per cycle.
//
// Function: a packet's result is complete in the word where every stage has resolved its
// header (or where the packet's last byte is, for a frame whose length field and end disagree:
// then it is marked truncated). Folds the IPv4 header sum of the checksum steps and checks it
// (one 17-bit add against all ones), sets the payload offset and its presence bit, and
// issues the result. A word can complete both its packets; the second result then waits one
// cycle in a pending register. After a word completing two results the next word completes
// at most one, so one pending entry never overflows (asserted).
// Latency: one cycle (result register). Handshakes: credits are reserved at the input; while
// i_hold is high no result leaves, a waiting result stays in the result register and o_stall
// holds the stages (i_adv low).
module ita_prs_res
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_prs_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE
) (
    input  logic          i_clk,
    input  logic          i_rst_n,
    // Record after the last stage
    /* verilator lint_off UNUSEDSIGNAL */
    // The data word and the stage control fields are no longer needed here.
    input  prs_rec_t      i_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          i_adv,
    input  logic          i_hmask,
    // Result hold from the lookup path, and the stall it causes while a result waits
    input  logic          i_hold,
    output logic          o_stall,
    // Parse result
    output logic          o_res_vld,
    output parse_result_t o_res,
    output logic          o_irq_malformed
);

  logic                      emitted_r;  // open packet's result already issued
  logic                      bad_r;  // open packet's IPv4 header checksum failed
  logic                      pend_vld_r;
  parse_result_t             pend_r;
  logic          [SEQ_W-1:0] pend_seq_r;
  logic                      out_vld_r;
  parse_result_t             out_r;
  logic          [SEQ_W-1:0] out_seq_r;
  logic          [SEQ_W-1:0] exp_seq_r;  // assertion: number of the next result

  logic                      t_act;
  logic                      h_act;
  logic                      emit_t;
  logic                      emit_h;
  logic          [     16:0] fold;
  logic                      sum_bad;
  logic                      bad_t;
  logic                      bad_h;
  parse_result_t             res_t;
  parse_result_t             res_h;
  logic                      out_vld_nxt;
  parse_result_t             out_nxt;
  logic          [SEQ_W-1:0] out_seq_nxt;
  logic                      pend_vld_nxt;
  parse_result_t             pend_nxt;
  logic          [SEQ_W-1:0] pend_seq_nxt;
  logic          [      1:0] n_res;
  logic                      stall;
  logic                      tail_open;

  // Checksum verdict of the header that ends in this word: one's complement fold of the
  // 21-bit sum; the header is good when the fold is all ones.
  assign fold = {1'b0, i_rec.csum.acc[15:0]} + 17'(i_rec.csum.acc[CS_W-1:16]);
  assign sum_bad = i_rec.csum.vld & i_rec.csum.last & (fold != 17'h0FFFF) & (fold != 17'h1FFFE);

  // A result held by i_hold stays in the result register; the record of the last stage then
  // waits (i_adv low), so nothing behind it moves either.
  assign stall = out_vld_r & i_hold;
  assign o_stall = stall;

  assign t_act = i_adv & i_rec.vld & i_rec.t.act;
  assign h_act = i_adv & i_rec.vld & i_rec.h.act & ~i_hmask;
  assign emit_t = t_act & ~emitted_r & (i_rec.t.nxt_vld | i_rec.t.last);
  assign emit_h = h_act & (i_rec.h.nxt_vld | i_rec.h.last);
  assign bad_t = bad_r | (sum_bad & ~i_rec.csum.slot_h);
  assign bad_h = sum_bad & i_rec.csum.slot_h;

  /* verilator lint_off UNUSEDSIGNAL */
  // Reads the gathered fields, the resolution flag and the payload offset of the slot.
  function automatic parse_result_t finish(prs_slot_t s, logic bad);
    parse_result_t r;
    r = s.res;
    // A packet ending before its headers resolved: its length and end disagree.
    if (!s.nxt_vld && (r.mal_cause == MAL_NONE)) begin
      r.mal_cause = MAL_TRUNCATED;
    end
    // The checksum belongs to the IPv4 header; only a later header's truncation precedes it.
    if (bad && ((r.mal_cause == MAL_NONE) || (r.mal_cause == MAL_TRUNCATED))) begin
      r.mal_cause = MAL_CHECKSUM;
    end
    r.malformed = (r.mal_cause != MAL_NONE);
    r.present[HDR_PAYLOAD] = s.nxt_vld & ~r.parse_stop & ~r.malformed & (s.pay < hofs_t'(WIN_B));
    r.off.payload = r.present[HDR_PAYLOAD] ? hdr_off_t'(s.pay) : '0;
    return r;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign res_t = finish(i_rec.t, bad_t);
  assign res_h = finish(i_rec.h, bad_h);

  // Order: the pending result, then the tail packet's, then the head packet's. The wide
  // multiplexers are steered by registered state only, not by the late emit decisions:
  // - a pending result exists only after a pass that issued its head packet, whose result
  //   then is not issued again as the next pass's tail, so with a pending result no tail
  //   result comes (asserted) and the pending entry can only be followed by a head result;
  // - a tail packet whose result is still open either issues it in this pass or the word
  //   carries no head packet (a head packet means the tail ends here, and a packet whose
  //   last byte passes issues its result), so "tail open" alone chooses the tail.
  assign tail_open = i_rec.vld & i_rec.t.act & ~emitted_r;

  always_comb begin
    n_res = 2'(pend_vld_r) + 2'(emit_t) + 2'(emit_h);
    out_vld_nxt = (n_res != 2'd0);
    pend_vld_nxt = (n_res >= 2'd2);
    if (pend_vld_r) begin
      out_nxt = pend_r;
      out_seq_nxt = pend_seq_r;
    end else if (tail_open) begin
      out_nxt = res_t;
      out_seq_nxt = i_rec.t.seq;
    end else begin
      out_nxt = res_h;
      out_seq_nxt = i_rec.h.seq;
    end
    pend_nxt = res_h;
    pend_seq_nxt = i_rec.h.seq;
  end

  // Control: open packet's state, result and pending valid bits.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      emitted_r  <= 1'b0;
      bad_r      <= 1'b0;
      pend_vld_r <= 1'b0;
      out_vld_r  <= 1'b0;
    end else begin
      if (h_act) begin
        emitted_r <= emit_h;
        bad_r     <= bad_h;
      end else if (t_act) begin
        emitted_r <= emitted_r | emit_t;
        bad_r     <= bad_t;
      end
      if (!stall) begin
        pend_vld_r <= pend_vld_nxt;
        out_vld_r  <= out_vld_nxt;
      end
    end
  end

  // Datapath: result and pending registers.
  always_ff @(posedge i_clk) begin
    if (!stall && out_vld_nxt) begin
      out_r     <= out_nxt;
      out_seq_r <= out_seq_nxt;
    end
    if (!stall && pend_vld_nxt) begin
      pend_r     <= pend_nxt;
      pend_seq_r <= pend_seq_nxt;
    end
  end

  assign o_res_vld       = out_vld_r & ~i_hold;
  assign o_res           = out_r;
  assign o_irq_malformed = o_res_vld & out_r.malformed;

  // Assertion state: packet numbers of the results, in order.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exp_seq_r <= '0;
    end else if (o_res_vld) begin
      exp_seq_r <= exp_seq_r + 1'b1;
    end
  end

  if (!cfg_check(CFG)) begin : g_cfg_error
    $error("ita_prs_res: configuration out of range");
  end

  a_pend_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) n_res <= 2'd2)
  else $error("ita_prs_res: three results in one cycle");

  a_no_result_on_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hold |-> !o_res_vld)
  else $error("ita_prs_res: result issued while held");

  a_stall_no_advance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stall |-> !i_adv)
  else $error("ita_prs_res: last stage advanced while the result register was held");

  a_held_result_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stall |=> out_vld_r && $stable(out_r))
  else $error("ita_prs_res: held result changed");

  a_results_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_res_vld |-> (out_seq_r == exp_seq_r))
  else $error("ita_prs_res: result out of packet order");

  a_pend_no_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pend_vld_r |-> !emit_t)
  else $error("ita_prs_res: tail result behind a pending result");

  a_tail_open_issues :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tail_open && emit_h |-> emit_t)
  else $error("ita_prs_res: head result while the tail result is open");

  a_head_before_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      emit_t && emit_h |-> (i_rec.h.seq == i_rec.t.seq + 1'b1))
  else $error("ita_prs_res: head and tail packets out of order");

endmodule : ita_prs_res
