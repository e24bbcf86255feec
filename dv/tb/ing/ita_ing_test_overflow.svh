// ita_ing_test_overflow: port 0 sends equal frames back to back while the core bus is held
// not ready, so its packet FIFO fills and every later frame overflows. After the release the
// frames that came out must be the first ones sent (byte-exact, in order), at most what the
// FIFO can hold and at least as many as its rows hold (at least two largest frames, as the
// specification sizes it, checked by cfg_check); every other frame must
// be exactly one overflow drop event with its byte count. Other ports send a few frames at
// the same time, none of which may be lost.
class ita_ing_test_overflow extends ita_ing_test_base;
  int unsigned len;
  int unsigned rows;
  int unsigned cap;
  int unsigned n;

  function new(ita_ing_env env, int unsigned n_frames);
    super.new("overflow", env, n_frames);
    lost_is_overflow = 1;
  endfunction

  virtual task body();
    ita_frame q[MAX_PORTS][$];
    len = 1000;
    rows = (len + env.nbytes - 1) / env.nbytes;
    // what the FIFO holds, plus a few rows of the read side's pipeline
    cap = (env.rows_per_port + 8) / rows;
    n = 2 * cap + 4;
    for (int unsigned i = 0; i < n; i++) begin
      ita_frame f;
      f = raw_frame(len, "p0");
      q[0].push_back(f);
      expect_mac(0, f, 1);
    end
    for (int unsigned i = 0; i < 3; i++) begin
      ita_frame f;
      f = raw_frame(rand_len(600), "p1");
      q[1].push_back(f);
      expect_mac(1, f, 0);
    end
    env.hold_rdy_low = 1;
    send_all(q);
    repeat (500) @(posedge env.vcore.clk);
    env.hold_rdy_low = 0;
    env.rdy_pct = 100;
    env.drain(20000);
  endtask

  virtual function void post_check();
    int unsigned out0;
    out0 = env.sb.exp_rx[0];
    $display("overflow: %0d frames of %0d bytes sent to a FIFO of %0d rows, %0d came out", n, len,
             env.rows_per_port, out0);
    require(env.sb.skipped_src[0] == 0, "a frame came out after a lost one");
    require(out0 + env.sb.lost_src[0] == n, "frames of port 0 neither out nor lost");
    require(out0 <= cap, $sformatf("%0d frames came out, the FIFO holds at most %0d", out0, cap));
    require(out0 >= env.rows_per_port / rows, "fewer frames kept than the FIFO's rows hold");
  endfunction
endclass : ita_ing_test_overflow
