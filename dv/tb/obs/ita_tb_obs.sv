// ita_tb_obs: unit test bench of the observability unit ita_obs (chapters "Observability
// unit" and "Packet tracer").
//
// Function: ita_obs alone in core_clk (625 MHz): events on every class of evt_bus_t, the
// timestamp, dequeue responses, occupancies, snapshot requests, packet-trace taps, parse
// results and the capture tap, and table accesses from the test classes, checked against the
// bench's models (ita_obs_model and ita_obs_slot_model for the first seven banks,
// ita_obs_bank_model for all twelve, and the tests' own lists of trace and capture records).
//   +test=random|latency|err_latency|carry|starve|deferred|worst|snapshot|wm|hist|trace|cap|
//   sweep_events
//   +seed=N  +accesses=N  +scenarios=N (deferred)  +rounds=N (snapshot, sweep_events)
//   +cycles=N (wm)
//   +phase_cycles=N (hist)  +max_cycles=N (watchdog)
module ita_tb_obs;
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_tb_obs_pkg::*;

  localparam cfg_t CFG = `ITA_CFG;

  logic clk = 1'b0;
  always #(800) clk = ~clk;  // 625 MHz (1 ps time unit)

  ita_tb_obs_if vif (.clk(clk));
  always @(posedge clk) vif.cyc <= vif.cyc + 1;

  localparam int unsigned NQ = total_queues(CFG);
  cell_cnt_t [NQ-1:0] q_cells;
  for (genvar q = 0; q < NQ; q++) begin : g_q_cells
    assign q_cells[q] = vif.q_cells[q];
  end

  ita_obs #(
      .CFG(CFG)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (vif.rst_n),
      .i_evt        (vif.evt),
      .i_ts         (vif.ts),
      .i_deq_rsp    (vif.deq_rsp),
      .i_q_cells    (q_cells),
      .i_buf_used   (vif.buf_used),
      .i_snap_req   (vif.snap_req),
      .i_res_vld    (vif.res_vld),
      .i_res        (vif.res),
      .i_cap_tap    (vif.cap_tap),
      .i_cap_data   (vif.cap_data[CFG.CORE_W-1:0]),
      .o_irq_capture(vif.irq_capture),
      .i_trc        (vif.trc),
      .o_irq_trace  (vif.irq_trace),
      .i_init_done  (vif.units_done),
      .i_ta_req     (vif.ta_req),
      .o_ta_rsp     (vif.ta_rsp),
      .o_init_done  (vif.init_done)
  );

  // Preload of a counter entry: a value written straight into a bank's RAM array (the
  // histogram bank keeps only the packet half). The bank forwards its last write in place of
  // the RAM word (the init walk's last copy after reset): an entry held there is preloaded
  // there too.
  for (genvar b = 0; b < ita_obs_pkg::NUM_BANKS; b++) begin : g_pre
    localparam int unsigned PW = ita_obs_pkg::bank_has_bytes(b) ? 128 : 64;
    always @(negedge clk) begin
      if (vif.pre_vld && vif.pre_bank == b) begin
        u_dut.g_bank[b].u_bank.u_ram.g_flops.mem_r[vif.pre_idx] = PW'(vif.pre_val);
        if (32'(u_dut.g_bank[b].u_bank.last_idx_r) == 32'(vif.pre_idx)) begin
          u_dut.g_bank[b].u_bank.last_r = 128'(PW'(vif.pre_val));
        end
      end
    end
  end

  ita_obs_test_base t;
  longint max_cycles = 5_000_000;

  initial begin
    string test_name;
    int unsigned seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($urandom(seed));
    $display("ita_tb_obs: test %s, seed %0d, %0d ports, %0d queues", test_name, seed, all_ports(CFG
             ), total_queues(CFG));
    vif.cyc = 0;
    vif.rst_n = 1'b0;
    vif.evt = '0;
    vif.ta_req = '0;
    vif.pre_vld = 1'b0;
    vif.ts = '0;
    vif.deq_rsp = '0;
    foreach (vif.q_cells[q]) vif.q_cells[q] = '0;
    vif.buf_used = '0;
    vif.snap_req = 1'b0;
    vif.units_done = 1'b1;
    vif.ncells = CFG.NCELLS;
    vif.trace_records = CFG.TRACE_RECORDS;
    vif.capture = CFG.CAPTURE;
    vif.core_w = CFG.CORE_W;
    vif.trc = '0;
    vif.res_vld = 1'b0;
    vif.res = '0;
    vif.cap_tap = '0;
    vif.cap_data = '0;
    case (test_name)
      "random": begin
        ita_obs_test_random x;
        x = new(vif, all_ports(CFG), total_queues(CFG));
        t = x;
      end
      "latency": begin
        ita_obs_test_latency x;
        x = new(vif, all_ports(CFG), total_queues(CFG));
        t = x;
      end
      "err_latency": begin
        ita_obs_test_err_latency x;
        x = new(vif, all_ports(CFG), total_queues(CFG));
        t = x;
      end
      "carry": begin
        ita_obs_test_carry x;
        x = new(vif, all_ports(CFG), total_queues(CFG));
        t = x;
      end
      "starve": begin
        ita_obs_test_starve x;
        x = new(vif, all_ports(CFG), total_queues(CFG));
        t = x;
      end
      "deferred": begin
        ita_obs_test_deferred x;
        x = new(vif, all_ports(CFG), total_queues(CFG));
        t = x;
      end
      "worst": begin
        ita_obs_test_worst x;
        x = new(vif, all_ports(CFG), total_queues(CFG));
        t = x;
      end
      "snapshot": begin
        ita_obs_test_snapshot x;
        x = new(vif, all_ports(CFG), total_queues(CFG));
        t = x;
      end
      "wm": begin
        ita_obs_test_wm x;
        x = new(vif, all_ports(CFG), total_queues(CFG));
        t = x;
      end
      "hist": begin
        ita_obs_test_hist x;
        x = new(vif, all_ports(CFG), total_queues(CFG));
        t = x;
      end
      "trace": begin
        ita_obs_test_trace x;
        x = new(vif, all_ports(CFG), total_queues(CFG));
        t = x;
      end
      "cap": begin
        ita_obs_test_cap x;
        x = new(vif, all_ports(CFG), total_queues(CFG));
        t = x;
      end
      "sweep_events": begin
        ita_obs_test_sweep_events x;
        x = new(vif, all_ports(CFG), total_queues(CFG));
        t = x;
      end
      default: begin
        $display("TEST FAILED: unknown test %s", test_name);
        $fatal(1);
      end
    endcase
    repeat (5) @(negedge clk);
    vif.rst_n = 1'b1;
    t.run();
    if (t.passed()) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    wait (vif.cyc > max_cycles);
    $display("TEST FAILED: watchdog at %0d cycles", vif.cyc);
    $fatal(1);
  end

endmodule : ita_tb_obs
