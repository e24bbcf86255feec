// ita_tb_obs: unit test bench of the counter engine ita_obs (chapter "Observability unit:
// counter engine").
//
// Function: ita_obs alone in core_clk (625 MHz): events on every source of evt_bus_t and
// table accesses from the test classes, checked against the counter model (ita_obs_model).
//   +test=random|latency|err_latency|carry|starve|deferred|worst  +seed=N  +accesses=N
//   +scenarios=N (deferred)  +max_cycles=N (watchdog)
module ita_tb_obs;
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_tb_obs_pkg::*;

  localparam cfg_t CFG = `ITA_CFG;

  logic clk = 1'b0;
  always #(800) clk = ~clk;  // 625 MHz (1 ps time unit)

  ita_tb_obs_if vif (.clk(clk));
  always @(posedge clk) vif.cyc <= vif.cyc + 1;

  ita_obs #(
      .CFG(CFG)
  ) u_dut (
      .i_clk      (clk),
      .i_rst_n    (vif.rst_n),
      .i_evt      (vif.evt),
      .i_ts       ('0),
      .i_deq_rsp  ('0),
      .i_q_cells  ('0),
      .i_buf_used ('0),
      .i_snap_req (1'b0),
      .i_init_done(1'b1),
      .i_ta_req   (vif.ta_req),
      .o_ta_rsp   (vif.ta_rsp),
      .o_init_done(vif.init_done)
  );

  // Preload of a counter entry: a value written straight into a bank's RAM array.
  always @(negedge clk) begin
    if (vif.pre_vld) begin
      case (vif.pre_bank)
        0: u_dut.g_bank[0].u_bank.u_ram.g_flops.mem_r[vif.pre_idx] = vif.pre_val;
        1: u_dut.g_bank[1].u_bank.u_ram.g_flops.mem_r[vif.pre_idx] = vif.pre_val;
        2: u_dut.g_bank[2].u_bank.u_ram.g_flops.mem_r[vif.pre_idx] = vif.pre_val;
        3: u_dut.g_bank[3].u_bank.u_ram.g_flops.mem_r[vif.pre_idx] = vif.pre_val;
        4: u_dut.g_bank[4].u_bank.u_ram.g_flops.mem_r[vif.pre_idx] = vif.pre_val;
        5: u_dut.g_bank[5].u_bank.u_ram.g_flops.mem_r[vif.pre_idx] = vif.pre_val;
        default: u_dut.g_bank[6].u_bank.u_ram.g_flops.mem_r[vif.pre_idx] = vif.pre_val;
      endcase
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
