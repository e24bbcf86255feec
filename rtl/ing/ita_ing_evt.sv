// ita_ing_evt: drop event merge of the ingress aggregator (core clock).
//
// Function: the sources' drop event FIFOs (first word fall through, one per source, written
// in each source's clock domain) are served round robin (ita_rr_arb), one event per cycle,
// onto o_evt_drop_ing (idx = drop reason, bytes = bytes received), with a pulse on
// o_irq_drop for each. The merge serves every source that holds an event at least once
// every NPORTS+1 cycles; the specification, chapter "Ingress aggregator", gives the sizing
// of the event FIFOs against the drop rate.
// Latency: one cycle from a FIFO head to the event output.
// Handshakes: FIFO valid/ready; the event outputs are one-cycle pulses with no back-pressure.
module ita_ing_evt
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_ing_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE,
    localparam int unsigned NS = num_src(CFG)
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    // Event FIFO heads, per source
    input  logic     [NS-1:0] i_ev_vld,
    input  ing_ev_t  [NS-1:0] i_ev,
    output logic     [NS-1:0] o_ev_pop,
    // Event bus and interrupt pulse
    output cnt_evt_t          o_evt_drop_ing,
    output logic              o_irq_drop
);

  localparam int unsigned SW = src_w(CFG);

  logic    [NS-1:0] gnt;
  logic    [SW-1:0] gnt_idx;
  logic             gnt_vld;
  ing_ev_t          ev_sel;

  ita_rr_arb #(
      .N (NS),
      .IW(SW)
  ) u_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (i_ev_vld),
      .i_take   (1'b1),
      .o_gnt    (gnt),
      .o_gnt_idx(gnt_idx),
      .o_gnt_vld(gnt_vld)
  );

  assign o_ev_pop = gnt;
  assign ev_sel   = i_ev[gnt_idx];

  cnt_evt_t evt_drop_r;
  logic     irq_drop_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_drop_r <= '0;
      irq_drop_r <= 1'b0;
    end else begin
      evt_drop_r.vld   <= gnt_vld;
      evt_drop_r.idx   <= CNT_IDX_W'(ev_sel.reason);
      evt_drop_r.bytes <= ev_sel.bytes;
      irq_drop_r       <= gnt_vld;
    end
  end

  assign o_evt_drop_ing = evt_drop_r;
  assign o_irq_drop     = irq_drop_r;

  a_pop_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_ev_pop))
  else $error("ita_ing_evt: more than one event FIFO popped");

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_ev_pop & ~i_ev_vld) == '0)
  else $error("ita_ing_evt: event FIFO popped while empty");

  a_reason_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gnt_vld |-> ev_sel.reason != DROP_NONE)
  else $error("ita_ing_evt: drop event without a reason");

  a_irq_with_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq_drop == o_evt_drop_ing.vld)
  else $error("ita_ing_evt: interrupt pulse without its event");

endmodule : ita_ing_evt
