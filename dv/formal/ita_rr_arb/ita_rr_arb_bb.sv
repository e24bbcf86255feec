// ita_rr_arb_bb: port declaration of ita_rr_arb for the proof only.
//
// Yosys reads the cell's own concurrent assertions only in part, so the proof script reads
// the cell with its assertions ignored and this declaration in place of it while the wrapper
// is elaborated; hierarchy then links the wrapper to the real cell (ports must match).
(* blackbox *)
module ita_rr_arb #(
    parameter int unsigned N  = 4,
    parameter int unsigned IW = (N > 1) ? $clog2(N) : 1
) (
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  logic [ N-1:0] i_req,
    input  logic          i_take,
    output logic [ N-1:0] o_gnt,
    output logic [IW-1:0] o_gnt_idx,
    output logic          o_gnt_vld
);
endmodule : ita_rr_arb
