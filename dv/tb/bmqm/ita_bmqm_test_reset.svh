// ita_bmqm_test_reset: reset of both units in the middle of traffic (frames on the core bus
// and in the buffer, descriptors in flight, dequeues and cell reads outstanding), three
// times at random points; after each, the init sweeps (their latency), every output quiet
// until they finish, every cell and descriptor free (table access), then traffic again,
// checked as in the random test, and the leak check at the end. With +mc_pct, multicast
// kinds are among the frames and the lists are written again after each reset.
class ita_bmqm_test_reset extends ita_bmqm_test_base;
  bit          tr_run         = 0;
  bit          tr_busy        = 0;
  int unsigned n_in_flight    = 0;
  int unsigned n_mc_in_flight = 0;  // multicast frames not yet released at the resets

  function new(ita_bmqm_env env, int unsigned n_frames);
    super.new("reset", env, n_frames);
    err_pct = 5;
  endfunction

  task traffic();
    tr_busy = 1;
    while (tr_run) send(new_frame());
    tr_busy = 0;
  endtask

  task body();
    for (int i = 0; i < 3; i++) begin
      env.sched.deq_pct = $urandom_range(10, 90);
      env.disp.idle_pct = $urandom_range(0, 50);
      tr_run = 1;
      fork
        traffic();
      join_none
      env.wait_cycles($urandom_range(1000, 6000));
      n_in_flight += env.sb.adm_q.size() + env.sb.dq.size();
      foreach (env.sb.mq[q]) n_in_flight += env.sb.mq[q].size();
      n_mc_in_flight += env.sb.mc_live.size();
      $display("RESET %0d at cycle %0d: %0d frames in flight", i, env.vif.cyc, env.sb.adm_q.size());
      tr_run = 0;
      env.reset_dut($urandom_range(2, 20));
      while (tr_busy) @(posedge env.vif.clk);
      env.leak_check($sformatf("after reset %0d", i));
      // The reset cleared the list RAM (init sweep): write the lists again.
      if (mc_pct > 0) program_lists();
    end
    env.disp.idle_pct = 10;
    env.sched.deq_pct = 50;
    send_random(n_frames);
    wait_admitted();
  endtask

  virtual function void check_goals();
    require(env.n_resets == 3 && n_in_flight > 0, "reset in the middle of traffic");
    if (mc_pct > 0) begin
      $display("SUMMARY multicast frames not released at the resets: %0d", n_mc_in_flight);
      require(n_mc_in_flight > 0, "reset with multicast frames and their copies in flight");
    end
  endfunction
endclass : ita_bmqm_test_reset
