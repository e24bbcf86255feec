// ita_ctl_test_irq: interrupt aggregation: every event bit set by a one-cycle pulse of
// i_irq_evt (all 32, while masked: no pending, no summary, o_irq low), masks through
// IRQ_MASK and the per-unit masks (random values and strobes), IRQ_PENDING, IRQ_SUMMARY (unit
// bits and bit 31) and the o_irq level after each change, W1C through IRQ_STATUS and the
// per-unit status registers (bits of other units untouched), IRQ_SET (write 1 to set, reads
// 0), an event in the very cycle of a W1C of its bit (the bit stays set), the init-done
// event and the table-access timeout event.
class ita_ctl_test_irq extends ita_ctl_test_base;
  function new(virtual ita_tb_ctl_axi_if axi, virtual ita_tb_ctl_core_if core, int unsigned nports,
               int unsigned lanes, int unsigned nqueues, int unsigned ncells,
               int unsigned max_frame, int unsigned npds);
    super.new(axi, core, nports, lanes, nqueues, ncells, max_frame, npds);
    name = "irq";
  endfunction

  task automatic pulse(logic [31:0] bits);
    @(negedge core.clk);
    core.irq_evt = bits;
    @(negedge core.clk);
    core.irq_evt = '0;
    m.irq_status |= bits;
  endtask

  task automatic views();
    rd_chk(16'h0204);
    rd_chk(16'h0208);
    rd_chk(16'h020C);
    rd_chk(16'h0200);
    for (int u = 0; u < ita_ctl_reg_model::IRQ_UNITS; u++) begin
      rd_chk(16'h0280 + 16'(8 * u));
      rd_chk(16'h0284 + 16'(8 * u));
    end
    check_irq_level();
  endtask

  virtual task body();
    logic [1:0] bresp;
    // Init done rises: event 5
    views();
    core.init_done = 1'b1;
    repeat (3) @(negedge core.clk);
    m.init_done = 1'b1;
    m.irq_status[5] = 1'b1;
    views();
    wr(16'h0204, 32'hFFFF_FFFF);
    views();
    // Every bit, masked
    for (int b = 0; b < 32; b++) begin
      pulse(32'h1 << b);
      rd_chk(16'h0204);
      rd_chk(16'h020C);
    end
    views();
    // Masks, pending, summary, level
    for (int i = 0; i < 16; i++) begin
      wr(16'h0208, $urandom & $urandom, 4'($urandom));
      views();
      wr(16'h0284 + 16'(8 * ($urandom % 6)), $urandom, 4'($urandom));
      views();
    end
    // W1C
    for (int i = 0; i < 16; i++) begin
      pulse($urandom);
      wr(16'h0208, $urandom & $urandom);
      wr(16'h0204, $urandom, 4'($urandom));
      views();
      pulse($urandom & $urandom);
      wr(16'h0280 + 16'(8 * ($urandom % 6)), $urandom, 4'($urandom));
      views();
      wr(16'h0210, $urandom & $urandom & $urandom, 4'($urandom));  // IRQ_SET
      rd_chk(16'h0210);
      views();
    end
    // Each unit alone unmasked: its summary bit and the level
    wr(16'h0210, 32'hFFFF_FFFF);
    for (int u = 0; u < ita_ctl_reg_model::IRQ_UNITS; u++) begin
      wr(16'h0208, 32'hFFFF_FFFF);
      wr(16'h0284 + 16'(8 * u), 32'h0);
      views();
      wr(16'h0280 + 16'(8 * u), 32'hFFFF_FFFF);
      views();
    end
    wr(16'h0208, 32'h0000_0000);
    views();
    // An event in the same cycle as the W1C of its bit leaves the bit set
    for (int b = 0; b < 32; b += 3) begin
      wr(16'h0210, 32'h1 << b);
      core.irq_same_cycle = 32'h1 << b;
      wr(16'h0204, 32'h1 << b);
      core.irq_same_cycle = '0;
      m.irq_status[b] = 1'b1;
      check(core.same_cycle_hits > 0, "no event was driven in the cycle of the clear");
      views();
    end
    // Table-access timeout sets bit 4
    wr(16'h0204, 32'hFFFF_FFFF);
    wr(16'h0108, 32'd10);
    resp.push(-1);
    ta_go({22'b0, 2'b00, 8'hEE}, 4'hF, bresp);
    views();
    dump_check();
  endtask
endclass : ita_ctl_test_irq
