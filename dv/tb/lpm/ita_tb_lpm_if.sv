// ita_tb_lpm_if: every port of ita_lpm, driven and sampled by the LPM testbench (ita_lpm_env).
interface ita_tb_lpm_if (
    input logic clk
);
  import ita_pkg::*;

  logic        rst_n;
  // lookups
  lpm_key_t    key;
  lpm_result_t res;
  // table access
  ta_req_t     ta_req;
  ta_rsp_t     ta_rsp;
  logic        ta_stall;
  // drain event and init sweep
  logic        irq_drained;
  logic        init_done;
endinterface : ita_tb_lpm_if
