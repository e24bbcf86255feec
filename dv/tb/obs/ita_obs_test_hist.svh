// ita_obs_test_hist: the latency histograms and the control table of the chapter
// "Observability unit" (Latency histograms, TBL_OBS_HIST, TBL_OBS_CTRL). Dequeue responses at
// one per cycle (and at half rate) on every global queue, or on two hot queues, with
// latencies (i_ts minus the enqueue timestamp, modulo 2^32) on the bin edges, one below and
// one above them, zero, 2^32 - 1 and at random; i_ts starts close to 2^32 so that it wraps.
// The model bins each dequeue by the count of edges at or below its latency and counts it 3
// cycles after the response. Edge sets: the reset edges (8 << i, read back first), random
// ascending edges, edges from 0 to 2^32 - 1, edges out of order, all edges equal, edges 1 to
// 7; each written through TBL_OBS_CTRL (the answer carries the edge as written; read back)
// with no dequeue within 8 cycles of the writes. Under load, live reads of bins (bytes zero)
// and a snapshot with snapshot reads of bins; quiet, every bin read exactly (clear at random).
// 64-bit bins: bins of the two hot queues start just below 2^32 and 2^64 (written into the
// bank's RAM before any dequeue). Refused: a write of a bin, a queue id at or above total
// queues, index bits above the layout; TBL_OBS_CTRL index bits above entry. A reset brings the
// edges back to their reset values.
//   +phase_cycles=N
class ita_obs_test_hist extends ita_obs_test_bank_base;
  int unsigned phase_cycles = 3000;

  function new(virtual ita_tb_obs_if vif, int unsigned nports_all, int unsigned nq);
    super.new(vif, nports_all, nq);
    name = "hist";
    void'($value$plusargs("phase_cycles=%d", phase_cycles));
  endfunction

  // Read back every edge: the model's edges; answers in cycle 2.
  task automatic edges_check();
    for (int e = 0; e < 7; e++) begin
      ta_rsp_t a;
      longint  c0;
      longint  c1;
      acc(TBL_CTRL, e + 1, 1'($urandom), 1'b0, '0, a, c0, c1);
      check(!a.err && c1 - c0 == 2 && a.rdata[31:0] == bm.edges[e], $sformatf(
            "edge E%0d read: err %0b in cycle %0d, %h, model %h",
            e,
            a.err,
            c1 - c0,
            a.rdata[31:0],
            bm.edges[e]
            ));
    end
  endtask

  // Write a new edge set with no dequeue in flight around the writes.
  task automatic edges_write(logic [31:0] ev[7]);
    int unsigned d;
    d = deq_dens;
    deq_dens = 0;
    repeat (8) nedge();
    for (int e = 0; e < 7; e++) begin
      ta_rsp_t a;
      longint c0;
      longint c1;
      logic [127:0] w;
      w = {$urandom, $urandom, $urandom, ev[e]};
      acc(TBL_CTRL, e + 1, 1'b0, 1'b1, w, a, c0, c1);
      check(!a.err && c1 - c0 == 2 && a.rdata[31:0] == ev[e], $sformatf(
            "edge E%0d write: err %0b in cycle %0d, answer %h, written %h",
            e,
            a.err,
            c1 - c0,
            a.rdata[31:0],
            ev[e]
            ));
      bm.edges[e] = ev[e];
    end
    edges_check();
    repeat (8) nedge();
    deq_dens = d;
  endtask

  function void edge_set(int k, output logic [31:0] ev[7]);
    case (k % 5)
      0: begin
        // Random ascending
        logic [31:0] x;
        x = $urandom % 64;
        for (int e = 0; e < 7; e++) begin
          ev[e] = x;
          x += 1 + ($urandom % (1 << (1 + $urandom % 12)));
        end
      end
      1: begin
        // From 0 to 2^32 - 1
        ev[0] = 0;
        for (int e = 1; e < 6; e++) ev[e] = 32'd1 << (e * 5);
        ev[6] = 32'hFFFF_FFFF;
      end
      2: for (int e = 0; e < 7; e++) ev[e] = $urandom % 4096;  // out of order
      3: begin
        logic [31:0] x;
        x = $urandom % 1000;
        for (int e = 0; e < 7; e++) ev[e] = x;  // all equal
      end
      default: for (int e = 0; e < 7; e++) ev[e] = e + 1;
    endcase
  endfunction

  task automatic rand_bin_live();
    live(TBL_HIST, cnt_index(6), ($urandom % 4) == 0);
  endtask

  // Refused requests of the histogram and control tables: err in the cycle after.
  task automatic refused();
    ta_rsp_t a;
    longint  c0;
    longint  c1;
    acc(TBL_HIST, cnt_index(6), 1'b0, 1'b1, '1, a, c0, c1);
    check(a.err && c1 - c0 == 1 && a.rdata == '0, "write of a bin not refused in cycle 1");
    acc(TBL_HIST, ((nq + $urandom % (128 - nq)) << 3) | ($urandom % 8), 1'b0, 1'b0, '0, a, c0, c1);
    check(a.err && c1 - c0 == 1 && a.rdata == '0, "bin of a queue id above range not refused");
    acc(TBL_HIST, cnt_index(6) | (1 << (10 + $urandom % 6)), 1'b0, 1'b0, '0, a, c0, c1);
    check(a.err && c1 - c0 == 1 && a.rdata == '0, "bin index bits above the layout not refused");
    acc(TBL_CTRL, (1 << (3 + $urandom % 17)) | ($urandom % 8), 1'b0, 1'($urandom), '0, a, c0, c1);
    check(a.err && c1 - c0 == 1 && a.rdata == '0, "TBL_OBS_CTRL index above entry not refused");
  endtask

  task automatic loaded_phase(int k);
    deq_dens = (k % 3 == 2) ? 50 : 100;
    deq_hot  = (k % 2) == 1;
    gen_on   = 1'b1;
    for (int i = 0; i < int'(phase_cycles) / 40; i++) begin
      repeat ($urandom % 30) nedge();
      rand_bin_live();
      if (i == int'(phase_cycles) / 80) begin
        if (k % 2) snap_by_write();
        else snap_by_pulse();
        for (int j = 0; j < 10; j++) snap_read(TBL_HIST, cnt_index(6));
        // The hot queues' bins as snapshots too
        for (int b = 0; b < 8; b++) snap_read(TBL_HIST, deq_hot_q[b%2] * 8 + b);
      end
    end
  endtask

  task automatic quiet_all();
    gen_on = 1'b0;
    repeat (20) nedge();
    for (int i = 0; i < int'(nq) * 8; i++) exact(TBL_HIST, i, 1'($urandom));
  endtask

  task automatic preload(int bank, int idx, logic [127:0] v);
    nedge();
    vif.pre_vld  = 1'b1;
    vif.pre_bank = bank;
    vif.pre_idx  = idx;
    vif.pre_val  = v;
    nedge();
    vif.pre_vld = 1'b0;
  endtask

  virtual task body();
    logic [31:0] ev[7];
    ts_base = 32'hFFFF_FFFF - 32'(phase_cycles) - 32'($urandom % 1000);
    foreach (cdens[c]) cdens[c] = 0;
    wait_init();
    edges_check();
    refused();
    // 64-bit bins: the hot queues' bins near the carries of the halves
    deq_hot_q[0] = $urandom % nq;
    deq_hot_q[1] = (deq_hot_q[0] + 1 + $urandom % (nq - 1)) % nq;
    repeat (5) nedge();
    for (int h = 0; h < 2; h++) begin
      for (int b = 0; b < 8; b++) begin
        longint unsigned v;
        v = (b % 2) ? 64'hFFFF_FFFF_FFFF_FFF0 : 64'h0000_0000_FFFF_FFF0;
        preload(11, deq_hot_q[h] * 8 + b, {64'd0, v});
        bm.count(11, deq_hot_q[h] * 8 + b, v, 0, vif.cyc);
      end
    end
    // Reset edges, then each edge set
    for (int k = 0; k < 8; k++) begin
      int unsigned h0;
      int unsigned h1;
      h0 = deq_hot_q[0];
      h1 = deq_hot_q[1];
      if (k > 0) begin
        edge_set(k - 1, ev);
        edges_write(ev);
      end
      loaded_phase(k);
      deq_hot_q[0] = h0;
      deq_hot_q[1] = h1;
      quiet_all();
      refused();
    end
    // Reset: the edges come back to 8 << i, the bins to zero
    unit_reset();
    wait_init(1'b0);
    edges_check();
    loaded_phase(1);
    quiet_all();
    for (int b = 0; b < 8; b++) begin
      check(n_deq_bin[b] > 50, $sformatf("bin %0d: only %0d dequeues", b, n_deq_bin[b]));
    end
    check(n_deq_edge > 1000 && n_deq_wrap > 1000, "too few dequeues on edges or wrapped");
  endtask
endclass : ita_obs_test_hist
