// ita_tb_acl_if: every port of ita_acl. The bench drives the inputs and samples the outputs on
// the falling edge of clk.
interface ita_tb_acl_if (
    input logic clk
);
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_acl_pkg::*;

  logic          rst_n;
  logic          lkp_vld;
  parse_result_t lkp_res;
  port_t         lkp_port;
  vid_t          lkp_vid;
  acl_result_t   res;
  acl_hit_evt_t  hit_evt;
  ta_req_t       ta_req;
  ta_rsp_t       ta_rsp;
  logic          init_done;
endinterface : ita_tb_acl_if
