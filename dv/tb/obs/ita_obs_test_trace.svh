// ita_obs_test_trace: the packet tracer of the observability unit, alone, from the chapter
// "Packet tracer" (Record RAM and its layout; Modes, full and lost records; Tables;
// Interrupt). The test drives the eleven stage taps (random trace ids, last flags and 64-bit
// data; the tracer does not look into the data) and checks, against its own list of the
// records offered:
//   * reset values (EN 1, WRAP 0, STATUS and COUNT zero, every slot all zero), error answers
//     (writes of entries 1 to 3, index bits above the layout, writes of records, slots at or
//     above TRACE_RECORDS), every answer in cycle 3, the answer to a CTRL write;
//   * one record at a time (gaps of 4 or more cycles): every slot exactly (DATA, ID, STAGE,
//     LAST, VALID, TS = i_ts of the cycle the record is on its tap), WPTR, WRITTEN, COUNT;
//   * stop mode filled past the last slot: FULL, LOST_FULL, the first slots kept;
//   * clear: STATUS, COUNT and every slot's VALID back to zero; EN 0: taps ignored;
//   * bursts on several or all taps in the same cycles, 1 to 4 cycles long: every record
//     written once, the records of each stage in their order; bursts on all taps of 6 to 9
//     cycles (wrap mode, more records than slots on Lab-min): nothing lost (LOST_BUSY 0,
//     WRITTEN = records offered), each slot the newest record of the slot order (cycles in
//     order, the records of one cycle in stage order), COMPLETE the LAST records offered;
//   * stop mode with one slot left and two records in one cycle: one written, one in
//     LOST_FULL;
//   * wrap mode past two rounds: WRAPPED, no LOST_FULL, WPTR, each slot the newest record
//     written to it;
//   * IRQ_OBS_TRACE: one pulse per record with LAST merged (written or counted in
//     LOST_FULL), also in bursts; COMPLETE counts them;
//   * a reset in the middle: every register back to its reset value.
// The slot order (cycles in order, the records of one cycle in stage order) is checked exactly
// in the long bursts; elsewhere the per-stage order and the set.
class ita_obs_test_trace extends ita_obs_test_bank_base;
  localparam logic [7:0] TBL_TRC_CTRL = 8'h9C;
  localparam logic [7:0] TBL_TRC_REC = 8'h9D;
  localparam int NS = 11;

  typedef struct {
    int          stage;
    logic [15:0] id;
    bit          last;
    logic [63:0] data;
    logic [31:0] ts;
  } trec_t;

  int unsigned nrec;  // TRACE_RECORDS
  trec_t offered[$];  // since the last clear, in the order offered (same cycle: by stage)
  int unsigned n_irq = 0;  // IRQ_OBS_TRACE pulses seen
  int unsigned irq_base = 0;  // pulses at the last clear
  int unsigned n_burst_lost = 0;
  int unsigned n_slot_chk = 0;

  function new(virtual ita_tb_obs_if vif, int unsigned nports_all, int unsigned nq);
    super.new(vif, nports_all, nq);
    name = "trace";
    nrec = vif.trace_records;
  endfunction

  // IRQ_OBS_TRACE since the last clear, for n records with LAST merged: one pulse each, the
  // second of a cycle that merged two one cycle later (chapter "Packet tracer", Interrupt).
  function void pulses_check(int unsigned n);
    check(n_irq - irq_base == n, $sformatf(
          "%0d IRQ_OBS_TRACE pulses for %0d records with LAST", n_irq - irq_base, n));
  endfunction

  task automatic irq_mon();
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n && vif.irq_trace) n_irq++;
    end
  endtask

  // One access of a tracer table, answered in cycle 3.
  task automatic tacc(logic [7:0] tbl, int unsigned index, bit wr, logic [127:0] wd, bit expect_err,
                      output ta_rsp_t a);
    longint c0;
    longint c1;
    acc(tbl, index, 1'($urandom), wr, wd, a, c0, c1);
    check(c1 >= 0 && c1 - c0 == 3, $sformatf(
          "table %h index %h: answer in cycle %0d, not 3", tbl, index, c1 - c0));
    check(a.err == expect_err && (!expect_err || a.rdata == '0), $sformatf(
          "table %h index %h wr %0b: err %0b rdata %h, expected err %0b",
          tbl,
          index,
          wr,
          a.err,
          a.rdata,
          expect_err
          ));
  endtask

  task automatic ctrl_write(bit en, bit wrap, bit clr);
    ta_rsp_t a;
    logic [127:0] w;
    w = {$urandom, $urandom, $urandom, $urandom};
    w[0] = en;
    w[1] = wrap;
    w[8] = clr;
    tacc(TBL_TRC_CTRL, 0, 1'b1, w, 1'b0, a);
    check(a.rdata[0] == en && a.rdata[1] == wrap && a.rdata[8] == 1'b0, $sformatf(
          "CTRL write answer %h: EN %0b WRAP %0b CLR %0b as written", a.rdata, en, wrap, 0));
    if (clr) begin
      offered.delete();
      irq_base = n_irq;
    end
  endtask

  task automatic ctrl_read(bit en, bit wrap);
    ta_rsp_t a;
    tacc(TBL_TRC_CTRL, 0, 1'b0, '0, 1'b0, a);
    check(a.rdata[0] == en && a.rdata[1] == wrap && a.rdata[8] == 1'b0, $sformatf(
          "CTRL read %h: EN %0b WRAP %0b expected", a.rdata, en, wrap));
  endtask

  // STATUS and COUNT against the expected values (-1: not checked).
  task automatic status_check(longint wptr, int wrapped, int full, longint written,
                              longint lost_full, longint lost_busy, longint complete);
    ta_rsp_t a;
    tacc(TBL_TRC_CTRL, 1, 1'b0, '0, 1'b0, a);
    if (wptr >= 0)
      check(a.rdata[15:0] == 16'(wptr), $sformatf("WPTR %0d, expected %0d", a.rdata[15:0], wptr));
    if (wrapped >= 0)
      check(a.rdata[16] == 1'(wrapped), $sformatf("WRAPPED %0b, expected %0d", a.rdata[16], wrapped
            ));
    if (full >= 0)
      check(a.rdata[17] == 1'(full), $sformatf("FULL %0b, expected %0d", a.rdata[17], full));
    if (written >= 0)
      check(a.rdata[63:32] == 32'(written), $sformatf(
            "WRITTEN %0d, expected %0d", a.rdata[63:32], written));
    if (lost_full >= 0)
      check(a.rdata[95:64] == 32'(lost_full), $sformatf(
            "LOST_FULL %0d, expected %0d", a.rdata[95:64], lost_full));
    if (lost_busy >= 0)
      check(a.rdata[127:96] == 32'(lost_busy), $sformatf(
            "LOST_BUSY %0d, expected %0d", a.rdata[127:96], lost_busy));
    tacc(TBL_TRC_CTRL, 2, 1'b0, '0, 1'b0, a);
    if (complete >= 0)
      check(a.rdata[31:0] == 32'(complete) && a.rdata[127:32] == '0, $sformatf(
            "COUNT %h, expected COMPLETE %0d", a.rdata, complete));
    tacc(TBL_TRC_CTRL, 3, 1'b0, '0, 1'b0, a);
    check(a.rdata == '0, "TBL_OBS_TRC_CTRL entry 3 not zero");
  endtask

  task automatic status_get(output int unsigned written, output int unsigned lost_busy,
                            output int unsigned complete);
    ta_rsp_t a;
    tacc(TBL_TRC_CTRL, 1, 1'b0, '0, 1'b0, a);
    written   = a.rdata[63:32];
    lost_busy = a.rdata[127:96];
    tacc(TBL_TRC_CTRL, 2, 1'b0, '0, 1'b0, a);
    complete = a.rdata[31:0];
  endtask

  function logic [127:0] rec_word(trec_t r);
    logic [127:0] w;
    w = '0;
    w[63:0] = r.data;
    w[79:64] = r.id;
    w[83:80] = 4'(r.stage);
    w[84] = r.last;
    w[85] = 1'b1;
    w[127:96] = r.ts;
    return w;
  endfunction

  task automatic slot_read(int unsigned i, output logic [127:0] w);
    ta_rsp_t a;
    tacc(TBL_TRC_REC, i, 1'b0, '0, 1'b0, a);
    w = a.rdata;
  endtask

  // Slot i holds record r exactly (or, unwritten, all zero).
  task automatic slot_check(int unsigned i, bit written, trec_t r);
    logic [127:0] w;
    logic [127:0] x;
    slot_read(i, w);
    x = written ? rec_word(r) : '0;
    n_slot_chk++;
    check(w == x, $sformatf("slot %0d: %h, expected %h", i, w, x));
  endtask

  // One record on a tap in this cycle (the caller is at the falling edge).
  function trec_t make_rec(int s);
    trec_t r;
    r.stage = s;
    r.id = 16'($urandom);
    r.last = ($urandom % 3) == 0;
    r.data = {$urandom, $urandom};
    r.ts = ts_of(vif.cyc);
    return r;
  endfunction

  // Drive the taps of mask in the current cycle; append to the offered list if taken.
  function void drive_taps(logic [NS-1:0] mask, bit taken);
    trc_bus_t b;
    for (int s = 0; s < NS; s++) begin
      b[s] = '0;
      b[s].id = 16'($urandom);  // not valid: ignored
      b[s].data = {$urandom, $urandom};
      b[s].last = 1'($urandom);
      if (mask[s]) begin
        trec_t r;
        r = make_rec(s);
        b[s].vld = 1'b1;
        b[s].id = r.id;
        b[s].last = r.last;
        b[s].data = r.data;
        if (taken) offered.push_back(r);
      end
    end
    vif.trc = b;
  endfunction

  task automatic idle(int n);
    for (int i = 0; i < n; i++) begin
      nedge();
      drive_taps('0, 1'b0);
    end
  endtask

  // n records one at a time, gaps of 4 to 8 cycles.
  task automatic sequential(int n, bit taken = 1'b1);
    for (int i = 0; i < n; i++) begin
      nedge();
      drive_taps(NS'(1) << ($urandom % NS), taken);
      idle(3 + $urandom % 5);
    end
    idle(10);
  endtask

  function int unsigned lasts(int from, int to);
    int unsigned n;
    n = 0;
    for (int i = from; i < to; i++) if (offered[i].last) n++;
    return n;
  endfunction

  // Every slot after a sequence of one-at-a-time records in stop mode: the first min(n, D)
  // records in order, the rest unwritten.
  task automatic check_stop_slots();
    trec_t z;
    for (int i = 0; i < int'(nrec); i++) begin
      if (i < offered.size()) slot_check(i, 1'b1, offered[i]);
      else slot_check(i, 1'b0, z);
    end
  endtask

  // The slots 0 .. n-1 hold the records offered in some order: each once, each stage's
  // records in their order.
  task automatic check_set(int unsigned n);
    int next_of[NS][$];  // per stage: indices into offered, in order
    int pos[NS];
    for (int k = 0; k < offered.size(); k++) next_of[offered[k].stage].push_back(k);
    foreach (pos[s]) pos[s] = 0;
    for (int i = 0; i < int'(n); i++) begin
      logic [127:0] w;
      int s;
      bit found;
      slot_read(i, w);
      n_slot_chk++;
      s = w[83:80];
      found = 1'b0;
      if (w[85] && s < NS) begin
        // The next offered record of its stage not yet seen, or a later one (lost before)
        while (pos[s] < next_of[s].size() && !found) begin
          if (rec_word(offered[next_of[s][pos[s]]]) == w) found = 1'b1;
          pos[s]++;
        end
      end
      check(found, $sformatf("slot %0d: %h is no record of its stage in order", i, w));
    end
  endtask

  // A burst on the taps of random or all stages for len cycles, then the drain.
  task automatic burst(int len, bit all);
    for (int c = 0; c < len; c++) begin
      logic [NS-1:0] m;
      nedge();
      m = all ? '1 : NS'($urandom);
      drive_taps(m, 1'b1);
    end
    idle(NS * 5 + 20);
  endtask

  virtual task body();
    ta_rsp_t a;
    trec_t z;
    int unsigned w;
    int unsigned lb;
    int unsigned cp;
    ts_base = $urandom;
    fork
      irq_mon();
    join_none
    wait_init();
    // Reset values, refused requests
    ctrl_read(1'b1, 1'b0);
    status_check(0, 0, 0, 0, 0, 0, 0);
    for (int i = 0; i < int'(nrec); i++) slot_check(i, 1'b0, z);
    tacc(TBL_TRC_CTRL, 1, 1'b1, '1, 1'b1, a);
    tacc(TBL_TRC_CTRL, 2, 1'b1, '1, 1'b1, a);
    tacc(TBL_TRC_CTRL, 3, 1'b1, '1, 1'b1, a);
    tacc(TBL_TRC_CTRL, (1 << (2 + $urandom % 18)) | ($urandom % 4), 1'b0, '0, 1'b1, a);
    tacc(TBL_TRC_REC, $urandom % nrec, 1'b1, '1, 1'b1, a);
    tacc(TBL_TRC_REC, nrec + $urandom % nrec, 1'b0, '0, 1'b1, a);
    tacc(TBL_TRC_REC, 1 << (16 + $urandom % 4), 1'b0, '0, 1'b1, a);
    // Stop mode, one record at a time: half the slots, then past the last slot
    sequential(nrec / 2);
    status_check(nrec / 2, 0, 0, nrec / 2, 0, 0, lasts(0, offered.size()));
    check_stop_slots();
    sequential(nrec / 2 + 20);
    status_check(-1, 0, 1, nrec, 20, 0, lasts(0, offered.size()));
    check_stop_slots();
    check(n_irq - irq_base == lasts(0, offered.size()), $sformatf(
          "%0d IRQ_OBS_TRACE pulses, %0d records with LAST",
          n_irq - irq_base,
          lasts(
              0, offered.size()
          )
          ));
    // Clear; EN 0 ignores the taps
    ctrl_write(1'b1, 1'b0, 1'b1);
    status_check(0, 0, 0, 0, 0, 0, 0);
    for (int i = 0; i < int'(nrec); i++) slot_check(i, 1'b0, z);
    ctrl_write(1'b0, 1'b0, 1'b0);
    ctrl_read(1'b0, 1'b0);
    sequential(30, 1'b0);
    status_check(0, 0, 0, 0, 0, 0, 0);
    check(n_irq == irq_base, "IRQ_OBS_TRACE pulse with EN 0");
    ctrl_write(1'b1, 1'b0, 1'b0);
    // Bursts of 1 to 4 cycles: nothing lost, fewer records than slots (in stop mode the
    // record written into the last slot sets FULL)
    for (int k = 0; k < 24; k++) begin
      ctrl_write(1'b1, 1'b0, 1'b1);
      while (offered.size() + NS * 4 < nrec) burst(1 + $urandom % 4, ($urandom % 2) == 0);
      status_check(offered.size(), 0, 0, offered.size(), 0, 0, lasts(0, offered.size()));
      check_set(offered.size());
      pulses_check(lasts(0, offered.size()));
    end
    // Bursts of 6 to 9 cycles on every tap (wrap mode): 66 or more records, eleven in each
    // cycle; nothing lost, every slot the newest record of its place in the slot order
    for (int k = 0; k < 8; k++) begin
      ctrl_write(1'b1, 1'b1, 1'b1);
      burst(6 + $urandom % 4, 1'b1);
      status_get(w, lb, cp);
      n_burst_lost += lb;
      check(lb == 0 && w == offered.size(), $sformatf(
            "burst of %0d records: WRITTEN %0d, LOST_BUSY %0d", offered.size(), w, lb));
      if (w <= nrec) check_set(w);
      for (int i = 0; i < int'(nrec) && i < int'(w); i++) begin
        int j;
        j = int'(w) - 1 - ((int'(w) - 1 - i) % int'(nrec));
        slot_check(i, 1'b1, offered[j]);
      end
      check(cp == lasts(0, offered.size()), $sformatf(
            "COMPLETE %0d, %0d records with LAST offered", cp, lasts(0, offered.size())));
      pulses_check(lasts(0, offered.size()));
    end
    // Stop mode with one slot left: two records in one cycle, one written, one in LOST_FULL
    for (int k = 0; k < 4; k++) begin
      logic [NS-1:0] m;
      int a_s;
      int b_s;
      ctrl_write(1'b1, 1'b0, 1'b1);
      sequential(nrec - 1);
      a_s = $urandom % NS;
      b_s = (a_s + 1 + $urandom % (NS - 1)) % NS;
      m   = (NS'(1) << a_s) | (NS'(1) << b_s);
      nedge();
      drive_taps(m, 1'b1);
      idle(20);
      status_check(-1, 0, 1, nrec, 1, 0, lasts(0, offered.size()));
      for (int i = 0; i < int'(nrec) - 1; i++) slot_check(i, 1'b1, offered[i]);
      begin
        logic [127:0] x;
        slot_read(nrec - 1, x);
        n_slot_chk++;
        check(x == rec_word(offered[nrec-1]) || x == rec_word(offered[nrec]), $sformatf(
              "last slot %h: neither of the two records of the last cycle", x));
      end
    end
    // Wrap mode, one record at a time, past two rounds
    ctrl_write(1'b1, 1'b1, 1'b1);
    ctrl_read(1'b1, 1'b1);
    sequential(2 * nrec + nrec / 3);
    status_check(offered.size() % nrec, 1, 0, offered.size(), 0, 0, lasts(0, offered.size()));
    for (int i = 0; i < int'(nrec); i++) begin
      int k;
      k = offered.size() - 1 - ((offered.size() - 1 - i) % nrec);
      slot_check(i, 1'b1, offered[k]);
    end
    check(n_irq - irq_base == lasts(0, offered.size()), "IRQ_OBS_TRACE pulses in wrap mode");
    // Reset
    idle(5);
    vif.rst_n = 1'b0;
    idle(5);
    vif.rst_n = 1'b1;
    offered.delete();
    irq_base = n_irq;
    wait_init(1'b0);
    ctrl_read(1'b1, 1'b0);
    status_check(0, 0, 0, 0, 0, 0, 0);
    for (int i = 0; i < int'(nrec); i++) slot_check(i, 1'b0, z);
    sequential(10);
    status_check(10, 0, 0, 10, 0, 0, lasts(0, offered.size()));
    check_stop_slots();
    $display("trace: %0d slot checks, %0d records lost in long bursts, %0d interrupts", n_slot_chk,
             n_burst_lost, n_irq);
    check(n_burst_lost == 0, "records lost in the long bursts");
  endtask
endclass : ita_obs_test_trace
