// ita_ctl_ts: free-running 64-bit core-cycle timestamp of the control unit.
//
// Function: counts core cycles from reset. The low half increments every cycle; the high
// half increments in the same cycle as the low half wraps, from a flag registered one cycle
// earlier (low half at all ones but one), so that each stage holds one 32-bit add and the
// two halves always read as one consistent 64-bit value.
// Latency: o_ts (bits 31:0, to every unit) and o_ts64 are the register outputs.
// Handshakes: none.
module ita_ctl_ts
  import ita_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    // Timestamp
    output ts_t         o_ts,
    output logic [63:0] o_ts64
);

  logic [31:0] lo_r;
  logic [31:0] lo_nxt;
  logic [31:0] hi_r;
  logic [31:0] hi_nxt;
  logic        wrap_r;  // lo_r is at all ones: the high half increments with this edge
  logic        wrap_nxt;

  always_comb begin : p_count
    lo_nxt   = lo_r + 32'd1;
    hi_nxt   = wrap_r ? (hi_r + 32'd1) : hi_r;
    wrap_nxt = (lo_r == 32'hFFFF_FFFE);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lo_r   <= '0;
      hi_r   <= '0;
      wrap_r <= 1'b0;
    end else begin
      lo_r   <= lo_nxt;
      hi_r   <= hi_nxt;
      wrap_r <= wrap_nxt;
    end
  end

  assign o_ts   = lo_r;
  assign o_ts64 = {hi_r, lo_r};

  a_wrap_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wrap_r == (lo_r == 32'hFFFF_FFFF))
  else $error("ita_ctl_ts: wrap flag out of step with the low half");

endmodule : ita_ctl_ts
