// ita_prs_in: builds the pipeline record of a core word at the parser input.
//
// Function: tracks the packet that continues from earlier words (the tail packet) and the
// packet that starts in the word (the head packet), at most one of each per word; gives each
// its word offset (frame offset of the word's byte 0), its Ethernet header position, its
// metadata and whether its last byte is in this word. The tail packet's start lane, word
// offset and metadata are kept from its first word.
// Latency: combinational to o_rec; the packet state moves on i_adv.
// Handshakes: i_adv commits the word (i_hmask: without its head packet, which then comes back
// in a second pass of the same word).
module ita_prs_in
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_prs_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // Word at the parser input
    input  logic                       i_vld,
    input  logic      [CFG.CORE_W-1:0] i_data,
    /* verilator lint_off UNUSEDSIGNAL */
    // The end-of-frame error marks go to BM with the word; the parser does not read them.
    input  core_ctl_t                  i_ctl,
    /* verilator lint_on UNUSEDSIGNAL */
    // Segment control
    input  logic                       i_adv,
    input  logic                       i_hmask,
    // Record of the word
    output prs_rec_t                   o_rec
);

  localparam int WB = int'(core_bytes(CFG));

  logic                  in_pkt_r;  // a packet is open: the next word carries its bytes
  rpos_t                 wofs_r;  // word offset of the open packet in the next word
  rpos_t                 pos0_r;  // position of its byte 0 in the next word (-wofs_r)
  sop_meta_t             meta_r;  // metadata of the open packet
  logic      [SEQ_W-1:0] seq_r;  // number of the next packet to start
  logic      [SEQ_W-1:0] cur_seq_r;  // number of the open packet

  byte_idx_t             h_pos;
  rpos_t                 h_wofs;
  logic                  t_act;
  logic                  h_act;
  logic                  t_last;
  logic                  h_last;
  logic                  h_take;

  assign h_pos  = {i_ctl.sop_lane, 3'b000};
  assign h_wofs = -rpos_t'(h_pos);
  assign t_act  = i_vld & in_pkt_r;
  assign h_act  = i_vld & i_ctl.sop;
  // One end per word: it closes the tail packet when it lies before the start.
  assign t_last = i_ctl.eop & (~i_ctl.sop | (i_ctl.eop_byte < h_pos));
  assign h_last = i_ctl.eop & i_ctl.sop & (i_ctl.eop_byte >= h_pos);
  assign h_take = i_adv & h_act & ~i_hmask;

  always_comb begin
    o_rec                      = '0;
    o_rec.vld                  = i_vld;
    o_rec.data[CFG.CORE_W-1:0] = i_data;
    o_rec.t_end                = t_last ? i_ctl.eop_byte : byte_idx_t'(WB - 1);
    // Tail packet
    o_rec.t.act                = t_act;
    o_rec.t.last               = t_last;
    o_rec.t.wofs               = wofs_r;
    o_rec.t.seq                = cur_seq_r;
    o_rec.t.nxt_vld            = 1'b1;
    o_rec.t.nxt_type           = NT_ETH;
    o_rec.t.nxt_r              = pos0_r;
    o_rec.t.res.meta           = meta_r;
    // Head packet
    o_rec.h.act                = h_act;
    o_rec.h.last               = h_last;
    o_rec.h.wofs               = h_wofs;
    o_rec.h.seq                = seq_r;
    o_rec.h.nxt_vld            = 1'b1;
    o_rec.h.nxt_type           = NT_ETH;
    o_rec.h.nxt_r              = -h_wofs;
    o_rec.h.res.meta           = i_ctl.meta;
  end

  // Packet state (control)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_pkt_r <= 1'b0;
      seq_r    <= '0;
    end else if (h_take) begin
      in_pkt_r <= ~h_last;
      seq_r    <= seq_r + 1'b1;
    end else if (i_adv && t_act) begin
      in_pkt_r <= ~t_last;
    end
  end

  // Open packet's position and metadata (datapath); the word offset saturates past the
  // window, where no header is read any more.
  always_ff @(posedge i_clk) begin
    if (h_take) begin
      wofs_r    <= radd(h_wofs, WB);
      pos0_r    <= radd(rpos_t'(h_pos), -WB);
      meta_r    <= i_ctl.meta;
      cur_seq_r <= seq_r;
    end else if (i_adv && t_act && (wofs_r < rpos_t'(WOFS_SAT))) begin
      wofs_r <= radd(wofs_r, WB);
      pos0_r <= radd(pos0_r, -WB);
    end
  end

  a_word_in_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_vld && !in_pkt_r |-> i_ctl.sop)
  else $error("ita_prs_in: word outside any packet");

  a_start_after_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      t_act && i_ctl.sop |-> i_ctl.eop && (i_ctl.eop_byte < h_pos))
  else $error("ita_prs_in: packet starts before the open packet ends");

  a_start_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      h_act |-> (int'(i_ctl.sop_lane) < int'(core_lanes(
      CFG
  ))))
  else $error("ita_prs_in: start lane outside the word");

  a_pos0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) t_act |-> (pos0_r == -wofs_r))
  else $error("ita_prs_in: byte 0 position and word offset of the open packet disagree");

  a_end_byte :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_vld && i_ctl.eop |-> (int'(i_ctl.eop_byte) < WB))
  else $error("ita_prs_in: end byte outside the word");

endmodule : ita_prs_in
