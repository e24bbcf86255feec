// ita_ing_wr: frame writer of one ingress source, in the source clock domain.
//
// Function: assembles 64-bit beats into core-width rows (a 64-to-core-width gearbox: beat i
// of a row goes to lane i, each frame starts at lane 0 of a new row) and writes every row
// into the source's packet FIFO as it completes. Frame checks: a frame that starts with
// i_start_drop other than DROP_NONE is discarded and counted with that reason; a frame
// shorter than MIN_FRAME is rewound and counted as DROP_RUNT; a row or status write that
// finds its FIFO full rewinds the partial frame and discards the rest of it
// (DROP_ING_OVERFLOW); a frame longer than i_max_len is committed at that length, marked in
// error and truncated, and the rest of it is discarded. At the end of an accepted frame the
// last row, the commit and the status entry (length, error, truncation) are written in the
// same cycle. Header beats (i_hdr) take part in the frame's start and end but are not
// written or counted: a frame whose last beat is a header beat is a runt of 0 bytes. Only the
// last beat's i_keep and i_err are used; every other beat counts eight bytes.
// Latency: a row is written in the cycle its last beat arrives.
// Handshakes: none on the input (every i_vld beat is taken); FIFO writes are issued only
// when the FIFO is not full. A drop event that finds its FIFO full is not written and
// pulses o_ev_lost.
module ita_ing_wr
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_ing_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // Beat stream of the source
    input  logic                          i_vld,
    input  logic         [MAC_DATA_W-1:0] i_data,
    input  logic         [MAC_KEEP_W-1:0] i_keep,
    input  logic                          i_last,
    input  logic                          i_err,         // MAC error, last beat only
    input  logic                          i_hdr,         // header beat: not written, not counted
    input  drop_reason_e                  i_start_drop,  // sampled with a frame's first beat
    // Largest frame in bytes and the same minus one, sampled with a frame's first beat
    input  len_t                          i_max_len,
    input  len_t                          i_max_m1,
    // Packet FIFO write side
    output logic                          o_row_we,
    output logic         [CFG.CORE_W-1:0] o_row_data,
    output logic                          o_commit,
    output logic                          o_rewind,
    input  logic                          i_row_full,
    // Status FIFO write side
    output logic                          o_st_we,
    output ing_st_t                       o_st,
    input  logic                          i_st_full,
    // Drop event FIFO write side
    output logic                          o_ev_we,
    output ing_ev_t                       o_ev,
    input  logic                          i_ev_full,
    output logic                          o_ev_lost,
    // The rest of the current frame is discarded (dropped or truncated)
    output logic                          o_discard
);

  localparam int unsigned LANES = core_lanes(CFG);
  localparam int unsigned LW = $clog2(LANES);
  localparam logic [LW-1:0] LAST_LANE = LW'(LANES - 1);
  localparam len_t LEN_MAX = '1;
  localparam logic [LEN_W:0] MIN_LEN = (LEN_W + 1)'(MIN_FRAME);

  if (!ing_cfg_check(CFG)) begin : g_cfg_error
    $error("ita_ing_wr: configuration fails ing_cfg_check");
  end

  // -----------------------------------------------------------------------------------------
  // State
  // -----------------------------------------------------------------------------------------
  logic                          in_frame_r;  // a frame has started and not ended
  logic                          in_frame_nxt;
  drop_reason_e                  drop_r;  // reason the current frame is dropped, or NONE
  drop_reason_e                  drop_nxt;
  logic                          done_r;  // current frame committed truncated
  logic                          done_nxt;
  logic         [        LW-1:0] lane_r;  // lane of the next payload beat in its row
  logic         [        LW-1:0] lane_nxt;
  len_t                          len_r;  // payload bytes so far, saturating
  len_t                          len_nxt;
  logic         [CFG.CORE_W-1:0] row_r;  // row being assembled
  len_t                          max_f_r;  // largest length of the current frame
  len_t                          m1_f_r;  // ... minus one
  logic         [CFG.CORE_W-1:0] row_merged;

  // -----------------------------------------------------------------------------------------
  // Beat decode
  // -----------------------------------------------------------------------------------------
  logic                          sof;
  len_t                          cur_max;
  len_t                          cur_m1;
  drop_reason_e                  cur_drop;
  logic                          cur_done;
  logic                          live;  // beat of a frame being written (not discarded)
  logic                          pay;  // payload beat of a frame being written
  logic                          dropping;  // beat of a frame being discarded with a reason
  logic         [           3:0] nbytes;
  logic signed  [           4:0] nbytes_m1;
  logic         [       LEN_W:0] len_sum;
  len_t                          len_sat;
  len_t                          lastpos_end;
  logic                          over_max;
  logic                          row_end;
  logic                          row_has_data;
  logic                          runt;

  assign sof      = ~in_frame_r;
  // A change of the maximum applies from the next frame: rows already written never exceed
  // the length that is committed.
  assign cur_max  = sof ? i_max_len : max_f_r;
  assign cur_m1   = sof ? i_max_m1 : m1_f_r;
  assign cur_drop = sof ? i_start_drop : drop_r;
  assign cur_done = sof ? 1'b0 : done_r;
  assign live     = i_vld & (cur_drop == DROP_NONE) & ~cur_done;
  assign pay      = live & ~i_hdr;
  assign dropping = i_vld & (cur_drop != DROP_NONE);

  // Bytes of the beat: tkeep is contiguous from bit 0 and used on the last beat only; a
  // header beat carries no frame bytes.
  always_comb begin
    nbytes = 4'(MAC_KEEP_W);
    if (i_hdr) begin
      nbytes = 4'd0;
    end else if (i_last) begin
      nbytes = 4'd0;
      for (int unsigned i = 0; i < MAC_KEEP_W; i++) begin
        if (i_keep[i]) begin
          nbytes = 4'(i + 1);
        end
      end
    end
  end

  assign nbytes_m1    = $signed({1'b0, nbytes}) - 5'sd1;
  assign len_sum      = {1'b0, len_r} + {{(LEN_W - 3) {1'b0}}, nbytes};
  assign len_sat      = len_sum[LEN_W] ? LEN_MAX : len_sum[LEN_W-1:0];
  // Position of the frame's last byte when this beat ends it: one add, beside len_sum.
  assign lastpos_end  = len_r + {{(LEN_W - 5) {nbytes_m1[4]}}, nbytes_m1};
  assign over_max     = (len_sum > {1'b0, cur_max});
  assign row_end      = i_last | (lane_r == LAST_LANE);
  assign row_has_data = (lane_r != '0) | (nbytes != 4'd0);
  assign runt         = (len_sum < MIN_LEN);

  // The row with the current beat in its lane; lanes above it are not part of the frame.
  always_comb begin
    row_merged = row_r;
    for (int unsigned j = 0; j < LANES; j++) begin
      if (lane_r == LW'(j)) begin
        row_merged[MAC_DATA_W*j+:MAC_DATA_W] = i_data;
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // Frame checks and FIFO writes
  // -----------------------------------------------------------------------------------------
  // Payload beat outcomes, in order of precedence: truncation, end of frame, row complete.
  logic trunc_now;
  logic trunc_row;
  logic end_now;
  logic mid_row;
  logic want_row;
  logic want_st;
  logic ovf;

  assign trunc_now  = pay & over_max;
  // The truncated frame's last row: lanes before this beat, or part of this beat.
  assign trunc_row  = (lane_r != '0) | (len_r != cur_max);
  // A last beat that is a header beat ends its frame too: no payload byte, so a runt.
  assign end_now    = live & ~over_max & i_last;
  assign mid_row    = pay & ~over_max & ~i_last & row_end;
  assign want_row   = (trunc_now & trunc_row) | (end_now & ~runt & row_has_data) | mid_row;
  assign want_st    = trunc_now | (end_now & ~runt);
  assign ovf        = (want_row & i_row_full) | (want_st & i_st_full);

  assign o_row_we   = want_row & ~ovf;
  assign o_row_data = row_merged;
  assign o_commit   = want_st & ~ovf;
  assign o_rewind   = (end_now & runt) | ((trunc_now | end_now | mid_row) & ovf);
  assign o_st_we    = want_st & ~ovf;

  always_comb begin
    o_st.trunc   = trunc_now;
    o_st.err     = trunc_now | i_err;
    o_st.lastpos = trunc_now ? cur_m1 : lastpos_end;
  end

  // Drop events at the frame's last beat, one reason per frame: the reason found at its
  // start (receive disabled, inject header), else runt, else overflow.
  logic         ev_now;
  drop_reason_e ev_reason;

  always_comb begin
    ev_now    = 1'b0;
    ev_reason = DROP_NONE;
    if (dropping && i_last) begin
      ev_now    = 1'b1;
      ev_reason = cur_drop;
      // A frame found short at its end is a runt, also if it overflowed before.
      if (cur_drop == DROP_ING_OVERFLOW && runt) begin
        ev_reason = DROP_RUNT;
      end
    end else if (end_now && runt) begin
      ev_now    = 1'b1;
      ev_reason = DROP_RUNT;
    end else if ((trunc_now || end_now) && ovf && i_last) begin
      ev_now    = 1'b1;
      ev_reason = DROP_ING_OVERFLOW;
    end
  end

  assign o_ev_we     = ev_now & ~i_ev_full;
  assign o_ev_lost   = ev_now & i_ev_full;
  assign o_ev.reason = ev_reason;
  assign o_ev.bytes  = len_sat;
  assign o_discard   = in_frame_r & ((drop_r != DROP_NONE) | done_r);

  // -----------------------------------------------------------------------------------------
  // Next state
  // -----------------------------------------------------------------------------------------
  always_comb begin
    in_frame_nxt = in_frame_r;
    drop_nxt     = drop_r;
    done_nxt     = done_r;
    if (i_vld) begin
      in_frame_nxt = ~i_last;
      drop_nxt     = cur_drop;
      done_nxt     = cur_done;
      if ((trunc_now || mid_row) && ovf) begin
        drop_nxt = DROP_ING_OVERFLOW;
      end else if (trunc_now) begin
        done_nxt = 1'b1;
      end
      if (i_last) begin
        drop_nxt = DROP_NONE;
        done_nxt = 1'b0;
      end
    end
  end

  // Payload byte count (kept for dropped frames too: their events carry it) and lane.
  always_comb begin
    len_nxt  = len_r;
    lane_nxt = lane_r;
    if (i_vld && !i_hdr) begin
      len_nxt  = len_sat;
      lane_nxt = lane_r + 1'b1;
    end
    if (i_vld && i_last) begin
      len_nxt  = '0;
      lane_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_frame_r <= 1'b0;
      drop_r     <= DROP_NONE;
      done_r     <= 1'b0;
      lane_r     <= '0;
      len_r      <= '0;
    end else begin
      in_frame_r <= in_frame_nxt;
      drop_r     <= drop_nxt;
      done_r     <= done_nxt;
      lane_r     <= lane_nxt;
      len_r      <= len_nxt;
    end
  end

  // Row assembly: the beat's lane is loaded with every payload beat.
  always_ff @(posedge i_clk) begin
    if (pay) begin
      row_r <= row_merged;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_vld && sof) begin
      max_f_r <= i_max_len;
      m1_f_r  <= i_max_m1;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
  a_row_not_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_row_we |-> !i_row_full)
  else $error("ita_ing_wr: row write while the packet FIFO is full");

  a_st_not_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_st_we |-> !i_st_full)
  else $error("ita_ing_wr: status write while the status FIFO is full");

  a_ev_not_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ev_we |-> !i_ev_full)
  else $error("ita_ing_wr: event write while the event FIFO is full");

  a_commit_xor_rewind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_commit && o_rewind))
  else $error("ita_ing_wr: commit and rewind in one cycle");

  a_commit_with_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_commit == o_st_we)
  else $error("ita_ing_wr: commit without its status entry");

  a_len_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_st_we |-> (o_st.lastpos < cur_max) && (o_st.lastpos >= len_t'(MIN_FRAME - 1)))
  else $error("ita_ing_wr: committed length out of range");

  // A frame not discarded that ends on a header beat (no payload) is counted as a runt.
  a_hdr_end_runt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      live && i_hdr && i_last |-> ev_now && (ev_reason == DROP_RUNT) && (o_ev.bytes == '0))
  else $error("ita_ing_wr: a frame ending on a header beat not counted as a runt");

  a_lane_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !in_frame_r |-> lane_r == '0)
  else $error("ita_ing_wr: frame starts off lane 0");

endmodule : ita_ing_wr
