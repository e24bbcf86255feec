// ita_tb_ing: testbench top of the ingress aggregator ita_ing.
//
// Function: one receive-MAC model per port in its own rx_clk, the CPU inject model in
// ctrl_clk, the core bus observed at the aggregator output (see ita_ing_env). Plusargs:
//   +test=linerate|mixed|overflow|inject|packer|reset|tbl|reset_inj|reset_multi  +seed=N
//   +frames=N  +rdy_pct=N (core-bus ready percentage, overrides the test's)  +ports=N (active
//   ports of the line-rate test)  +core_ps=N +rx_ps=N +ctrl_ps=N (clock periods in ps; port p
//   runs at rx_ps + 3*p so the port clocks are mutually asynchronous)  +max_cycles=N
// A run ends with "TEST PASSED", or "TEST FAILED" and a non-zero exit; the core-cycle
// watchdog fails a run that does not end.
`timescale 1ps / 1ps
module ita_tb_ing;
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_model_pkg::*;
  import ita_dv_pkg::*;
  import ita_tb_ing_pkg::*;

  localparam cfg_t CFG = `ITA_CFG;
  localparam int unsigned NP = CFG.NPORTS;
  localparam int unsigned NBYTES = core_bytes(CFG);
  localparam bit IS_EDGE = (CFG == CFG_EDGE);

  int unsigned core_ps = 1600;
  int unsigned rx_ps = 2560;
  int unsigned ctrl_ps = 5000;
  logic core_clk = 1'b0;
  logic ctrl_clk = 1'b0;
  logic [NP-1:0] rx_clk = '0;

  initial begin
    void'($value$plusargs("core_ps=%d", core_ps));
    void'($value$plusargs("rx_ps=%d", rx_ps));
    void'($value$plusargs("ctrl_ps=%d", ctrl_ps));
  end
  initial forever #(core_ps / 2) core_clk = ~core_clk;
  initial begin
    #(1234);
    forever #(ctrl_ps / 2) ctrl_clk = ~ctrl_clk;
  end

  ita_tb_ing_cfg_if vcfg (.clk(core_clk));
  ita_tb_ing_inj_if vinj (.clk(ctrl_clk));
  ita_core_bus_if vcore (.clk(core_clk));
  ita_tb_ing_ta_if vta (.clk(core_clk));

  logic [NP-1:0] rx_rst_n;
  logic [NP-1:0] rx_tvalid;
  logic [NP-1:0][63:0] rx_tdata;
  logic [NP-1:0][7:0] rx_tkeep;
  logic [NP-1:0] rx_tlast;
  logic [NP-1:0] rx_tuser;

  for (genvar p = 0; p < NP; p++) begin : g_port
    ita_tb_ing_mac_if vmac (.clk(rx_clk[p]));
    initial begin
      #(137 * p + 50);
      forever #((rx_ps + 3 * p) / 2) rx_clk[p] = ~rx_clk[p];
    end
    assign rx_rst_n[p]  = vmac.rst_n;
    assign rx_tvalid[p] = vmac.tvalid;
    assign rx_tdata[p]  = vmac.tdata;
    assign rx_tkeep[p]  = vmac.tkeep;
    assign rx_tlast[p]  = vmac.tlast;
    assign rx_tuser[p]  = vmac.tuser;
  end

  longint cyc = 0;
  always @(posedge core_clk) cyc <= cyc + 1;
  assign vcore.cyc = cyc;
  assign vcfg.ts   = ts_t'(cyc);

  logic [CFG.CORE_W-1:0] core_data;
  assign vcore.data = {{(8 * MAX_CORE_B - CFG.CORE_W) {1'b0}}, core_data};

  ita_ing #(
      .CFG(CFG)
  ) u_dut (
      .i_core_clk    (core_clk),
      .i_core_rst_n  (vcfg.rst_n),
      .i_rx_clk      (rx_clk),
      .i_rx_rst_n    (rx_rst_n),
      .i_rx_tvalid   (rx_tvalid),
      .i_rx_tdata    (rx_tdata),
      .i_rx_tkeep    (rx_tkeep),
      .i_rx_tlast    (rx_tlast),
      .i_rx_tuser    (rx_tuser),
      .i_ctrl_clk    (ctrl_clk),
      .i_ctrl_rst_n  (vinj.rst_n),
      .i_inj_tvalid  (vinj.tvalid),
      .o_inj_tready  (vinj.tready),
      .i_inj_tdata   (vinj.tdata),
      .i_inj_tkeep   (vinj.tkeep),
      .i_inj_tlast   (vinj.tlast),
      .i_rx_enable   (vcfg.rx_enable[NP-1:0]),
      .i_max_len     (vcfg.max_len[NP-1:0]),
      .i_init_done   (vcfg.init_done),
      .i_ts          (vcfg.ts),
      .i_ta_req      (vta.req),
      .o_ta_rsp      (vta.rsp),
      .o_core_vld    (vcore.vld),
      .i_core_rdy    (vcore.rdy),
      .o_core_data   (core_data),
      .o_core_ctl    (vcore.ctl),
      .o_evt_rx      (vcfg.evt_rx),
      .o_evt_drop_ing(vcfg.evt_drop),
      .o_irq_drop    (vcfg.irq_drop)
  );

  ita_ing_env  env;
  int unsigned max_cycles = 2_000_000;

  initial begin
    string test_name;
    int unsigned seed;
    int unsigned frames;
    int unsigned ports;
    ita_ing_test_base t;
    if (!$value$plusargs("test=%s", test_name)) test_name = "linerate";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("frames=%d", frames)) frames = 200;
    if (!$value$plusargs("ports=%d", ports)) ports = NP;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($urandom(seed));
    $display("ita_tb_ing: test %s, seed %0d, %0d ports, %0d-bit core, %s", test_name, seed, NP,
             CFG.CORE_W, IS_EDGE ? "Edge-switch" : "Lab-min");
    $display("ita_tb_ing: clock periods core %0d ps, rx %0d ps (+3 ps per port), ctrl %0d ps",
             core_ps, rx_ps, ctrl_ps);
    vta.req = '0;
    env = new(NP, NBYTES, CFG.NQUEUES, IS_EDGE, vinj, vcfg, vcore, vta);
    // the periods as the clock processes take them from the plusargs
    void'($value$plusargs("core_ps=%d", env.core_ps));
    void'($value$plusargs("rx_ps=%d", env.rx_ps));
    void'($value$plusargs("ctrl_ps=%d", env.ctrl_ps));
    env.rows_per_port = CFG.ING_ROWS;
    env.max_frame = CFG.MAX_FRAME_B;
    void'($value$plusargs("rdy_pct=%d", env.rdy_force));
    vcfg.rst_n = 1'b0;
    vinj.rst_n = 1'b0;
    vinj.tvalid = 1'b0;
    vinj.tdata = '0;
    vinj.tkeep = '0;
    vinj.tlast = 1'b0;
    vcfg.init_done = 1'b0;
    vcfg.rx_enable = '1;
    for (int p = 0; p < MAX_PORTS; p++) vcfg.max_len[p] = len_t'(CFG.MAX_FRAME_B);
    env.start();
    repeat (20) @(posedge core_clk);
    vcfg.rst_n <= 1'b1;
    vinj.rst_n <= 1'b1;
    repeat (200) @(posedge core_clk);
    vcfg.init_done <= 1'b1;
    repeat (100) @(posedge core_clk);
    case (test_name)
      "linerate": begin
        ita_ing_test_linerate c;
        c = new(env, frames, ports);
        t = c;
      end
      "mixed": begin
        ita_ing_test_mixed c;
        c = new(env, frames);
        t = c;
      end
      "overflow": begin
        ita_ing_test_overflow c;
        c = new(env, frames);
        t = c;
      end
      "inject": begin
        ita_ing_test_inject c;
        c = new(env, frames);
        t = c;
      end
      "packer": begin
        ita_ing_test_packer c;
        c = new(env, frames);
        t = c;
      end
      "reset": begin
        ita_ing_test_reset c;
        c = new(env, frames);
        t = c;
      end
      "tbl": begin
        ita_ing_test_tbl c;
        c = new(env, frames);
        t = c;
      end
      "reset_inj": begin
        ita_ing_test_reset_inj c;
        c = new(env, frames);
        t = c;
      end
      "reset_multi": begin
        ita_ing_test_reset_multi c;
        c = new(env, frames);
        t = c;
      end
      default: begin
        $display("TEST FAILED: unknown test %s", test_name);
        $fatal(1, "unknown test");
      end
    endcase
    t.run(200000);
    t.require(env.sb.n_frames > 0, "no frame checked");
    if (env.sb.errors == 0) begin
      $display("TEST PASSED: %s, %0d frames checked, %0d core cycles", test_name, env.sb.n_frames,
               cyc);
      $finish;
    end else begin
      $display("TEST FAILED: %s, %0d errors", test_name, env.sb.errors);
      $fatal(1, "test failed");
    end
  end

  // The receive-MAC models are created once the interfaces exist.
  for (genvar p = 0; p < NP; p++) begin : g_bind
    initial begin
      g_port[p].vmac.rst_n  = 1'b0;
      g_port[p].vmac.tvalid = 1'b0;
      g_port[p].vmac.tdata  = '0;
      g_port[p].vmac.tkeep  = '0;
      g_port[p].vmac.tlast  = 1'b0;
      g_port[p].vmac.tuser  = 1'b0;
      wait (env != null);
      env.add_port(g_port[p].vmac);
      repeat (10) @(posedge rx_clk[p]);
      g_port[p].vmac.rst_n <= 1'b1;
    end
  end

  // Core-cycle watchdog.
  always @(posedge core_clk) begin
    if (cyc > longint'(max_cycles)) begin
      $display("TEST FAILED: watchdog, %0d core cycles", cyc);
      $fatal(1, "watchdog");
    end
  end
endmodule : ita_tb_ing
