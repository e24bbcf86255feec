// ita_ctl_test_regs: every register of the chapter "Registers": reset values, read-write
// registers with random data and strobes (PORT_MAX_LEN saturation, router MAC commit on the
// upper half), read-only registers unchanged by writes (OKAY), unmapped addresses (every word
// of the global, table-access and interrupt blocks and the per-port blocks, and random
// addresses anywhere, with random low address bits) answered SLVERR with data 0 on reads
// and on writes without effect, STATUS.INIT_DONE and interrupt event 5 (also when the
// init-done input falls and rises again), the timestamp, and the configuration outputs after
// each write.
class ita_ctl_test_regs extends ita_ctl_test_base;
  function new(virtual ita_tb_ctl_axi_if axi, virtual ita_tb_ctl_core_if core, int unsigned nports,
               int unsigned lanes, int unsigned nqueues, int unsigned ncells,
               int unsigned max_frame, int unsigned npds);
    super.new(axi, core, nports, lanes, nqueues, ncells, max_frame, npds);
    name = "regs";
  endfunction

  task automatic rw_random(logic [15:0] addr, int n);
    for (int i = 0; i < n; i++) begin
      logic [31:0] d;
      d = $urandom;
      if (i % 4 == 0) d = '1;
      if (i % 4 == 1) d = '0;
      wr(addr | 16'($urandom % 4), d, (i < 2) ? 4'hF : 4'($urandom));
      rd_chk(addr | 16'($urandom % 4));
    end
  endtask

  task automatic ts_check();
    logic [31:0] t0;
    logic [31:0] t1;
    longint c0;
    longint c1;
    c0 = core.cyc;
    rd(16'h0020, t0);
    c1 = core.cyc;
    // The value is the count at the read's execution, between the two samples of o_ts.
    check(t0 >= 32'(c0 - ts_base) && t0 <= 32'(c1 - ts_base), $sformatf(
          "TS_LO %0d outside the cycles of its read %0d..%0d", t0, c0 - ts_base, c1 - ts_base));
    repeat (100) @(negedge core.clk);
    rd(16'h0020, t1);
    check(t1 >= t0 + 100, $sformatf("TS_LO %0d then %0d: not advancing", t0, t1));
    rd_chk(16'h0024);  // TS_HI as captured: 0 in a run shorter than 2**32 cycles
  endtask

  longint ts_base;

  virtual task body();
    logic [31:0] d;
    // Reset values (init done still low)
    dump_check();
    check_config();
    check_irq_level();
    check(core.ts != 0, "o_ts not counting");
    // The timestamp counts core cycles from the reset release: o_ts = cycle - base.
    @(negedge core.clk);
    ts_base = core.cyc - longint'(core.ts);
    ts_check();
    // Init done: STATUS bit and interrupt event 5
    core.init_done = 1'b1;
    repeat (3) @(negedge core.clk);
    m.init_done = 1'b1;
    m.irq_status[5] = 1'b1;
    rd_chk(16'h0014);
    rd_chk(16'h0204);
    // Init done falls and rises again: STATUS follows the input, event 5 only at the rise
    wr(16'h0204, 32'h0000_0020);
    rd_chk(16'h0204);
    core.init_done = 1'b0;
    repeat (3) @(negedge core.clk);
    m.init_done = 1'b0;
    rd_chk(16'h0014);
    rd_chk(16'h0204);
    core.init_done = 1'b1;
    repeat (3) @(negedge core.clk);
    m.init_done = 1'b1;
    m.irq_status[5] = 1'b1;
    rd_chk(16'h0014);
    rd_chk(16'h0204);
    // Read-write registers
    rw_random(16'h0018, 12);  // SCRATCH
    for (int i = 0; i < 6; i++) begin  // router MAC: LO alone does not commit
      wr(16'h0030, $urandom, 4'($urandom));
      check_config();
      wr(16'h0034, $urandom, (i == 0) ? 4'hF : 4'($urandom));
      check_config();
      rd_chk(16'h0030);
      rd_chk(16'h0034);
    end
    rw_random(16'h0104, 8);  // TA_INDEX
    rw_random(16'h0108, 8);  // TA_TIMEOUT
    for (int w = 0; w < 4; w++) rw_random(16'h0110 + 16'(4 * w), 4);
    rw_random(16'h0208, 8);  // IRQ_MASK
    for (int u = 0; u < ita_ctl_reg_model::IRQ_UNITS; u++) rw_random(16'h0284 + 16'(8 * u), 4);
    wr(16'h0208, 32'hFFFF_FFFF);
    for (int p = 0; p < nports; p++) begin
      for (int i = 0; i < 6; i++) begin
        wr(16'h1000 + 16'(16 * p), $urandom, 4'($urandom));
        check_config();
        d = $urandom;
        if (i == 0) d = 32'hFFFF_FFFF;  // saturates at the largest frame
        if (i == 1) d = m.max_frame + 1;
        if (i == 2) d = m.max_frame;
        if (i == 3) d = 32'h0000_0040;
        wr(16'h1004 + 16'(16 * p), d, (i < 4) ? 4'hF : 4'($urandom));
        check_config();
        rd_chk(16'h1000 + 16'(16 * p));
        rd_chk(16'h1004 + 16'(16 * p));
      end
    end
    // Read-only registers: a write is OKAY and changes nothing
    begin
      logic [15:0] ro[$];
      ro = '{
          16'h0000,
          16'h0004,
          16'h0008,
          16'h000C,
          16'h0010,
          16'h0014,
          16'h0024,
          16'h010C,
          16'h0120,
          16'h0124,
          16'h0128,
          16'h012C,
          16'h0200,
          16'h020C
      };
      foreach (ro[i]) begin
        wr(ro[i], $urandom, 4'hF);
        rd_chk(ro[i]);
      end
      wr(16'h0020, $urandom, 4'hF);  // TS_LO: no effect on the count
      ts_check();
    end
    // Unmapped and mapped addresses: every word of the register blocks, reads; writes
    // only where unmapped (a write elsewhere is covered above)
    for (int a = 0; a < 16'h0400; a += 4) begin
      int idx;
      logic [15:0] ad;
      ad = 16'(a) | 16'($urandom % 4);
      if (m.decode(ad, idx) == ita_ctl_reg_model::K_NONE) wr(ad, $urandom, 4'($urandom));
      rd_chk(ad);
    end
    for (int a = 16'h1000; a < 16'h1000 + 16 * 16; a += 4) begin
      int idx;
      logic [15:0] ad;
      ad = 16'(a) | 16'($urandom % 4);
      if (m.decode(ad, idx) == ita_ctl_reg_model::K_NONE) wr(ad, $urandom, 4'($urandom));
      rd_chk(ad);
    end
    for (int i = 0; i < 300; i++) begin
      int idx;
      logic [15:0] ad;
      ad = 16'($urandom);
      if (m.decode(ad, idx) == ita_ctl_reg_model::K_NONE) wr(ad, $urandom, 4'($urandom));
      else if (m.decode(ad, idx) == ita_ctl_reg_model::K_TS_LO) continue;
      rd_chk(ad);
    end
    // Nothing changed behind the model's back
    dump_check();
    check_config();
    check_irq_level();
  endtask
endclass : ita_ctl_test_regs
