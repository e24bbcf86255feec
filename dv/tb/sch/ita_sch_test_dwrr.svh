// ita_sch_test_dwrr: every queue of every port in the DWRR group with distinct weights, every
// queue backlogged with mixed frame sizes (60 to 1,518 bytes and, up to the configuration's
// largest frame, jumbo frames), quantum_shift 0 to 4 by port (shift 0: quanta below the largest
// frame, several round starts in a row). Over a window of at least +frames frames per port,
// each queue's byte share against its weight share: MEASURE dwrr_max_share_error, target 2 %
// relative (200 basis points).
class ita_sch_test_dwrr extends ita_sch_test_base;
  int weight[TQ];

  function new(ita_sch_env env);
    super.new("dwrr", env);
  endfunction

  task body();
    int     w          [$];
    longint min_frames;
    real    worst;
    env.disp.fast = 1'b1;
    env.disp.ret_delay = 1;
    for (int p = 0; p < NP; p++) begin
      w.delete();
      for (int i = 0; i < QPP; i++) w.push_back(1 + i * (1 + p % 3));
      w.shuffle();
      set_port(p, 1'b0, p % 5, 0, 0, 0);
      for (int i = 0; i < QPP; i++) begin
        weight[p*QPP+i] = w[i];
        set_queue(p * QPP + i, 1'b1, 1'b0, w[i], 0, 0);
      end
    end
    for (int g = 0; g < TQ; g++) begin
      env.fill[g] = 6;
      env.len_kind[g] = 0;
    end
    env.ticks(3000);
    env.clear_window();
    env.meas_on = 1'b1;
    min_frames  = 0;
    // Bound: 30 cycles per frame of each port (a port gets a decision every all_ports
    // cycles at least while backlogged).
    while (min_frames < frames && env.n < longint'(frames) * NP * 30) begin
      env.ticks(1000);
      if (env.n % 50000 < 1000) random_read();
      min_frames = -1;
      for (int p = 0; p < NP; p++) begin
        longint f;
        f = 0;
        for (int i = 0; i < QPP; i++) f += env.win_frames[p*QPP+i];
        if (min_frames < 0 || f < min_frames) min_frames = f;
      end
    end
    env.meas_on = 1'b0;
    require(env.n_starved == 0, $sformatf(
            "every queue backlogged in the window (%0d cycles not)", env.n_starved));
    require(min_frames >= frames, $sformatf(
            "%0d frames per port in the window (%0d)", frames, min_frames));
    env.ticks(10);
    // Every queue stayed backlogged: the generator keeps each at its target.
    worst = 0.0;
    for (int p = 0; p < NP; p++) begin
      longint bsum;
      longint wsum;
      real pworst;
      bsum   = 0;
      wsum   = 0;
      pworst = 0.0;
      for (int i = 0; i < QPP; i++) begin
        bsum += env.win_bytes[p*QPP+i];
        wsum += weight[p*QPP+i];
      end
      for (int i = 0; i < QPP; i++) begin
        real bs;
        real ws;
        real e;
        bs = real'(env.win_bytes[p*QPP+i]) / real'(bsum);
        ws = real'(weight[p*QPP+i]) / real'(wsum);
        e  = (bs > ws ? bs - ws : ws - bs) / ws;
        $write("dwrr: queue %0d: weight %0d, %0d frames, %0d bytes,", p * QPP + i, weight[p*QPP+i],
               env.win_frames[p*QPP+i], env.win_bytes[p*QPP+i]);
        $display(" share %0.5f, weight share %0.5f", bs, ws);
        if (e > pworst) pworst = e;
      end
      $display("dwrr: port %0d quantum_shift %0d: %0d bytes, largest share error %0.1f bp", p,
               p % 5, bsum, pworst * 1.0e4);
      if (pworst > worst) worst = pworst;
    end
    $display("MEASURE dwrr_max_share_error = %0d basis_points", longint'(worst * 1.0e4 + 0.5));
    $display("MEASURE dwrr_frames_per_port = %0d frames", min_frames);
    require(worst <= 0.02, $sformatf(
            "DWRR byte shares within 2 %% of the weight shares (%0.3f %%)", worst * 100.0));
    require(env.model.n_multi_round > 0, "consecutive round starts (quanta below a frame)");
  endtask
endclass : ita_sch_test_dwrr
