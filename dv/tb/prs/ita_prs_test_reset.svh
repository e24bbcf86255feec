// ita_prs_test_reset: reset under traffic. Random frames run with back-pressure and result
// holds; at a random cycle the parser is reset for a few cycles with words and results in
// flight; what was in flight is forgotten (the buffer manager is reset with it) and traffic
// restarts. After the last reset a full batch must pass.
class ita_prs_test_reset extends ita_prs_test_base;
  function new(ita_prs_env env, int unsigned n_frames, int unsigned nports);
    super.new("reset", env, n_frames, nports);
  endfunction

  virtual task body();
    int unsigned n_resets = 0;
    int unsigned n_inflight = 0;
    env.drv.place = ita_core_bus_drv::PLACE_RANDOM;
    env.rdy_pct = 70;
    env.stall_max = 4;
    env.credit_dmin = 1;
    env.credit_dmax = 30;
    env.hold_pct = 3;
    env.hold_max = 3;
    for (int unsigned round = 0; round < 6; round++) begin
      ita_frame q[$];
      for (int unsigned i = 0; i < n_frames / 8; i++) q.push_back(random_frame(0, 5));
      // the inner process waits only for its own two children
      fork
        begin
          fork
            env.drv.run(q);
            begin
              repeat ($urandom_range(50, 600)) @(posedge env.vin.clk);
              env.drv.abort = 1;
            end
          join_any
          env.drv.abort = 1;
          wait fork;
        end
      join
      if (!env.sb.drained()) n_inflight++;
      env.reset($urandom_range(1, 8));
      n_resets++;
    end
    begin
      ita_frame q[$];
      for (int unsigned i = 0; i < n_frames / 4; i++) q.push_back(random_frame(0, 5));
      env.drv.run(q);
    end
    $display("reset: %0d resets, %0d of them with words or results in flight", n_resets,
             n_inflight);
    require(n_inflight >= 3, "too few resets hit traffic in flight");
  endtask
endclass : ita_prs_test_reset
