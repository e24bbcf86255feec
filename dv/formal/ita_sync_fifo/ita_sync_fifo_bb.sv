// ita_sync_fifo_bb: port declaration of ita_sync_fifo for the proof only.
//
// Yosys reads the cell's own concurrent assertions only in part, so the proof script reads
// the cell with its assertions ignored and this declaration in place of it while the wrapper
// is elaborated; hierarchy then links the wrapper to the real cell (ports must match).
(* blackbox *)
module ita_sync_fifo #(
    parameter int unsigned W  = 32,
    parameter int unsigned D  = 4,
    parameter int unsigned AW = (D > 1) ? $clog2(D) : 1
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_wvalid,
    output logic         o_wready,
    input  logic [W-1:0] i_wdata,
    output logic         o_rvalid,
    input  logic         i_rready,
    output logic [W-1:0] o_rdata,
    output logic [ AW:0] o_count
);
endmodule : ita_sync_fifo
