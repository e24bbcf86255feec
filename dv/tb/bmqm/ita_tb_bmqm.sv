// ita_tb_bmqm: testbench top of the buffer manager ita_bm, the multicast replicator ita_mcr
// and the queue manager ita_qm, connected as at the top level (BM's enqueue to QM, QM's
// free-descriptor count and occupancy to BM, BM's join to the replicator, its copy requests
// to BM's enqueue stage and BM's results back).
//
// Function: the environment (ita_bmqm_env) plays the parser, resolver, scheduler,
// dispatcher, editor events and table-access master around the three units; the probe
// ita_tb_bmqm_probe checks the bank rule on BM's bank RAM ports. Plusargs:
//   +test=smoke|random|sameq|exhaust|errors|reset|bank|claim|mcast|adm|bound|rate|reserve
//   +seed=N  +frames=N  +max_cycles=N  +mc_pct=N (percent of multicast kinds)
// A run ends with "TEST PASSED", or "TEST FAILED" and a non-zero exit; the cycle watchdog
// and the progress watchdog fail a run that does not end.
module ita_tb_bmqm;
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_tb_bmqm_pkg::*;

  localparam int unsigned TQ = total_queues(CFG);

  logic clk = 1'b0;
  always #5 clk = ~clk;

  ita_tb_bmqm_if vif (.clk(clk));

  longint cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;
  assign vif.cyc = cyc;

  ts_t                             ts;
  logic       [    CFG.CORE_W-1:0] rd_data;
  pd_cnt_t    [            TQ-1:0] q_pkts;
  // QM's occupancy for BM's admission, connected as at the top level
  adm_cells_t [            TQ-1:0] q_cells;
  adm_cells_t [all_ports(CFG)-1:0] port_cells;
  assign ts = ts_t'(cyc);
  assign vif.rd_data = {{(8 * MAX_CORE_B - CFG.CORE_W) {1'b0}}, rd_data};
  always_comb begin
    vif.q_pkts = '0;
    vif.q_pkts[TQ-1:0] = q_pkts;
  end

  ita_bm #(
      .CFG(CFG)
  ) u_bm (
      .i_clk              (clk),
      .i_rst_n            (vif.rst_n),
      .i_vld              (vif.vld),
      .o_rdy              (vif.rdy),
      .i_data             (vif.data[CFG.CORE_W-1:0]),
      .i_ctl              (vif.ctl),
      .i_desc_vld         (vif.desc_vld),
      .i_desc             (vif.desc),
      .o_res_credit       (vif.res_credit),
      .o_enq              (vif.enq),
      .i_pd_free          (vif.pd_free),
      .i_q_cells          (q_cells),
      .i_port_cells       (port_cells),
      .o_buf_used         (vif.buf_used),
      .o_mc_frm           (vif.mc_frm),
      .i_mc_frm_rdy       (vif.mc_frm_rdy),
      .i_mc_copy          (vif.mc_copy),
      .o_mc_copy_rdy      (vif.mc_copy_rdy),
      .o_mc_res           (vif.mc_res),
      .i_rd_req           (vif.rd_req),
      .o_rd_rsp           (vif.rd_rsp),
      .o_rd_data          (rd_data),
      .o_rd_hold          (vif.rd_hold),
      .i_ta_req           (vif.ta_req),
      .o_ta_rsp           (vif.bm_ta_rsp),
      .o_evt_qdrop        (vif.evt_qdrop),
      .o_evt_drop_core    (vif.evt_drop_core),
      .i_evt_drop_ped     (vif.evt_drop_ped),
      .o_evt_drop_ped_busy(vif.drop_ped_busy),
      .o_irq_exhausted    (vif.irq_exhausted),
      .o_irq_no_pd        (vif.irq_no_pd),
      .o_init_done        (vif.bm_init_done)
  );

  // The replicator between BM's join and BM's enqueue stage, as at the top level.
  ita_mcr #(
      .CFG(CFG)
  ) u_mcr (
      .i_clk      (clk),
      .i_rst_n    (vif.rst_n),
      .i_frm      (vif.mc_frm),
      .o_frm_rdy  (vif.mc_frm_rdy),
      .o_copy     (vif.mc_copy),
      .i_copy_rdy (vif.mc_copy_rdy),
      .i_res      (vif.mc_res),
      .i_ta_req   (vif.ta_req),
      .o_ta_rsp   (vif.mcr_ta_rsp),
      .o_evt_copy (vif.evt_mc_copy),
      .o_evt_qdrop(vif.evt_mc_qdrop),
      .o_evt_drop (vif.evt_mc_drop),
      .o_irq_drop (vif.irq_mcr_drop),
      .o_init_done(vif.mcr_init_done)
  );

  ita_qm #(
      .CFG(CFG)
  ) u_qm (
      .i_clk       (clk),
      .i_rst_n     (vif.rst_n),
      .i_ts        (ts),
      .i_enq       (vif.enq),
      .o_pd_free   (vif.pd_free),
      .i_deq       (vif.deq),
      .o_deq_rsp   (vif.deq_rsp),
      .o_q_pkts    (q_pkts),
      .o_q_cells   (q_cells),
      .o_port_cells(port_cells),
      .o_q_cells_wm(),
      .o_deq_hold  (vif.deq_hold),
      .o_evt_enq   (vif.evt_enq),
      .o_evt_deq   (vif.evt_deq),
      .i_ta_req    (vif.ta_req),
      .o_ta_rsp    (vif.qm_ta_rsp),
      .o_init_done (vif.qm_init_done)
  );

  // Bank rule and bank organization, on BM's bank RAM ports (and the writer's request and the
  // free counts).
  ita_tb_bmqm_probe #(
      .CFG    (CFG),
      .TA_WAIT(SPEC_TA_WAIT)
  ) u_probe (
      .i_clk         (clk),
      .i_rst_n       (vif.rst_n),
      .i_bk_ce       (u_bm.bk_ce),
      .i_bk_we       (u_bm.bk_we),
      .i_bk_addr     (u_bm.bk_addr),
      .i_bk_sub      (u_bm.bk_sub),
      .i_rd_req      (vif.rd_req),
      .i_w_req       (u_bm.w_req),
      .i_t_go        (u_bm.t_go),
      .i_t_bank      (u_bm.t_bank),
      .i_fl_count    (u_bm.fl_count),
      .i_ta_req      (vif.ta_req),
      .o_err         (vif.pr_err),
      .o_wr_beside_rd(vif.pr_wr_beside_rd),
      .o_held        (vif.pr_held),
      .o_held_max    (vif.pr_held_max),
      .o_held_win    (vif.pr_held_win),
      .o_queued      (vif.pr_queued),
      .o_pref        (vif.pr_pref),
      .o_short       (vif.pr_short),
      .o_writes      (vif.pr_writes),
      .o_ta_claims   (vif.pr_ta_claims)
  );

  ita_bmqm_env env;

  initial begin
    string             test_name;
    int unsigned       seed;
    int unsigned       frames;
    longint            max_cycles;
    ita_bmqm_test_base t;
    int unsigned       n_err;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("frames=%d", frames)) frames = 200;
    void'($urandom(seed));
    $write("ita_tb_bmqm: test %s, seed %0d, %0d frames, %0d-bit core, ", test_name, seed, frames,
           CFG.CORE_W);
    $display("%0d cells, %0d descriptors, %0d queues", CFG.NCELLS, CFG.NPDS, TQ);
    env = new(vif);
    if ($value$plusargs("max_cycles=%d", max_cycles)) env.max_cycles = max_cycles;
    vif.rst_n = 1'b0;
    env.start();
    repeat (5) @(posedge clk);
    vif.rst_n <= 1'b1;
    env.wait_init();
    case (test_name)
      "smoke": begin
        ita_bmqm_test_smoke c;
        c = new(env, frames);
        t = c;
      end
      "random": begin
        ita_bmqm_test_random c;
        c = new(env, frames);
        t = c;
      end
      "sameq": begin
        ita_bmqm_test_sameq c;
        c = new(env, frames);
        t = c;
      end
      "exhaust": begin
        ita_bmqm_test_exhaust c;
        c = new(env, frames);
        t = c;
      end
      "errors": begin
        ita_bmqm_test_errors c;
        c = new(env, frames);
        t = c;
      end
      "reset": begin
        ita_bmqm_test_reset c;
        c = new(env, frames);
        t = c;
      end
      "bank": begin
        ita_bmqm_test_bank c;
        c = new(env, frames);
        t = c;
      end
      "claim": begin
        ita_bmqm_test_claim c;
        c = new(env, frames);
        t = c;
      end
      "mcast": begin
        ita_bmqm_test_mcast c;
        c = new(env, frames);
        t = c;
      end
      "adm": begin
        ita_bmqm_test_adm c;
        c = new(env, frames);
        t = c;
      end
      "bound": begin
        ita_bmqm_test_bound c;
        c = new(env, frames);
        t = c;
      end
      "rate": begin
        ita_bmqm_test_rate c;
        c = new(env, frames);
        t = c;
      end
      "reserve": begin
        ita_bmqm_test_reserve c;
        c = new(env, frames);
        t = c;
      end
      default: begin
        $display("TEST FAILED: unknown test %s", test_name);
        $fatal(1, "unknown test");
      end
    endcase
    t.run();
    n_err = env.total_errors() + t.errors;
    if (n_err == 0) begin
      $display("TEST PASSED: %s, %0d frames enqueued, %0d read back, %0d cycles", test_name,
               env.sb.n_enq, env.sb.n_read, cyc);
      $finish;
    end else begin
      $write("TEST FAILED: %s, %0d errors (scoreboard %0d, dispatcher %0d, table access %0d, ",
             test_name, n_err, env.sb.errors, env.disp.errors, env.ta.errors);
      $display("resolver %0d, probe %0d, environment %0d, test %0d)", env.res.errors, vif.pr_err,
               env.errors, t.errors);
      $fatal(1, "test failed");
    end
  end

  // The bench plays the editor, which honours BM's read hold (chapters "Buffer manager", Read
  // hold, and "Packet editor and dispatcher", Read hold): no cell read request in the cycle
  // after a cycle with o_rd_hold high.
  a_hold_no_read :
  assert property (@(posedge clk) disable iff (!vif.rst_n) vif.rd_hold |=> !vif.rd_req.vld)
  else $error("cell read request in the cycle after a read hold");
endmodule : ita_tb_bmqm
