// ita_unit_fhash: synthesis and timing top of the flow hash alone, in the Edge-switch
// configuration (make synth-unit UNIT=fhash) or in Lab-min (ITA_CFG=lab).
//
// Function: instantiates ita_fhash with CFG = CFG_EDGE (CFG_LAB with LAB set); every port of
// the unit is a port of this module, unchanged, so that the unit SDC puts its input and
// output delays on the unit's own ports. No logic of its own.
// Latency and handshakes: those of ita_fhash.
module ita_unit_fhash
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_fhash_pkg::*;
#(
    // LAB = 1: CFG = CFG_LAB instead; set by the flow settings
    parameter  bit   LAB = 1'b0,
    localparam cfg_t CFG = LAB ? CFG_LAB : CFG_EDGE
) (
    input  logic          i_clk,
    input  logic          i_rst_n,
    // Frame and its hashes
    input  logic          i_lkp_vld,
    input  parse_result_t i_lkp_res,
    input  port_t         i_lkp_port,
    input  vid_t          i_lkp_vid,
    output fhash_result_t o_res,
    // Table-access bus
    input  ta_req_t       i_ta_req,
    output ta_rsp_t       o_ta_rsp
);

  ita_fhash #(
      .CFG(CFG)
  ) u_fhash (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_lkp_vld (i_lkp_vld),
      .i_lkp_res (i_lkp_res),
      .i_lkp_port(i_lkp_port),
      .i_lkp_vid (i_lkp_vid),
      .o_res     (o_res),
      .i_ta_req  (i_ta_req),
      .o_ta_rsp  (o_ta_rsp)
  );

endmodule : ita_unit_fhash
