// ita_unit_obs: synthesis and timing top of the observability unit alone, in the Edge-switch
// configuration (make synth-unit UNIT=obs) or in Lab-min (ITA_CFG = lab).
//
// Function: instantiates ita_obs with CFG = CFG_EDGE (CFG_LAB with LAB set); every port of
// the unit is a port of this module, unchanged, so that the unit SDC puts its input and
// output delays on the unit's own ports. No logic of its own.
// Latency and handshakes: those of ita_obs.
module ita_unit_obs
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_obs_pkg::*;
#(
    // LAB = 1: CFG = CFG_LAB instead; set by the flow settings
    parameter bit LAB = 1'b0,
    localparam cfg_t CFG = LAB ? CFG_LAB : CFG_EDGE,
    localparam int unsigned NQ = total_queues(CFG)
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // Event bus from the units
    input  evt_bus_t                       i_evt,
    // Timestamp and dequeue responses (latency histogram)
    input  ts_t                            i_ts,
    input  deq_rsp_t                       i_deq_rsp,
    // Occupancy in cells per global queue and of the whole buffer (watermarks)
    input  adm_cells_t    [        NQ-1:0] i_q_cells,
    input  cell_cnt_t                      i_buf_used,
    // Snapshot request pulse (from outside the unit; the capture buffer's is internal)
    input  logic                           i_snap_req,
    // Capture buffer: parse results (PRS to RSV), capture tap of the buffer manager, and its
    // IRQ_OBS_CAPTURE pulse
    input  logic                           i_res_vld,
    input  parse_result_t                  i_res,
    input  cap_tap_t                       i_cap_tap,
    input  logic          [CFG.CORE_W-1:0] i_cap_data,
    output logic                           o_irq_capture,
    // Packet-trace taps of the stages, and the tracer's IRQ_OBS_TRACE pulse
    input  trc_bus_t                       i_trc,
    output logic                           o_irq_trace,
    // Every unit's init sweep done (the watermarks start with it)
    input  logic                           i_init_done,
    // Table-access bus
    input  ta_req_t                        i_ta_req,
    output ta_rsp_t                        o_ta_rsp,
    // Init sweep finished
    output logic                           o_init_done
);

  ita_obs #(
      .CFG(CFG)
  ) u_obs (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_evt(i_evt),
      .i_ts(i_ts),
      .i_deq_rsp(i_deq_rsp),
      .i_q_cells(i_q_cells),
      .i_buf_used(i_buf_used),
      .i_snap_req(i_snap_req),
      .i_res_vld(i_res_vld),
      .i_res(i_res),
      .i_cap_tap(i_cap_tap),
      .i_cap_data(i_cap_data),
      .o_irq_capture(o_irq_capture),
      .i_trc(i_trc),
      .o_irq_trace(o_irq_trace),
      .i_init_done(i_init_done),
      .i_ta_req(i_ta_req),
      .o_ta_rsp(o_ta_rsp),
      .o_init_done(o_init_done)
  );

endmodule : ita_unit_obs
