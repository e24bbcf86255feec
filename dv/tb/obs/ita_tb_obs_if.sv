// ita_tb_obs_if: signals between the OBS test and ita_obs (core_clk).
interface ita_tb_obs_if
  import ita_cfg_pkg::*;
  import ita_pkg::*;
(
    input logic clk
);
  logic rst_n;
  evt_bus_t evt;
  ta_req_t ta_req;
  ta_rsp_t ta_rsp;
  logic init_done;
  longint cyc;  // core cycles since time zero
  // Preload of one counter entry by the bench top (carry tests)
  logic pre_vld;
  int pre_bank;
  int pre_idx;
  logic [127:0] pre_val;
  // Timestamp, dequeue responses, occupancies, snapshot request, every unit's init done
  ts_t ts;
  deq_rsp_t deq_rsp;
  cell_cnt_t q_cells[1 << QID_W];  // per global queue id (the first total queues)
  cell_cnt_t buf_used;
  logic snap_req;
  logic units_done;
  int unsigned ncells;  // buffer cells of the configuration
  int unsigned trace_records;  // packet-tracer record slots
  int unsigned capture;  // capture buffer entries
  int unsigned core_w;  // core word bits
  // Packet-trace taps and IRQ_OBS_TRACE
  trc_bus_t trc;
  logic irq_trace;
  // Capture buffer: parse results, capture tap and word of the buffer manager, IRQ_OBS_CAPTURE
  logic res_vld;
  parse_result_t res;
  cap_tap_t cap_tap;
  logic [511:0] cap_data;  // the first core_w bits
  logic irq_capture;
endinterface : ita_tb_obs_if
