// ita_obs_test_wm: the occupancy watermarks of the chapter "Observability unit" (TBL_OBS_WM,
// Latency histograms and watermarks). Every cycle the test drives an occupancy on i_q_cells
// for every global queue and on i_buf_used, each entry following its own trace (held, random
// walk, any value every cycle, one-cycle spikes over a low level, ramps, zero; up to the
// configuration's buffer cells, the largest occupancy there is), and reads (or reads and
// clears) the entries of TBL_OBS_WM, one request at a time, some right after a spike of
// their entry, some twice in a row. The model, per entry: the highest occupancy driven from
// the cycle before the last clear (or since reset) up to the cycle before the request; cur =
// the occupancy of the cycle before the request; a clear restarts the maximum at that
// occupancy. Answers in cycle 2, bits 127:32 zero; writes, queue ids at or above total
// queues, the buffer entry with a queue id, and bits above the layout answered with err in
// cycle 1. The gate on i_init_done: occupancies driven while it is low never reach a
// maximum. A reset clears every maximum.
//   +cycles=N
class ita_obs_test_wm extends ita_obs_test_bank_base;
  int unsigned cycles = 20000;
  int unsigned ne;  // entries: nq queues, then the buffer
  int unsigned top_cells;  // cells of the configuration's buffer

  int unsigned in_now[];  // occupancy driven in this cycle
  int unsigned in_prev[];  // ... in the previous cycle
  int unsigned run_max[];  // model maximum, including in_prev
  int mode[];
  int unsigned lvl[];  // trace state
  int unsigned top[];
  bit up[];
  bit fold_on = 1'b1;  // the maxima take the occupancies (i_init_done high)

  // The request in flight
  bit pend = 1'b0;
  longint pend_c0 = -10;
  int unsigned pend_lat;
  bit pend_err;
  int unsigned pend_max;
  int unsigned pend_cur;
  int pend_e;
  logic [15:0] pend_tag;
  // Directed: a spike on an entry in this cycle, its read in the next
  int spike_e = -1;
  int req_e = -1;
  longint spike_at = -10;

  int unsigned n_rd = 0;
  int unsigned n_clr_rd = 0;
  int unsigned n_err_rd = 0;
  int unsigned n_spike_rd = 0;
  int unsigned n_max_hit = 0;  // reads whose maximum came from a cycle other than cur's

  function new(virtual ita_tb_obs_if vif, int unsigned nports_all, int unsigned nq);
    super.new(vif, nports_all, nq);
    name = "wm";
    void'($value$plusargs("cycles=%d", cycles));
    ne = nq + 1;
    top_cells = vif.ncells;
    in_now = new[ne];
    in_prev = new[ne];
    run_max = new[ne];
    mode = new[ne];
    lvl = new[ne];
    top = new[ne];
    up = new[ne];
    foreach (in_now[e]) begin
      in_now[e]  = 0;
      in_prev[e] = 0;
      run_max[e] = 0;
      lvl[e]     = 0;
      mode[e]    = 5;
      top[e]     = top_cells;
      up[e]      = 1'b1;
    end
  endfunction

  function int unsigned wm_index(int e);
    return (e == int'(nq)) ? 32'h80 : e;
  endfunction

  function void new_phase();
    foreach (mode[e]) begin
      mode[e] = $urandom % 6;
      top[e]  = ($urandom % 5 == 0) ? top_cells : 1 + $urandom % top_cells;
      lvl[e]  = $urandom % (top[e] + 1);
    end
  endfunction

  function int unsigned draw(int e);
    int unsigned v;
    case (mode[e])
      0: v = lvl[e];
      1: begin
        int d;
        d = int'($urandom % 7) - 3;
        if (d < 0 && lvl[e] < -d) lvl[e] = 0;
        else if (lvl[e] + d > top[e]) lvl[e] = top[e];
        else lvl[e] = lvl[e] + d;
        v = lvl[e];
      end
      2: v = $urandom % (top[e] + 1);
      3: v = ($urandom % 30 == 0) ? $urandom % (top[e] + 1) : lvl[e] % 8;
      4: begin
        if (up[e]) begin
          if (lvl[e] >= top[e]) up[e] = 1'b0;
          else lvl[e]++;
        end else begin
          if (lvl[e] == 0) up[e] = 1'b1;
          else lvl[e]--;
        end
        v = lvl[e];
      end
      default: v = 0;
    endcase
    return v;
  endfunction

  // Drive this cycle's occupancies (zero: all zero) and fold them into the model maxima.
  function void drive(bit zero);
    foreach (in_now[e]) begin
      in_prev[e] = in_now[e];
      in_now[e]  = zero ? 0 : draw(e);
      if (int'(e) == spike_e && !zero) in_now[e] = top[e];
    end
    spike_e = -1;
    for (int q = 0; q < int'(nq); q++) vif.q_cells[q] = cell_cnt_t'(in_now[q]);
    vif.buf_used = cell_cnt_t'(in_now[nq]);
    if (fold_on) foreach (run_max[e]) if (in_now[e] > run_max[e]) run_max[e] = in_now[e];
  endfunction

  // Answer check and new request in this cycle (before the occupancies of this cycle).
  task automatic ta_step(bit may_req);
    longint c;
    c = vif.cyc;
    if (pend && c == pend_c0 + pend_lat) begin
      ta_rsp_t a;
      a = vif.ta_rsp;
      check(a.vld && a.tag == pend_tag, $sformatf(
            "TBL_OBS_WM entry %0d: no answer in cycle %0d", pend_e, pend_lat));
      if (a.vld && a.tag == pend_tag) begin
        if (pend_err) begin
          check(a.err && a.rdata == '0, $sformatf(
                "TBL_OBS_WM refused request: err %0b rdata %h", a.err, a.rdata));
        end else begin
          check(
              !a.err && a.rdata[15:0] == 16'(pend_max) && a.rdata[31:16] == 16'(pend_cur) &&
                  a.rdata[127:32] == '0,
              $sformatf(
              "TBL_OBS_WM entry %0d: err %0b max %0d cur %0d (upper %0h), model %0d %0d",
              pend_e,
              a.err,
              a.rdata[15:0],
              a.rdata[31:16],
              a.rdata[127:32],
              pend_max,
              pend_cur
              ));
        end
      end
      pend = 1'b0;
    end else if (vif.ta_rsp.vld) begin
      error($sformatf("TBL_OBS_WM: an answer in cycle %0d of a request", c - pend_c0));
    end
    vif.ta_req = '0;
    // A request is a one-cycle pulse: never in the cycle after the previous one.
    if (!pend && may_req && c > pend_c0 + 1 && (req_e >= 0 || $urandom % 3 == 0)) begin
      ta_req_t r;
      int e;
      int k;
      e = (req_e >= 0) ? req_e : ($urandom % 4 == 0) ? int'(nq) : int'($urandom % nq);
      if (req_e >= 0 && c == spike_at + 1) n_spike_rd++;
      req_e = -1;
      tag16 = tag16 + 16'd1;
      r = '0;
      r.vld = 1'b1;
      r.tag = tag16;
      r.table_id = table_id_e'(TBL_WM);
      r.clr = ($urandom % 3) == 0;
      r.index = 20'(wm_index(e));
      r.wdata = {$urandom, $urandom, $urandom, $urandom};
      pend_err = 1'b0;
      k = $urandom % 12;
      if (k == 0) begin
        r.wr = 1'b1;
        pend_err = 1'b1;
      end else if (k == 1) begin
        r.index  = 20'(nq + $urandom % (128 - nq));
        pend_err = 1'b1;
      end else if (k == 2) begin
        r.index  = 20'(32'h80 | (1 + $urandom % 127));
        pend_err = 1'b1;
      end else if (k == 3) begin
        r.index  = r.index | 20'(1 << (8 + $urandom % 12));
        pend_err = 1'b1;
      end
      vif.ta_req = r;
      pend = 1'b1;
      pend_c0 = c;
      pend_tag = tag16;
      pend_e = e;
      n_acc++;
      if (pend_err) begin
        pend_lat = 1;
        n_err_rd++;
      end else begin
        pend_lat = 2;
        pend_max = run_max[e];
        pend_cur = in_now[e];  // the occupancy of the previous cycle (not yet redrawn)
        if (run_max[e] != in_now[e]) n_max_hit++;
        n_rd++;
        if (r.clr) begin
          n_clr_rd++;
          run_max[e] = in_now[e];
        end
        // Sometimes the same entry again right after the answer
        if ($urandom % 4 == 0) req_e = e;
      end
    end
  endtask

  // One cycle: answer and request, then this cycle's occupancies.
  task automatic step(bit may_req, bit zero = 1'b0);
    nedge();
    ta_step(may_req);
    if (!zero && $urandom % 20 == 0 && req_e < 0 && (!pend || pend_c0 + pend_lat == vif.cyc + 1))
    begin
      spike_e  = $urandom % ne;
      req_e    = spike_e;
      spike_at = vif.cyc;
    end
    drive(zero);
  endtask

  // Let the request in flight finish.
  task automatic drain(bit zero = 1'b0);
    while (pend) step(1'b0, zero);
  endtask

  virtual task body();
    wait_init();
    lat_limit = 100;
    // i_init_done low: occupancies that must not reach any maximum
    vif.units_done = 1'b0;
    fold_on = 1'b0;
    new_phase();
    repeat (200) step(1'b0);
    repeat (3) step(1'b0, 1'b1);
    vif.units_done = 1'b1;
    repeat (3) step(1'b0, 1'b1);
    fold_on = 1'b1;
    foreach (run_max[e]) run_max[e] = 0;
    // Every entry reads max 0, cur 0 now
    for (int e = 0; e < int'(ne); e++) begin
      req_e = e;
      step(1'b1, 1'b1);
      drain(1'b1);
    end
    for (int i = 0; i < int'(cycles); i++) begin
      if (i % (30 + $urandom % 300) == 0) new_phase();
      step(1'b1);
    end
    drain();
    // Reset: every maximum back to zero (occupancy zero around the reset)
    repeat (4) step(1'b0, 1'b1);
    vif.rst_n = 1'b0;
    repeat (5) step(1'b0, 1'b1);
    vif.rst_n = 1'b1;
    foreach (run_max[e]) run_max[e] = 0;
    wait_init(1'b0);
    repeat (4) step(1'b0, 1'b1);
    for (int e = 0; e < int'(ne); e++) begin
      req_e = e;
      step(1'b1, 1'b1);
      drain(1'b1);
    end
    for (int i = 0; i < int'(cycles) / 4; i++) begin
      if (i % (30 + $urandom % 300) == 0) new_phase();
      step(1'b1);
    end
    drain();
    $display("%s",
             $sformatf(
                 {"wm: %0d reads (%0d with clear, %0d right after a spike, %0d with max above ",
                  "cur), %0d refused"}, n_rd, n_clr_rd, n_spike_rd, n_max_hit, n_err_rd));
    check(n_rd > 1000 && n_clr_rd > 300 && n_spike_rd > 100 && n_err_rd > 100 && n_max_hit > 500,
          "too few reads, clears, spike reads or refused requests");
  endtask
endclass : ita_obs_test_wm
