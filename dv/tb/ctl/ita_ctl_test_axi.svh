// ita_ctl_test_axi: the AXI4-Lite channels of the control slave, driven signal by signal
// (not through ita_ctl_axi_drv), against the chapter "Control unit" (Function): AW, W and AR
// are accepted independently and in any order, each into one holding register whose ready is
// low while it is full; B and R are held until taken; a read completes while a write waits
// for its W or AW, or for its B to be taken, and a write completes while R is held; when a
// complete write and a read become ready in the same cycle they alternate (the kind that did
// not start last goes first, seen through SCRATCH: a read after the write returns the new
// value). Every handshake and wait is bounded.
class ita_ctl_test_axi extends ita_ctl_test_base;
  int unsigned bound = 400;  // ctrl cycles for any expected handshake

  function new(virtual ita_tb_ctl_axi_if axi, virtual ita_tb_ctl_core_if core, int unsigned nports,
               int unsigned lanes, int unsigned nqueues, int unsigned ncells,
               int unsigned max_frame, int unsigned npds);
    super.new(axi, core, nports, lanes, nqueues, ncells, max_frame, npds);
    name = "axi";
  endfunction

  task automatic nedge();
    @(negedge axi.clk);
    #1;
  endtask

  // Presents AW until it is taken; c = ctrl cycle of the handshake edge.
  task automatic aw_hs(logic [15:0] addr, output longint c);
    int unsigned n;
    axi.awvalid = 1'b1;
    axi.awaddr  = addr;
    n           = 0;
    while (!axi.awready && n < bound) begin
      nedge();
      n++;
    end
    check(axi.awready, $sformatf("AW of %h not taken in %0d cycles", addr, bound));
    c = axi.cyc + 1;
    nedge();
    axi.awvalid = 1'b0;
    axi.awaddr  = 16'($urandom);
  endtask

  task automatic w_hs(logic [31:0] d, output longint c);
    int unsigned n;
    axi.wvalid = 1'b1;
    axi.wdata  = d;
    axi.wstrb  = 4'hF;
    n          = 0;
    while (!axi.wready && n < bound) begin
      nedge();
      n++;
    end
    check(axi.wready, $sformatf("W of %h not taken in %0d cycles", d, bound));
    c = axi.cyc + 1;
    nedge();
    axi.wvalid = 1'b0;
    axi.wdata  = $urandom;
  endtask

  task automatic ar_hs(logic [15:0] addr, output longint c);
    int unsigned n;
    axi.arvalid = 1'b1;
    axi.araddr  = addr;
    n           = 0;
    while (!axi.arready && n < bound) begin
      nedge();
      n++;
    end
    check(axi.arready, $sformatf("AR of %h not taken in %0d cycles", addr, bound));
    c = axi.cyc + 1;
    nedge();
    axi.arvalid = 1'b0;
    axi.araddr  = 16'($urandom);
  endtask

  // Waits for BVALID, holds BREADY low for `hold` more cycles (B must stay valid and stable),
  // then takes B.
  task automatic b_get(int unsigned hold, output logic [1:0] resp);
    int unsigned n;
    n = 0;
    axi.bready = 1'b0;
    while (!axi.bvalid && n < bound) begin
      nedge();
      n++;
    end
    check(axi.bvalid, "no B");
    resp = axi.bresp;
    repeat (hold) begin
      nedge();
      check(axi.bvalid && axi.bresp == resp, "B changed before BREADY");
    end
    axi.bready = 1'b1;
    nedge();
    axi.bready = 1'b0;
    nedge();
    check(!axi.bvalid, "B still valid after its handshake (no second write was issued)");
  endtask

  task automatic r_get(int unsigned hold, output logic [31:0] data, output logic [1:0] resp);
    int unsigned n;
    n = 0;
    axi.rready = 1'b0;
    while (!axi.rvalid && n < bound) begin
      nedge();
      n++;
    end
    check(axi.rvalid, "no R");
    data = axi.rdata;
    resp = axi.rresp;
    repeat (hold) begin
      nedge();
      check(axi.rvalid && axi.rdata == data && axi.rresp == resp, "R changed before RREADY");
    end
    axi.rready = 1'b1;
    nedge();
    axi.rready = 1'b0;
  endtask

  // Watches `cycles` control cycles: the ready of a full holding register stays low, no
  // response appears on a channel that has none due.
  task automatic expect_quiet(int unsigned cycles, bit aw_full, bit w_full, bit ar_full, bit no_b,
                              bit no_r, string what);
    repeat (cycles) begin
      nedge();
      if (aw_full) check(!axi.awready, {what, ": AWREADY high with AW held"});
      if (w_full) check(!axi.wready, {what, ": WREADY high with W held"});
      if (ar_full) check(!axi.arready, {what, ": ARREADY high with AR held"});
      if (no_b) check(!axi.bvalid, {what, ": B without a complete write"});
      if (no_r) check(!axi.rvalid, {what, ": R without a read"});
    end
  endtask

  // Reads and checks SCRATCH through raw AR and R.
  task automatic rd_scratch(logic [31:0] exp, string what);
    longint c;
    logic [31:0] d;
    logic [1:0] r;
    ar_hs(16'h0018, c);
    r_get(0, d, r);
    check(r == 2'b00 && d == exp, $sformatf(
          "%s: SCRATCH read %h (%0b), expected %h", what, d, r, exp));
  endtask

  // AW, W and AR presented in the same cycle while idle; the read of SCRATCH returns the
  // old value if it went first, the new one if the write did.
  task automatic race(logic [31:0] oldv, logic [31:0] newv, bit read_first);
    longint ca;
    longint cw;
    longint cr;
    logic [31:0] d;
    logic [1:0] r;
    logic [1:0] br;
    check(axi.awready && axi.wready && axi.arready, "holding registers not free before a race");
    fork
      aw_hs(16'h0018, ca);
      w_hs(newv, cw);
      ar_hs(16'h0018, cr);
    join
    check(ca == cw && cw == cr, $sformatf("AW, W, AR taken in cycles %0d %0d %0d", ca, cw, cr));
    fork
      b_get(0, br);
      r_get(0, d, r);
    join
    check(br == 2'b00 && r == 2'b00, "race: error response");
    check(d == (read_first ? oldv : newv), $sformatf(
          "write and read ready together: read returned %h, expected the %s value",
          d,
          read_first ? "old" : "new"
          ));
  endtask

  virtual task body();
    longint c;
    longint c2;
    logic [31:0] d;
    logic [1:0] r;
    logic [31:0] d0;
    logic [31:0] d1;
    logic [31:0] d2;
    logic [31:0] d3;
    int unsigned n;
    core.init_done = 1'b1;
    repeat (3) @(negedge core.clk);
    m.init_done = 1'b1;
    m.irq_status[5] = 1'b1;
    resp.random_default = 1'b0;
    drv.idle();
    nedge();
    d0 = $urandom;
    d1 = $urandom;
    d2 = $urandom;
    d3 = $urandom;
    wr(16'h0018, d0);
    drv.idle();
    nedge();
    // (1) W before AW: the W is held, a second W is refused, no B; a read completes meanwhile.
    w_hs(d1, c);
    axi.wvalid = 1'b1;  // the second W stays offered
    axi.wdata  = d2;
    axi.wstrb  = 4'hF;
    expect_quiet(30, 1'b0, 1'b1, 1'b0, 1'b1, 1'b1, "W without AW");
    rd_scratch(d0, "read while a write waits for its AW");
    check(!axi.wready && !axi.bvalid, "W2 taken or B given while AW is missing");
    // (2) AW arrives: write 1 completes; its B is held back, so write 2 (W2 now taken, AW2
    // taken) cannot start and a third AW is refused; a read still completes and sees d1.
    aw_hs(16'h0018, c);
    begin
      int unsigned n;
      n = 0;
      while (!(axi.wvalid && axi.wready) && n < bound) begin
        nedge();
        n++;
      end
      check(axi.wready, "the second W was not taken after the first write started");
      nedge();
      axi.wvalid = 1'b0;
    end
    n = 0;
    while (!axi.bvalid && n < bound) begin
      nedge();
      n++;
    end
    check(axi.bvalid, "no B for write 1");
    aw_hs(16'h0018, c);  // AW2 into the holding register
    axi.awvalid = 1'b1;  // AW3 offered, must wait
    axi.awaddr  = 16'h0018;
    expect_quiet(30, 1'b1, 1'b1, 1'b0, 1'b0, 1'b1, "write 2 behind an untaken B");
    check(axi.bvalid, "B of write 1 dropped before BREADY");
    rd_scratch(d1, "read while B is held");
    // Take B1; write 2 then runs; AW3 is taken once AW2 has started.
    b_get(0, r);
    check(r == 2'b00, "write 1 BRESP");
    begin
      int unsigned n;
      n = 0;
      while (!axi.awready && n < bound) begin
        nedge();
        n++;
      end
      check(axi.awready, "AW3 not taken after write 2 started");
      nedge();
      axi.awvalid = 1'b0;
    end
    b_get(5, r);
    check(r == 2'b00, "write 2 BRESP");
    rd_scratch(d2, "after write 2");
    // AW3 completes with W3.
    w_hs(d3, c);
    b_get(0, r);
    check(r == 2'b00, "write 3 BRESP");
    rd_scratch(d3, "after write 3");
    // (3) R held: AR2 is taken into the holding register, AR3 refused; a write completes.
    ar_hs(16'h0018, c);
    n = 0;
    while (!axi.rvalid && n < bound) begin
      nedge();
      n++;
    end
    ar_hs(16'h0000, c);  // AR2 (ID) held
    axi.arvalid = 1'b1;  // AR3 (VERSION) offered
    axi.araddr  = 16'h0004;
    expect_quiet(30, 1'b0, 1'b0, 1'b1, 1'b1, 1'b0, "read 2 behind an untaken R");
    fork
      aw_hs(16'h0018, c);
      w_hs(d0, c2);
    join
    b_get(0, r);
    check(r == 2'b00, "write during a held R: BRESP");
    r_get(3, d, r);
    check(d == d3 && r == 2'b00, $sformatf("read 1: %h, expected %h", d, d3));
    begin
      int unsigned n;
      n = 0;
      while (!axi.arready && n < bound) begin
        nedge();
        n++;
      end
      check(axi.arready, "AR3 not taken after read 2 started");
      nedge();
      axi.arvalid = 1'b0;
    end
    r_get(2, d, r);
    check(d == 32'h4954_4553 && r == 2'b00, $sformatf("read 2 (ID): %h", d));
    r_get(0, d, r);
    check(d == 32'h0001_0000 && r == 2'b00, $sformatf("read 3 (VERSION): %h", d));
    rd_scratch(d0, "after the write during a held R");
    // (4) A write and a read ready in the same cycle alternate with the last start.
    m.scratch = d0;
    for (int i = 0; i < 8; i++) begin
      logic [31:0] v;
      v = $urandom;
      if (i % 2 == 0) begin
        // Last start a write: the read goes first
        fork
          aw_hs(16'h0018, c);
          w_hs(m.scratch, c2);
        join
        b_get(0, r);
        race(m.scratch, v, 1'b1);
      end else begin
        // Last start a read: the write goes first
        ar_hs(16'h0000, c);
        r_get(0, d, r);
        race(m.scratch, v, 1'b0);
      end
      m.scratch = v;
    end
    drv.idle();
    nedge();
    dump_check();
  endtask
endclass : ita_ctl_test_axi
