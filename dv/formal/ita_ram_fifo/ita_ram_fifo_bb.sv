// ita_ram_fifo_bb: port declaration of ita_ram_fifo for the proof only.
//
// The proof script reads the cell with its assertions ignored and this declaration in place
// of it while the wrapper is elaborated; hierarchy then links the wrapper to the real cell
// (ports must match).
(* blackbox *)
module ita_ram_fifo #(
    parameter int unsigned W        = 8,
    parameter int unsigned D        = 16,
    parameter bit          FILL     = 1'b0,
    parameter bit          HEAD_RAM = 1'b0,
    parameter int unsigned AW       = $clog2(D)
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_push,
    input  logic [W-1:0] i_push_data,
    output logic         o_head_vld,
    output logic [W-1:0] o_head,
    input  logic         i_pop,
    output logic [ AW:0] o_count,
    output logic         o_init_done
);
endmodule : ita_ram_fifo
