// ita_test_dwrr: the DWRR target (the specification, "Measurement points"), in both
// configurations: the queues of one port in the DWRR group with distinct weights, all
// backlogged with mixed sizes; over 20,000 frames each queue's byte share within 2 %
// (relative) of its weight share.
//
// Port DST's queues are in the DWRR group with distinct weights (quantum = weight <<
// (6 + quantum_shift) bytes); queue q's traffic comes with PCP q (the ports trust PCP, the PCP
// map is the identity; the queue is the traffic class clipped to the configuration's queues).
// Edge-switch: the eight queues, weights 1, 2, 3, 5, 7, 9, 11, 13, quantum_shift 2 (quantum
// weight x 256 bytes), each queue admitting up to 400 cells of 16,384. Lab-min: its four
// queues, weights 2, 5, 9, 13, quantum_shift 1 (quantum weight x 128 bytes: 256 to 1,664
// bytes, every quantum at least the largest frame sent), each queue admitting up to 40 cells
// of 256 (2,560 bytes, above the largest quantum, so a queue in its turn does not run dry;
// 160 cells reserved, 96 left for the frames in writing and in transmission).
// Two ports (0 and 2) send tagged frames of 64 to 200 bytes to port DST at line rate (the
// 25GbE spacing; two ports are about 50 Gb/s, within the 80 Gb/s that Lab-min's core
// carries), each queue a share of the frames in proportion to its weight, so the offered load
// is twice the port's rate and every queue is over-subscribed; each queue admits up to its
// reserve (ALPHA closed: the reserve only), the rest is dropped by admission (frames to port
// DST may be lost; reconciled with the counters), so the buffer is never exhausted and every
// queue stays backlogged. The share is measured over the frames received on port DST after the
// first SKIP: +measure=N frames (default 20,000), bytes per queue (the frame lengths the
// deficits are charged with) against weight / sum of weights.
// Prints "MEASURE dwrr_share_error_q<i> = E basis_points" per queue and "MEASURE
// dwrr_max_share_error = E basis_points" (relative error in units of 0.01 %; target 200), and
// for information the cycles in the window in which some queue of the group was empty.
class ita_test_dwrr extends ita_test_base;
  localparam int unsigned DST = 1;
  localparam int unsigned SKIP = 1000;
  localparam int unsigned RESERVE_EDGE = 400;
  localparam int unsigned RESERVE_LAB = 40;
  localparam int unsigned QSHIFT_EDGE = 2;
  localparam int unsigned QSHIFT_LAB = 1;
  int unsigned weights[];  // one per queue of the configuration
  int unsigned measure_n;
  ita_bridge_setup bs;
  bit stop;

  function new(ita_cfg_pkg::cfg_t cfg);
    super.new("dwrr", cfg);
    if (edge_cfg) weights = '{1, 2, 3, 5, 7, 9, 11, 13};
    else weights = '{2, 5, 9, 13};
    if (!$value$plusargs("measure=%d", measure_n)) measure_n = 20000;
  endfunction

  local function ita_frame frame(int unsigned src);
    ita_hdr_stack hs;
    ita_frame f;
    int unsigned r;
    int unsigned q;
    int unsigned sum;
    sum = 0;
    foreach (weights[i]) sum += weights[i];
    r = $urandom_range(sum - 1);
    q = 0;
    while (r >= weights[q]) begin
      r -= weights[q];
      q++;
    end
    hs = new();
    hs.n_vlan = 1;
    hs.outer_s_tag = 1'b0;
    hs.vid0 = 12'(ita_bridge_setup::VID_TAGGED);
    hs.pcp0 = 3'(q);
    hs.dei0 = 1'b0;
    hs.n_mpls = 0;
    hs.l3 = ita_hdr_stack::L3_IPV4;
    hs.ipv4_opt_words = 0;
    hs.ipv4_frag = 1'b0;
    hs.n_ext = 0;
    hs.l4 = ita_hdr_stack::L4_UDP;
    hs.herr = ita_hdr_stack::HERR_NONE;
    hs.dscp = 6'd0;
    hs.ecn = 2'd0;
    hs.ttl = 8'd64;
    hs.ip4_src = $urandom;
    hs.ip4_dst = $urandom;
    hs.sport = 16'($urandom);
    hs.dport = 16'($urandom);
    hs.da = ita_bridge_setup::host_mac(DST, 0);
    hs.sa = ita_bridge_setup::host_mac(src, 0);
    hs.tag = env.new_id();
    hs.build(64 + $urandom_range(136));
    f = hs.to_frame();
    f.src_port = src;
    return f;
  endfunction

  local task feed(int unsigned src);
    while (!stop) begin
      if (env.drv[src].mbx.num() < 4) begin
        ita_mdl_expect x;
        x = env.send(frame(src));
        x.may_lose = 1'b1;
        foreach (x.copies[j]) x.copies[j].may_lose = 1'b1;
      end else @(posedge env.crif.core_clk);
    end
  endtask

  virtual task body();
    bit ok;
    longint unsigned bytes[];
    longint unsigned total;
    longint unsigned worst;
    longint unsigned empty_cycles;
    longint unsigned win_cycles;
    int unsigned sum_w;
    longint unsigned n0;
    longint unsigned t_setup;
    longint unsigned t_win0;
    longint unsigned t_win1;
    longint unsigned t_drained;
    if (weights.size() != env.cfg.nqueues) begin
      fail($sformatf("%0d weights for %0d queues", weights.size(), env.cfg.nqueues));
      return;
    end
    bytes = new[weights.size()];
    reset_all(40, 20);
    init();
    bs = new();
    bs.hosts_per_port = 1;
    bs.randomize_tc = 1'b0;
    bs.write_maps = 1'b0;
    bs.apply(env);
    // Trust PCP on every port, PCP map the identity
    for (int unsigned p = 0; p <= env.cfg.nports; p++) begin
      env.mdl.tbl.port[p].tc_src = ita_mdl_tables::TC_PCP;
      env.regs.set_rsv_port(p, env.mdl.tbl.port[p]);
    end
    for (int unsigned i = 0; i < 8; i++) begin
      env.mdl.tbl.pcp_map[i] = 3'(i);
      env.regs.set_pcp_map(i, 3'(i));
    end
    env.regs.set_sch_port(DST, 1'b0, edge_cfg ? QSHIFT_EDGE : QSHIFT_LAB, 0, 0, 0);
    foreach (weights[q]) begin
      env.regs.set_sch_queue(env.cfg.qid(DST, q), 1'b1, 1'b0, weights[q], 0, 0);
      env.regs.set_bm_qadm(env.cfg.qid(DST, q), 15, edge_cfg ? RESERVE_EDGE : RESERVE_LAB);
    end
    for (int unsigned p = 0; p < env.cfg.nports; p++) begin
      env.mon[p].ready_pct = 100;
      env.mon[p].pause_en  = 1'b0;
      env.drv[p].gap_mode  = ita_mac_driver::GAP_25G;
    end
    env.mdl.lossy = 1'b1;
    stop = 1'b0;
    t_setup = env.crif.core_cycle;
    fork
      feed(0);
      feed(2);
    join_none
    // Window: from the SKIP-th frame received on DST until measure_n more have left
    while (env.mon[DST].frames < SKIP) @(posedge env.crif.core_clk);
    n0 = env.mon[DST].frames;
    t_win0 = env.crif.core_cycle;
    empty_cycles = 0;
    win_cycles = 0;
    foreach (bytes[q]) bytes[q] = 0;
    while (env.mon[DST].frames < n0 + measure_n) begin
      @(posedge env.crif.core_clk);
      win_cycles++;
      foreach (weights[q])
      if (!env.core_mon.q_nonempty(env.cfg.qid(DST, q))) begin
        empty_cycles++;
        break;
      end
    end
    stop   = 1'b1;
    t_win1 = env.crif.core_cycle;
    env.drain(20000, 64'd3_000_000, ok);
    t_drained = env.crif.core_cycle;
    if (!ok) fail("traffic did not drain");
    env.sb.finish();
    check_counters(1'b0);
    $display(
        "%s: core cycles: setup until %0d, warm-up until %0d, window until %0d, %s %0d, %s %0d",
        name, t_setup, t_win0, t_win1, "drained at", t_drained, "counters read at",
        env.crif.core_cycle);
    // Bytes per queue of the frames received on DST, in receive order, n0 .. n0 + measure_n
    begin
      ita_mdl_copy rx[$];
      foreach (env.sb.all[i])
      foreach (env.sb.all[i].copies[j])
      if (env.sb.all[i].copies[j].port == DST &&
          env.sb.all[i].copies[j].state == ita_mdl_copy::CS_RECEIVED)
        rx.push_back(env.sb.all[i].copies[j]);
      rx.sort() with (item.rx_seq);
      total = 0;
      foreach (rx[i]) begin
        if (rx[i].rx_seq < n0 || rx[i].rx_seq >= n0 + measure_n) continue;
        bytes[rx[i].queue] += rx[i].exp_data.size();
        total += rx[i].exp_data.size();
      end
    end
    sum_w = 0;
    foreach (weights[q]) sum_w += weights[q];
    worst = 0;
    foreach (weights[q]) begin
      longint unsigned e;
      longint unsigned want;
      // relative error in basis points: |bytes_q * sum_w - total * w_q| / (total * w_q)
      want = total * weights[q];
      e = (bytes[q] * sum_w > want) ? bytes[q] * sum_w - want : want - bytes[q] * sum_w;
      e = (want == 0) ? 10000 : (e * 10000) / want;
      $display("%s: queue %0d weight %0d: %0d bytes of %0d", name, q, weights[q], bytes[q], total);
      measure($sformatf("dwrr_share_error_q%0d", q), e, "basis_points");
      if (e > worst) worst = e;
    end
    $display("%s: window of %0d frames, %0d core cycles, %0d of them with a queue of the group %s",
             name, measure_n, win_cycles, empty_cycles, "empty (information)");
    measure("dwrr_max_share_error", worst, "basis_points");
    if (worst > 200) fail($sformatf("byte share error %0d basis points, target 200", worst));
  endtask
endclass : ita_test_dwrr
