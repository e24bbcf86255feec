// ita_mac_drv: receive-MAC model of one port. Sends frames as AXI4-Stream beats in its own
// rx_clk domain: byte 0 in tdata[7:0], tkeep contiguous on the last beat, tuser on the last
// beat for a frame with a MAC error; tvalid high from the first to the last beat of a frame,
// except for idle beats inside a frame with mid_gap_pct (AXI4-Stream allows them). Between
// frames gap_min..gap_max idle beats (0: tvalid held high from frame to frame), and with
// duty_pct < 100 at least enough idle beats to keep the port's load at duty_pct.
// Reset under traffic: while pause is set or the port's reset is low, the frame being sent is
// cut (it ends without a last beat) and the driver idles; it resumes with 8 idle beats and
// the next frame. Before each frame it calls owner.before_send() (the test may register the
// frame's expectation there); after the last beat it tells the environment when the frame is
// due on the core bus (ita_ing_env::frame_due, the rate check) and stamps the frame's t_last
// with the core cycle count (t_first at its first beat).
class ita_mac_drv;
  virtual ita_tb_ing_mac_if vif;
  int unsigned port;
  int unsigned gap_min = 0;
  int unsigned gap_max = 0;
  int unsigned mid_gap_pct = 0;  // idle beat before a beat inside a frame, %
  int unsigned duty_pct = 100;  // at most this share of beats busy, per cent
  int unsigned n_sent = 0;
  int unsigned n_cut = 0;  // frames cut by a reset
  int unsigned n_beats = 0;
  bit pause = 0;
  ita_ing_env env;  // for frame_due (null: not told)
  virtual ita_core_bus_if vcore;  // core cycle count, for t_last of a frame sent
  ita_ing_test_base owner;  // for before_send (null: not told)
  int unsigned due_cycles = 0;  // core cycles from a last beat to due

  function new(virtual ita_tb_ing_mac_if vif, int unsigned port);
    this.vif  = vif;
    this.port = port;
  endfunction

  task idle();
    vif.tvalid <= 1'b0;
    vif.tdata  <= 64'($urandom);
    vif.tkeep  <= 8'($urandom);
    vif.tlast  <= 1'($urandom);
    vif.tuser  <= 1'($urandom);
  endtask

  function bit stopped();
    return pause || vif.rst_n !== 1'b1;
  endfunction

  // Send one frame; 0 when a reset cut it.
  task send(ita_frame f, output bit done);
    int unsigned n;
    n = f.data.size();
    done = 1;
    for (int unsigned b = 0; b < n; b += 8) begin
      logic [63:0] d;
      logic [ 7:0] k;
      d = '0;
      k = '0;
      for (int unsigned i = 0; i < 8; i++) begin
        if (b + i < n) begin
          d[8*i+:8] = f.data[b+i];
          k[i] = 1'b1;
        end
      end
      if (b != 0 && mid_gap_pct != 0 && $urandom_range(0, 99) < mid_gap_pct) begin
        idle();
        @(posedge vif.clk);
      end
      if (stopped()) begin
        done = 0;
        break;
      end
      if (b == 0 && vcore != null) f.t_first = longint'(vcore.cyc);
      vif.tvalid <= 1'b1;
      vif.tdata  <= d;
      vif.tkeep  <= k;
      vif.tlast  <= (b + 8 >= n);
      vif.tuser  <= (b + 8 >= n) && f.mac_err;
      @(posedge vif.clk);
      n_beats++;
    end
    if (!done) begin
      idle();
      n_cut++;
      return;
    end
    // the core cycle after the last beat: the frame cannot be on the core bus before it
    if (vcore != null) f.t_last = longint'(vcore.cyc);
    if (env != null) env.frame_due(port, env.vcore.cyc + due_cycles);
    n_sent++;
  endtask

  task run(ita_frame q[$]);
    bit stop_seen;
    stop_seen = 0;
    foreach (q[i]) begin
      int unsigned gap;
      bit done;
      if (stopped() || stop_seen) begin
        // a MAC comes out of a reset idle: 8 idle beats before the next frame (also after a
        // reset that fell into the gap between two frames)
        idle();
        while (stopped()) @(posedge vif.clk);
        repeat (8) @(posedge vif.clk);
        stop_seen = 0;
      end
      if (owner != null) owner.before_send(port, q[i]);
      send(q[i], done);
      gap = $urandom_range(gap_min, gap_max);
      // load limit: after a frame of b beats at least b * (100 - duty) / duty idle beats
      if (duty_pct < 100) begin
        int unsigned b;
        b = (q[i].len() + 7) / 8;
        if (gap < b * (100 - duty_pct) / duty_pct) gap = b * (100 - duty_pct) / duty_pct;
      end
      if (!done) stop_seen = 1;
      if (gap != 0 || !done) begin
        idle();
        repeat ((gap == 0) ? 1 : gap) begin
          @(posedge vif.clk);
          if (stopped()) stop_seen = 1;
        end
      end
    end
    idle();
  endtask
endclass : ita_mac_drv
