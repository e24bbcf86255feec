// ita_ing_test_mixed: mixed sizes on every port (60 bytes to the port maximum, some jumbo
// where the configuration allows), short random gaps and idle beats inside frames (on Lab-min
// at half load: its core bus carries less than its ports), 5% runts,
// 5% oversize on ports whose maximum length is programmed lower (1,000 and 300 bytes), 5% MAC
// errors (tuser on the last beat), random core-bus back-pressure; then a phase with receive
// disabled on one port, then enabled again. Every frame and every drop event (count and
// bytes per reason) is checked against the rules of the test base.
class ita_ing_test_mixed extends ita_ing_test_base;
  function new(ita_ing_env env, int unsigned n_frames);
    super.new("mixed", env, n_frames);
  endfunction

  task phase(int unsigned n, int unsigned gap_max);
    ita_frame q[MAX_PORTS][$];
    for (int unsigned p = 0; p < env.nports; p++) begin
      env.mac[p].gap_min = 0;
      env.mac[p].gap_max = gap_max;
      env.mac[p].mid_gap_pct = 2;
      // Lab-min's core bus carries 80 Gb/s, less than its four ports at line rate: half load
      env.mac[p].duty_pct = env.is_edge ? 100 : 50;
      for (int unsigned i = 0; i < n; i++) begin
        ita_frame    f;
        int unsigned r;
        int unsigned len;
        r = $urandom_range(0, 99);
        if (r < 5) len = $urandom_range(1, 59);  // runt
        else if (r < 10 && max_len[p] < 1518) len = $urandom_range(max_len[p] + 1, 1518);
        else len = rand_len(max_len[p]);
        f = raw_frame(len, $sformatf("p%0d", p));
        f.mac_err = (r >= 10 && r < 15);  // MAC error, never on a runt or an oversize frame
        q[p].push_back(f);
        expect_mac(p, f);
      end
    end
    send_all(q);
  endtask

  virtual task body();
    // ports 1 and 2 get a lower maximum length
    max_len[1] = 1000;
    max_len[2] = 300;
    env.vcfg.max_len[1] <= 1000;
    env.vcfg.max_len[2] <= 300;
    repeat (200) @(posedge env.vcfg.clk);
    env.rdy_pct   = 90;
    env.stall_max = 6;
    phase(n_frames, env.is_edge ? 6 : 40);
    // receive disabled on the last port; the change applies from the next frame
    repeat (300) @(posedge env.vcfg.clk);
    rx_en[env.nports-1] = 0;
    env.vcfg.rx_enable[env.nports-1] <= 1'b0;
    repeat (300) @(posedge env.vcfg.clk);
    phase(n_frames / 10, env.is_edge ? 6 : 40);
    repeat (300) @(posedge env.vcfg.clk);
    rx_en[env.nports-1] = 1;
    env.vcfg.rx_enable[env.nports-1] <= 1'b1;
    repeat (300) @(posedge env.vcfg.clk);
    phase(n_frames / 10, env.is_edge ? 6 : 40);
  endtask
endclass : ita_ing_test_mixed
