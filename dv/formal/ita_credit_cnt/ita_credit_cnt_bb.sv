// ita_credit_cnt_bb: port declaration of ita_credit_cnt for the proof only.
//
// Yosys reads the cell's own concurrent assertions only in part, so the proof script reads
// the cell with its assertions ignored and this declaration in place of it while the wrapper
// is elaborated; hierarchy then links the wrapper to the real cell (ports must match).
(* blackbox *)
module ita_credit_cnt #(
    parameter int unsigned MAX = 8,
    parameter int unsigned CW  = $clog2(MAX + 1)
) (
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  logic          i_take,
    input  logic          i_give,
    output logic          o_avail,
    output logic [CW-1:0] o_count
);
endmodule : ita_credit_cnt
