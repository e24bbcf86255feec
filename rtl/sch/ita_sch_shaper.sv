// ita_sch_shaper: one token bucket of the egress scheduler (a queue's or a port's shaper).
//
// Function: tokens are signed bytes with SCH_FRAC_W fraction bits. One update per cycle: off,
// the bucket is held full (tokens = burst; the first cycle on starts from the burst of that
// cycle, so a write that sets burst and on together starts full); a charge subtracts the
// frame's charged length and owes the refill of that cycle; otherwise, below burst, tokens
// grow by rate (twice the rate when a refill is owed); at or above burst they hold. The
// shaper is open while it is off or its tokens are >= 0; a frame decided while open may take
// the tokens negative.
// Latency: a charge in cycle t is in o_tokens / o_open from t+1.
// Handshakes: none. Two charges are never in consecutive cycles (the port's busy window keeps
// them SCH_BUSY + 1 cycles apart), so an owed refill is always paid in the next cycle.
// Timing: one adder (tokens + a selected operand) in parallel with the burst compare.
module ita_sch_shaper
  import ita_sch_pkg::*;
#(
    parameter int unsigned TOK_W   = 32,
    parameter int unsigned RATE_W  = 19,
    parameter int unsigned BURST_W = 18,
    parameter int unsigned MAX_CHG = 9279  // largest charged length in bytes (for assertions)
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // Configuration
    input  logic                      i_en,       // shaper on
    input  logic        [ RATE_W-1:0] i_rate,     // units of 2^-SCH_FRAC_W byte per cycle
    input  logic        [BURST_W-1:0] i_burst,    // bytes
    // Charge of a dequeued frame
    input  logic                      i_chg,      // charge in this cycle
    input  sch_neg_t                  i_chg_neg,  // -(charged length), bytes
    // State
    output logic                      o_open,     // off, or tokens >= 0
    output logic signed [  TOK_W-1:0] o_tokens,
    output logic                      o_owed      // a refill is owed (charged last cycle)
);

  if (TOK_W < BURST_W + SCH_FRAC_W + 2 || TOK_W < SCH_NEG_W + SCH_FRAC_W ||
      TOK_W < RATE_W + 2) begin : g_param_error
    $error("ita_sch_shaper: TOK_W too small for burst, charge or rate");
  end

  typedef logic signed [TOK_W-1:0] tok_t;

  // Lowest tokens possible: an open shaper (tokens >= 0) charged the largest length.
  localparam tok_t TOK_LOW = -(tok_t'(MAX_CHG) <<< SCH_FRAC_W);

  tok_t tok_r;
  tok_t tok_nxt;
  logic owed_r;
  logic en_r;  // the shaper was on in the previous cycle
  tok_t base;  // tokens, or burst in the first cycle on (the write may have set both)
  tok_t burst_fx;  // burst in token units
  tok_t refill;  // rate, or twice the rate when a refill is owed
  tok_t chg_fx;  // the negated charged length in token units
  tok_t operand;
  tok_t sum;
  logic full;  // tokens at or above burst: no refill

  assign burst_fx = tok_t'({i_burst, SCH_FRAC_W'(0)});
  assign refill   = owed_r ? tok_t'({i_rate, 1'b0}) : tok_t'(i_rate);
  assign chg_fx   = tok_t'(i_chg_neg) <<< SCH_FRAC_W;
  assign operand  = i_chg ? chg_fx : refill;
  assign base     = en_r ? tok_r : burst_fx;
  assign sum      = base + operand;
  assign full     = (base >= burst_fx);

  always_comb begin
    if (!i_en) begin
      tok_nxt = burst_fx;
    end else if (i_chg || !full) begin
      tok_nxt = sum;
    end else begin
      tok_nxt = base;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tok_r  <= '0;
      owed_r <= 1'b0;
      en_r   <= 1'b0;
    end else begin
      tok_r  <= tok_nxt;
      owed_r <= i_en && i_chg;
      en_r   <= i_en;
    end
  end

  assign o_tokens = tok_r;
  assign o_open   = !i_en || !tok_r[TOK_W-1];
  assign o_owed   = owed_r;

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
  // A shaper is only charged for a frame decided while it was open: its tokens never fall
  // below minus the largest charged length.
  a_tokens_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tok_r >= TOK_LOW)
  else $error("ita_sch_shaper: tokens below the largest charge (charged while closed)");

  // Charges of one shaper are a port's busy window apart, never in consecutive cycles.
  a_owed_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_chg |=> !i_chg)
  else $error("ita_sch_shaper: charges in consecutive cycles");

endmodule : ita_sch_shaper
