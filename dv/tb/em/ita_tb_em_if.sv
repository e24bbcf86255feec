// ita_tb_em_if: every port of ita_em, driven and sampled by the EM testbench (ita_em_env).
interface ita_tb_em_if (
    input logic clk
);
  import ita_pkg::*;
  import ita_em_pkg::*;

  logic       rst_n;
  // lookups
  logic       lkp_vld;
  em_key_t    lkp_dkey;
  em_key_t    lkp_skey;
  logic       lkp_learn;
  logic       res_vld;
  em_result_t res_dst;
  em_result_t res_src;
  // table access
  ta_req_t    ta_req;
  ta_rsp_t    ta_rsp;
  logic       ta_stall;
  // learning and aging
  port_t      lkp_port;
  cnt_evt_t   evt_em;
  logic       irq_learn_fail;
  logic       irq_learn_ntf;
  logic       irq_age_out;
  logic       init_done;
endinterface : ita_tb_em_if
