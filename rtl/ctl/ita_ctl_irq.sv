// ita_ctl_irq: interrupt aggregation of the control unit, in core_clk.
//
// Function: 32 sticky status bits set by one-cycle event pulses (or by a software set),
// cleared by write-one-to-clear; 32 mask bits (1 = masked); pending = status and not mask;
// a summary with one bit per unit (its event bits, ita_regs_pkg::irq_unit_bits) and bit 31
// for any pending bit; o_irq, the registered OR of the pending bits (the top of CTL carries
// it into ctrl_clk through a two-flop synchronizer).
// Ordering: an event in the same cycle as a clear of its bit leaves the bit set, so no event
// is lost to a clear.
// Latency: a status bit is set the cycle after its event; o_irq follows one cycle later.
module ita_ctl_irq
  import ita_regs_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    // Event pulses (irq_bit_e positions)
    input  logic [31:0] i_evt,
    // Register writes from the register file (one-cycle)
    input  logic [31:0] i_clr,      // bits to clear
    input  logic [31:0] i_set,      // bits to set
    input  logic [31:0] i_mask_we,  // mask bits to write
    input  logic [31:0] i_mask_wd,  // ... with these values
    // Register views
    output logic [31:0] o_status,
    output logic [31:0] o_mask,
    output logic [31:0] o_pending,
    output logic [31:0] o_summary,
    // Interrupt level (core_clk)
    output logic        o_irq
);

  logic [31:0] status_r;
  logic [31:0] status_nxt;
  logic [31:0] mask_r;
  logic [31:0] mask_nxt;
  logic [31:0] pending;
  logic        irq_r;

  always_comb begin : p_status
    status_nxt = (status_r & ~i_clr) | i_set | i_evt;
  end

  always_comb begin : p_mask
    mask_nxt = (mask_r & ~i_mask_we) | (i_mask_wd & i_mask_we);
  end

  assign pending = status_r & ~mask_r;

  always_comb begin : p_summary
    o_summary = '0;
    for (int unsigned u = 0; u < NUM_IRQ_UNITS; u++) begin
      o_summary[u] = |(pending & irq_unit_bits(u));
    end
    o_summary[IRQ_SUMMARY_ANY_BIT] = |pending;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_r <= '0;
      mask_r   <= IRQ_MASK_RESET;
      irq_r    <= 1'b0;
    end else begin
      status_r <= status_nxt;
      mask_r   <= mask_nxt;
      irq_r    <= |pending;
    end
  end

  assign o_status  = status_r;
  assign o_mask    = mask_r;
  assign o_pending = pending;
  assign o_irq     = irq_r;

  if (NUM_IRQ_UNITS > IRQ_SUMMARY_ANY_BIT) begin : g_param_error
    $error("ita_ctl_irq: more units than summary bits");
  end

  // A set bit stays set unless its clear was written; an event always sets its bit.
  a_evt_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ##1
      (($past(
      status_r
  ) & ~$past(
      i_clr
  ) & ~status_r) == '0))
  else $error("ita_ctl_irq: a status bit cleared without a write");
  a_evt_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ##1 ((status_r & $past(
      i_evt
  )) == $past(
      i_evt
  )))
  else $error("ita_ctl_irq: an event did not set its status bit");

endmodule : ita_ctl_irq
