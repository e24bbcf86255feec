// ita_async_fifo_bb: port declaration of ita_async_fifo for the proof only.
//
// The proof script reads the cell with its assertions ignored and this declaration in place
// of it while the wrapper is elaborated; hierarchy then links the wrapper to the real cell
// (ports must match).
(* blackbox *)
module ita_async_fifo #(
    parameter int unsigned W   = 32,
    parameter int unsigned AW  = 4,
    parameter bit          PKT = 1'b0
) (
    input  logic         i_wclk,
    input  logic         i_wrst_n,
    input  logic         i_wvalid,
    input  logic [W-1:0] i_wdata,
    output logic         o_wfull,
    output logic [ AW:0] o_wfree,
    input  logic         i_wcommit,
    input  logic         i_wrewind,
    input  logic         i_rclk,
    input  logic         i_rrst_n,
    output logic         o_rvalid,
    output logic [W-1:0] o_rdata,
    input  logic         i_rready,
    output logic [ AW:0] o_rlevel
);
endmodule : ita_async_fifo
