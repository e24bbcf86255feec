// ita_unit_rsv: synthesis and timing top of the action resolver alone, in the Edge-switch
// configuration (make synth-unit UNIT=rsv) or in Lab-min (make pnr).
//
// Function: instantiates ita_rsv with CFG = CFG_EDGE; every port of the unit is a port of
// this module, unchanged, so that the unit SDC puts its input and output delays on the
// unit's own ports. No logic of its own.
// Latency and handshakes: those of ita_rsv.
module ita_unit_rsv
  import ita_cfg_pkg::*;
  import ita_pkg::*;
#(
    // LAB = 1: CFG = CFG_LAB instead (make pnr); set by the flow settings
    parameter  bit   LAB = 1'b0,
    localparam cfg_t CFG = LAB ? CFG_LAB : CFG_EDGE
) (
    input  logic          i_clk,
    input  logic          i_rst_n,
    // Parse results
    input  logic          i_res_vld,
    input  parse_result_t i_res,
    // Router MAC
    input  mac_t          i_router_mac,
    // Exact-match lookups and results
    output logic          o_lkp_vld,
    output em_key_t       o_lkp_dkey,
    output em_key_t       o_lkp_skey,
    output logic          o_lkp_learn,
    output port_t         o_lkp_port,
    output lpm_key_t      o_lpm_key,
    input  lpm_result_t   i_lpm_res,
    input  logic          i_em_vld,
    input  em_result_t    i_em_dst,
    input  em_result_t    i_em_src,
    // Table-access bus
    input  ta_req_t       i_ta_req,
    output ta_rsp_t       o_ta_rsp,
    output logic          o_ta_stall,
    // Packet descriptors
    output logic          o_desc_vld,
    output pkt_desc_t     o_desc,
    // Packet-trace taps (exact-match and prefix-match stages)
    output trc_tap_t      o_trc_em,
    output trc_tap_t      o_trc_lpm,
    // Interrupt event, init sweep
    output logic          o_irq_trap,
    output logic          o_init_done
);

  ita_rsv #(
      .CFG(CFG)
  ) u_rsv (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_res_vld   (i_res_vld),
      .i_res       (i_res),
      .i_router_mac(i_router_mac),
      .o_lkp_vld   (o_lkp_vld),
      .o_lkp_dkey  (o_lkp_dkey),
      .o_lkp_skey  (o_lkp_skey),
      .o_lkp_learn (o_lkp_learn),
      .o_lkp_port  (o_lkp_port),
      .o_lpm_key   (o_lpm_key),
      .i_lpm_res   (i_lpm_res),
      .i_em_vld    (i_em_vld),
      .i_em_dst    (i_em_dst),
      .i_em_src    (i_em_src),
      .i_ta_req    (i_ta_req),
      .o_ta_rsp    (o_ta_rsp),
      .o_ta_stall  (o_ta_stall),
      .o_desc_vld  (o_desc_vld),
      .o_desc      (o_desc),
      .o_trc_em    (o_trc_em),
      .o_trc_lpm   (o_trc_lpm),
      .o_irq_trap  (o_irq_trap),
      .o_init_done (o_init_done)
  );

endmodule : ita_unit_rsv
