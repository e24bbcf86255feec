// ita_ctl_test_reset_random: core-domain resets at random times under random register
// traffic (chapter "Registers", General rules: an access in flight when the core domain
// enters reset is answered with SLVERR; all registers return to their reset values). Each
// epoch runs random writes, reads (one of each may be in flight at once) and table accesses
// with random answer plans while a core reset of 24 to 80 core cycles strikes at a random
// time; the traffic goes on after it. An access that no reset touched is checked against the
// register model as in the other tests; one that a reset hit must still be answered (no
// hang), and with SLVERR (read data 0) unless its answer was already on B or R before the
// reset. After every epoch a full register dump checks that the registers are at their reset
// values, changed only by the accesses made after the reset.
//   +epochs=N
class ita_ctl_test_reset_random extends ita_ctl_test_base;
  int unsigned epochs = 12;
  int unsigned n_resets = 0;
  int unsigned n_hit = 0;
  int unsigned n_hit_slverr = 0;
  int unsigned n_ops = 0;
  int unsigned ta_since = 0;  // accesses started since the last core reset
  bit stop = 1'b0;
  bit in_window = 1'b0;
  longint rst_time = 0;  // $time of the last reset assertion
  longint b_rise = 0;  // $time BVALID was last seen rising
  longint r_rise = 0;
  localparam longint CTRL_PS = 5000;

  function new(virtual ita_tb_ctl_axi_if axi, virtual ita_tb_ctl_core_if core, int unsigned nports,
               int unsigned lanes, int unsigned nqueues, int unsigned ncells,
               int unsigned max_frame, int unsigned npds);
    super.new(axi, core, nports, lanes, nqueues, ncells, max_frame, npds);
    name = "reset_random";
    void'($value$plusargs("epochs=%d", epochs));
  endfunction

  bit pulse_at[longint];  // falling edges at which an answer pulse was seen

  task automatic watch_rise();
    bit bp;
    bit rp;
    bp = 1'b0;
    rp = 1'b0;
    forever begin
      @(negedge axi.clk);
      if (axi.bvalid && !bp) b_rise = $time;
      if (axi.rvalid && !rp) r_rise = $time;
      if (axi.rsp_probe) pulse_at[$time] = 1'b1;
      bp = axi.bvalid;
      rp = axi.rvalid;
    end
  endtask

  // A hit access: answered (the driver reports a hang otherwise), SLVERR with data 0 unless
  // the answer was on the channel before the reset.
  function void hit_check(string what, logic [1:0] r, logic [31:0] d, longint rise, bit is_rd);
    n_hit++;
    check(r == 2'b00 || r == 2'b10, $sformatf("%s hit by a reset: response %0b", what, r));
    // The rise is seen at the falling edge after the rising edge that set it; an answer that
    // reached the front end in the cycle of the reset may still be taken (OKAY) at the first
    // rising edge after the reset: only a later rise must carry SLVERR.
    if (rise > rst_time + 3 * CTRL_PS / 2) begin
      check(r == 2'b10 && (!is_rd || d == 0), $sformatf(
            "%s in flight at the core reset of %0t: response %0b data %h at %0t, %s",
            what,
            rst_time,
            r,
            d,
            rise,
            "expected SLVERR"
            ));
    end
    // An OKAY response is set by an answer taken at the rising edge where B or R rose (the
    // answer pulse was seen at the falling edge before it), not by the reset.
    if (r == 2'b00) begin
      check(pulse_at.exists(rise - CTRL_PS), $sformatf(
            "%s: OKAY at %0t during the core reset of %0t without an answer", what, rise, rst_time
            ));
    end
    if (r == 2'b10) n_hit_slverr++;
  endfunction

  // Register group, for a write and a read in flight at once (order-independent values)
  function int group_of(logic [15:0] a);
    int idx;
    case (m.decode(
        a, idx
    ))
      ita_ctl_reg_model::K_SCRATCH: return 1;
      ita_ctl_reg_model::K_RMAC_LO, ita_ctl_reg_model::K_RMAC_HI: return 2;
      ita_ctl_reg_model::K_TA_INDEX, ita_ctl_reg_model::K_TA_TIMEOUT,
      ita_ctl_reg_model::K_TA_WDATA, ita_ctl_reg_model::K_TA_RDATA,
      ita_ctl_reg_model::K_TA_STATUS, ita_ctl_reg_model::K_TA_CTRL:
      return 3;
      ita_ctl_reg_model::K_IRQ_SUMMARY, ita_ctl_reg_model::K_IRQ_STATUS,
      ita_ctl_reg_model::K_IRQ_MASK, ita_ctl_reg_model::K_IRQ_PENDING,
      ita_ctl_reg_model::K_IRQ_SET, ita_ctl_reg_model::K_IRQ_USTATUS,
      ita_ctl_reg_model::K_IRQ_UMASK:
      return 4;
      ita_ctl_reg_model::K_PORT_CTRL, ita_ctl_reg_model::K_PORT_MAX_LEN: return 5;
      ita_ctl_reg_model::K_NONE: return 0;
      default: return 6;
    endcase
  endfunction

  function logic [15:0] rand_addr(bit for_write);
    logic [15:0] a[$];
    a = '{
        16'h0018,
        16'h0030,
        16'h0034,
        16'h0104,
        16'h0108,
        16'h0110,
        16'h011C,
        16'h0208,
        16'h0204,
        16'h0210,
        16'h0284,
        16'h02A4,
        16'h0280
    };
    for (int p = 0; p < nports; p++) begin
      a.push_back(16'h1000 + 16'(16 * p));
      a.push_back(16'h1004 + 16'(16 * p));
    end
    if (!for_write) begin
      a.push_back(16'h0000);
      a.push_back(16'h0014);
      a.push_back(16'h010C);
      a.push_back(16'h0120);
      a.push_back(16'h0200);
      a.push_back(16'h020C);
    end
    if ($urandom % 10 == 0) return 16'h1000 + 16'(16 * nports) + 16'($urandom % 64);
    return a[$urandom%a.size()] | 16'($urandom % 4);
  endfunction

  task automatic op_write(logic [15:0] a);
    logic [31:0] d;
    logic [3:0] strb;
    logic [1:0] r;
    bit ta_start;
    bit mapped;
    int unsigned r0;
    longint t0;
    d    = $urandom;
    strb = ($urandom % 3 == 0) ? 4'($urandom) : 4'hF;
    r0   = n_resets;
    t0   = $time;
    drv.write(a, d, strb, r);
    n_ops++;
    if (n_resets != r0 || in_window) begin
      hit_check($sformatf("write of %h", a), r, '0, (b_rise > t0) ? b_rise : $time, 1'b0);
      return;
    end
    mapped = m.apply_write(a, d, strb, ta_start);
    check(r == (mapped ? 2'b00 : 2'b10), $sformatf("write %h: BRESP %0b", a, r));
  endtask

  task automatic op_read(logic [15:0] a);
    logic [31:0] d;
    logic [31:0] exp;
    logic [1:0] r;
    bit mapped;
    int unsigned r0;
    longint t0;
    r0 = n_resets;
    t0 = $time;
    drv.read(a, d, r);
    n_ops++;
    if (n_resets != r0 || in_window) begin
      hit_check($sformatf("read of %h", a), r, d, (r_rise > t0) ? r_rise : $time, 1'b1);
      return;
    end
    mapped = m.predict_read(a, exp);
    check(r == (mapped ? 2'b00 : 2'b10) && d == exp, $sformatf(
          "read %h: %h (%0b), expected %h", a, d, r, exp));
  endtask

  task automatic op_ta();
    logic [31:0] ctrl;
    logic [1:0] r;
    bit ta_start;
    int delay;
    int unsigned r0;
    int unsigned li;
    longint t0;
    ctrl  = $urandom;
    delay = $urandom % 60;
    if ($urandom % 6 == 0) delay = -1;
    resp.push(delay, ($urandom % 5) == 0);
    li = resp.log.size();
    r0 = n_resets;
    t0 = $time;
    drv.write(16'h0100, ctrl, 4'hF, r);
    n_ops++;
    if (n_resets != r0 || in_window) begin
      hit_check("TA_CTRL write", r, '0, (b_rise > t0) ? b_rise : $time, 1'b0);
      return;
    end
    void'(m.apply_write(16'h0100, ctrl, 4'hF, ta_start));
    ta_since++;
    n_ta++;  // counted over the whole run, for the summary
    check(resp.log.size() == li + 1, "TA_CTRL write without exactly one request");
    if (resp.log.size() != li + 1) return;
    check(resp.log[li].req.tag == 16'(ta_since), $sformatf(
          "request tag %0d, expected %0d (accesses since the core reset)",
          resp.log[li].req.tag,
          16'(ta_since)
          ));
    check(
        resp.log[li].req.index == m.ta_index && resp.log[li].req.table_id ==
          table_id_e'(m.ta_ctrl[7:0]),
        "request fields differ from the window");
    if (resp.log[li].answered &&
        (resp.log[li].rsp_cyc - resp.log[li].cyc) <= longint'(m.ta_timeout)) begin
      check(r == (resp.log[li].err ? 2'b10 : 2'b00), $sformatf("TA BRESP %0b", r));
      for (int i = 0; i < 4; i++) m.ta_rdata[i] = resp.log[li].rdata[32*i+:32];
      m.ta_status = {8'b0, 16'(ta_since), 5'b0, 1'b0, resp.log[li].err, 1'b1};
      if (resp.log[li].err) n_unit_err++;
    end else begin
      check(r == 2'b10, $sformatf("TA BRESP %0b after a timeout", r));
      for (int i = 0; i < 4; i++) m.ta_rdata[i] = '0;
      m.ta_status = {8'b0, 16'(ta_since), 5'b0, 3'b100};
      m.irq_status[4] = 1'b1;
      n_timeouts++;
    end
  endtask

  task automatic traffic();
    while (!stop) begin
      while (in_window) @(negedge axi.clk);
      case ($urandom % 7)
        0, 1: begin
          logic [15:0] a;
          a = rand_addr(1'b1);
          if (group_of(a) == 3 && a[15:2] == 14'h0042) begin
            // TA_TIMEOUT: bounded values only
            logic [1:0] r;
            bit ts;
            int unsigned r0;
            logic [31:0] v;
            v  = 32'(20 + $urandom % 150);
            r0 = n_resets;
            drv.write(a, v, 4'hF, r);
            if (n_resets == r0 && !in_window) void'(m.apply_write(a, v, 4'hF, ts));
          end else begin
            op_write(a);
          end
        end
        2, 3: op_read(rand_addr(1'b0));
        4: op_ta();
        default: begin
          logic [15:0] aw;
          logic [15:0] ar;
          aw = rand_addr(1'b1);
          if (group_of(aw) == 3) aw = 16'h0018;
          do ar = rand_addr(1'b0); while (group_of(ar) == group_of(aw) && group_of(ar) != 0);
          fork
            op_write(aw);
            op_read(ar);
          join
        end
      endcase
    end
  endtask

  task automatic reset_thread();
    repeat (50 + $urandom % 1500) @(negedge core.clk);
    in_window  = 1'b1;
    core.rst_n = 1'b0;
    rst_time   = $time;
    n_resets++;
    m.reset();
    ta_since = 0;
    resp.reset();
    repeat (24 + $urandom % 57) @(negedge core.clk);
    core.rst_n = 1'b1;
    // The registers leave reset; the init-done input is high, so STATUS and interrupt event 5
    // come back a cycle later; the front end sees the core up two control cycles later.
    m.init_done = 1'b1;
    m.irq_status[5] = 1'b1;
    repeat (6) @(negedge axi.clk);
    in_window = 1'b0;
    repeat (100 + $urandom % 400) @(negedge axi.clk);
    stop = 1'b1;
  endtask

  virtual task body();
    core.init_done = 1'b1;
    repeat (3) @(negedge core.clk);
    m.init_done = 1'b1;
    m.irq_status[5] = 1'b1;
    resp.random_default = 1'b0;
    drv.timeout = 20000;
    fork
      watch_rise();
    join_none
    for (int e = 0; e < int'(epochs); e++) begin
      stop = 1'b0;
      fork
        traffic();
        reset_thread();
      join
      wait (resp.busy == 0);
      repeat (10) @(negedge axi.clk);
      dump_check();
      check_config();
      check_irq_level();
    end
    $display("reset_random: %0d core resets, %0d accesses, %0d hit by a reset (%0d SLVERR)",
             n_resets, n_ops, n_hit, n_hit_slverr);
    check(n_hit >= epochs / 2 && n_hit_slverr > 0, "too few accesses hit by a reset");
  endtask
endclass : ita_ctl_test_reset_random
