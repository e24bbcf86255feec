// ita_tb_obs_if: signals between the OBS test and ita_obs (core_clk).
interface ita_tb_obs_if
  import ita_pkg::*;
(
    input logic clk
);
  logic             rst_n;
  evt_bus_t         evt;
  ta_req_t          ta_req;
  ta_rsp_t          ta_rsp;
  logic             init_done;
  longint           cyc;  // core cycles since time zero
  // Preload of one counter entry by the bench top (carry test)
  logic             pre_vld;
  int               pre_bank;
  int               pre_idx;
  logic     [127:0] pre_val;
endinterface : ita_tb_obs_if
