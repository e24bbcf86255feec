// ita_ctl_test_ts: the 64-bit timestamp of the chapter "Registers" (TS_LO, TS_HI) across the
// carries: the counter is loaded (by the bench top) with values shortly before the wrap of
// its low half, before the wrap of all 64 bits and at random points, and then read as TS_LO
// followed by TS_HI, again and again, until well past the wrap. Each TS_LO must equal the
// count at some core cycle of its read (the count advances by one per core cycle from the
// loaded value); each TS_HI must be the upper half of that same 64-bit value (captured by the
// TS_LO read, so a later TS_HI read returns it unchanged while the counter runs on). The
// bench checks the 64-bit count and o_ts step by one every cycle.
class ita_ctl_test_ts extends ita_ctl_test_base;
  function new(virtual ita_tb_ctl_axi_if axi, virtual ita_tb_ctl_core_if core, int unsigned nports,
               int unsigned lanes, int unsigned nqueues, int unsigned ncells,
               int unsigned max_frame, int unsigned npds);
    super.new(axi, core, nports, lanes, nqueues, ncells, max_frame, npds);
    name = "ts";
  endfunction

  logic [63:0] load_val;
  longint load_cyc;  // core cycle count at the load: the count is load_val + (cyc - load_cyc)

  // The bench top loads at the falling edge after ts_load rises (set here between edges).
  task automatic load(logic [63:0] v);
    @(negedge core.clk);
    #1;
    core.ts_load_val = v;
    core.ts_load = 1'b1;
    @(negedge core.clk);
    #1;
    core.ts_load = 1'b0;
    load_val = v;
    load_cyc = core.cyc;
  endtask

  // One TS_LO then TS_HI read; returns the 64-bit value they form.
  task automatic pair(output logic [63:0] v);
    logic [31:0] lo;
    logic [31:0] hi;
    logic [31:0] hi2;
    logic [1:0] r;
    logic [63:0] e0;
    logic [63:0] e1;
    logic [63:0] x;
    longint c0;
    longint c1;
    c0 = core.cyc;
    drv.read(16'h0020, lo, r);
    c1 = core.cyc;
    check(r == 2'b00, "TS_LO read: SLVERR");
    e0 = load_val + 64'(c0 - load_cyc);
    e1 = load_val + 64'(c1 - load_cyc);
    // The 64-bit value in [e0, e1] whose low half was read (the window is far shorter than
    // 2**32 cycles, so there is one).
    x  = {e0[63:32], lo};
    if (x < e0) x = x + 64'h1_0000_0000;
    check(x <= e1, $sformatf("TS_LO %h outside the count %h..%h of its read", lo, e0, e1));
    drv.read(16'h0024, hi, r);
    check(r == 2'b00 && hi == x[63:32], $sformatf(
          "TS_HI %h after TS_LO %h, expected %h", hi, lo, x[63:32]));
    repeat ($urandom % 40) @(negedge core.clk);
    drv.read(16'h0024, hi2, r);
    check(hi2 == hi, $sformatf("TS_HI changed from %h to %h without a TS_LO read", hi, hi2));
    v = {hi, lo};
  endtask

  task automatic sweep(logic [63:0] start, int unsigned reads);
    logic [63:0] v;
    logic [63:0] prev;
    bit crossed;
    load(start);
    prev    = start;
    crossed = 1'b0;
    for (int unsigned i = 0; i < reads; i++) begin
      pair(v);
      // Monotonic modulo 2**64, and the high half moved on after a wrap of the low half.
      check((v - prev) < 64'h1_0000, $sformatf("timestamp %h after %h", v, prev));
      if (v[63:32] != start[63:32]) crossed = 1'b1;
      prev = v;
    end
    check(crossed, $sformatf("reads from %h never saw the high half change", start));
  endtask

  virtual task body();
    core.init_done = 1'b1;
    repeat (3) @(negedge core.clk);
    m.init_done = 1'b1;
    m.irq_status[5] = 1'b1;
    // Low-half wrap from a zero high half, a 64-bit wrap, and random high halves
    sweep(64'h0000_0000_FFFF_FE00, 40);
    sweep(64'hFFFF_FFFF_FFFF_FE00, 40);
    for (int i = 0; i < 4; i++) sweep({$urandom, 32'hFFFF_FC00 | 32'($urandom % 256)}, 60);
    // Loads exactly at the wrap flag's cycles (low half at all ones but one, and at all ones)
    sweep(64'h0000_0007_FFFF_FFFE, 4);
    sweep(64'h0000_0007_FFFF_FFFF, 4);
    // After a core reset the count starts at zero again and TS_HI reads 0.
    begin
      logic [31:0] d;
      logic [ 1:0] r;
      @(negedge core.clk);
      core.rst_n = 1'b0;
      repeat (10) @(negedge core.clk);
      core.rst_n = 1'b1;
      load_val = 0;
      load_cyc = core.cyc;
      n_ta = 0;
      repeat (20) @(negedge axi.clk);
      drv.read(16'h0024, d, r);
      check(r == 2'b00 && d == 0, $sformatf("TS_HI after a core reset: %h", d));
      m.reset();
      m.init_done = 1'b1;
      m.irq_status[5] = 1'b1;
    end
    dump_check();
  endtask
endclass : ita_ctl_test_ts
