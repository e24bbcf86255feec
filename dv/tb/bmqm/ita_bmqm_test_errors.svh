// ita_bmqm_test_errors: frames aborted at their end after their cells were written: error
// marks on the last word (MAC error, truncation) on frames of one cell to the largest, with
// shared words and descriptors before or after the words, and drop descriptors with every
// reason the resolver gives (four each, in turn: rsv_reasons of the base); the editor's drop
// events run through the merge at a high rate. Every drop is checked for its reason and
// counted length; the walker must return every cell.
class ita_bmqm_test_errors extends ita_bmqm_test_base;
  bit ta_busy = 0;
  int unsigned n_reasons[64];  // directed drop descriptors dropped with their own reason
  ita_bmqm_frame dirs[$];  // the directed drop descriptors

  function new(ita_bmqm_env env, int unsigned n_frames);
    super.new("errors", env, n_frames);
    err_pct  = 35;
    drop_pct = 30;
    long_pct = 25;
    foreach (n_reasons[i]) n_reasons[i] = 0;
  endfunction

  task body();
    ita_bmqm_frame f;
    env.ped.pct = 25;
    ta_run = 1;
    fork
      begin
        ta_busy = 1;
        ta_background();
        ta_busy = 0;
      end
    join_none
    // Long frames with an error mark after many cells, back to back with short ones.
    for (int i = 0; i < 60; i++) begin
      f = new_frame($urandom_range(3 * CELL_B, CFG.MAX_FRAME_B), 1);
      set_err(f, i % 2);
      send(f);
      f = new_frame($urandom_range(60, 200));
      send(f);
    end
    // One-cell frames with error marks, packed into shared words.
    env.drv.share_pct = 100;
    env.drv.gap_pct   = 0;
    for (int i = 0; i < 60; i++) begin
      f = new_frame($urandom_range(60, CELL_B), 1);
      if (i % 3 != 2) set_err(f, $urandom_range(0, 1));
      send(f);
    end
    env.drv.share_pct = 60;
    env.drv.gap_pct   = 10;
    // Every resolver drop reason, four times each, in turn.
    begin
      reason_q_t list;
      list = rsv_reasons();
      for (int i = 0; i < 4 * list.size(); i++) begin
        f = new_frame(-1, 1);
        set_drop(f, int'(list[i%list.size()]));
        dirs.push_back(f);
        send(f);
      end
    end
    send_random(n_frames);
    wait_admitted(2_000_000);
    foreach (dirs[i]) begin
      if (dirs[i].t_adm >= 0 && !dirs[i].enqueued && dirs[i].drop == dirs[i].desc.drop_reason)
        n_reasons[int'(dirs[i].drop)]++;
    end
    ta_run = 0;
    while (ta_busy) @(posedge env.vif.clk);
  endtask

  virtual function void check_goals();
    reason_q_t list;
    bit        all;
    list = rsv_reasons();
    all  = 1;
    foreach (list[i]) begin
      if (n_reasons[int'(list[i])] != 4) all = 0;
      $display("SUMMARY drop descriptors with %s: %0d of 4 dropped with it", list[i].name(),
               n_reasons[int'(list[i])]);
    end
    require(env.sb.n_drop[DROP_MAC_ERROR] >= 50 && env.sb.n_drop[DROP_OVERSIZE] >= 50,
            "DROP_MAC_ERROR and DROP_OVERSIZE");
    require(env.sb.n_err_multi >= 60, "error marks after two or more cells were written");
    require(all, $sformatf("every one of the %0d resolver drop reasons, 4 times each", list.size()
            ));
    require(env.sb.n_ped_pass >= 20 && env.ped.n_held > 0,
            "editor drop events passed and held behind BM drops");
    if (mc_pct > 0) begin
      $display("SUMMARY multicast frames with an error mark after two or more cells: %0d",
               env.sb.n_err_mc);
      require(env.sb.n_err_mc > 0 && env.sb.n_mc_join_drop > 0,
              "error marks on the last word of multicast frames after two or more cells");
    end
  endfunction
endclass : ita_bmqm_test_errors
