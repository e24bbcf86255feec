// ita_ped_gearbox: core-width to 64-bit beats for one egress port, in core_clk.
//
// Function: takes core words from the port's core-side egress FIFO and writes them as 64-bit
// beats into the transmit FIFO, one beat per cycle. On the CPU port (IS_CPU) each frame is
// preceded by the two beats of the 16-byte trap header, taken from the header FIFO that the
// dispatcher fills with the frame's first word. Beats of a frame become visible to the
// transmit side at i_commit: with every beat once CT_START_BEATS beats of the frame are
// written (cut-through), otherwise with the frame's last beat (store-and-forward).
// Latency: a word at the core-side FIFO's head in cycle t gives its first beat in t (the
// beat is selected from the head; no copy of the word is held).
// Handshakes: core-side FIFO and header FIFO are first-word-fall-through and stable until
// popped; o_pop takes the head with its last beat, o_hdr_pop the header with its second beat;
// the transmit FIFO write is held while i_wfull. o_pop is the read credit return.
module ita_ped_gearbox
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_ped_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE,
    parameter bit IS_CPU = 1'b0,  // insert the trap header
    parameter bit CUT = 1'b1  // cut-through commit
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // Core-side egress FIFO (head)
    input  logic                         i_vld,
    input  ped_eg_ctl_t                  i_ctl,
    input  logic        [CFG.CORE_W-1:0] i_data,
    output logic                         o_pop,
    // Trap header FIFO (head), CPU port only
    input  logic                         i_hdr_vld,
    input  logic        [TRAP_HDR_W-1:0] i_hdr,
    output logic                         o_hdr_pop,
    // Transmit FIFO write side
    output logic                         o_wvalid,
    output ped_beat_t                    o_wbeat,
    output logic                         o_commit,
    input  logic                         i_wfull
);

  localparam int unsigned LANES = core_lanes(CFG);
  localparam int unsigned BIW = (LANES > 1) ? $clog2(LANES) : 1;  // beat index width
  localparam int unsigned CNT_W = $clog2(CT_START_BEATS + 1);

  if (CFG.CORE_W % BEAT_W != 0) begin : g_width_error
    $error("ita_ped_gearbox: core width must be a multiple of 64 bits");
  end

  logic [  BIW-1:0] beat_r;  // next beat of the head word
  logic [      1:0] hbeat_r;  // header beats written for the head word (CPU port)
  logic [CNT_W-1:0] cnt_r;  // beats of the frame written, saturating
  logic [CNT_W-1:0] cnt_cur;  // ... before this cycle's beat (0 for a frame's first)

  logic             in_hdr;  // this beat is a header beat
  logic             first;  // this beat is the frame's first
  logic [  BIW-1:0] last_beat;  // index of the head word's last beat
  logic             word_end;  // this beat ends the head word
  logic             wr;

  // The beats are taken from the egress FIFO's head (first-word fall-through, stable until
  // popped): no copy of the word is held here. A CPU-port frame's first word is preceded by
  // the two beats of the header FIFO's head.
  assign in_hdr    = IS_CPU && i_ctl.sop && (hbeat_r != 2'd2);
  assign first     = i_ctl.sop && (beat_r == '0) && (hbeat_r == 2'd0);
  assign last_beat = i_ctl.eop ? BIW'(i_ctl.last_b >> 3) : BIW'(LANES - 1);
  assign word_end  = !in_hdr && (beat_r == last_beat);
  assign wr        = i_vld && !i_wfull;
  assign o_pop     = wr && word_end;
  assign o_hdr_pop = IS_CPU && wr && in_hdr && (hbeat_r == 2'd1);
  assign cnt_cur   = first ? '0 : cnt_r;

  // Beat contents
  always_comb begin
    o_wbeat     = '0;
    o_wbeat.sop = first;
    if (in_hdr) begin
      o_wbeat.data  = (hbeat_r == 2'd0) ? i_hdr[BEAT_W-1:0] : i_hdr[2*BEAT_W-1:BEAT_W];
      o_wbeat.nb_m1 = 3'd7;
    end else begin
      o_wbeat.data  = i_data[beat_r*BEAT_W+:BEAT_W];
      o_wbeat.last  = word_end && i_ctl.eop;
      o_wbeat.user  = word_end && i_ctl.eop && i_ctl.bad;
      o_wbeat.nb_m1 = (word_end && i_ctl.eop) ? i_ctl.last_b[2:0] : 3'd7;
    end
  end

  assign o_wvalid = wr;
  assign o_commit = wr && (o_wbeat.last || (CUT && (cnt_cur >= CNT_W'(CT_START_BEATS - 1))));

  // Beat indices of the head word, beats of the frame
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r  <= '0;
      hbeat_r <= '0;
      cnt_r   <= '0;
    end else if (wr) begin
      if (o_pop) begin
        beat_r  <= '0;
        hbeat_r <= '0;
      end else if (in_hdr) begin
        hbeat_r <= hbeat_r + 2'd1;
      end else begin
        beat_r <= beat_r + 1'b1;
      end
      if (cnt_cur != CNT_W'(CT_START_BEATS)) begin
        cnt_r <= cnt_cur + 1'b1;
      end else begin
        cnt_r <= cnt_cur;
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
  // The dispatcher writes a frame's trap header with its first word.
  a_hdr_with_sop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr && in_hdr |-> i_hdr_vld)
  else $error("ita_ped_gearbox: first word of a CPU frame without its trap header");

  a_no_write_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wvalid |-> !i_wfull)
  else $error("ita_ped_gearbox: write into a full transmit FIFO");

  a_beat_in_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_vld |-> (beat_r <= last_beat))
  else $error("ita_ped_gearbox: beat index beyond the word");

  // The head word is only left by its pop: the beat indices restart with the next word.
  a_idx_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_vld |-> (beat_r == '0) && (hbeat_r == 2'd0))
  else $error("ita_ped_gearbox: beat index held without a word");

  if (!IS_CPU) begin : g_mac_check
    a_hdr_only_cpu :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) hbeat_r == 2'd0)
    else $error("ita_ped_gearbox: header beats on a MAC port");
  end

endmodule : ita_ped_gearbox
