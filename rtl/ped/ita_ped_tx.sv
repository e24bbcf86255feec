// ita_ped_tx: transmit side of one egress port, in the port's clock (tx_clk, or ctrl_clk for
// the CPU trap stream).
//
// Function: reads beats from the transmit FIFO and drives the AXI4-Stream master through a
// two-entry registered slice (tkeep, partial only on the last beat, decoded from the beat's
// byte count after the slice; tuser = abort). After this domain's reset the reader drops
// beats until a frame's first beat; when the core domain enters reset in the middle of a frame
// (seen through ita_reset_sync and ita_sync_2ff), the frame ends with an extra beat with tlast
// and tuser. Pause: i_pause holds a frame's first beat; a started frame is sent to its end.
// Underrun: a started frame never finds the FIFO empty before its last beat while the slice
// can take a beat (the dispatcher's rate rule): asserted, and toggles o_underrun_tgl two
// cycles later.
// Transmit record: o_rec_vld pulses after the handshake of a frame's last beat at the MAC,
// with the bytes taken and the abort mark (the abort beat of a core reset makes none).
// Latency: one cycle from the FIFO head to tvalid; the record one cycle after the last
// beat's handshake.
// Handshakes: FIFO first-word-fall-through (o_rready pops); AXI4-Stream valid/ready, data
// held while tvalid and not tready.
module ita_ped_tx
  import ita_pkg::*;
  import ita_ped_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    // Reset of the core domain (asynchronous here, synchronized inside)
    input  logic               i_core_rst_n,
    // Pause level of the MAC (this clock): no new frame starts while high
    input  logic               i_pause,
    // Transmit FIFO read side
    input  logic               i_rvalid,
    input  ped_beat_t          i_rbeat,
    output logic               o_rready,
    // AXI4-Stream master
    output logic               o_tvalid,
    input  logic               i_tready,
    output logic        [63:0] o_tdata,
    output logic        [ 7:0] o_tkeep,
    output logic               o_tlast,
    output logic               o_tuser,
    // Transmit record of a frame that left (to the record crossing)
    output logic               o_rec_vld,
    output ped_tx_rec_t        o_rec,
    // Underrun event, toggled (level, crosses by a two-flop synchronizer)
    output logic               o_underrun_tgl
);

  logic            core_rst_in_tx_n;  // core reset, asynchronous assertion (ita_reset_sync)
  logic            core_up;  // core domain out of reset: a register of i_clk (1 = up)
  logic            in_frame_r;  // a frame's first beat was read, its last one not yet
  logic            abort_r;  // the core domain reset in the middle of a frame: abort beat pending
  logic            abort_now;
  logic            sl_valid;
  logic            sl_ready;
  ped_axis_t       sl_data;
  ped_axis_t       out_data;
  logic            pass;  // a FIFO beat goes to the slice
  logic            drop;  // a FIFO beat before any frame start is dropped
  logic            underrun;
  logic      [1:0] underrun_d;  // underrun of the two cycles before
  logic            underrun_seen;
  logic            underrun_q;
  logic            tgl_r;

  // The core reset asserts out of ita_reset_sync without a clock, so its fall would reach the
  // registers below (in_frame_r, abort_r, the slice, the FIFO's read enable), which only this
  // domain's reset clears, through paths of different delay at any point of the period: the
  // slice could take an ordinary beat while in_frame_r takes the abort branch, and the abort
  // beat would be lost. The level selects them only after two flops of this clock.
  // Latency: the transmit FIFO's read side resets with the core reset through the FIFO's own
  // synchronizer, at the first or second edge after the assertion; core_up falls at the
  // second or third. In between the FIFO shows no beat (after the first edge at most one
  // more beat of the frame, which passes), the open frame waits, and its abort beat enters
  // the slice in the cycle core_up is first seen low: every frame open at a core reset gets
  // its abort beat. core_up rises at most five cycles after the core reset's release; the
  // first frame after a core reset reaches the FIFO only after the core side's init sweep
  // and pipeline, far later, so no frame starts while core_up is low.
  ita_reset_sync u_core_rst (
      .i_clk  (i_clk),
      .i_rst_n(i_core_rst_n),
      .o_rst_n(core_rst_in_tx_n)
  );

  ita_sync_2ff #(
      .W      (1),
      .RST_VAL(1'b0)
  ) u_core_up_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (core_rst_in_tx_n),
      .o_q    (core_up)
  );

  assign abort_now = abort_r || (in_frame_r && !core_up);
  assign pass      = !abort_now && i_rvalid && (in_frame_r || (i_rbeat.sop && !i_pause));
  assign drop      = !abort_now && i_rvalid && !in_frame_r && !i_rbeat.sop;
  assign o_rready  = (pass && sl_ready) || drop;

  always_comb begin
    sl_valid = abort_now || pass;
    sl_data = '0;
    // Every frame that ends with its own last beat makes a record. Around a core reset the
    // FIFO shows no beat (its read side is in reset), and the record of a frame that ended
    // just before it is lost with the record crossing, whose write side resets too.
    sl_data.cnt = !abort_now;
    if (abort_now) begin
      sl_data.last  = 1'b1;
      sl_data.user  = 1'b1;
      sl_data.nb_m1 = 3'd0;
    end else begin
      sl_data.last  = i_rbeat.last;
      sl_data.user  = i_rbeat.user;
      sl_data.nb_m1 = i_rbeat.last ? i_rbeat.nb_m1 : 3'd7;
      sl_data.data  = i_rbeat.data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_frame_r <= 1'b0;
      abort_r    <= 1'b0;
    end else if (abort_now) begin
      in_frame_r <= 1'b0;
      abort_r    <= !sl_ready;
    end else if (pass && sl_ready) begin
      in_frame_r <= !i_rbeat.last;
    end
  end

  ita_skid_buf #(
      .W($bits(ped_axis_t))
  ) u_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(sl_valid),
      .o_ready(sl_ready),
      .i_data (sl_data),
      .o_valid(o_tvalid),
      .i_ready(i_tready),
      .o_data (out_data)
  );

  // The slice's data registers have no reset (datapath); the stream's control outputs are
  // qualified with the valid so that they are known from reset on (tdata stays as stored).
  assign o_tdata = out_data.data;
  assign o_tkeep = o_tvalid ? keep_of(out_data.nb_m1) : '0;
  assign o_tlast = o_tvalid && out_data.last;
  assign o_tuser = o_tvalid && out_data.user;

  // Transmit record: bytes of the frame counted at the MAC handshake.
  logic take;
  len_t bytes_r;
  len_t bytes_nxt;
  logic rec_vld_r;
  ped_tx_rec_t rec_r;

  assign take      = o_tvalid && i_tready;
  assign bytes_nxt = bytes_r + len_t'(out_data.nb_m1) + len_t'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bytes_r   <= '0;
      rec_vld_r <= 1'b0;
    end else begin
      rec_vld_r <= take && out_data.last && out_data.cnt;
      if (take) begin
        bytes_r <= out_data.last ? '0 : bytes_nxt;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take && out_data.last) begin
      rec_r.bad   <= out_data.user;
      rec_r.bytes <= bytes_nxt;
    end
  end

  assign o_rec_vld     = rec_vld_r;
  assign o_rec         = rec_r;

  // Underrun: inside a frame, the slice can take a beat and the FIFO has none. A core reset
  // empties the FIFO in the first or second cycle after its assertion, while core_up is high
  // up to the second one and low from the third one at the latest (see u_core_up_sync): a
  // missed beat counts as an underrun only if core_up is still high two cycles later.
  assign underrun      = in_frame_r && !abort_now && sl_ready && !i_rvalid;
  assign underrun_seen = underrun_d[1] && core_up;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      underrun_d <= '0;
      underrun_q <= 1'b0;
      tgl_r      <= 1'b0;
    end else begin
      underrun_d <= {underrun_d[0], underrun};
      underrun_q <= underrun_seen;
      if (underrun_seen && !underrun_q) begin
        tgl_r <= !tgl_r;
      end
    end
  end

  assign o_underrun_tgl = tgl_r;

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
  a_no_underrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !underrun_seen)
  else $error("ita_ped_tx: transmit FIFO empty in the middle of a frame");

  // Without a core reset, frames arrive whole: no first beat inside a frame.
  a_no_sop_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !core_up)
      in_frame_r && i_rvalid |-> !i_rbeat.sop)
  else $error("ita_ped_tx: frame start inside a frame");

  a_axis_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tvalid && !i_tready |=> o_tvalid && $stable(
      {o_tdata, o_tkeep, o_tlast, o_tuser}
  ))
  else $error("ita_ped_tx: AXI4-Stream beat changed while not taken");

  // A frame starts only while pause is low.
  a_no_start_paused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sl_valid && sl_ready && !in_frame_r && !abort_now |-> !i_pause)
  else $error("ita_ped_tx: frame started while paused");

  a_keep_full_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tvalid && !o_tlast |-> (o_tkeep == 8'hff))
  else $error("ita_ped_tx: partial tkeep before the last beat");

endmodule : ita_ped_tx
