// ita_unit_lpm: synthesis and timing top of the prefix-match engine alone, in the Edge-switch
// configuration (make synth-unit UNIT=lpm) or in Lab-min (make pnr).
//
// Function: instantiates ita_lpm with CFG = CFG_EDGE (CFG_LAB with LAB set); every port of
// the unit is a port of this module, unchanged, so that the unit SDC puts its input and
// output delays on the unit's own ports. No logic of its own.
// Latency and handshakes: those of ita_lpm.
module ita_unit_lpm
  import ita_cfg_pkg::*;
  import ita_pkg::*;
#(
    // LAB = 1: CFG = CFG_LAB instead (make pnr); set by the flow settings
    parameter  bit   LAB = 1'b0,
    localparam cfg_t CFG = LAB ? CFG_LAB : CFG_EDGE
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    // Lookup key and result
    input  lpm_key_t    i_key,
    output lpm_result_t o_res,
    // Table-access bus
    input  ta_req_t     i_ta_req,
    output ta_rsp_t     o_ta_rsp,
    output logic        o_ta_stall,
    // Interrupt event, init sweep
    output logic        o_irq_drained,
    output logic        o_init_done
);

  ita_lpm #(
      .CFG(CFG)
  ) u_lpm (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_key        (i_key),
      .o_res        (o_res),
      .i_ta_req     (i_ta_req),
      .o_ta_rsp     (o_ta_rsp),
      .o_ta_stall   (o_ta_stall),
      .o_irq_drained(o_irq_drained),
      .o_init_done  (o_init_done)
  );

endmodule : ita_unit_lpm
