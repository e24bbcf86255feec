// ita_unit_acl: synthesis and timing top of the ternary ACL alone, in the Edge-switch
// configuration (make synth-unit UNIT=acl) or in Lab-min (ITA_CFG=lab).
//
// Function: instantiates ita_acl with CFG = CFG_EDGE (CFG_LAB with LAB set); every port of
// the unit is a port of this module, unchanged, so that the unit SDC puts its input and
// output delays on the unit's own ports. No logic of its own.
// Latency and handshakes: those of ita_acl.
module ita_unit_acl
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_acl_pkg::*;
#(
    // LAB = 1: CFG = CFG_LAB instead; set by the flow settings
    parameter  bit   LAB = 1'b0,
    localparam cfg_t CFG = LAB ? CFG_LAB : CFG_EDGE
) (
    input  logic          i_clk,
    input  logic          i_rst_n,
    // Lookup and result
    input  logic          i_lkp_vld,
    input  parse_result_t i_lkp_res,
    input  port_t         i_lkp_port,
    input  vid_t          i_lkp_vid,
    output acl_result_t   o_res,
    // Hit event
    output acl_hit_evt_t  o_hit_evt,
    // Table-access bus
    input  ta_req_t       i_ta_req,
    output ta_rsp_t       o_ta_rsp,
    // Init sweep
    output logic          o_init_done
);

  ita_acl #(
      .CFG(CFG)
  ) u_acl (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_lkp_vld  (i_lkp_vld),
      .i_lkp_res  (i_lkp_res),
      .i_lkp_port (i_lkp_port),
      .i_lkp_vid  (i_lkp_vid),
      .o_res      (o_res),
      .o_hit_evt  (o_hit_evt),
      .i_ta_req   (i_ta_req),
      .o_ta_rsp   (o_ta_rsp),
      .o_init_done(o_init_done)
  );

endmodule : ita_unit_acl
