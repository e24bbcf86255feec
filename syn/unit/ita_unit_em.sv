// ita_unit_em: synthesis and timing top of the exact-match engine alone, in the Edge-switch
// configuration (make synth-unit UNIT=em) or in Lab-min (make pnr).
//
// Function: instantiates ita_em with CFG = CFG_EDGE; every port of the unit, the event and
// interrupt outputs included, is a port of this module, unchanged, so that the unit SDC puts
// its input and output delays on the unit's own ports. No logic of its own.
// Latency and handshakes: those of ita_em.
module ita_unit_em
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_em_pkg::*;
#(
    // LAB = 1: CFG = CFG_LAB instead (make pnr); set by the flow settings
    parameter  bit   LAB = 1'b0,
    localparam cfg_t CFG = LAB ? CFG_LAB : CFG_EDGE
) (
    input  logic       i_clk,
    input  logic       i_rst_n,
    // Lookups from the resolver
    input  logic       i_lkp_vld,
    input  em_key_t    i_lkp_dkey,
    input  em_key_t    i_lkp_skey,
    input  logic       i_lkp_learn,
    input  port_t      i_lkp_port,
    // Results
    output logic       o_res_vld,
    output em_result_t o_res_dst,
    output em_result_t o_res_src,
    // Table-access bus
    input  ta_req_t    i_ta_req,
    output ta_rsp_t    o_ta_rsp,
    output logic       o_ta_stall,
    // Maintenance events and interrupt event pulses
    output cnt_evt_t   o_evt_em,
    output logic       o_irq_learn_fail,
    output logic       o_irq_learn_ntf,
    output logic       o_irq_age_out,
    // Init sweep finished
    output logic       o_init_done
);

  ita_em #(
      .CFG(CFG)
  ) u_em (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_lkp_vld       (i_lkp_vld),
      .i_lkp_dkey      (i_lkp_dkey),
      .i_lkp_skey      (i_lkp_skey),
      .i_lkp_learn     (i_lkp_learn),
      .i_lkp_port      (i_lkp_port),
      .o_res_vld       (o_res_vld),
      .o_res_dst       (o_res_dst),
      .o_res_src       (o_res_src),
      .i_ta_req        (i_ta_req),
      .o_ta_rsp        (o_ta_rsp),
      .o_ta_stall      (o_ta_stall),
      .o_evt_em        (o_evt_em),
      .o_irq_learn_fail(o_irq_learn_fail),
      .o_irq_learn_ntf (o_irq_learn_ntf),
      .o_irq_age_out   (o_irq_age_out),
      .o_init_done     (o_init_done)
  );

endmodule : ita_unit_em
