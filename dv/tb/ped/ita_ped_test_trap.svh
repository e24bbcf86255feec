// ita_ped_test_trap: most frames to the CPU port: the trap stream in ctrl_clk with the 16-byte
// trap header in front of every frame (fields from the descriptor, as the specification's
// CPU trap header gives them), random back-pressure on the trap stream, multicast copies to
// the CPU port and MAC ports, bad cell counts (abort on the last beat after the header).
class ita_ped_test_trap extends ita_ped_test_base;
  function new(ita_ped_env env, int unsigned n_frames);
    super.new("trap", env, n_frames);
    cpu_pct   = 75;
    bad_pct   = 8;
    mcast_pct = 15;
    long_pct  = 4;  // the trap stream runs at 64 bits per ctrl_clk cycle (12.8 Gb/s)
  endfunction

  task body();
    int unsigned pick[$];
    pick = '{20, 50, 100};
    for (int ph = 0; ph < 3; ph++) begin
      macs(90, 1);
      env.mac[NM].ready_pct = pick[ph];
      send_random(n_frames / 3);
    end
  endtask

  virtual function void check_goals();
    require(env.sb.n_cpu_rx > n_frames / 2, "frames on the trap stream");
    require(env.sb.n_bad_rx > 0 && env.sb.n_mcast_rx > 0, "bad cell counts and copies");
    require(env.n_pause_changes > 0, "pause crossing measured");
  endfunction
endclass : ita_ped_test_trap
