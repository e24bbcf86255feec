// ita_tb_ped: testbench top of the packet editor and dispatcher ita_ped (dispatcher path).
//
// Function: clocks (core 625 MHz, one tx_clk per MAC port, ctrl_clk 200 MHz), the unit with
// BM_RD_LAT of the buffer manager, one core-side interface and one stream interface per
// egress port; the environment (ita_ped_env) plays the queue manager and scheduler, the
// buffer manager's cell reads, the control unit, the event merge and the MACs. Plusargs:
//   +test=smoke|random|linerate|txdis|trap|corpus|edit|reset  +seed=N  +frames=N  +max_cycles=N
//   +core_ps=N +tx_ps=N +ctrl_ps=N   clock periods in ps (1600, 2560, 5000 by default)
//   +tx_mix                          each MAC port its own period, from 2560 ps to 5120 ps
//   +no_edit +bad_pct=N              no edits; N % frames with a wrong cell count (diagnostics)
// A run ends with "TEST PASSED", or "TEST FAILED" and a non-zero exit; a cycle watchdog and
// a progress watchdog fail a run that does not end.
module ita_tb_ped;
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_tb_ped_pkg::*;

  // ---------------------------------------------------------------------------------------
  // Clocks
  // ---------------------------------------------------------------------------------------
  int unsigned core_ps;
  int unsigned ctrl_ps;
  int unsigned tx_ps          [NM];
  bit          clocks_set = 0;

  initial begin
    int unsigned all_tx;
    int unsigned mix[$] = '{2560, 2560, 3200, 4000, 5120};
    if (!$value$plusargs("core_ps=%d", core_ps)) core_ps = 1600;
    if (!$value$plusargs("ctrl_ps=%d", ctrl_ps)) ctrl_ps = 5000;
    if (!$value$plusargs("tx_ps=%d", all_tx)) all_tx = 2560;
    for (int p = 0; p < int'(NM); p++) begin
      tx_ps[p] = $test$plusargs("tx_mix") ? mix[(p*3+1)%mix.size()] : all_tx;
    end
    clocks_set = 1;
  end

  logic core_clk = 1'b0;
  logic ctrl_clk = 1'b0;
  initial begin
    wait (clocks_set);
    forever #(core_ps / 2) core_clk = ~core_clk;
  end
  initial begin
    wait (clocks_set);
    #(ctrl_ps / 3);
    forever #(ctrl_ps / 2) ctrl_clk = ~ctrl_clk;
  end

  ita_tb_ped_if vif (.clk(core_clk));
  ita_tb_ped_mac_if tif (.clk(ctrl_clk));
  virtual ita_tb_ped_mac_if mvif[NP];

  longint cyc = 0;
  always @(posedge core_clk) cyc <= cyc + 1;
  assign vif.cyc = cyc;

  logic [NM-1:0]       tx_clk;
  logic [NM-1:0]       tx_rst_n;
  logic [NM-1:0]       tx_tvalid;
  logic [NM-1:0]       tx_tready;
  logic [NM-1:0][63:0] tx_tdata;
  logic [NM-1:0][ 7:0] tx_tkeep;
  logic [NM-1:0]       tx_tlast;
  logic [NM-1:0]       tx_tuser;
  logic [NM-1:0]       tx_pause;

  for (genvar p = 0; p < NM; p++) begin : g_mac
    logic clk_r = 1'b0;
    initial begin
      wait (clocks_set);
      // Mutually asynchronous: each port starts at its own phase.
      #(1 + (p * 977) % tx_ps[p]);
      forever #(tx_ps[p] / 2) clk_r = ~clk_r;
    end
    assign tx_clk[p] = clk_r;
    ita_tb_ped_mac_if u_if (.clk(clk_r));
    assign tx_rst_n[p]  = u_if.rst_n;
    assign tx_tready[p] = u_if.tready;
    assign tx_pause[p]  = u_if.pause;
    assign u_if.tvalid  = tx_tvalid[p];
    assign u_if.tdata   = tx_tdata[p];
    assign u_if.tkeep   = tx_tkeep[p];
    assign u_if.tlast   = tx_tlast[p];
    assign u_if.tuser   = tx_tuser[p];
    initial mvif[p] = u_if;
  end
  initial mvif[NM] = tif;

  // ---------------------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------------------
  logic [CFG.CORE_W-1:0] rd_data;
  logic [        NP-1:0] credit_ret;
  logic [        NP-1:0] pause;

  assign rd_data = vif.rd_data[CFG.CORE_W-1:0];
  always_comb begin
    vif.credit_ret = '0;
    vif.credit_ret[NP-1:0] = credit_ret;
    vif.pause = '0;
    vif.pause[NP-1:0] = pause;
  end

  ita_ped #(
      .CFG        (CFG),
      .BM_RD_LAT  (RD_LAT),
      .BM_HOLD_GAP(HOLD_GAP)
  ) u_ped (
      .i_clk          (core_clk),
      .i_rst_n        (vif.rst_n),
      .i_deq_rsp      (vif.deq_rsp),
      .o_credit_ret   (credit_ret),
      .o_pause        (pause),
      .o_rd_req       (vif.rd_req),
      .i_rd_rsp       (vif.rd_rsp),
      .i_rd_data      (rd_data),
      .i_rd_hold      (vif.rd_hold),
      .i_tx_enable    (vif.tx_enable[NM-1:0]),
      .i_router_mac   (vif.router_mac),
      .o_init_done    (vif.init_done),
      .i_ta_req       (vif.ta_req),
      .o_ta_rsp       (vif.ta_rsp),
      .o_evt_tx       (vif.evt_tx),
      .o_evt_drop     (vif.evt_drop),
      .i_evt_drop_busy(vif.evt_drop_busy),
      .o_irq_underrun (vif.irq_underrun),
      .i_ts           (vif.ts),
      .o_trc_edit     (vif.trc_edit),
      .o_trc_tx       (vif.trc_tx),
      .i_tx_clk       (tx_clk),
      .i_tx_rst_n     (tx_rst_n),
      .o_tx_tvalid    (tx_tvalid),
      .i_tx_tready    (tx_tready),
      .o_tx_tdata     (tx_tdata),
      .o_tx_tkeep     (tx_tkeep),
      .o_tx_tlast     (tx_tlast),
      .o_tx_tuser     (tx_tuser),
      .i_tx_pause     (tx_pause),
      .i_ctrl_clk     (ctrl_clk),
      .i_ctrl_rst_n   (tif.rst_n),
      .o_trap_tvalid  (tif.tvalid),
      .i_trap_tready  (tif.tready),
      .o_trap_tdata   (tif.tdata),
      .o_trap_tkeep   (tif.tkeep),
      .o_trap_tlast   (tif.tlast),
      .o_trap_tuser   (tif.tuser)
  );

  // ---------------------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------------------
  ita_ped_env env;

  initial begin
    string            test_name;
    int unsigned      seed;
    int unsigned      frames;
    longint           max_cycles;
    ita_ped_test_base t;
    int unsigned      n_err;
    int unsigned      hold_pct;
    int unsigned      bad_pct;
    string            mode;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("frames=%d", frames)) frames = 200;
    void'($urandom(seed));
    wait (clocks_set);
    #1;  // the stream interface handles are set at time 0
    $write("ita_tb_ped: test %s, seed %0d, %0d frames, %0d-bit core, %0d ports + CPU, ", test_name,
           seed, frames, CFG.CORE_W, NM);
    if (cut_through(CFG, RD_LAT)) mode = "cut-through";
    else mode = "store-and-forward";
    $write("BM_RD_LAT %0d, %s transmit FIFOs; clocks core %0d ps, ctrl %0d ps, tx", RD_LAT, mode,
           core_ps, ctrl_ps);
    for (int p = 0; p < int'(NM); p++) $write(" %0d", tx_ps[p]);
    $display(" ps");
    // Descriptors that ask for no edit (a diagnostic knob; no registered run uses it).
    ita_ped_frame::no_edit = $test$plusargs("no_edit");
    env = new(vif, mvif, core_ps, tx_ps, ctrl_ps);
    if ($value$plusargs("max_cycles=%d", max_cycles)) env.max_cycles = max_cycles;
    // Read holds: percent chance per cycle once the gap allows one (a test may turn them off).
    if (!$value$plusargs("hold_pct=%d", hold_pct)) hold_pct = 10;
    env.bm.hold_pct = hold_pct;
    env.start();
    case (test_name)
      "smoke": begin
        ita_ped_test_smoke c;
        c = new(env, frames);
        t = c;
      end
      "random": begin
        ita_ped_test_random c;
        c = new(env, frames);
        t = c;
      end
      "linerate": begin
        ita_ped_test_linerate c;
        c = new(env, frames);
        t = c;
      end
      "txdis": begin
        ita_ped_test_txdis c;
        c = new(env, frames);
        t = c;
      end
      "trap": begin
        ita_ped_test_trap c;
        c = new(env, frames);
        t = c;
      end
      "corpus": begin
        ita_ped_test_corpus c;
        c = new(env, frames);
        t = c;
      end
      "edit": begin
        ita_ped_test_edit c;
        c = new(env, frames);
        t = c;
      end
      "reset": begin
        ita_ped_test_reset c;
        c = new(env, frames);
        t = c;
      end
      default: begin
        $display("TEST FAILED: unknown test %s", test_name);
        $fatal(1, "unknown test");
      end
    endcase
    // Share of frames with a wrong cell count (a diagnostic knob; no registered run uses it).
    if ($value$plusargs("bad_pct=%d", bad_pct)) t.bad_pct = bad_pct;
    env.reset_all(8);
    t.run();
    n_err = env.total_errors() + t.errors;
    if (n_err == 0) begin
      $display("TEST PASSED: %s, %0d frames sent, %0d received, %0d discarded, %0d core cycles",
               test_name, env.sb.n_exp_sent, env.sb.n_rx, env.sb.n_drop_evt, cyc);
      $finish;
    end else begin
      $write("TEST FAILED: %s, %0d errors (scoreboard %0d, buffer model %0d, scheduler %0d, ",
             test_name, n_err, env.sb.errors, env.bm.errors, env.sched.errors);
      $display("MACs %0d, table access %0d, environment %0d, test %0d)", env.mac_errors(),
               env.ta.errors, env.errors, t.errors);
      $fatal(1, "test failed");
    end
  end
  // The chapter's read hold rule (Function, Read hold; Interfaces): no read request in the
  // cycle after a cycle with i_rd_hold high. The buffer model checks the same per cycle.
  a_hold_no_read :
  assert property (@(posedge core_clk) disable iff (!vif.rst_n) vif.rd_hold |=> !vif.rd_req.vld)
  else $error("o_rd_req.vld in the cycle after a read hold");
endmodule : ita_tb_ped
