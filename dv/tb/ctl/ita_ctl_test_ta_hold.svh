// ita_ctl_test_ta_hold: a control-domain reset during a table access (chapter "Control unit",
// Hazards: control reset against the core side). A TA_CTRL write starts an access A; once
// its request is on the bus, the control domain (and the master) is reset for two control
// cycles (the minimum of the chapter "Integration", Resets) or up to six; the chapter says A
// is not stopped: it ends with its answer or its timeout, its outcome goes to TA_STATUS,
// TA_RDATA and, on a timeout, the interrupt status, and nobody is answered for it; other
// requests are served meanwhile; a TA_CTRL write that comes while A is open waits until A
// has ended (state ST_TA_HOLD) and then starts its own access. Variants, each with A's
// outcome (OKAY, unit error or timeout) unlike the outcome planned for the later write:
//   hold     a TA_CTRL write in the first control cycle after the reset, while A is open:
//            its request leaves after A's end (within 4 core cycles), with the next tag and
//            the window; B, TA_STATUS and TA_RDATA are its own access's outcome, never A's;
//            IRQ_STATUS bit 4 is set if A timed out
//   window   as hold, with TA_INDEX and TA_WDATA written after the reset (served while A is
//            open) and TA_CTRL with random strobes
//   timeout  as hold, A never answered: the write starts after A's timeout
//   observe  no write: while A is open, TA_STATUS reads DONE = ERR = TIMEOUT = 0 with A's tag
//            and SCRATCH is written and read (served before A's end); after A's end
//            TA_STATUS, TA_RDATA and IRQ_STATUS show A's outcome; then a normal access
//   edge     A answered 0 to 60 core cycles after its request, so that it ends during the
//            reset, before the write arrives or while it waits: the request of the write
//            leaves only after A's end, and B is its own outcome
//   twice    a second control reset while the write waits behind A: that write is forgotten
//            (its TA_CTRL value stays written), the next TA_CTRL write waits behind A and
//            makes the only request after A, with the next tag.
//   +iters=N
class ita_ctl_test_ta_hold extends ita_ctl_test_base;
  int unsigned iters = 30;
  localparam int unsigned TIMEOUT = 700;  // TA_TIMEOUT of the run, core cycles
  localparam int unsigned HOLD_START = 4;  // core cycles from A's end to the held request
  int unsigned n_var[6];

  typedef enum {
    O_OK,
    O_ERR,
    O_TIMEOUT
  } outcome_e;

  function new(virtual ita_tb_ctl_axi_if axi, virtual ita_tb_ctl_core_if core, int unsigned nports,
               int unsigned lanes, int unsigned nqueues, int unsigned ncells,
               int unsigned max_frame, int unsigned npds);
    super.new(axi, core, nports, lanes, nqueues, ncells, max_frame, npds);
    name = "ta_hold";
    void'($value$plusargs("iters=%d", iters));
    foreach (n_var[i]) n_var[i] = 0;
  endfunction

  function logic [7:0] rand_table();
    logic [7:0] t[$] = '{8'h10, 8'h30, 8'h50, 8'h60, 8'h90, 8'h91, 8'h92};
    return t[$urandom%t.size()];
  endfunction

  function logic [31:0] rand_ctrl();
    return {22'b0, 1'($urandom), 1'($urandom), rand_table()} | (32'($urandom) & 32'hFFFF_FC00);
  endfunction

  // Plans the responder's answer for an outcome: delay in core cycles, -1 for none.
  function void plan(outcome_e o, int delay);
    case (o)
      O_OK: resp.push(delay, 1'b0);
      O_ERR: resp.push(delay, 1'b1);
      default: resp.push(-1);
    endcase
  endfunction

  // An outcome whose BRESP differs from o's (OKAY against SLVERR).
  function outcome_e unlike(outcome_e o);
    if (o == O_OK) return ($urandom % 2) ? O_ERR : O_TIMEOUT;
    return O_OK;
  endfunction

  // The control domain and the master reset for len control cycles.
  task automatic ctrl_reset(int unsigned len);
    axi.rst_n = 1'b0;
    drv.reset();
    repeat (len) @(negedge axi.clk);
    axi.rst_n = 1'b1;
  endtask

  function int unsigned reset_len();
    return ($urandom % 2) ? 2 : 2 + $urandom % 5;
  endfunction

  // Starts access A with a TA_CTRL write that the reset will cut off; waits for A's request
  // and k more control cycles. Returns A's log index and its end cycle (answer or timeout).
  task automatic start_a(outcome_e o, int delay, int unsigned k, output int unsigned li,
                         output longint a_end);
    logic [ 31:0] ctrl;
    logic [  1:0] r;
    bit           ta_start;
    logic [127:0] wd;
    ta_window(20'($urandom), {$urandom, $urandom, $urandom, $urandom});
    ctrl = rand_ctrl();
    void'(m.apply_write(16'h0100, ctrl, 4'hF, ta_start));
    plan(o, delay);
    li = resp.log.size();
    fork : f_a
      drv.write(16'h0100, ctrl, 4'hF, r);
      begin
        wait (resp.log.size() > li);
        repeat (k) @(negedge axi.clk);
      end
    join_any
    disable f_a;
    n_ta++;
    wd = {m.ta_wdata[3], m.ta_wdata[2], m.ta_wdata[1], m.ta_wdata[0]};
    check(
        resp.log[li].req.tag == 16'(n_ta) && resp.log[li].req.table_id ==
            table_id_e'(m.ta_ctrl[7:0]) && resp.log[li].req.wr == m.ta_ctrl[8] &&
            resp.log[li].req.clr == m.ta_ctrl[9] && resp.log[li].req.index == m.ta_index &&
            resp.log[li].req.wdata == wd,
        $sformatf(
        "access A: request %p, expected tag %0d and the window", resp.log[li].req, 16'(n_ta)));
    if (o == O_TIMEOUT) a_end = resp.log[li].cyc + TIMEOUT;
    else a_end = resp.log[li].cyc + delay;
  endtask

  // A's outcome in the model once it has ended: TA_STATUS with A's tag, TA_RDATA, IRQ bit 4.
  task automatic a_outcome(int unsigned li, outcome_e o, int unsigned a_tag);
    if (o == O_TIMEOUT) begin
      m.ta_status = {8'b0, 16'(a_tag), 5'b0, 3'b100};
      for (int i = 0; i < 4; i++) m.ta_rdata[i] = '0;
      m.irq_status[4] = 1'b1;
    end else begin
      m.ta_status = {8'b0, 16'(a_tag), 5'b0, 1'b0, (o == O_ERR), 1'b1};
      for (int i = 0; i < 4; i++) m.ta_rdata[i] = resp.log[li].rdata[32*i+:32];
    end
  endtask

  // The TA_CTRL write after the reset (ta_go checks its request, B, TA_STATUS and TA_RDATA
  // against its own answer); then the timing of its request against A's end.
  task automatic later_write(outcome_e o2, logic [3:0] strb, longint a_end, bit held);
    logic [1:0] bresp;
    int unsigned li2;
    li2 = resp.log.size();
    plan(o2, $urandom % 30);
    drv.max_delay = 0;
    ta_go(rand_ctrl(), strb, bresp);
    drv.max_delay = 4;
    check(bresp == ((o2 == O_OK) ? 2'b00 : 2'b10), $sformatf(
          "TA_CTRL after the reset: BRESP %0b, its own access's outcome is %s", bresp, o2.name()));
    if (resp.log.size() > li2) begin
      check(resp.log[li2].cyc > a_end, $sformatf(
            "request of the later write in core cycle %0d, before the end of A (%0d)",
            resp.log[li2].cyc,
            a_end
            ));
      if (held) begin
        check(resp.log[li2].cyc <= a_end + HOLD_START, $sformatf(
              "held request %0d core cycles after the end of A, more than %0d",
              resp.log[li2].cyc - a_end,
              HOLD_START
              ));
      end
    end
  endtask

  task automatic wait_core(longint cyc);
    while (core.cyc <= cyc) @(negedge core.clk);
  endtask

  task automatic iteration(int unsigned var_k);
    outcome_e o1;
    outcome_e o2;
    int unsigned li;
    longint a_end;
    int delay;
    int unsigned a_tag;
    n_var[var_k]++;
    wr(16'h0204, 32'h0000_0010);  // IRQ_STATUS bit 4 clear: A's timeout shows afresh
    case (var_k)
      2: o1 = O_TIMEOUT;
      4: o1 = ($urandom % 2) ? O_OK : O_ERR;
      5: o1 = ($urandom % 2) ? O_OK : O_ERR;
      default: begin
        case ($urandom % 3)
          0: o1 = O_OK;
          1: o1 = O_ERR;
          default: o1 = O_TIMEOUT;
        endcase
      end
    endcase
    o2 = unlike(o1);
    case (var_k)
      4: delay = $urandom % 61;
      5: delay = 450 + $urandom % 150;
      default: delay = 250 + $urandom % 350;
    endcase
    start_a(o1, delay, (var_k == 4) ? 0 : $urandom % 20, li, a_end);
    a_tag = n_ta;
    ctrl_reset(reset_len());
    repeat ($urandom % 3) @(negedge axi.clk);
    case (var_k)
      0, 2: later_write(o2, 4'hF, a_end, 1'b1);
      1: begin
        ta_window(20'($urandom), {$urandom, $urandom, $urandom, $urandom});
        check(core.cyc < a_end, "window writes not served while A was open (test timing)");
        later_write(o2, 4'($urandom), a_end, 1'b1);
      end
      3: begin
        logic [31:0] d;
        m.ta_status = {8'b0, 16'(a_tag), 8'b0};  // cleared at A's start
        rd_chk(16'h010C);
        wr(16'h0018, $urandom);
        rd_chk(16'h0018);
        check(core.cyc < a_end, "reads and writes not served while A was open");
        wait_core(a_end + 2);
        a_outcome(li, o1, a_tag);
        rd_chk(16'h010C);
        for (int i = 0; i < 4; i++) rd_chk(16'h0120 + 16'(4 * i));
        rd_chk(16'h0204);
        ta_window(20'($urandom), {$urandom, $urandom, $urandom, $urandom});
        later_write(o2, 4'hF, a_end, 1'b0);
      end
      4: later_write(o2, 4'hF, a_end, 1'b0);
      default: begin
        // The write W waits behind A; a second reset forgets it; the next write waits too.
        logic        [31:0] ctrl_w;
        logic        [ 1:0] r;
        bit                 ta_start;
        int unsigned        li_w;
        ctrl_w = rand_ctrl();
        li_w   = resp.log.size();
        fork : f_w
          drv.write(16'h0100, ctrl_w, 4'hF, r);
          repeat (15) @(negedge axi.clk);
        join_any
        disable f_w;
        void'(m.apply_write(16'h0100, ctrl_w, 4'hF, ta_start));
        check(core.cyc < a_end, "second reset after the end of A (test timing)");
        ctrl_reset(reset_len());
        repeat ($urandom % 3) @(negedge axi.clk);
        check(resp.log.size() == li_w, "a request while the write waited behind A");
        later_write(o2, 4'($urandom), a_end, 1'b1);
      end
    endcase
    // A's timeout, if any, is in IRQ_STATUS (the later write's, too)
    if (o1 == O_TIMEOUT) m.irq_status[4] = 1'b1;
    rd_chk(16'h0204);
    wait (resp.busy == 0);
  endtask

  virtual task body();
    core.init_done = 1'b1;
    repeat (3) @(negedge core.clk);
    m.init_done = 1'b1;
    m.irq_status[5] = 1'b1;
    resp.random_default = 1'b0;
    wr(16'h0108, TIMEOUT);
    for (int i = 0; i < int'(iters); i++) iteration(i % 6);
    dump_check();
    check_config();
    check_irq_level();
    $display("%s: variants %p", name, n_var);
    foreach (n_var[i]) check(n_var[i] > 0, $sformatf("variant %0d not run", i));
  endtask
endclass : ita_ctl_test_ta_hold
