// ita_em_learn: learn events, rate limit and learn queue of the exact-match engine.
//
// Function: takes one learn event per cycle at most (i_evt_vld, from a lookup's source result),
// admits it when the rate limit's gap counter is zero and the queue has room, else drops it
// and reports it (o_qfull, counted as EMEV_LEARN_QFULL). The queue is first in, first out,
// lq_depth(CFG) entries in flops; it is popped by the learn engine (hardware mode) or by a
// table-access read of TBL_EM_LEARNQ (notify mode or any mode), never both in one cycle.
// In notify mode an admission that raises the fill to the programmed level pulses
// o_irq_ntf.
// Latency: an event admitted in cycle t is at the head in t+1 at the earliest; o_qfull and
// o_irq_ntf are registered (cycle t+1 for an event of cycle t).
// Handshakes: i_pop only while o_head_vld; the event input is never refused (dropped instead).
module ita_em_learn
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_em_pkg::*;
#(
    parameter  cfg_t        CFG   = CFG_EDGE,
    localparam int unsigned DEPTH = lq_depth(CFG),
    localparam int unsigned AW    = $clog2(DEPTH)
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // Configuration
    input  em_learn_mode_e        i_mode,
    input  logic           [15:0] i_gap,
    input  logic           [ 7:0] i_ntf_level,
    // Learn event of a lookup
    input  logic                  i_evt_vld,
    input  em_lq_ent_t            i_evt,
    // Queue head and pop (learn engine or table access)
    output logic                  o_head_vld,
    output em_lq_ent_t            o_head,
    input  logic                  i_pop,
    output logic           [ 7:0] o_fill,
    // Dropped event and notify interrupt pulses
    output logic                  o_qfull,
    output logic                  o_irq_ntf
);

  if (DEPTH < 2 || DEPTH > 255 || !is_pow2(DEPTH)) begin : g_chk
    $error("ita_em_learn: learn queue depth must be a power of two, 2 to 128");
  end

  // -----------------------------------------------------------------------------------------
  // Admission: rate limit and room in the queue
  // -----------------------------------------------------------------------------------------
  logic [15:0] gap_cnt_r;
  logic        room;
  logic        admit;
  logic [AW:0] count;

  assign admit = i_evt_vld && (gap_cnt_r == '0) && room;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_cnt_r <= '0;
    end else if (admit) begin
      gap_cnt_r <= i_gap;
    end else if (gap_cnt_r != '0) begin
      gap_cnt_r <= gap_cnt_r - 16'd1;
    end
  end

  ita_sync_fifo #(
      .W(EM_LQ_ENT_W),
      .D(DEPTH)
  ) u_queue (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_wvalid(admit),
      .o_wready(room),
      .i_wdata (i_evt),
      .o_rvalid(o_head_vld),
      .i_rready(i_pop),
      .o_rdata (o_head),
      .o_count (count)
  );

  assign o_fill = 8'(count);

  // -----------------------------------------------------------------------------------------
  // Pulses: dropped event, notify level reached by an admission
  // -----------------------------------------------------------------------------------------
  logic        qfull_r;
  logic        ntf_r;
  logic [AW:0] fill_after;

  // The fill after this cycle's admission, with a same-cycle pop taken into account.
  assign fill_after = count + (AW + 1)'(1) - (i_pop ? (AW + 1)'(1) : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      qfull_r <= 1'b0;
      ntf_r   <= 1'b0;
    end else begin
      qfull_r <= i_evt_vld && !admit;
      ntf_r   <= admit && (i_mode == EML_NTF) && (i_ntf_level != '0) &&
                 (8'(fill_after) == i_ntf_level);
    end
  end

  assign o_qfull   = qfull_r;
  assign o_irq_ntf = ntf_r;

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
  a_pop_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_head_vld)
  else $error("ita_em_learn: pop of an empty learn queue");

  a_no_event_when_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_evt_vld |-> (i_mode != EML_OFF))
  else $error("ita_em_learn: learn event while learning is off");

endmodule : ita_em_learn
