// ita_obs_test_base: environment of the counter engine tests: an event generator on all seven
// sources of evt_bus_t (per-source density phases up to one event per cycle, indices over the
// whole range or two hot entries, random byte counts up to the largest len_t), a table-access
// master that issues one request at a time and checks each answer against the model, and the
// final exact check of every entry. A test extends it and implements body(); a test may
// choose its own events per source and cycle (pick()) and predict the slot of each access
// with the slot model (sm, access_exact()).
class ita_obs_test_base;
  virtual ita_tb_obs_if vif;
  ita_obs_model m;
  ita_obs_slot_model sm;  // null unless the test predicts access slots
  int unsigned nports_all;
  int unsigned nq;
  int unsigned errors = 0;
  int unsigned checks = 0;
  string name = "base";

  // Event generator state
  bit evt_on = 1'b0;
  int unsigned dens[7];  // per cent of cycles with an event, per source
  bit hot[7];  // indices from two hot entries
  int unsigned hot_idx[7][2];
  int unsigned n_evt = 0;
  int unsigned n_both_drop = 0;  // cycles with both drop sources active
  int unsigned n_b2b_same = 0;  // events on the entry of the source's previous cycle

  // Table access state
  logic [3:0] tag = 4'd0;
  int unsigned n_acc = 0;
  int unsigned n_clr = 0;
  int unsigned n_err = 0;
  int unsigned n_old_tag = 0;  // answers with a replaced request's tag (ignored)
  int unsigned max_lat = 0;
  int unsigned lat_limit = 1000;  // an access not answered in time is an error

  function new(virtual ita_tb_obs_if vif, int unsigned nports_all, int unsigned nq);
    this.vif        = vif;
    this.nports_all = nports_all;
    this.nq         = nq;
    m               = new(nports_all, nq);
    foreach (dens[s]) dens[s] = 0;
  endfunction

  function void error(string msg);
    errors++;
    if (errors <= 30) $display("ERROR: %s: %s (cycle %0d)", name, msg, vif.cyc);
  endfunction

  function void check(bit ok, string msg);
    checks++;
    if (!ok) error(msg);
  endfunction

  task automatic nedge();
    @(negedge vif.clk);
    #1;
  endtask

  // ---------------------------------------------------------------------------------------
  // Events: drawn for each cycle just after the falling edge and counted in the model for that
  // cycle (the engine samples them at the next rising edge).
  // ---------------------------------------------------------------------------------------
  function void phase(int unsigned max_dens = 100);
    for (int s = 0; s < 7; s++) begin
      case ($urandom % 6)
        0: dens[s] = 0;
        1: dens[s] = 10;
        2: dens[s] = 50;
        3: dens[s] = 90;
        default: dens[s] = 100;
      endcase
      if (dens[s] > max_dens) dens[s] = max_dens;
      hot[s] = ($urandom % 3) == 0;
      hot_idx[s][0] = $urandom % m.depth[s];
      hot_idx[s][1] = $urandom % m.depth[s];
    end
  endfunction

  // Byte count of an event: the largest len_t, a frame length, or any.
  function int unsigned rand_bytes();
    case ($urandom % 4)
      0: return 16383;  // largest len_t
      1: return 60 + $urandom % 1460;
      default: return 1 + $urandom % 16383;
    endcase
  endfunction

  // The event of source s in this cycle (returns 1 with its index and bytes, or 0 for none):
  // the density phases and hot entries. A test may choose its own.
  virtual function bit pick(int s, output int unsigned idx, output int unsigned nb);
    if (evt_on && vif.rst_n && (($urandom % 100) < dens[s])) begin
      idx = hot[s] ? hot_idx[s][$urandom%2] : $urandom % m.depth[s];
      nb  = rand_bytes();
      return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic events();
    int last_idx[7];
    foreach (last_idx[s]) last_idx[s] = -1;
    forever begin
      cnt_evt_t e[7];
      nedge();
      for (int s = 0; s < 7; s++) begin
        int unsigned idx;
        int unsigned nb;
        e[s] = '0;
        if (pick(s, idx, nb)) begin
          e[s].vld   = 1'b1;
          e[s].idx   = 8'(idx);
          e[s].bytes = len_t'(nb);
          m.count(s, idx, nb, vif.cyc);
          n_evt++;
          if (int'(idx) == last_idx[s]) n_b2b_same++;
          last_idx[s] = idx;
        end else begin
          e[s].idx = 8'($urandom);  // not valid: the index must be ignored
          e[s].bytes = len_t'($urandom);
          last_idx[s] = -1;
        end
      end
      if (e[5].vld && e[6].vld) n_both_drop++;
      if (sm != null) sm.step(vif.cyc, e);
      vif.evt.rx        = e[0];
      vif.evt.tx        = e[1];
      vif.evt.enq       = e[2];
      vif.evt.deq       = e[3];
      vif.evt.qdrop     = e[4];
      vif.evt.drop_ing  = '{vld: e[5].vld, idx: e[5].idx, pkts: 7'd1, bytes: 21'(e[5].bytes)};
      vif.evt.drop_core = e[6];
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Table access
  // ---------------------------------------------------------------------------------------
  localparam logic [7:0] TBL_ID[3] = '{8'h90, 8'h91, 8'h92};

  // A valid index of table t (0 port, 1 queue, 2 drop reason).
  function int unsigned rand_index(int t);
    case (t)
      0: return {($urandom % 2), 4'($urandom % nports_all)};
      1: return {2'($urandom % 3), 7'($urandom % nq)};
      default: return $urandom % 32;
    endcase
  endfunction

  // An index outside the layout or range of table t.
  function int unsigned bad_index(int t);
    int unsigned x;
    x = bad_index0(t);
    return (x == (1 << 16)) ? (1 << 17) : x;  // index bit 16 selects the snapshot copy
  endfunction

  function int unsigned bad_index0(int t);
    case ($urandom % 2)
      0:
      return (t == 2) ? (32 << ($urandom % 15)) : (t == 0) ? (32 << ($urandom % 15)) :
             (512 << ($urandom % 11));
      default: begin
        if (t == 0) return {$urandom % 2, 4'(nports_all + $urandom % (16 - nports_all))};
        if (t == 1)
          return ($urandom % 2) ? {2'd3, 7'($urandom)} :
            {2'($urandom % 3), 7'(nq + $urandom % (128 - nq))};
        return 32 << ($urandom % 15);
      end
    endcase
  endfunction

  // Sends one request; waits for its answer (a later request may replace it: replace_after
  // cycles, 0 = never) and checks it. Returns the latency in cycles.
  task automatic access (int t, int unsigned index, bit clr, bit wr = 1'b0, bit expect_err = 1'b0,
                         logic [7:0] tbl_override = 8'h00, output int lat);
    ta_req_t r;
    longint c0;
    bit got;
    tag        = tag + 4'd1;
    r          = '0;
    r.vld      = 1'b1;
    r.tag      = tag;
    r.wr       = wr;
    r.clr      = clr;
    r.table_id = table_id_e'((tbl_override != 0) ? tbl_override : TBL_ID[t]);
    r.index    = 20'(index);
    r.wdata    = {$urandom, $urandom, $urandom, $urandom};
    nedge();
    vif.ta_req = r;
    c0 = vif.cyc;
    nedge();
    vif.ta_req = '0;
    n_acc++;
    got = 1'b0;
    lat = -1;
    while (!got) begin
      if (vif.ta_rsp.vld) begin
        if (vif.ta_rsp.tag != tag) begin
          n_old_tag++;
        end else begin
          got = 1'b1;
          lat = int'(vif.cyc - c0);
          if (lat > int'(max_lat)) max_lat = lat;
          if (tbl_override != 0) error("answer to a table id the engine does not own");
          else check_answer(t, index, clr, expect_err, c0, vif.cyc, vif.ta_rsp);
        end
      end
      if (!got && vif.cyc - c0 > lat_limit) begin
        if (tbl_override == 0)
          error($sformatf("no answer to table %0d index %h in %0d cycles", t, index, lat_limit));
        else checks++;  // not owned: no answer, as expected
        break;
      end
      if (!got) nedge();
    end
    // Exactly one answer: nothing in the next cycles either
    if (got) begin
      for (int i = 0; i < 3; i++) begin
        nedge();
        check(!(vif.ta_rsp.vld && vif.ta_rsp.tag == tag), "a second answer with the same tag");
      end
    end
  endtask

  // Access latency figures of the chapter "Observability unit" (Pipeline
  // and latency): the answer comes 7 cycles after the issue, by cycle 24 + V at the latest,
  // and V is at most the depth of the access's banks (the chapter's table: 24 + 9, 72, 64 on
  // Edge-switch, 24 + 5, 20, 64 on Lab-min).
  localparam int ISSUE_TO_ANSWER = 7;
  localparam int CLAIM_ANSWER = 24;

  function int unsigned table_bound(int t);
    return CLAIM_ANSWER + ((t == 0) ? nports_all : (t == 1) ? nq : 64);
  endfunction

  // Worst latency and its V per table, over the exact accesses
  int unsigned worst_lat[3] = '{0, 0, 0};
  int unsigned worst_v[3] = '{0, 0, 0};
  int unsigned n_exact = 0;

  // A read (clear at will) of a valid entry whose slot the slot model predicts. The request
  // pulse is in cycle at (at < 0: the next cycle). Checks: the answer comes ISSUE_TO_ANSWER
  // cycles after the issue cycle of the slot rules (while they are certain), within the
  // chapter's bound 24 + V and the table's figure; the value is exactly the entry's total
  // (both drop sources for the drop-reason table) over the events of the cycles before the
  // issue cycle (issue = answer - 7), less what earlier clears took out.
  task automatic access_exact(int t, int unsigned index, bit clr, longint at, output int lat,
                              output int unsigned v);
    ta_req_t r;
    longint c0;
    longint c1;
    longint iss;
    bit got;
    longint unsigned p;
    longint unsigned b;
    longint unsigned vp;
    longint unsigned vb;
    int unsigned bound;
    bound      = table_bound(t);
    tag        = tag + 4'd1;
    r          = '0;
    r.vld      = 1'b1;
    r.tag      = tag;
    r.clr      = clr;
    r.table_id = table_id_e'(TBL_ID[t]);
    r.index    = 20'(index);
    r.wdata    = {$urandom, $urandom, $urandom, $urandom};
    nedge();
    while (vif.cyc < at) nedge();
    if (at >= 0)
      check(vif.cyc == at, $sformatf("request planned for cycle %0d sent in %0d", at, vif.cyc));
    vif.ta_req = r;
    c0 = vif.cyc;
    sm.start(c0, t, index);
    nedge();
    vif.ta_req = '0;
    n_acc++;
    n_exact++;
    got = 1'b0;
    lat = -1;
    v   = 0;
    while (!got) begin
      if (vif.ta_rsp.vld && vif.ta_rsp.tag == tag) begin
        got = 1'b1;
      end else begin
        if (vif.ta_rsp.vld) n_old_tag++;
        if (vif.cyc - c0 > lat_limit) break;
        nedge();
      end
    end
    if (!got) begin
      error($sformatf("no answer to table %0d index %h in %0d cycles", t, index, lat_limit));
      sm.finish();
      return;
    end
    c1  = vif.cyc;
    lat = int'(c1 - c0);
    iss = c1 - ISSUE_TO_ANSWER;
    if (lat > int'(max_lat)) max_lat = lat;
    check(!vif.ta_rsp.err, $sformatf("table %0d index %h: err on a valid read", t, index));
    if (sm.acc_sure) begin
      check(sm.acc_issued && iss == sm.acc_issue, $sformatf(
            "table %0d index %h: answer in cycle %0d, so issued in %0d; the slot rules give %0d",
            t,
            index,
            lat,
            iss - c0,
            sm.acc_issued ? sm.acc_issue - c0 : -1
            ));
      v = sm.acc_v;
      check(lat <= CLAIM_ANSWER + int'(v), $sformatf(
            "table %0d index %h: answer in cycle %0d, above 24 + V = %0d",
            t,
            index,
            lat,
            CLAIM_ANSWER + v
            ));
    end
    check(
        lat <= int'(bound), $sformatf(
        "table %0d index %h: answer in cycle %0d, above the table's bound %0d", t, index, lat, bound
        ));
    if (lat > int'(worst_lat[t])) begin
      worst_lat[t] = lat;
      worst_v[t]   = v;
    end
    vp = vif.ta_rsp.rdata[63:0] + m.clr_pkts[t][index];
    vb = vif.ta_rsp.rdata[127:64] + m.clr_bytes[t][index];
    m.table_at(t, index, iss - 1, p, b);
    check(vp == p && vb == b, $sformatf(
          {
            "table %0d index %h (issue cycle %0d): %0d packets %0d bytes (plus %0d/%0d ",
            "cleared), model %0d / %0d"
          },
          t,
          index,
          iss - c0,
          vif.ta_rsp.rdata[63:0],
          vif.ta_rsp.rdata[127:64],
          m.clr_pkts[t][index],
          m.clr_bytes[t][index],
          p,
          b
          ));
    if (clr) begin
      n_clr++;
      m.clr_pkts[t][index] += vif.ta_rsp.rdata[63:0];
      m.clr_bytes[t][index] += vif.ta_rsp.rdata[127:64];
    end
    sm.finish();
    for (int i = 0; i < 3; i++) begin
      nedge();
      check(!(vif.ta_rsp.vld && vif.ta_rsp.tag == tag), "a second answer with the same tag");
    end
  endtask

  task automatic check_answer(int t, int unsigned index, bit clr, bit expect_err, longint c0,
                              longint c1, ta_rsp_t a);
    longint unsigned lo_p;
    longint unsigned lo_b;
    longint unsigned hi_p;
    longint unsigned hi_b;
    longint unsigned vp;
    longint unsigned vb;
    bit found;
    int s0;
    int s1;
    int idx;
    check(a.err == expect_err, $sformatf(
          "table %0d index %h: err %0b, expected %0b", t, index, a.err, expect_err));
    if (expect_err) begin
      n_err++;
      check(a.rdata == '0, "an error answer with data");
      return;
    end
    vp = a.rdata[63:0] + m.clr_pkts[t][index];
    vb = a.rdata[127:64] + m.clr_bytes[t][index];
    m.table_at(t, index, c0, lo_p, lo_b);
    m.table_at(t, index, c1, hi_p, hi_b);
    // Counters wrap at 2**64: the window is taken modulo 2**64.
    check((vp - lo_p) <= (hi_p - lo_p) && (vb - lo_b) <= (hi_b - lo_b), $sformatf(
          {
            "table %0d index %h: %0d packets %0d bytes (plus %0d/%0d cleared), ",
            "model %0d..%0d / %0d..%0d"
          },
          t,
          index,
          a.rdata[63:0],
          a.rdata[127:64],
          m.clr_pkts[t][index],
          m.clr_bytes[t][index],
          lo_p,
          hi_p,
          lo_b,
          hi_b
          ));
    // Packets and bytes are one snapshot of the entry, and for the drop-reason table the two
    // banks are read in one cycle: the value is the model's total at one cycle of the window
    // (the request's cycle or a cycle in which one of the sources of the entry changed).
    m.sources(t, index, s0, s1, idx);
    if (lo_p != hi_p) begin
      longint cs[$];
      cs.push_back(c0);
      foreach (m.hist_q[s0][idx][k]) begin
        if (m.hist_q[s0][idx][k].cyc > c0 && m.hist_q[s0][idx][k].cyc <= c1) begin
          cs.push_back(m.hist_q[s0][idx][k].cyc);
        end
      end
      if (s1 >= 0) begin
        foreach (m.hist_q[s1][idx][k]) begin
          if (m.hist_q[s1][idx][k].cyc > c0 && m.hist_q[s1][idx][k].cyc <= c1) begin
            cs.push_back(m.hist_q[s1][idx][k].cyc);
          end
        end
      end
      found = 1'b0;
      foreach (cs[k]) begin
        longint unsigned p;
        longint unsigned b;
        m.table_at(t, index, cs[k], p, b);
        if (p == vp && b == vb) found = 1'b1;
      end
      check(found, $sformatf(
            "table %0d index %h: value not the entry's total at one cycle", t, index));
    end
    if (clr) begin
      n_clr++;
      m.clr_pkts[t][index] += a.rdata[63:0];
      m.clr_bytes[t][index] += a.rdata[127:64];
    end
  endtask

  // A random access: mostly valid reads (some with clear), some errors and unowned ids.
  task automatic rand_access();
    int t;
    int r;
    int lat;
    t = $urandom % 3;
    r = $urandom % 100;
    if (r < 85) access (t, rand_index(t), ($urandom % 3) == 0, 1'b0, 1'b0, 8'h00, lat);
    else if (r < 92) access (t, bad_index(t), 1'($urandom), 1'b0, 1'b1, 8'h00, lat);
    else if (r < 97) access (t, rand_index(t), 1'($urandom), 1'b1, 1'b1, 8'h00, lat);
    else access (t, rand_index(t), 1'b0, 1'b0, 1'b0, 8'hA0 + 8'($urandom % 80), lat);
  endtask

  // Every entry of every table, read (with clear at random) with no event in flight: value
  // plus what clears took out must equal the model exactly.
  task automatic final_check();
    int lat;
    evt_on = 1'b0;
    repeat (20) nedge();
    for (int t = 0; t < 3; t++) begin
      int n;
      n = (t == 0) ? 32 : (t == 1) ? 384 : 32;
      for (int index = 0; index < n; index++) begin
        bit ok;
        ok = (t == 0) ? (index % 16 < nports_all) : (t == 1) ? (index % 128 < nq) : 1'b1;
        if (ok) begin
          longint unsigned p;
          longint unsigned b;
          access (t, index, 1'($urandom), 1'b0, 1'b0, 8'h00, lat);
          m.table_at(t, index, vif.cyc, p, b);
        end
      end
    end
    // After the clears above, a second pass: what is left plus everything cleared is the total.
    for (int t = 0; t < 3; t++) begin
      for (int index = 0; index < ((t == 1) ? 384 : 32); index++) begin
        bit ok;
        ok = (t == 0) ? (index % 16 < nports_all) : (t == 1) ? (index % 128 < nq) : 1'b1;
        if (ok) access (t, index, 1'b1, 1'b0, 1'b0, 8'h00, lat);
      end
    end
    // Everything is now cleared: totals equal the sums of the clears.
    for (int t = 0; t < 3; t++) begin
      for (int index = 0; index < ((t == 1) ? 384 : 32); index++) begin
        bit ok;
        longint unsigned p;
        longint unsigned b;
        ok = (t == 0) ? (index % 16 < nports_all) : (t == 1) ? (index % 128 < nq) : 1'b1;
        if (!ok) continue;
        m.table_at(t, index, vif.cyc, p, b);
        check(p == m.clr_pkts[t][index] && b == m.clr_bytes[t][index], $sformatf(
              "table %0d index %h: %0d/%0d packets, %0d/%0d bytes taken out by clears",
              t,
              index,
              m.clr_pkts[t][index],
              p,
              m.clr_bytes[t][index],
              b
              ));
      end
    end
  endtask

  task automatic wait_init(bit check_len = 1'b1);
    longint c0;
    c0 = vif.cyc;
    while (!vif.init_done) begin
      nedge();
      if (vif.cyc - c0 > 1000) begin
        error("o_init_done did not rise");
        return;
      end
    end
    if (check_len) begin
      // The sweep writes one entry per cycle of the deepest bank.
      check(vif.cyc - c0 <= longint'(m.depth[2] * 8) + 4, $sformatf(
            "init sweep took %0d cycles", vif.cyc - c0));
    end
  endtask

  virtual task body();
  endtask

  // Density phases of random length (50 to 600 cycles) while phases_on is set.
  bit phases_on = 1'b0;
  int unsigned phase_max_dens = 100;

  // Every other phase has no source at one event per cycle, so that an unbroken burst lasts
  // at most one phase (an access to its bank waits for the end of the burst).
  task automatic phases();
    bit odd;
    odd = 1'b0;
    forever begin
      if (phases_on) phase(odd ? 90 : phase_max_dens);
      odd = !odd;
      repeat (50 + $urandom % 551) nedge();
    end
  endtask

  virtual task run();
    fork
      events();
      phases();
    join_none
    body();
  endtask

  virtual function bit passed();
    $display("%s: %0d events (%0d cycles with both drop sources, %0d back to back on one entry)",
             name, n_evt, n_both_drop, n_b2b_same);
    $display(
        "%s: %0d accesses (%0d with clear, %0d errors), %0d old-tag answers, longest %0d cycles",
        name, n_acc, n_clr, n_err, n_old_tag, max_lat);
    $display("%s: %0d checks, %0d errors", name, checks, errors);
    return errors == 0 && checks > 0;
  endfunction
endclass : ita_obs_test_base
