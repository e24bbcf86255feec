// ita_ctl_ta_resp: table-access responder model on the CTL's table-access bus (core_clk).
//
// For every request pulse it takes the next plan from its queue (or the default plan):
// answer after `delay` core cycles (cycle 0 = the cycle of the request pulse), with or
// without the error flag, or never; optionally, before its own answer, it first sends the
// answer of the previous access with that access's tag (a late answer that CTL must ignore),
// and a spurious answer with a wrong tag (one idle cycle between answers, or none with b2b:
// two units answering in consecutive cycles). Read answers come from its table memory (written by
// the write accesses), write answers are random data. Every request and answer is logged
// for the test to check against the register window and TA_STATUS / TA_RDATA.
class ita_ctl_ta_resp;
  typedef struct {
    int delay;      // cycles after the request pulse; -1: never answer
    bit err;        // answer with the error flag
    bit stale;      // first send the previous access's answer again (old tag)
    bit wrong_tag;  // also send a spurious answer with a tag not in use
  } plan_t;

  typedef struct {
    ta_req_t      req;
    longint       cyc;       // core cycle of the request pulse
    bit           answered;
    longint       rsp_cyc;   // core cycle of the answer
    longint       rsp_time;  // time of the answer
    bit           err;
    logic [127:0] rdata;
  } log_t;

  virtual ita_tb_ctl_core_if vif;
  plan_t plans[$];
  plan_t dflt = '{delay: 3, err: 1'b0, stale: 1'b0, wrong_tag: 1'b0};
  bit random_default = 1'b1;  // default plan: random delay 0..24, no error
  log_t log[$];
  logic [127:0] mem[logic [27:0]];
  int unsigned n_req = 0;
  int unsigned n_stale_sent = 0;
  int unsigned n_wrong_sent = 0;
  ta_rsp_t last_rsp;  // the previous answer, for a stale resend
  bit have_last = 1'b0;
  int unsigned busy = 0;  // answers still to be sent
  bit b2b = 1'b0;  // extra answers back to back with the real one (else one idle cycle)
  int unsigned epoch = 0;  // incremented by reset(): answers of an older epoch are dropped

  function new(virtual ita_tb_ctl_core_if vif);
    this.vif = vif;
  endfunction

  // The units are reset with the core domain: answers not yet sent and plans not yet used are
  // dropped.
  function void reset();
    epoch++;
    plans.delete();
    have_last = 1'b0;
  endfunction

  function void push(int delay, bit err = 1'b0, bit stale = 1'b0, bit wrong_tag = 1'b0);
    plan_t p;
    p.delay     = delay;
    p.err       = err;
    p.stale     = stale;
    p.wrong_tag = wrong_tag;
    plans.push_back(p);
  endfunction

  // Drives one response pulse for one core cycle (from a falling edge to the next).
  task automatic pulse(ta_rsp_t r);
    vif.ta_rsp = r;
    @(negedge vif.clk);
    #1;
    vif.ta_rsp = '0;
  endtask

  task automatic serve(ta_req_t req, longint cyc, plan_t p, int idx);
    ta_rsp_t r;
    logic [27:0] key;
    int unsigned my_epoch;
    my_epoch = epoch;
    key = {req.table_id, req.index};
    // We are at the falling edge of cycle 0 (the request pulse's cycle).
    if (p.stale && have_last) begin
      pulse(last_rsp);  // cycle 0: the late answer of the previous access
      n_stale_sent++;
      if (!b2b) @(negedge vif.clk);
    end
    if (p.wrong_tag) begin
      r       = '0;
      r.vld   = 1'b1;
      r.tag   = req.tag ^ 4'h8;
      r.rdata = {$urandom, $urandom, $urandom, $urandom};
      pulse(r);
      n_wrong_sent++;
      if (!b2b) @(negedge vif.clk);
    end
    if (p.delay < 0) begin
      busy--;
      return;
    end
    while (vif.cyc < cyc + p.delay) @(negedge vif.clk);
    #1;
    if (epoch != my_epoch) begin
      busy--;
      return;
    end
    r     = '0;
    r.vld = 1'b1;
    r.tag = req.tag;
    r.err = p.err;
    if (req.wr) begin
      mem[key] = req.wdata;
      r.rdata  = {$urandom, $urandom, $urandom, $urandom};
    end else if (mem.exists(key)) begin
      r.rdata = mem[key];
    end else begin
      r.rdata = {$urandom, $urandom, $urandom, $urandom};
    end
    log[idx].answered = 1'b1;
    log[idx].rsp_cyc  = vif.cyc;
    log[idx].rsp_time = $time;
    log[idx].err      = r.err;
    log[idx].rdata    = r.rdata;
    last_rsp          = r;
    have_last         = 1'b1;
    pulse(r);
    busy--;
  endtask

  task automatic run();
    vif.ta_rsp = '0;
    forever begin
      @(negedge vif.clk);
      #1;
      if (vif.rst_n && vif.ta_req.vld) begin
        plan_t p;
        log_t  l;
        n_req++;
        if (plans.size() > 0) p = plans.pop_front();
        else if (random_default)
          p = '{delay: $urandom % 25, err: 1'b0, stale: 1'b0, wrong_tag: 1'b0};
        else p = dflt;
        l.req      = vif.ta_req;
        l.cyc      = vif.cyc;
        l.answered = 1'b0;
        l.rsp_cyc  = 0;
        l.rsp_time = 0;
        l.err      = 1'b0;
        l.rdata    = '0;
        log.push_back(l);
        busy++;
        fork
          serve(l.req, l.cyc, p, log.size() - 1);
        join_none
      end
    end
  endtask
endclass : ita_ctl_ta_resp
