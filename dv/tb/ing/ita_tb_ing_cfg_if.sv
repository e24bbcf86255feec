// ita_tb_ing_cfg_if: core-clock side of the aggregator testbench: configuration inputs,
// timestamp, events and the interrupt pulse.
interface ita_tb_ing_cfg_if (
    input logic clk
);
  import ita_pkg::*;

  logic                                       rst_n;  // core reset
  logic          [ita_cfg_pkg::MAX_PORTS-1:0] rx_enable;
  len_t          [ita_cfg_pkg::MAX_PORTS-1:0] max_len;
  logic                                       init_done;
  ts_t                                        ts;  // free-running core-cycle counter
  cnt_evt_t                                   evt_rx;
  cnt_bulk_evt_t                              evt_drop;
  logic                                       irq_drop;
endinterface : ita_tb_ing_cfg_if
