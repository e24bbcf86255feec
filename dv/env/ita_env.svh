// ita_env: the top-level verification environment: one MAC driver and one egress monitor per
// port, the CPU agent, the AXI4-Lite master with its register layer, the core-bus monitor,
// the reference model, the scoreboard and the coverage.
//
// send() predicts a frame with the model, hands the prediction to the scoreboard and queues
// the frame at its port's driver (or the CPU agent). start() runs every agent and forwards
// the monitors' frames to the scoreboard and the coverage.
class ita_env;
  ita_mdl_cfg            cfg;
  ita_mdl_switch         mdl;
  ita_mac_driver         drv                                            [];
  ita_mac_monitor        mon                                            [];
  ita_cpu_agent          cpu;
  ita_axil_master        axil;
  ita_reg_layer          regs;
  ita_core_monitor       core_mon;
  ita_scoreboard         sb;
  ita_coverage           cov;
  virtual ita_clk_rst_if crif;
  int unsigned           next_id;
  longint unsigned       last_egress_cycle;
  bit                    show_pred;  // +verbose: print every prediction

  function new(ita_cfg_pkg::cfg_t c);
    mdl  = new(c);
    cfg  = mdl.cfg;
    crif = ita_tb_vifs::crif;
    drv  = new[cfg.nports];
    mon  = new[cfg.nports];
    for (int unsigned p = 0; p < cfg.nports; p++) begin
      drv[p] = new(p, ita_tb_vifs::rx[p], crif);
      mon[p] = new(p, ita_tb_vifs::tx[p], crif);
    end
    cpu               = new(cfg.cpu_port, ita_tb_vifs::inj, ita_tb_vifs::trap, crif);
    axil              = new(ita_tb_vifs::axil);
    regs              = new(axil, cfg);
    core_mon          = new(ita_tb_vifs::probe, crif, cfg.core_bytes);
    sb                = new(mdl);
    cov               = new();
    sb.cov            = cov;
    next_id           = 1;
    last_egress_cycle = 0;
    show_pred         = $test$plusargs("verbose");
  endfunction

  task start();
    axil.reset_signals();
    for (int unsigned p = 0; p < cfg.nports; p++) begin
      automatic int unsigned pp = p;
      fork
        drv[pp].run();
        mon[pp].run();
        forward(mon[pp].out);
      join_none
    end
    fork
      cpu.run();
      forward(cpu.out);
      core_mon.run();
      stack_cov();
    join_none
  endtask

  local task forward(mailbox#(ita_frame) m);
    forever begin
      ita_frame f;
      m.get(f);
      last_egress_cycle = crif.core_cycle;
      sb.egress(f);
    end
  endtask

  // Header stack x start lane, for frames the scoreboard knows (by tag).
  local task stack_cov();
    forever begin
      ita_frame f;
      core_mon.out.get(f);
      if (sb.by_tag.exists(f.tag()))
        cov.sample_stack(sb.by_tag[f.tag()].frm.stack_code, f.stack_code);
    end
  endtask

  function int unsigned new_id();
    return next_id++;
  endfunction

  // Predicts a frame and queues it for sending; returns the prediction.
  function ita_mdl_expect send(ita_frame f);
    ita_mdl_expect x;
    x = mdl.predict(f);
    if (show_pred) $display("env: predict %s", x.brief());
    sb.add(x);
    if (f.src_port == cfg.cpu_port) void'(cpu.mbx.try_put(f));
    else void'(drv[f.src_port].mbx.try_put(f));
    return x;
  endfunction

  function bit drivers_idle();
    for (int unsigned p = 0; p < cfg.nports; p++) if (!drv[p].idle()) return 1'b0;
    return !cpu.busy && cpu.mbx.num() == 0;
  endfunction

  // Waits until every driver is idle and then until every predicted frame has left or no
  // frame has left for quiet_cycles core cycles; limit bounds the whole wait.
  task drain(longint unsigned quiet_cycles, longint unsigned limit, output bit ok);
    longint unsigned t0;
    t0 = crif.core_cycle;
    ok = 1'b1;
    while (!drivers_idle()) begin
      @(posedge crif.core_clk);
      if (crif.core_cycle - t0 > limit) begin
        ok = 1'b0;
        return;
      end
    end
    last_egress_cycle = crif.core_cycle;
    while (sb.pending() > 0 && crif.core_cycle - last_egress_cycle < quiet_cycles) begin
      @(posedge crif.core_clk);
      if (crif.core_cycle - t0 > limit) begin
        ok = 1'b0;
        return;
      end
    end
    // Let frames in the egress FIFOs and the trap stream finish.
    repeat (200) @(posedge crif.core_clk);
  endtask

  // Reads every counter of the switch into a counter record indexed as the model's.
  task read_counters(ita_mdl_counters dut);
    longint unsigned pk;
    longint unsigned by;
    dut.clear();
    for (int unsigned p = 0; p <= cfg.nports; p++) begin
      regs.read_cnt(ita_pkg::TBL_OBS_PORT_CNT, regs.port_cnt_index(ita_pkg::PCNT_RX, p), pk, by);
      dut.rx[p] = '{pk, by};
      regs.read_cnt(ita_pkg::TBL_OBS_PORT_CNT, regs.port_cnt_index(ita_pkg::PCNT_TX, p), pk, by);
      dut.tx[p] = '{pk, by};
    end
    for (int unsigned q = 0; q < cfg.total_queues(); q++) begin
      regs.read_cnt(ita_pkg::TBL_OBS_Q_CNT, regs.q_cnt_index(ita_pkg::QCNT_ENQ, q), pk, by);
      dut.enq[q] = '{pk, by};
      regs.read_cnt(ita_pkg::TBL_OBS_Q_CNT, regs.q_cnt_index(ita_pkg::QCNT_DEQ, q), pk, by);
      dut.deq[q] = '{pk, by};
      regs.read_cnt(ita_pkg::TBL_OBS_Q_CNT, regs.q_cnt_index(ita_pkg::QCNT_DROP, q), pk, by);
      dut.qdrop[q] = '{pk, by};
    end
    for (int unsigned r = 0; r < ita_pkg::NUM_DROP_REASONS; r++) begin
      regs.read_cnt(ita_pkg::TBL_OBS_DROP_CNT, r, pk, by);
      dut.drop[r] = '{pk, by};
    end
  endtask

  function int unsigned agent_errors();
    int unsigned n;
    n = cpu.errors + axil.errors + regs.errors;
    foreach (mon[p]) n += mon[p].errors;
    return n;
  endfunction
endclass : ita_env
