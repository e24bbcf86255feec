// ita_skid_buf_bb: port declaration of ita_skid_buf for the proof only.
//
// Yosys reads the cell's own concurrent assertions only in part, so the proof script reads
// the cell with its assertions ignored and this declaration in place of it while the wrapper
// is elaborated; hierarchy then links the wrapper to the real cell (ports must match).
(* blackbox *)
module ita_skid_buf #(
    parameter int unsigned W = 32
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_valid,
    output logic         o_ready,
    input  logic [W-1:0] i_data,
    output logic         o_valid,
    input  logic         i_ready,
    output logic [W-1:0] o_data
);
endmodule : ita_skid_buf
