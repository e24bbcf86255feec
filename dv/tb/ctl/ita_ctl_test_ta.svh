// ita_ctl_test_ta: the table-access window: round trips (writes, then reads of the same
// entries return the written data through TA_RDATA), answers in cycle 0, 1, random and long
// delays (B only after the answer), unit errors (SLVERR, answer data kept), timeouts (no
// answer, answers at TA_TIMEOUT and TA_TIMEOUT + 1 cycles, TA_TIMEOUT = 0, the reset value),
// late answers with the old tag and spurious answers with a wrong tag during a later access
// (ignored), a read issued while TA_CTRL waits (answered after the access), TA_CTRL written
// with random strobes, and the tag sequence across its wrap. +b2b: the extra answers come in
// the cycles right before the real one (two units answering in consecutive cycles).
class ita_ctl_test_ta extends ita_ctl_test_base;
  logic [127:0] written[logic [27:0]];

  function new(virtual ita_tb_ctl_axi_if axi, virtual ita_tb_ctl_core_if core, int unsigned nports,
               int unsigned lanes, int unsigned nqueues, int unsigned ncells,
               int unsigned max_frame, int unsigned npds);
    super.new(axi, core, nports, lanes, nqueues, ncells, max_frame, npds);
    name = "ta";
  endfunction

  function logic [7:0] rand_table();
    logic [7:0] t[$] = '{8'h10, 8'h30, 8'h34, 8'h50, 8'h60, 8'h90, 8'h92, 8'hEE};
    return t[$urandom%t.size()];
  endfunction

  // One access with a plan; checks via ta_go. For a read of an entry written before with an
  // answer, also checks TA_RDATA against the data written.
  task automatic access (logic [7:0] tbl, bit wr_acc, logic [19:0] index, logic [127:0] wdata,
                         int delay, bit err = 1'b0, bit stale = 1'b0, bit wrong = 1'b0,
                         bit clr = 1'b0, logic [3:0] strb = 4'hF);
    logic [1:0] bresp;
    logic [27:0] key;
    int unsigned li;
    key = {tbl, index};
    ta_window(index, wdata);
    resp.push(delay, err, stale, wrong);
    li = resp.log.size();
    ta_go({22'b0, clr, wr_acc, tbl} | (32'($urandom) & 32'hFFFF_FC00), strb, bresp);
    if (resp.log.size() > li && resp.log[li].answered &&
        (resp.log[li].rsp_cyc - resp.log[li].cyc) <= longint'(m.ta_timeout)) begin
      if (resp.log[li].req.wr)
        written[{resp.log[li].req.table_id, resp.log[li].req.index}] = resp.log[li].req.wdata;
      else if (written.exists({resp.log[li].req.table_id, resp.log[li].req.index})) begin
        check(resp.log[li].rdata == written[{resp.log[li].req.table_id, resp.log[li].req.index}],
              "read answer differs from the data written");
        check(
            {m.ta_rdata[3], m.ta_rdata[2], m.ta_rdata[1], m.ta_rdata[0]} ==
              written[{resp.log[li].req.table_id, resp.log[li].req.index}],
            "TA_RDATA differs from the data written to the entry");
      end
    end
  endtask

  virtual task body();
    logic [19:0] idx[$];
    logic [ 7:0] tb [$];
    core.init_done = 1'b1;
    repeat (3) @(negedge core.clk);
    m.init_done = 1'b1;
    m.irq_status[5] = 1'b1;
    resp.random_default = 1'b0;
    resp.b2b = $test$plusargs("b2b");
    // Round trips: write a few entries, read them back
    for (int i = 0; i < 8; i++) begin
      idx.push_back(20'($urandom));
      tb.push_back(rand_table());
      access (tb[i], 1'b1, idx[i], {$urandom, $urandom, $urandom, $urandom}, $urandom % 30);
    end
    for (int i = 0; i < 8; i++) access (tb[i], 1'b0, idx[i], '0, $urandom % 30);
    // Answers in cycle 0 and 1 and after long delays
    access (8'h90, 1'b0, 20'h3, '0, 0);
    access (8'h90, 1'b0, 20'h3, '0, 1);
    access (8'h60, 1'b1, 20'h5, {4{$urandom}}, 0);
    access (8'h60, 1'b0, 20'h5, '0, 2000);
    // Unit errors: SLVERR, DONE and ERR, answer data kept
    access (8'h90, 1'b1, 20'h1, {4{$urandom}}, 4, 1'b1);
    access (8'h92, 1'b0, 20'hFFFFF, '0, 0, 1'b1);
    // Timeouts with a short TA_TIMEOUT: no answer; at the limit; one cycle late
    wr(16'h0108, 32'd20);
    access (8'hEE, 1'b0, 20'h7, '0, -1);
    access (8'h30, 1'b0, 20'h7, '0, 20);
    access (8'h30, 1'b0, 20'h7, '0, 21);
    // The late answer of the last access, sent again during the next one: ignored
    access (8'h30, 1'b0, 20'h8, '0, 6, 1'b0, 1'b1);
    // A spurious answer with a wrong tag before the real one: ignored
    access (8'h34, 1'b0, 20'h9, '0, 9, 1'b0, 1'b0, 1'b1);
    // Late answer after a timeout, then an error answer
    access (8'h34, 1'b0, 20'h9, '0, 40);
    access (8'h34, 1'b0, 20'h9, '0, 5, 1'b1, 1'b1, 1'b1);
    // TA_TIMEOUT = 0: only an answer in cycle 0 counts
    wr(16'h0108, 32'd0);
    access (8'h10, 1'b0, 20'h1, '0, 0);
    access (8'h10, 1'b0, 20'h1, '0, 1);
    access (8'h10, 1'b0, 20'h1, '0, -1);
    // Reset value of TA_TIMEOUT (4096 cycles): no answer, then an answer at 4096
    wr(16'h0108, 32'd4096);
    begin
      longint t0;
      t0 = core.cyc;
      access (8'hEE, 1'b0, 20'h2, '0, -1);
      check(core.cyc - t0 >= 4096, "timeout ended before 4096 core cycles");
    end
    access (8'h50, 1'b0, 20'h2, '0, 4096);
    // A read issued while TA_CTRL waits is answered after the access ends
    begin
      logic [1:0] bresp;
      int unsigned li;
      logic [31:0] d;
      ta_window(20'h44, {4{32'hA5A5_0000}});
      resp.push(400);
      li = resp.log.size();
      fork
        ta_go({22'b0, 2'b01, 8'h60}, 4'hF, bresp);
        begin
          wait (resp.log.size() > li);
          rd(16'h0018, d);
          check(drv.r_time > resp.log[li].rsp_time,
                "a read issued during a table access was answered before the access ended");
        end
      join
    end
    // TA_CTRL with random strobes (the access starts with TA_CTRL as it stands after them)
    for (int i = 0; i < 12; i++) begin
      access (rand_table(), 1'($urandom), 20'($urandom), {$urandom, $urandom, $urandom, $urandom},
              $urandom % 10, 1'b0, 1'b0, 1'b0, 1'($urandom), 4'($urandom));
    end
    // Past the tag wrap (tags 1..15, 0, 1, ...): many short accesses
    for (int i = 0; i < 20; i++) begin
      access (rand_table(), 1'($urandom), 20'($urandom), {$urandom, $urandom, $urandom, $urandom},
              $urandom % 4, ($urandom % 5) == 0);
    end
    dump_check();
    check_irq_level();
    check(n_timeouts >= 6 && n_unit_err >= 3, "too few timeouts or unit errors exercised");
  endtask
endclass : ita_ctl_test_ta
