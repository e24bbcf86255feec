// ita_ing_test_tbl: table TBL_ING_PORT through the aggregator's table-access port, idle and
// under traffic (aggregator chapter, "Table TBL_ING_PORT"; the register map's table-access
// window; the interfaces chapter's table-access bus). Every access is checked by the agent
// (ita_ing_ta: the answer one cycle later with the request's tag, err for a write or an index
// above the CPU port, no answer for another table, a zero response bus otherwise, reserved
// bits zero). On top of that, from the bench's own counts:
// * idle: every source reads rows 0, frames 0, rx_enable 1, evt_lost 0; a read with the
//   read-and-clear flag answers the same (the table ignores it); writes of every index, and
//   reads and writes of indices above the CPU port up to the largest index, answer err; ids of
//   other tables are not answered;
// * rx_enable: the port's receive enable as driven (ports disabled at random), 1 for the CPU
//   port;
// * core bus held not ready while every source sends complete frames: at every read, frames
//   and rows at most what the source has committed less what has gone out; once settled, the
//   same value on a second read, frames at most the frames sent, rows at least the rows of
//   the source's frames not yet scheduled (its last `frames` frames) and at most all its rows,
//   and over all sources the frames scheduled (sent less waiting) between 6 and 11: the frame
//   queue's 4 entries and the row reader's current and next frame at least, plus the frames
//   whose rows sit in the row register (2 rows), the accumulator and the output slice (2
//   words) at most, one frame end per row or word (chapter, "Core side" and "Structure");
// * release: frames and rows never rise at a source while nothing new arrives, and end at 0;
// * mixed traffic on every port and the inject port with reads, writes and out-of-range
//   indices in between: the upper bounds above at every read, 0 after the drain;
// * a storm of one-beat runts on three ports at once (tvalid held high): every runt is
//   counted, whatever the drop rate (chapter "Ingress aggregator", "Drop events": per-source
//   counting slots sent as bulk events); the drop events received add up to the runts sent,
//   8 bytes each; evt_lost stays 0 on every source; a reset of a storming port (held the
//   minimum reset length) leaves its flag 0, after which the port's frames come out again.
class ita_ing_test_tbl extends ita_ing_test_base;
  localparam int unsigned STORM_PORTS = 3;
  ita_frame sent_f[MAX_PORTS+1][$];  // frames of each source as sent (t_last: committed)
  int unsigned n_reads = 0;
  int unsigned n_bounds = 0;  // reads checked against the bounds under traffic
  int unsigned last_frames[MAX_PORTS+1];
  int unsigned last_rows[MAX_PORTS+1];
  bit monotone = 0;  // nothing arrives: frames and rows must not rise
  bit stop_reader = 0;

  function new(ita_ing_env env, int unsigned n_frames);
    super.new("tbl", env, n_frames);
  endfunction

  virtual function void before_send(int unsigned p, ita_frame f);
    expect_mac(p, f);
    sent_f[p].push_back(f);
  endfunction

  function int unsigned rows_of(ita_frame f);
    return (f.len() + env.nbytes - 1) / env.nbytes;
  endfunction

  // Upper bounds of a read of source s answered at core cycle c (checked after the words of
  // cycle c are counted): what the source has committed (last beat before c) less what has
  // gone out (frames started, rows of frames ended).
  function void check_bounds(int unsigned s, ta_rsp_t r, longint c);
    int unsigned committed = 0;
    int unsigned crows = 0;
    int unsigned fr;
    int unsigned rw;
    fr = ita_ing_ta::f_frames(r);
    rw = ita_ing_ta::f_rows(r);
    foreach (sent_f[s][i]) begin
      if (sent_f[s][i].t_last != 0 && longint'(sent_f[s][i].t_last) <= c) begin
        committed++;
        crows += rows_of(sent_f[s][i]);
      end
    end
    n_bounds++;
    if (fr + env.out_count[s] > committed)
      env.sb.error($sformatf(
                   "tbl: source %0d: %0d frames waiting, but %0d committed and %0d started",
                   s,
                   fr,
                   committed,
                   env.out_count[s]
                   ));
    if (rw + env.end_rows[s] > crows)
      env.sb.error($sformatf(
                   "tbl: source %0d: %0d rows, but %0d rows committed and %0d read out",
                   s,
                   rw,
                   crows,
                   env.end_rows[s]
                   ));
    if (monotone && (fr > last_frames[s] || rw > last_rows[s]))
      env.sb.error($sformatf(
                   "tbl: source %0d: frames %0d -> %0d, rows %0d -> %0d while nothing arrived",
                   s,
                   last_frames[s],
                   fr,
                   last_rows[s],
                   rw
                   ));
    last_frames[s] = fr;
    last_rows[s]   = rw;
  endfunction

  // The fields every read of source s must show besides the counters.
  function void check_flags(int unsigned s, ta_rsp_t r, bit lost);
    bit en;
    en = (s == env.nports) ? 1'b1 : env.vcfg.rx_enable[s];
    if (r.err !== 1'b0) env.sb.error($sformatf("tbl: read of source %0d answered err", s));
    if (ita_ing_ta::f_rx_enable(r) !== en)
      env.sb.error($sformatf(
                   "tbl: source %0d: rx_enable %b, driven %b", s, ita_ing_ta::f_rx_enable(r), en));
    if (ita_ing_ta::f_evt_lost(r) !== lost)
      env.sb.error($sformatf(
                   "tbl: source %0d: evt_lost %b, expected %b", s, ita_ing_ta::f_evt_lost(r), lost
                   ));
  endfunction

  // Reads, writes and out-of-range accesses at random intervals until stop_reader; every
  // read of a source in range is checked against the bounds and the flags.
  task reader(bit lost[MAX_PORTS+1]);
    while (!stop_reader) begin
      int unsigned r;
      int unsigned s;
      ta_rsp_t rsp;
      bit ok;
      repeat ($urandom_range(1, 10)) @(posedge env.vcore.clk);
      r = $urandom_range(0, 99);
      s = $urandom_range(0, env.nports);
      if (r < 80) begin
        env.ta.read(s, rsp, 1'($urandom));
        #1;
        n_reads++;
        check_flags(s, rsp, lost[s]);
        check_bounds(s, rsp, env.vcore.cyc);
      end else if (r < 90) begin
        env.ta.access(1, 0, TBL_ING_PORT, s, {$urandom, $urandom, $urandom, $urandom}, rsp, ok);
        if (!ok) env.sb.error("tbl: write not answered");
      end else if (r < 97) begin
        env.ta.access(1'($urandom), 0, TBL_ING_PORT, $urandom_range(env.nports + 1, 1048575), '0,
                      rsp, ok);
        if (!ok) env.sb.error("tbl: access above the CPU port not answered");
      end else begin
        env.ta.access(0, 0, TBL_EM_BUCKET0, s, '0, rsp, ok);
        if (ok) env.sb.error("tbl: another table's access answered");
      end
    end
  endtask

  // Read every source; idle: all counters zero.
  task read_all(ref ta_rsp_t rsp[MAX_PORTS+1], input bit lost[MAX_PORTS+1], input bit clr = 0);
    for (int unsigned s = 0; s <= env.nports; s++) begin
      env.ta.read(s, rsp[s], clr);
      n_reads++;
      check_flags(s, rsp[s], lost[s]);
    end
  endtask

  task check_empty(string when, bit lost[MAX_PORTS+1]);
    ta_rsp_t rsp[MAX_PORTS+1];
    read_all(rsp, lost, 1'($urandom));
    for (int unsigned s = 0; s <= env.nports; s++) begin
      if (ita_ing_ta::f_rows(rsp[s]) != 0 || ita_ing_ta::f_frames(rsp[s]) != 0)
        env.sb.error($sformatf(
                     "tbl: %s: source %0d shows %0d rows, %0d frames",
                     when,
                     s,
                     ita_ing_ta::f_rows(
                         rsp[s]
                     ),
                     ita_ing_ta::f_frames(
                         rsp[s]
                     )
                     ));
    end
  endtask

  task idle_checks(bit lost[MAX_PORTS+1]);
    ta_rsp_t rsp;
    bit ok;
    table_id_e others[$];
    check_empty("idle", lost);
    for (int unsigned s = 0; s <= env.nports; s++) begin
      env.ta.access(1, 1'($urandom), TBL_ING_PORT, s, {$urandom, $urandom, $urandom, $urandom}, rsp,
                    ok);
      if (!ok) env.sb.error($sformatf("tbl: write of index %0d not answered", s));
    end
    others = {
      TBL_NONE,
      TBL_EM_BUCKET0,
      TBL_RSV_PORT,
      TBL_BM_STATUS,
      TBL_QM_QUEUE,
      TBL_OBS_PORT_CNT,
      TBL_OBS_DROP_CNT
    };
    for (int unsigned i = 0; i < 12; i++) begin
      int unsigned idx;
      case (i % 4)
        0: idx = env.nports + 1;
        1: idx = $urandom_range(env.nports + 1, 1048575);
        2: idx = 1048575;
        default: idx = 256 + $urandom_range(0, env.nports);  // a source index with a high bit
      endcase
      env.ta.access(i % 2, 0, TBL_ING_PORT, idx, '0, rsp, ok);
      if (!ok) env.sb.error($sformatf("tbl: access of index %0d not answered", idx));
    end
    foreach (others[i]) begin
      env.ta.access(1'($urandom), 0, others[i], $urandom_range(0, env.nports), '0, rsp, ok);
      if (ok) env.sb.error($sformatf("tbl: an access of table %s was answered", others[i].name()));
    end
  endtask

  task rx_enable_checks(bit lost[MAX_PORTS+1]);
    ta_rsp_t rsp[MAX_PORTS+1];
    for (int unsigned k = 0; k < 4; k++) begin
      for (int unsigned p = 0; p < env.nports; p++) begin
        rx_en[p] = 1'($urandom);
        env.vcfg.rx_enable[p] <= rx_en[p];
      end
      repeat (3) @(posedge env.vcore.clk);
      read_all(rsp, lost);
    end
    for (int unsigned p = 0; p < env.nports; p++) begin
      rx_en[p] = 1;
      env.vcfg.rx_enable[p] <= 1'b1;
    end
    repeat (300) @(posedge env.vcore.clk);
    read_all(rsp, lost);
  endtask

  // Every source sends k frames of 60-300 bytes with the core bus held not ready.
  task held_checks(bit lost[MAX_PORTS+1]);
    ita_frame q[MAX_PORTS][$];
    ita_frame inj[$];
    ta_rsp_t r1[MAX_PORTS+1];
    ta_rsp_t r2[MAX_PORTS+1];
    int unsigned k;
    int unsigned picked = 0;
    k = (env.rows_per_port / 4) / ((300 + env.nbytes - 1) / env.nbytes);
    if (k > 12) k = 12;
    for (int unsigned p = 0; p < env.nports; p++) begin
      env.mac[p].owner   = this;
      env.mac[p].gap_min = 0;
      env.mac[p].gap_max = 4;
      for (int unsigned i = 0; i < k; i++)
      q[p].push_back(raw_frame($urandom_range(60, 300), $sformatf("p%0d", p)));
    end
    for (int unsigned i = 0; i < k; i++) inj.push_back(raw_frame($urandom_range(60, 300), "inj"));
    env.hold_rdy_low = 1;
    stop_reader = 0;
    fork
      reader(lost);
      begin
        fork
          send_all(q);
          send_injects(inj);
        join
        stop_reader = 1;
      end
    join
    repeat (400) @(posedge env.vcore.clk);
    read_all(r1, lost);
    repeat (100) @(posedge env.vcore.clk);
    read_all(r2, lost);
    for (int unsigned s = 0; s <= env.nports; s++) begin
      int unsigned fr;
      int unsigned rw;
      int unsigned rtot = 0;
      int unsigned rlast = 0;
      fr = ita_ing_ta::f_frames(r1[s]);
      rw = ita_ing_ta::f_rows(r1[s]);
      if (r1[s].rdata !== r2[s].rdata)
        env.sb.error($sformatf(
                     "tbl: held bus: source %0d changed from %h to %h", s, r1[s].rdata, r2[s].rdata
                     ));
      foreach (sent_f[s][i]) begin
        rtot += rows_of(sent_f[s][i]);
        if (i >= sent_f[s].size() - fr) rlast += rows_of(sent_f[s][i]);
      end
      $display("tbl: held bus: source %0d: %0d of %0d frames waiting, %0d of %0d rows", s, fr,
               sent_f[s].size(), rw, rtot);
      if (fr > sent_f[s].size())
        env.sb.error(
            $sformatf(
            "tbl: held bus: source %0d: %0d frames waiting of %0d sent", s, fr, sent_f[s].size()));
      else picked += sent_f[s].size() - fr;
      if (rw > rtot || rw < rlast)
        env.sb.error($sformatf(
                     "tbl: held bus: source %0d: %0d rows, its frames %0d, the waiting ones %0d",
                     s,
                     rw,
                     rtot,
                     rlast
                     ));
    end
    $display("tbl: held bus: %0d frames scheduled over all sources", picked);
    require(picked >= 6 && picked <= 11, $sformatf(
            "held bus: %0d frames scheduled, the chapter's structure holds 6 to 11", picked));
    // release: nothing arrives, frames and rows only fall
    foreach (last_frames[s]) begin
      last_frames[s] = ita_ing_ta::f_frames(r2[s]);
      last_rows[s]   = ita_ing_ta::f_rows(r2[s]);
    end
    monotone = 1;
    stop_reader = 0;
    env.rdy_pct = 70;
    env.stall_max = 4;
    env.hold_rdy_low = 0;
    fork
      reader(lost);
      begin
        env.drain(50000);
        stop_reader = 1;
      end
    join
    monotone = 0;
    check_empty("after the held bus drained", lost);
  endtask

  task send_injects(ita_frame fs[$]);
    foreach (fs[i]) begin
      ita_frame e;
      byte unsigned h[16];
      e = new();
      e.stack_name = fs[i].stack_name;
      e.data = fs[i].data;
      e.meta.src_port = port_t'(env.nports);
      e.meta.len = len_t'(fs[i].len());
      e.meta.inj_mode = INJ_DIRECTED;
      e.meta.inj_port = port_t'(i % (env.nports + 1));
      e.meta.inj_queue = queue_t'(i % env.nqueues);
      env.sb.expect_frame(env.nports, e, 0, fs[i]);
      sent_f[env.nports].push_back(fs[i]);
      ita_inj_drv::header(h, INJ_DIRECTED, 0, i % (env.nports + 1), i % env.nqueues, 0);
      env.inj.send(h, fs[i]);
    end
  endtask

  task traffic_checks(bit lost[MAX_PORTS+1]);
    ita_frame q[MAX_PORTS][$];
    ita_frame inj[$];
    for (int unsigned p = 0; p < env.nports; p++) begin
      env.mac[p].gap_max  = 6;
      env.mac[p].duty_pct = env.is_edge ? 100 : 50;
      for (int unsigned i = 0; i < n_frames; i++)
      q[p].push_back(raw_frame(rand_len(1518), $sformatf("p%0d", p)));
    end
    for (int unsigned i = 0; i < n_frames / 4; i++) inj.push_back(raw_frame(rand_len(1518), "inj"));
    env.rdy_pct = 90;
    env.stall_max = 6;
    env.inj.valid_pct = 80;
    stop_reader = 0;
    fork
      reader(lost);
      begin
        fork
          send_all(q);
          send_injects(inj);
        join
        env.drain(100000);
        stop_reader = 1;
      end
    join
    check_empty("after the traffic drained", lost);
  endtask

  // Runts of 8 bytes in one beat each, tvalid held high, on the first three ports at once.
  task storm_checks(ref bit lost[MAX_PORTS+1]);
    ita_frame q[MAX_PORTS][$];
    int unsigned n_runts = 0;
    int unsigned ev0;
    longint evb0;
    int unsigned got;
    longint t0;
    longint t1;
    ta_rsp_t rsp[MAX_PORTS+1];
    ev0  = env.sb.got_drop[DROP_RUNT];
    evb0 = env.sb.got_drop_bytes[DROP_RUNT];
    for (int unsigned p = 0; p < STORM_PORTS; p++) begin
      env.mac[p].owner = null;
      env.mac[p].gap_min = 0;
      env.mac[p].gap_max = 0;
      env.mac[p].duty_pct = 100;
      env.mac[p].mid_gap_pct = 0;
      for (int unsigned i = 0; i < 1500; i++) begin
        q[p].push_back(raw_frame(8, $sformatf("runt%0d", p)));
        n_runts++;
      end
    end
    t0 = env.vcore.cyc;
    send_all(q);
    t1 = env.vcore.cyc;
    repeat (400) @(posedge env.vcore.clk);
    got = env.sb.got_drop[DROP_RUNT] - ev0;
    $display("tbl: storm: %0d runts on %0d ports in %0d core cycles, %0d runts counted", n_runts,
             STORM_PORTS, t1 - t0, got);
    require(got == n_runts, $sformatf("storm: %0d of %0d runts counted", got, n_runts));
    require(env.sb.got_drop_bytes[DROP_RUNT] - evb0 == 8 * longint'(n_runts),
            "storm: runt drop bytes not 8 per runt");
    env.sb.exp_drop[DROP_RUNT] += got;
    env.sb.exp_drop_bytes[DROP_RUNT] += 8 * longint'(got);
    // no source reports a lost event
    read_all(rsp, lost);
    read_all(rsp, lost, 1);
    read_all(rsp, lost);
    // a reset of a storming port leaves its flag clear and the port delivers again
    env.dom_edge(0);
    env.dom_drive(0, 1'b0);
    repeat (env.min_rst_cycles(0) + $urandom_range(0, 4)) env.dom_edge(0);
    env.dom_drive(0, 1'b1);
    repeat (50) @(posedge env.vcore.clk);
    read_all(rsp, lost);
    begin
      ita_frame r[MAX_PORTS][$];
      env.mac[0].owner   = this;
      env.mac[0].gap_max = 3;
      for (int unsigned i = 0; i < 10; i++) r[0].push_back(raw_frame(rand_len(600), "p0"));
      send_all(r);
      env.drain(20000);
    end
    check_empty("after the storm", lost);
  endtask

  virtual task body();
    bit lost[MAX_PORTS+1];
    foreach (lost[s]) lost[s] = 0;
    foreach (last_frames[s]) begin
      last_frames[s] = 0;
      last_rows[s]   = 0;
    end
    idle_checks(lost);
    rx_enable_checks(lost);
    held_checks(lost);
    traffic_checks(lost);
    storm_checks(lost);
    $display("tbl: %0d reads (%0d checked against the bounds), %0d requests, %0d answers, %s %0d",
             n_reads, n_bounds, env.ta.n_req, env.ta.n_rsp, "error answers", env.ta.n_err_rsp);
    require(env.ta.n_err_rsp > 0 && env.ta.n_other > 0, "no error answer or no foreign access");
  endtask
endclass : ita_ing_test_tbl
