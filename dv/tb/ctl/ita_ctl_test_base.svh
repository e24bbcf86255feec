// ita_ctl_test_base: common part of the CTL tests: the AXI4-Lite master, the table-access
// responder, the register model and the checks every test uses (register read and write
// against the model, a checked table access, a full register dump, configuration outputs,
// interrupt level). A test extends it and implements body().
class ita_ctl_test_base;
  virtual ita_tb_ctl_axi_if axi;
  virtual ita_tb_ctl_core_if core;
  ita_ctl_axi_drv drv;
  ita_ctl_ta_resp resp;
  ita_ctl_reg_model m;
  int unsigned nports;
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned n_ta = 0;  // accesses since the core reset: the tag of the next is n_ta + 1
  int unsigned n_timeouts = 0;
  int unsigned n_unit_err = 0;
  int unsigned n_stale_ignored = 0;
  string name = "base";

  function new(virtual ita_tb_ctl_axi_if axi, virtual ita_tb_ctl_core_if core, int unsigned nports,
               int unsigned lanes, int unsigned nqueues, int unsigned ncells,
               int unsigned max_frame, int unsigned npds);
    this.axi    = axi;
    this.core   = core;
    this.nports = nports;
    drv         = new(axi);
    resp        = new(core);
    m           = new(nports, lanes, nqueues, ncells, max_frame, npds);
  endfunction

  function void error(string msg);
    errors++;
    if (errors <= 30) $display("ERROR: %s: %s", name, msg);
  endfunction

  function void check(bit ok, string msg);
    checks++;
    if (!ok) error(msg);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Register access against the model
  // ---------------------------------------------------------------------------------------
  task automatic rd(logic [15:0] addr, output logic [31:0] data);
    logic [31:0] exp;
    logic [ 1:0] resp_code;
    bit          mapped;
    int          idx;
    drv.read(addr, data, resp_code);
    mapped = m.predict_read(addr, exp);
    check(resp_code == (mapped ? 2'b00 : 2'b10), $sformatf(
          "read %h: RRESP %0b, expected %0b", addr, resp_code, mapped ? 2'b00 : 2'b10));
    // TS_LO counts: the tests check its value against the core cycles of the read.
    if (m.decode(addr, idx) != ita_ctl_reg_model::K_TS_LO) begin
      check(data == exp, $sformatf("read %h: RDATA %h, expected %h", addr, data, exp));
    end
  endtask

  task automatic rd_chk(logic [15:0] addr);
    logic [31:0] d;
    rd(addr, d);
  endtask

  // A write that does not start a table access.
  task automatic wr(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    logic [1:0] resp_code;
    bit mapped;
    bit ta_start;
    drv.write(addr, data, strb, resp_code);
    mapped = m.apply_write(addr, data, strb, ta_start);
    check(!ta_start, "wr() used for TA_CTRL");
    check(resp_code == (mapped ? 2'b00 : 2'b10), $sformatf(
          "write %h: BRESP %0b, expected %0b", addr, resp_code, mapped ? 2'b00 : 2'b10));
  endtask

  // Read every mapped register (and the start of each unmapped gap) and compare.
  task automatic dump_check();
    logic [15:0] a[$];
    a = '{
        16'h0000,
        16'h0004,
        16'h0008,
        16'h000C,
        16'h0010,
        16'h0014,
        16'h0018,
        16'h0024,
        16'h0030,
        16'h0034,
        16'h0100,
        16'h0104,
        16'h0108,
        16'h010C,
        16'h0110,
        16'h0114,
        16'h0118,
        16'h011C,
        16'h0120,
        16'h0124,
        16'h0128,
        16'h012C,
        16'h0200,
        16'h0204,
        16'h0208,
        16'h020C,
        16'h0210,
        16'h001C,
        16'h0028,
        16'h0038,
        16'h0130,
        16'h0214,
        16'h02D0,
        16'h0300
    };
    for (int u = 0; u < ita_ctl_reg_model::IRQ_UNITS; u++) begin
      a.push_back(16'h0280 + 16'(8 * u));
      a.push_back(16'h0284 + 16'(8 * u));
    end
    for (int p = 0; p <= nports; p++) begin
      a.push_back(16'h1000 + 16'(16 * p));
      a.push_back(16'h1004 + 16'(16 * p));
      a.push_back(16'h1008 + 16'(16 * p));
    end
    foreach (a[i]) rd_chk(a[i]);
  endtask

  // ---------------------------------------------------------------------------------------
  // Table access: window, TA_CTRL write, outcome against the responder's log
  // ---------------------------------------------------------------------------------------
  // Writes TA_CTRL (the window must be set) and checks B, the request the responder saw,
  // TA_STATUS and TA_RDATA. Returns the B response.
  task automatic ta_go(logic [31:0] ctrl, logic [3:0] strb = 4'hF, output logic [1:0] bresp);
    int unsigned log_i;
    logic [127:0] wd;
    bit ta_start;
    bit answered;
    bit in_time;
    longint lat;
    logic [31:0] exp_status;
    logic [31:0] d;
    log_i = resp.log.size();
    void'(m.apply_write(16'h0100, ctrl, strb, ta_start));
    drv.write(16'h0100, ctrl, strb, bresp);
    n_ta++;
    wd = {m.ta_wdata[3], m.ta_wdata[2], m.ta_wdata[1], m.ta_wdata[0]};
    // Exactly one request, with the window's fields and the next tag
    check(resp.log.size() == log_i + 1, $sformatf(
          "TA_CTRL write: %0d requests seen, expected 1", resp.log.size() - log_i));
    if (resp.log.size() != log_i + 1) return;
    check(resp.log[log_i].req.tag == 16'(n_ta), $sformatf(
          "request tag %0d, expected %0d", resp.log[log_i].req.tag, 16'(n_ta)));
    check(
        resp.log[log_i].req.table_id == table_id_e'(m.ta_ctrl[7:0]) &&
          resp.log[log_i].req.wr == m.ta_ctrl[8] && resp.log[log_i].req.clr == m.ta_ctrl[9] &&
          resp.log[log_i].req.index == m.ta_index && resp.log[log_i].req.wdata == wd,
        $sformatf("request fields %p differ from the window", resp.log[log_i].req));
    answered = resp.log[log_i].answered;
    lat      = resp.log[log_i].rsp_cyc - resp.log[log_i].cyc;
    in_time  = answered && (lat <= longint'(m.ta_timeout));
    if (in_time) begin
      check(bresp == (resp.log[log_i].err ? 2'b10 : 2'b00), $sformatf(
            "TA_CTRL BRESP %0b after an answer with err %0b in cycle %0d",
            bresp,
            resp.log[log_i].err,
            lat
            ));
      check(drv.b_time > resp.log[log_i].rsp_time, "B before the table-access answer");
      for (int i = 0; i < 4; i++) m.ta_rdata[i] = resp.log[log_i].rdata[32*i+:32];
      exp_status = {8'b0, 16'(n_ta), 5'b0, 1'b0, resp.log[log_i].err, 1'b1};
      if (resp.log[log_i].err) n_unit_err++;
    end else begin
      check(bresp == 2'b10, $sformatf("TA_CTRL BRESP %0b after a timeout", bresp));
      for (int i = 0; i < 4; i++) m.ta_rdata[i] = '0;
      exp_status = {8'b0, 16'(n_ta), 5'b0, 1'b1, 1'b0, 1'b0};
      m.irq_status[4] = 1'b1;
      n_timeouts++;
    end
    m.ta_status = exp_status;
    rd_chk(16'h010C);
    for (int i = 0; i < 4; i++) rd_chk(16'h0120 + 16'(4 * i));
  endtask

  task automatic ta_window(logic [19:0] index, logic [127:0] wdata);
    wr(16'h0104, {12'b0, index});
    for (int i = 0; i < 4; i++) wr(16'h0110 + 16'(4 * i), wdata[32*i+:32]);
  endtask

  // ---------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------
  task automatic check_config();
    @(negedge core.clk);
    for (int p = 0; p < nports; p++) begin
      check(
          core.rx_enable[p] == m.rx_en[p] && core.tx_enable[p] == m.tx_en[p] &&
            core.max_len[p] == m.max_len[p],
          $sformatf(
          "port %0d outputs rx %0b tx %0b max %0d, expected %0b %0b %0d",
          p,
          core.rx_enable[p],
          core.tx_enable[p],
          core.max_len[p],
          m.rx_en[p],
          m.tx_en[p],
          m.max_len[p]
          ));
    end
    check(core.router_mac == m.router_mac, $sformatf(
          "o_router_mac %h, expected %h", core.router_mac, m.router_mac));
  endtask

  // o_irq follows IRQ_PENDING after one core cycle and a two-flop synchronizer.
  task automatic check_irq_level();
    repeat (4) @(negedge axi.clk);
    check(axi.irq == (m.pending() != 0), $sformatf(
          "o_irq %0b with IRQ_PENDING %h", axi.irq, m.pending()));
  endtask

  // ---------------------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------------------
  virtual task body();
  endtask

  task automatic run();
    fork
      resp.run();
    join_none
    body();
    errors += drv.errors;
  endtask

  function bit passed();
    $display("%s: %0d checks, %0d table accesses (%0d timeouts, %0d unit errors), %0d errors",
             name, checks, n_ta, n_timeouts, n_unit_err, errors);
    return errors == 0 && checks > 0;
  endfunction
endclass : ita_ctl_test_base
