// ita_bm_align: realigns the frames of the core bus so that byte 0 of a frame is byte 0 of a
// cell word, and marks each frame's first and last cell word.
//
// Function: a frame starting on lane L (of NL 8-byte lanes) gives cell word k from lanes
// L..NL-1 of its input word k (kept in a carry register) and lanes 0..L-1 of input word k+1:
// one lane funnel {word, carry} >> L lanes, no byte shifter. A start on lane 0 passes the word
// through. When a frame's last input word holds bytes at or past lane L, that word gives two
// cell words and takes two cycles (the second one, the flush, realigns the word alone). A word
// shared by the tail of one frame and the head of the next ends the first and loads the carry
// for the second in the same cycle. The frame length is counted from the words.
// Latency: combinational from the input word to the cell word; state changes when a cell word
// is taken.
// Handshakes: i_vld/o_rdy from the input slice (o_rdy is combinational from i_cw_take);
// o_cw_vld/i_cw_take to the writer (i_cw_take only with o_cw_vld).
module ita_bm_align
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_bm_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_en,        // init sweep done
    // Words from the input slice
    input  logic                       i_vld,
    output logic                       o_rdy,
    input  logic      [CFG.CORE_W-1:0] i_data,
    input  core_ctl_t                  i_ctl,
    // Cell words to the writer
    output logic                       o_cw_vld,
    input  logic                       i_cw_take,
    output logic      [CFG.CORE_W-1:0] o_cw_data,
    output logic                       o_cw_first,  // first cell word of a frame
    output logic                       o_cw_last,   // last cell word of a frame
    output bm_finfo_t                  o_cw_info    // frame information, valid with o_cw_last
);

  localparam int unsigned NL = core_lanes(CFG);
  localparam int unsigned LW = (NL > 1) ? $clog2(NL) : 1;
  localparam int unsigned CB = core_bytes(CFG);
  localparam int unsigned BW = $clog2(CB);

  if (!cfg_check(CFG) || NL < 2 || LW > LANE_W || BW > BYTE_W) begin : g_cfg_error
    $error("ita_bm_align: configuration not supported");
  end

  typedef logic [NL-1:0][63:0] lanes_t;

  // Frame state
  logic            in_frame_r;  // a frame started and has not ended
  logic   [LW-1:0] lane_r;  // start lane of that frame
  logic            flush_r;  // second cycle of a word that gives two cell words
  logic            emitted_r;  // the frame gave a cell word already
  len_t            len_r;  // bytes of the frame before the current word
  port_t           src_r;
  port_t           sop_port;
  lanes_t          carry_r;  // previous input word of the frame

  // Decoded input word
  logic            sop;
  logic   [LW-1:0] sop_lane;
  logic            eop;
  logic   [BW-1:0] eop_byte;
  logic   [LW-1:0] eop_lane;
  lanes_t          word;

  // Cell word of this cycle
  logic            cont;  // the word continues the frame in progress
  logic            need_flush;  // the frame's last word gives a second cell word
  logic            emit;  // this cycle offers a cell word
  logic            word_done;  // the input word is used up when this cycle completes
  logic            advance;  // this cycle completes
  logic   [LW-1:0] shift;  // lane shift of the funnel
  lanes_t          funnel_lo;
  lanes_t          funnel_out;
  len_t            word_bytes;  // bytes of the emitting frame in this word
  len_t            frame_len;

  assign word       = lanes_t'(i_data);
  assign sop        = i_ctl.sop;
  assign sop_lane   = i_ctl.sop_lane[LW-1:0];
  assign eop        = i_ctl.eop;
  assign eop_byte   = i_ctl.eop_byte[BW-1:0];
  assign eop_lane   = eop_byte[BW-1:3];

  assign cont       = in_frame_r;

  // A frame that started on lane L > 0 and ends at or past lane L has one more cell word than
  // input words after its first; a frame ends in its start word only when it starts on lane 0.
  assign need_flush = cont && eop && (lane_r != '0) && (eop_lane >= lane_r);

  always_comb begin
    if (flush_r) begin
      emit = 1'b1;
    end else if (cont) begin
      emit = 1'b1;
    end else begin
      emit = sop && ((sop_lane == '0) || eop);
    end
  end

  assign word_done = flush_r || !need_flush;
  assign advance   = i_vld && i_en && (!emit || i_cw_take);
  assign o_rdy     = i_en && (!emit || i_cw_take) && word_done;

  // Funnel: output lane i takes lane i+shift of {hi = word, lo}. The low part is the carry
  // while a frame that started on a lane above 0 continues, otherwise the word itself.
  assign shift     = cont ? lane_r : sop_lane;
  assign funnel_lo = (cont && (lane_r != '0) && !flush_r) ? carry_r : word;

  always_comb begin
    for (int i = 0; i < NL; i++) begin
      funnel_out[i] = funnel_lo[i];
      for (int l = 1; l < NL; l++) begin
        if (32'(shift) == l) begin
          funnel_out[i] = (i + l < NL) ? funnel_lo[(i+l)%NL] : word[(i+l)%NL];
        end
      end
    end
  end

  // Bytes of the emitting frame in this word: from its start lane (or lane 0) to its end byte
  // (or the end of the word).
  always_comb begin
    len_t top;
    len_t base;
    top        = eop ? (len_t'(eop_byte) + 1'b1) : len_t'(CB);
    base       = cont ? '0 : len_t'({sop_lane, 3'b000});
    word_bytes = top - base;
  end
  assign frame_len = (cont ? len_r : '0) + word_bytes;
  // The port the frame acts as, as the resolver defines the descriptor's source port: a
  // pipeline-inject frame acts as the ingress port its inject header names.
  assign sop_port   = (i_ctl.meta.inj_mode == INJ_PIPELINE) ? i_ctl.meta.inj_port :
      i_ctl.meta.src_port;

  assign o_cw_vld = i_vld && i_en && emit;
  assign o_cw_data = CFG.CORE_W'(funnel_out);
  assign o_cw_first = cont ? !emitted_r : 1'b1;
  assign o_cw_last = flush_r || (cont ? (eop && !need_flush) : eop);
  always_comb begin
    o_cw_info.len       = frame_len;
    o_cw_info.src_port  = cont ? src_r : sop_port;
    o_cw_info.err       = i_ctl.err;
    o_cw_info.err_trunc = i_ctl.err_trunc;
  end

  // ---------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_frame_r <= 1'b0;
      flush_r    <= 1'b0;
      emitted_r  <= 1'b0;
      lane_r     <= '0;
    end else if (advance) begin
      if (!word_done) begin
        flush_r   <= 1'b1;
        emitted_r <= 1'b1;
      end else begin
        flush_r <= 1'b0;
        if (cont && !eop) begin
          emitted_r <= 1'b1;
        end else if (sop) begin
          // A new frame starts here (alone, or after the end of the previous one).
          in_frame_r <= !(eop && !cont);
          lane_r     <= sop_lane;
          emitted_r  <= emit && !cont;
        end else begin
          in_frame_r <= 1'b0;
        end
      end
    end
  end

  // Datapath registers of the frame in progress.
  always_ff @(posedge i_clk) begin
    if (advance && word_done) begin
      carry_r <= word;
      if (cont && !eop) begin
        len_r <= frame_len;
      end else if (sop) begin
        len_r <= len_t'(CB) - len_t'({sop_lane, 3'b000});
        src_r <= sop_port;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  a_word_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_vld && i_en |-> cont || sop)
  else $error("ita_bm_align: word outside a frame");
  a_end_without_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_vld && i_en && !cont && eop |-> sop && (32'(eop_byte) >= 8 * 32'(sop_lane)))
  else $error("ita_bm_align: end of a frame that did not start");
  a_start_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_vld && i_en && cont && sop |-> eop && (32'(eop_byte) < 8 * 32'(sop_lane)))
  else $error("ita_bm_align: start of a frame while one is in progress");
  a_lane_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_vld && sop |-> (32'(i_ctl.sop_lane) < NL))
  else $error("ita_bm_align: start lane out of range");
  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cw_take |-> o_cw_vld)
  else $error("ita_bm_align: cell word taken while none offered");
  a_frame_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cw_vld && o_cw_last |-> (32'(frame_len) >= MIN_FRAME) &&
      (32'(frame_len) <= CFG.MAX_FRAME_B))
  else $error("ita_bm_align: frame length %0d out of range", frame_len);

endmodule : ita_bm_align
