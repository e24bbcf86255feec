// ita_prs_getbyte: one byte of a header field taken from the core word.
//
// Function: byte FO of a header sits at word position p when the header's position relative
// to the word is p - FO (relative keys: the record's nxt_r), or, for a header that has one
// possible frame offset H0 (FIXED), when the word's frame offset is H0 + FO - p (keys: the
// record's wofs, which no earlier stage of the segment computes). The multiplexer has one
// input per position in POS, the positions the byte can occupy (ita_prs_pkg::pos_set from
// the start lanes and the header offsets), not one per byte of the word. Two keys, for the
// tail and the head packet, with exclusive enables: the select is an OR of two compares, so
// the decision which packet is served arrives late without a multiplexer in front.
// Latency: combinational (clock and reset serve the assertions only). Handshakes: none.
module ita_prs_getbyte
  import ita_cfg_pkg::*;
  import ita_prs_pkg::*;
#(
    parameter cfg_t        CFG   = CFG_EDGE,
    parameter pos_set_t    POS   = '1,        // word positions the byte can occupy
    parameter int unsigned FO    = 0,         // offset of the byte in its header
    parameter bit          FIXED = 1'b0,      // keys are word offsets (one header offset H0)
    parameter int unsigned H0    = 0          // the header offset when FIXED
) (
    // Clock and reset of the assertions
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    // Core word
    input  logic  [CFG.CORE_W-1:0] i_data,
    // Keys of the tail and the head packet, each valid with its enable (exclusive)
    input  rpos_t                  i_key_t,
    input  logic                   i_ok_t,
    input  rpos_t                  i_key_h,
    input  logic                   i_ok_h,
    // Extracted byte (zero when not in this word) and whether it is in this word
    output logic  [           7:0] o_byte,
    output logic                   o_here
);

  localparam int unsigned WB = core_bytes(CFG);

  logic [WB-1:0] sel;

  // Key of position p.
  function automatic rpos_t key_of(int p);
    return FIXED ? rpos_t'(int'(H0) + int'(FO) - p) : rpos_t'(p - int'(FO));
  endfunction

  // One-hot select over the possible positions only.
  always_comb begin
    for (int p = 0; p < int'(WB); p++) begin
      sel[p] = POS[p] && ((i_ok_t && (i_key_t == key_of(p))) || (i_ok_h && (i_key_h == key_of(p))));
    end
  end

  always_comb begin
    o_byte = '0;
    for (int p = 0; p < int'(WB); p++) begin
      o_byte = o_byte | ({8{sel[p]}} & i_data[8*p+:8]);
    end
  end

  assign o_here = |sel;

  if (FO >= FB_MAX) begin : g_param_error
    $error("ita_prs_getbyte: field offset %0d out of range", FO);
  end

  a_sel_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(sel))
  else $error("ita_prs_getbyte: more than one position selected");

  a_one_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_ok_t && i_ok_h))
  else $error("ita_prs_getbyte: tail and head packet served at once");

endmodule : ita_prs_getbyte
