// ita_ing_evt: drop event counting slots of the ingress aggregator (core clock).
//
// Function: every source's drop event FIFO (first word fall through, written in the
// source's clock) is popped in every cycle in which it holds an event, and the event is added
// into a counting slot of its source and reason (one slot per drop reason the source can
// have: a MAC port runt, ingress overflow and receive disabled, the CPU source runt and
// inject header). A round-robin arbiter over the non-empty slots sends one slot per cycle
// onto o_evt_drop_ing as one bulk event (idx = drop reason, pkts and bytes of the slot) and
// empties it; an event for that slot in the same cycle starts it again. A MAC port writes at
// most one event per cycle of its own clock, slower than the core clock, so its FIFO never
// fills (the CPU source's is back-pressured); a non-empty slot is sent
// within NSLOT - 1 grants, so it holds at most NSLOT events (asserted); a slot is as wide as
// that bound needs, within the bulk event's widths (checked at elaboration). A source's
// events go to one of its slots at a time, so each source has one adder, after a select of
// the slot its event adds into. Specification chapter "Observability unit", event path.
// o_irq_drop pulses with each bulk event.
// Latency: an event is in its slot the cycle after its FIFO head is visible; a slot is sent
// within NSLOT cycles, from a register.
// Handshakes: FIFO valid/ready (every valid head is taken); the outputs are one-cycle pulses
// with no back-pressure.
module ita_ing_evt
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_ing_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE,
    localparam int unsigned NS = num_src(CFG)
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    // Event FIFO heads, per source
    input  logic          [NS-1:0] i_ev_vld,
    input  ing_ev_t       [NS-1:0] i_ev,
    output logic          [NS-1:0] o_ev_pop,
    // Event bus and interrupt pulse
    output cnt_bulk_evt_t          o_evt_drop_ing,
    output logic                   o_irq_drop
);

  // Drop reasons of a source, as slot numbers within it: a MAC port's three (it has no
  // inject header), the CPU source's two (back-pressured: no overflow; it waits for the init
  // sweep and has no receive enable). A source's slots start at slot NR_MAC x source.
  localparam int unsigned NP = NS - 1;  // the CPU source is source NP
  localparam int unsigned NR_MAC = 3;
  localparam int unsigned NR_CPU = 2;
  localparam int unsigned RW = 2;
  localparam int unsigned NSLOT = NP * NR_MAC + NR_CPU;
  localparam int unsigned SLW = $clog2(NSLOT);
  // A slot holds at most NSLOT events of at most 2**LEN_W - 1 bytes each; NSLOT + 1 still
  // fits the packet field, so a count past the bound shows in the assertion below.
  localparam int unsigned SPW = $clog2(NSLOT + 2);
  localparam int unsigned SBW = LEN_W + SPW;
  localparam drop_reason_e MAC_REASON[NR_MAC] = '{DROP_RUNT, DROP_ING_OVERFLOW, DROP_RX_DISABLED};
  localparam drop_reason_e CPU_REASON[NR_CPU] = '{DROP_RUNT, DROP_INJECT_HEADER};

  if (SPW > BULK_PKT_W || SBW > BULK_BYTE_W) begin : g_param_error
    $error("ita_ing_evt: a counting slot can exceed the bulk event's packet or byte field");
  end

  // Slot number within source s of reason r (a reason the source cannot have maps onto one
  // of its slots; the assertion below rules it out).
  function automatic logic [RW-1:0] slot_of(int unsigned s, drop_reason_e r);
    if (s == NP) begin
      return (r == DROP_INJECT_HEADER) ? RW'(1) : RW'(0);
    end
    case (r)
      DROP_RUNT:         return RW'(0);
      DROP_ING_OVERFLOW: return RW'(1);
      default:           return RW'(2);
    endcase
  endfunction

  // Drop reason counted by each slot.
  typedef drop_reason_e slot_reason_t[NSLOT];

  function automatic slot_reason_t slot_reasons();
    slot_reason_t a;
    for (int unsigned s = 0; s < NP; s++) begin
      for (int unsigned r = 0; r < NR_MAC; r++) begin
        a[s*NR_MAC+r] = MAC_REASON[r];
      end
    end
    for (int unsigned r = 0; r < NR_CPU; r++) begin
      a[NP*NR_MAC+r] = CPU_REASON[r];
    end
    return a;
  endfunction

  localparam slot_reason_t SLOT_REASON = slot_reasons();

  // -----------------------------------------------------------------------------------------
  // Counting slots
  // -----------------------------------------------------------------------------------------
  logic [NSLOT-1:0]          slot_any;  // slot holds events
  logic [NSLOT-1:0][SPW-1:0] slot_pkts_r;
  logic [NSLOT-1:0][SBW-1:0] slot_bytes_r;
  logic [NSLOT-1:0]          slot_add;  // an event for this slot this cycle
  logic [NSLOT-1:0]          gnt;
  // The grant index is not used: the slot's data are selected by the one-hot grant.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  SLW-1:0]          gnt_idx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      gnt_vld;

  assign o_ev_pop = i_ev_vld;

  always_comb begin : p_add
    slot_add = '0;
    for (int unsigned s = 0; s < NS; s++) begin
      if (i_ev_vld[s]) slot_add[s*NR_MAC+int'(slot_of(s, i_ev[s].reason))] = 1'b1;
    end
  end

  for (genvar s = 0; s < NS; s++) begin : g_src
    localparam int unsigned NRS = (s == NP) ? NR_CPU : NR_MAC;  // slots of this source
    logic [ RW-1:0] sel;  // the slot this source's event adds into
    logic [SPW-1:0] base_p;  // that slot as it stands, empty if it is granted this cycle
    logic [SBW-1:0] base_b;
    logic [SPW-1:0] sum_p;
    logic [SBW-1:0] sum_b;

    assign sel = slot_of(s, i_ev[s].reason);

    always_comb begin : p_sum
      base_p = slot_pkts_r[s*NR_MAC+int'(sel)];
      base_b = slot_bytes_r[s*NR_MAC+int'(sel)];
      if (gnt[s*NR_MAC+int'(sel)]) begin
        base_p = '0;
        base_b = '0;
      end
      sum_p = base_p + SPW'(1);
      sum_b = base_b + SBW'(i_ev[s].bytes);
    end

    // A granted slot is emptied; the event of the same cycle starts it again.
    for (genvar r = 0; r < NRS; r++) begin : g_slot
      localparam int unsigned K = s * NR_MAC + r;
      assign slot_any[K] = (slot_pkts_r[K] != '0);

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          slot_pkts_r[K]  <= '0;
          slot_bytes_r[K] <= '0;
        end else if (slot_add[K]) begin
          slot_pkts_r[K]  <= sum_p;
          slot_bytes_r[K] <= sum_b;
        end else if (gnt[K]) begin
          slot_pkts_r[K]  <= '0;
          slot_bytes_r[K] <= '0;
        end
      end
    end
  end

  ita_rr_arb #(
      .N (NSLOT),
      .IW(SLW)
  ) u_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (slot_any),
      .i_take   (1'b1),
      .o_gnt    (gnt),
      .o_gnt_idx(gnt_idx),
      .o_gnt_vld(gnt_vld)
  );

  cnt_bulk_evt_t evt_drop_r;
  logic          irq_drop_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_drop_r.vld <= 1'b0;
      irq_drop_r     <= 1'b0;
    end else begin
      evt_drop_r.vld <= gnt_vld;
      irq_drop_r     <= gnt_vld;
    end
  end

  // The granted slot's contents, selected by the one-hot grant (AND-OR, no index decode).
  logic [CNT_IDX_W-1:0] sel_idx;
  logic [      SPW-1:0] sel_pkts;
  logic [      SBW-1:0] sel_bytes;

  always_comb begin : p_sel
    sel_idx   = '0;
    sel_pkts  = '0;
    sel_bytes = '0;
    for (int unsigned k = 0; k < NSLOT; k++) begin
      sel_idx   = sel_idx | ({CNT_IDX_W{gnt[k]}} & CNT_IDX_W'(SLOT_REASON[k]));
      sel_pkts  = sel_pkts | ({SPW{gnt[k]}} & slot_pkts_r[k]);
      sel_bytes = sel_bytes | ({SBW{gnt[k]}} & slot_bytes_r[k]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (gnt_vld) begin
      evt_drop_r.idx   <= sel_idx;
      evt_drop_r.pkts  <= BULK_PKT_W'(sel_pkts);
      evt_drop_r.bytes <= BULK_BYTE_W'(sel_bytes);
    end
  end

  assign o_evt_drop_ing = evt_drop_r;
  assign o_irq_drop     = irq_drop_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  a_gnt_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(gnt))
  else $error("ita_ing_evt: more than one counting slot sent");

  // Every event is a drop reason that its source has a slot for.
  for (genvar s = 0; s < NS; s++) begin : g_reason_chk
    a_reason_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_ev_vld[s] |-> (i_ev[s].reason == SLOT_REASON[s*NR_MAC+int'(slot_of(
        s, i_ev[s].reason
    ))]))
    else $error("ita_ing_evt: drop event of source %0d with a reason without a slot", s);
  end

  // No slot reaches the largest count its fields hold (the bound is NSLOT events).
  for (genvar k = 0; k < NSLOT; k++) begin : g_slot_chk
    a_slot_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(slot_pkts_r[k]) <= NSLOT)
    else $error("ita_ing_evt: counting slot %0d holds more than %0d events", k, NSLOT);
  end

  a_bulk_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_evt_drop_ing.vld |-> (o_evt_drop_ing.pkts != '0))
  else $error("ita_ing_evt: bulk event without events");

  a_irq_with_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq_drop == o_evt_drop_ing.vld)
  else $error("ita_ing_evt: interrupt pulse without its event");

endmodule : ita_ing_evt
