// ita_tb_ctl_core_if: core-clock side of the CTL test: reset, table-access bus, interrupt
// events, init done, configuration outputs and timestamp. The per-port outputs are sized for
// the largest configuration; the bench connects the configured ports and ties the rest.
interface ita_tb_ctl_core_if
  import ita_cfg_pkg::*;
  import ita_pkg::*;
(
    input logic clk
);
  logic                        rst_n;
  ta_req_t                     ta_req;
  ta_rsp_t                     ta_rsp;
  logic        [         31:0] irq_evt;
  logic                        init_done;
  logic        [MAX_PORTS-1:0] rx_enable;
  len_t        [MAX_PORTS-1:0] max_len;
  logic        [MAX_PORTS-1:0] tx_enable;
  mac_t                        router_mac;
  ts_t                         ts;
  logic        [         31:0] irq_clr;  // the register file's clear strobes (stimulus timing)
  longint                      cyc;  // core cycles since time zero
  logic        [         31:0] irq_same_cycle;  // bits to pulse in the cycle of their clear
  int unsigned                 same_cycle_hits;  // events driven that way
  // Timestamp load by the bench top (test of the carries): at the falling edge with ts_load
  // high the counter takes ts_load_val; the step checks of the bench skip that cycle.
  logic                        ts_load;
  logic        [         63:0] ts_load_val;
endinterface : ita_tb_ctl_core_if
