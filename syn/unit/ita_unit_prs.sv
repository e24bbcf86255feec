// ita_unit_prs: synthesis and timing top of the header parser alone, in the Edge-switch
// configuration (make synth-unit UNIT=prs) or in Lab-min (make pnr).
//
// Function: instantiates ita_prs with CFG = CFG_EDGE and its shipped stage-boundary register
// mask; every port of the unit is a port of this module, unchanged, so that the unit SDC
// puts its input and output delays on the unit's own ports. No logic of its own.
// Latency and handshakes: those of ita_prs.
module ita_unit_prs
  import ita_cfg_pkg::*;
  import ita_pkg::*;
#(
    // LAB = 1: CFG = CFG_LAB instead (make pnr); set by the flow settings
    parameter  bit   LAB = 1'b0,
    localparam cfg_t CFG = LAB ? CFG_LAB : CFG_EDGE
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // Core bus from ING
    input  logic                           i_vld,
    output logic                           o_rdy,
    input  logic          [CFG.CORE_W-1:0] i_data,
    input  core_ctl_t                      i_ctl,
    // Core bus to BM
    output logic                           o_vld,
    input  logic                           i_rdy,
    output logic          [CFG.CORE_W-1:0] o_data,
    output core_ctl_t                      o_ctl,
    // Parse results, descriptor credits, result hold
    output logic                           o_res_vld,
    output parse_result_t                  o_res,
    input  logic                           i_res_credit,
    input  logic                           i_res_hold,
    // Interrupt event
    output logic                           o_irq_malformed
);

  ita_prs #(
      .CFG(CFG)
  ) u_prs (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_vld          (i_vld),
      .o_rdy          (o_rdy),
      .i_data         (i_data),
      .i_ctl          (i_ctl),
      .o_vld          (o_vld),
      .i_rdy          (i_rdy),
      .o_data         (o_data),
      .o_ctl          (o_ctl),
      .o_res_vld      (o_res_vld),
      .o_res          (o_res),
      .i_res_credit   (i_res_credit),
      .i_res_hold     (i_res_hold),
      .o_irq_malformed(o_irq_malformed)
  );

endmodule : ita_unit_prs
