// ita_ta_front_bb: port declaration of ita_ta_front for the proof only.
//
// The proof script reads the cell with its assertions ignored and this declaration in place
// of it while the wrapper is elaborated; hierarchy then links the wrapper to the real cell
// (ports must match). Claim modes as ita_common_pkg: 0 none, 1 pulse, 2 level.
(* blackbox *)
module ita_ta_front #(
    parameter int unsigned TGW = 16,
    parameter int unsigned FW = 1,
    parameter int unsigned SW = 1,
    parameter int unsigned RW = 1,
    parameter int unsigned CLAIM = 0,
    parameter int unsigned WAIT = 16,
    parameter bit DIRECT = 1'b0,
    parameter int unsigned CW = (CLAIM == 1) ? $clog2(WAIT) : $clog2(WAIT + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic           i_own,
    input logic [TGW-1:0] i_tag,
    input logic           i_wr,
    input logic [ FW-1:0] i_fields,
    input logic           i_direct,
    input logic           i_direct_err,
    input logic [ RW-1:0] i_direct_rdata,

    output logic          o_pend,
    output logic          o_wr,
    output logic [FW-1:0] o_fields,

    input  logic          i_active,
    input  logic          i_serve,
    input  logic          i_err,
    input  logic [SW-1:0] i_s1_fields,
    output logic [SW-1:0] o_s1_fields,
    input  logic [RW-1:0] i_rdata,

    output logic          o_claim,
    output logic [CW-1:0] o_wait,

    output logic           o_rsp_vld,
    output logic [TGW-1:0] o_rsp_tag,
    output logic           o_rsp_err,
    output logic [ RW-1:0] o_rsp_rdata
);

endmodule : ita_ta_front
