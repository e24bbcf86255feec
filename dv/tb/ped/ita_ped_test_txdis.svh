// ita_ped_test_txdis: transmit enables flipping often under traffic: a frame whose walk
// starts while its port is disabled is read (its cells freed) and discarded, counted as
// DROP_TX_DISABLED with its length; one that started completes whatever the enable does
// later. The merge is busy half of the time (events held), MACs back-pressure; one phase with
// a port disabled for long and most frames sent to it.
class ita_ped_test_txdis extends ita_ped_test_base;
  function new(ita_ped_env env, int unsigned n_frames);
    super.new("txdis", env, n_frames);
  endfunction

  task body();
    macs(80, 1);
    env.busy_pct = 50;
    env.en_toggle_pct = 20;
    send_random(n_frames);
    env.en_toggle_pct = 0;
    env.tx_en = '1;
    env.drain();
    // One port disabled for long, most frames to it.
    env.tx_en[NM-1] = 0;
    env.busy_pct = 70;
    for (int i = 0; i < int'(n_frames) / 2; i++)
      send_one(($urandom_range(0, 3) != 0) ? NM - 1 : -1);
    env.drain();
    env.tx_en = '1;
  endtask

  virtual function void check_goals();
    require(env.n_en_flips > 50, "transmit enable flips");
    require(env.sb.n_drop_evt > n_frames / 4 && env.sb.n_drop_held > 0,
            "DROP_TX_DISABLED events, taken and held");
    require(env.sb.n_rx > n_frames / 4, "frames sent beside the discarded ones");
    require(env.n_pause_changes > 0, "pause crossing measured");
  endfunction
endclass : ita_ped_test_txdis
