// ita_ctl_test_reset: resets of either domain. Core reset while idle: every access during it
// is answered SLVERR with read data 0 and changes nothing; after it every register is back
// at its reset value (the tag sequence restarts at 1). Core reset while a TA_CTRL write waits
// for a slow answer: that write ends with SLVERR. Control reset (with the master reset too)
// while idle: the core registers keep their values. With +ctrl_ta_reset, a control reset
// while a TA_CTRL write waits: afterwards register reads and writes and table accesses must
// work as before and return the right data.
class ita_ctl_test_reset extends ita_ctl_test_base;
  function new(virtual ita_tb_ctl_axi_if axi, virtual ita_tb_ctl_core_if core, int unsigned nports,
               int unsigned lanes, int unsigned nqueues, int unsigned ncells,
               int unsigned max_frame, int unsigned npds);
    super.new(axi, core, nports, lanes, nqueues, ncells, max_frame, npds);
    name = "reset";
  endfunction

  task automatic after_core_reset();
    m.reset();
    n_ta = 0;
    m.init_done = core.init_done;
    m.irq_status[5] = core.init_done;  // the init-done input rises again after the reset
  endtask

  task automatic some_traffic();
    logic [1:0] bresp;
    wr(16'h0018, $urandom);
    wr(16'h1000, $urandom, 4'($urandom));
    wr(16'h0208, $urandom);
    ta_window(20'($urandom), {$urandom, $urandom, $urandom, $urandom});
    resp.push($urandom % 20);
    ta_go({22'b0, 2'b00, 8'h90}, 4'hF, bresp);
    rd_chk(16'h0018);
  endtask

  virtual task body();
    logic [31:0] d;
    logic [ 1:0] r;
    core.init_done = 1'b1;
    repeat (3) @(negedge core.clk);
    m.init_done = 1'b1;
    m.irq_status[5] = 1'b1;
    resp.random_default = 1'b0;
    some_traffic();
    // Core reset while idle: accesses answered SLVERR with data 0, no effect
    @(negedge core.clk);
    core.rst_n = 1'b0;
    repeat (20) @(negedge axi.clk);
    for (int i = 0; i < 6; i++) begin
      drv.read(16'h0000, d, r);
      check(r == 2'b10 && d == 0, $sformatf("read in core reset: %0b %h", r, d));
      drv.write(16'h0018, $urandom, 4'hF, r);
      check(r == 2'b10, $sformatf("write in core reset: %0b", r));
      drv.write(16'h0100, 32'h90, 4'hF, r);
      check(r == 2'b10, $sformatf("TA_CTRL write in core reset: %0b", r));
    end
    check(resp.n_req == n_ta, "a table access left during the core reset");
    @(negedge core.clk);
    core.rst_n = 1'b1;
    after_core_reset();
    repeat (10) @(negedge axi.clk);
    dump_check();
    check_config();
    some_traffic();
    // Core reset while TA_CTRL waits for a slow answer: SLVERR
    begin
      int unsigned li;
      ta_window(20'h12, '1);
      resp.push(3000);
      li = resp.log.size();
      fork
        begin
          drv.write(16'h0100, 32'h0000_0060, 4'hF, r);
          check(r == 2'b10, $sformatf("TA_CTRL across a core reset: BRESP %0b", r));
        end
        begin
          wait (resp.log.size() > li);
          repeat (300) @(negedge core.clk);
          core.rst_n = 1'b0;
          repeat (30) @(negedge core.clk);
          core.rst_n = 1'b1;
        end
      join
      after_core_reset();
      // The late answer of the lost access comes while idle: it must change nothing.
      wait (resp.busy == 0);
      repeat (10) @(negedge axi.clk);
      dump_check();
      some_traffic();
    end
    // Control reset while idle (the master reset with it): registers keep their values
    repeat (5) @(negedge axi.clk);
    axi.rst_n = 1'b0;
    drv.reset();
    repeat (10) @(negedge axi.clk);
    axi.rst_n = 1'b1;
    repeat (10) @(negedge axi.clk);
    dump_check();
    some_traffic();
    // Control reset while TA_CTRL waits (+ctrl_ta_reset): the core side finishes the access
    // on its own
    if ($test$plusargs("ctrl_ta_reset")) begin
      int unsigned li;
      ta_window(20'h34, '0);
      resp.push(600);
      li = resp.log.size();
      fork : f_ctrl
        begin
          drv.write(16'h0100, 32'h0000_0030, 4'hF, r);
        end
        begin
          wait (resp.log.size() > li);
          repeat (50) @(negedge axi.clk);
        end
      join_any
      disable f_ctrl;
      n_ta++;  // the access started; its outcome is not part of the contract checked here
      axi.rst_n = 1'b0;
      drv.reset();
      repeat (10) @(negedge axi.clk);
      axi.rst_n = 1'b1;
      repeat (10) @(negedge axi.clk);
      // Register traffic right after the control reset, while the access is still open
      wr(16'h0018, 32'h1234_5678);
      rd_chk(16'h0018);
      rd_chk(16'h0000);
      wait (resp.busy == 0);
      repeat (20) @(negedge axi.clk);
      // TA_STATUS / TA_RDATA of the interrupted access: take them from the responder's log
      m.ta_status = {8'b0, 16'(n_ta), 5'b0, 3'b001};
      for (int i = 0; i < 4; i++) m.ta_rdata[i] = resp.log[li].rdata[32*i+:32];
      wr(16'h0018, 32'h8765_4321);
      rd_chk(16'h0018);
      rd_chk(16'h0008);
      rd_chk(16'h010C);
      some_traffic();
      dump_check();
    end
  endtask
endclass : ita_ctl_test_reset
