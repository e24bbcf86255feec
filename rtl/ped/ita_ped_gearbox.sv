// ita_ped_gearbox: core-width to 64-bit beats for one egress port, in core_clk.
//
// Function: takes core words from the port's core-side egress FIFO and writes them as 64-bit
// beats into the transmit FIFO, one beat per cycle. On the CPU port (IS_CPU) each frame is
// preceded by the two beats of the 16-byte trap header, taken from the header FIFO that the
// dispatcher fills with the frame's first word. Beats of a frame become visible to the
// transmit side at i_commit: with every beat once CT_START_BEATS beats of the frame are
// written (cut-through), otherwise with the frame's last beat (store-and-forward).
// Latency: a word readable in the core-side FIFO in cycle t gives its first beat in t+1.
// Handshakes: core-side FIFO and header FIFO are first-word-fall-through (o_pop takes the
// head); the transmit FIFO write is held while i_wfull. o_pop is the read credit return.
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

  logic                         have_r;  // a word is held
  ped_eg_ctl_t                  ctl_r;
  logic        [CFG.CORE_W-1:0] data_r;
  logic        [       BIW-1:0] beat_r;  // next beat of the word
  logic        [           1:0] hdr_left_r;  // header beats still to send before the word
  logic        [TRAP_HDR_W-1:0] hdr_r;
  logic                         first_r;  // next beat is the frame's first
  logic        [     CNT_W-1:0] cnt_r;  // beats of the frame written, saturating

  logic                         in_hdr;  // this beat is a header beat
  logic        [       BIW-1:0] last_beat;  // index of the word's last beat
  logic                         word_end;  // this beat ends the held word
  logic                         wr;
  logic                         take;  // the held word is done (or none held): take the next
  logic                         load;

  assign in_hdr    = IS_CPU && (hdr_left_r != 2'd0);
  assign last_beat = ctl_r.eop ? BIW'(ctl_r.last_b >> 3) : BIW'(LANES - 1);
  assign word_end  = !in_hdr && (beat_r == last_beat);
  assign wr        = have_r && !i_wfull;
  assign take      = !have_r || (wr && word_end);
  assign load      = take && i_vld;
  assign o_pop     = load;
  assign o_hdr_pop = IS_CPU && load && i_ctl.sop;

  // Beat contents
  always_comb begin
    o_wbeat     = '0;
    o_wbeat.sop = first_r;
    if (in_hdr) begin
      o_wbeat.data  = (hdr_left_r == 2'd2) ? hdr_r[BEAT_W-1:0] : hdr_r[2*BEAT_W-1:BEAT_W];
      o_wbeat.nb_m1 = 3'd7;
    end else begin
      o_wbeat.data  = data_r[beat_r*BEAT_W+:BEAT_W];
      o_wbeat.last  = word_end && ctl_r.eop;
      o_wbeat.user  = word_end && ctl_r.eop && ctl_r.bad;
      o_wbeat.nb_m1 = (word_end && ctl_r.eop) ? ctl_r.last_b[2:0] : 3'd7;
    end
  end

  assign o_wvalid = wr;
  assign o_commit = wr && (o_wbeat.last || (CUT && (cnt_r >= CNT_W'(CT_START_BEATS - 1))));

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      have_r     <= 1'b0;
      hdr_left_r <= '0;
      first_r    <= 1'b0;
      cnt_r      <= '0;
    end else begin
      if (take) begin
        have_r <= i_vld;
      end
      if (load) begin
        hdr_left_r <= (IS_CPU && i_ctl.sop) ? 2'd2 : 2'd0;
        first_r    <= i_ctl.sop;
      end else if (wr) begin
        first_r <= 1'b0;
        if (in_hdr) begin
          hdr_left_r <= hdr_left_r - 1'b1;
        end
      end
      if (load && i_ctl.sop) begin
        cnt_r <= '0;
      end else if (wr && (cnt_r != CNT_W'(CT_START_BEATS))) begin
        cnt_r <= cnt_r + 1'b1;
      end
    end
  end

  // Held word and beat index (datapath)
  always_ff @(posedge i_clk) begin
    if (load) begin
      ctl_r  <= i_ctl;
      data_r <= i_data;
      beat_r <= '0;
    end else if (wr && !in_hdr) begin
      beat_r <= beat_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_hdr_pop) begin
      hdr_r <= i_hdr;
    end
  end

  // The frame start is taken from the FIFO head at load; the held copy is not needed.
  logic unused_sop;
  assign unused_sop = ctl_r.sop;

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
  // The dispatcher writes a frame's trap header with its first word.
  a_hdr_with_sop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hdr_pop |-> i_hdr_vld)
  else $error("ita_ped_gearbox: first word of a CPU frame without its trap header");

  a_no_write_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wvalid |-> !i_wfull)
  else $error("ita_ped_gearbox: write into a full transmit FIFO");

  a_beat_in_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) have_r |-> (beat_r <= last_beat))
  else $error("ita_ped_gearbox: beat index beyond the word");

  if (!IS_CPU) begin : g_mac_check
    a_hdr_only_cpu :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) hdr_left_r == 2'd0)
    else $error("ita_ped_gearbox: header beats on a MAC port");
  end

endmodule : ita_ped_gearbox
