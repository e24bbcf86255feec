// ita_unit_mcr: synthesis and timing top of the replicator alone, in the Edge-switch
// configuration (make synth-unit UNIT=mcr) or in Lab-min (ITA_CFG = lab).
//
// Function: instantiates ita_mcr with CFG = CFG_EDGE (CFG_LAB with LAB set); every port of
// the unit is a port of this module, unchanged, so that the unit SDC puts its input and
// output delays on the unit's own ports. No logic of its own.
// Latency and handshakes: those of ita_mcr.
module ita_unit_mcr
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_mcr_pkg::*;
#(
    // LAB = 1: CFG = CFG_LAB instead; set by the flow settings
    parameter  bit   LAB = 1'b0,
    localparam cfg_t CFG = LAB ? CFG_LAB : CFG_EDGE
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    // Frames from the buffer manager
    input  mc_frame_t    i_frm,
    output logic         o_frm_rdy,
    // Copy requests to the buffer manager's enqueue stage, and their results
    output mc_copy_req_t o_copy,
    input  logic         i_copy_rdy,
    input  mc_copy_res_t i_res,
    // Table access
    input  ta_req_t      i_ta_req,
    output ta_rsp_t      o_ta_rsp,
    // Events, interrupt event
    output cnt_evt_t     o_evt_copy,
    output cnt_evt_t     o_evt_qdrop,
    output cnt_evt_t     o_evt_drop,
    output logic         o_irq_drop,
    // Init sweep done
    output logic         o_init_done
);

  ita_mcr #(
      .CFG(CFG)
  ) u_mcr (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_frm(i_frm),
      .o_frm_rdy(o_frm_rdy),
      .o_copy(o_copy),
      .i_copy_rdy(i_copy_rdy),
      .i_res(i_res),
      .i_ta_req(i_ta_req),
      .o_ta_rsp(o_ta_rsp),
      .o_evt_copy(o_evt_copy),
      .o_evt_qdrop(o_evt_qdrop),
      .o_evt_drop(o_evt_drop),
      .o_irq_drop(o_irq_drop),
      .o_init_done(o_init_done)
  );

endmodule : ita_unit_mcr
