// ita_tb_ped_if: the core-clock signals between the dispatcher testbench and ita_ped, sized
// for the largest configuration (a narrower configuration uses the low bits).
//
// Function: the bench plays the queue manager and scheduler (dequeue responses, credits,
// pause), the buffer manager (cell read responses), the control unit (transmit enables, table
// access, timestamp) and the event merge (busy); it drives those inputs on the falling edge of
// clk and samples the unit's outputs there (the trace taps among them).
interface ita_tb_ped_if (
    input logic clk
);
  import ita_cfg_pkg::*;
  import ita_pkg::*;

  logic                            rst_n;
  longint                          cyc;  // core cycle count
  // Dequeue responses, credits and pause to the scheduler
  deq_rsp_t                        deq_rsp;
  logic         [     MAX_PORTS:0] credit_ret;
  logic         [     MAX_PORTS:0] pause;
  // Cell reads
  cell_rd_req_t                    rd_req;
  cell_rd_rsp_t                    rd_rsp;
  logic         [8*MAX_CORE_B-1:0] rd_data;
  logic                            rd_hold;  // BM's read hold (driven by the bench)
  // Transmit enables, table access, events
  logic         [   MAX_PORTS-1:0] tx_enable;
  ta_req_t                         ta_req;
  ta_rsp_t                         ta_rsp;
  cnt_evt_t                        evt_tx;
  cnt_evt_t                        evt_drop;
  logic                            evt_drop_busy;
  logic                            irq_underrun;
  // Timestamp (driven by the bench) and the packet-trace taps of the editor and transmit side
  ts_t                             ts;
  trc_tap_t                        trc_edit;
  trc_tap_t                        trc_tx;
  // Control unit: router MAC register; next-hop sweep done
  mac_t                            router_mac;
  logic                            init_done;
endinterface : ita_tb_ped_if
