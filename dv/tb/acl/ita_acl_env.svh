// ita_acl_env: drives lookups and table accesses, checks every result, hit event and table
// response against the model (ita_acl_model).
//
// One monitor process waits for the falling clock edge, checks the outputs and then wakes the
// drivers (event ev_cyc), so that a driver's input change of cycle c is seen by the monitor's
// check of cycle c + 1 at the earliest. A lookup driven in cycle c must give its result in cycle
// c + SPEC_LAT exactly, and no result may appear in a cycle without a lookup SPEC_LAT before.
// While a commit is in flight (from the cycle before its request to its response) a lookup
// may see the table before or after it, never a mix; once one lookup saw the new table no
// later one may see the old; lookups driven before that window see the old table only, from
// the response on the new one only.
class ita_acl_env;
  virtual ita_tb_acl_if        vif;
  ita_acl_model                model;
  ita_acl_model                pending;
  int                          pend_id;
  bit                          seen_new[int];
  lexp_t                       exp_q[longint];
  longint                      cyc;
  event                        ev_cyc;
  bit                          ta_busy;
  logic                 [15:0] tag;
  int                          errors;
  longint                      n_lkp;
  longint                      n_hit;
  longint                      n_win;
  longint                      n_win_new;
  longint                      n_ta;
  longint                      n_commit;
  longint                      n_refused;
  longint                      n_read;

  function new(virtual ita_tb_acl_if vif);
    this.vif = vif;
    model = new();
    pending = null;
    tag = 16'h100;
  endfunction

  function void error(string msg);
    errors++;
    $display("ERROR: cycle %0d: %s", cyc, msg);
    if (errors > 30) begin
      $display("TEST FAILED: too many errors");
      $fatal(1, "too many errors");
    end
  endfunction

  task start();
    fork
      monitor();
    join_none
  endtask

  task wait_cycle();
    @(ev_cyc);
  endtask

  task wait_cycles(int n);
    repeat (n) @(ev_cyc);
  endtask

  function string exp_str(exp_t e);
    return $sformatf("hit %0d index %0d action %08h", e.hit, e.idx, e.act);
  endfunction

  task monitor();
    forever begin
      @(negedge vif.clk);
      cyc++;
      if (vif.rst_n) check_cycle();
      if (vif.ta_rsp.vld && !ta_busy) error("table-access response without a request");
      ->ev_cyc;
    end
  endtask

  function bit same(exp_t e);
    return vif.res.hit == e.hit && int'(vif.res.index) == int'(e.idx) && vif.res.action == e.act;
  endfunction

  function void check_cycle();
    lexp_t e;
    bit    mo;
    bit    mn;
    if (!exp_q.exists(cyc - SPEC_LAT)) begin
      if (vif.res != '0) begin
        error($sformatf(
              "result (vld %0d) in a cycle %0d cycles after no lookup", vif.res.vld, SPEC_LAT));
      end
      if (vif.hit_evt.vld) error("hit event without a result");
      return;
    end
    e = exp_q[cyc-SPEC_LAT];
    exp_q.delete(cyc - SPEC_LAT);
    n_lkp++;
    if (!vif.res.vld) begin
      error($sformatf("no result %0d cycles after the lookup of cycle %0d", SPEC_LAT, e.cyc));
      return;
    end
    mo = same(e.o);
    mn = e.two && same(e.n);
    if (!mo && !mn) begin
      error($sformatf(
            "lookup of cycle %0d: got hit %0d index %0d action %08h, expected %s%s",
            e.cyc,
            vif.res.hit,
            vif.res.index,
            vif.res.action,
            exp_str(
                e.o
            ),
            e.two ? {" (old) or ", exp_str(
                e.n
            ), " (new)"} : ""
            ));
    end
    if (e.two && e.o != e.n) begin
      n_win++;
      if (mn && !mo) begin
        seen_new[e.id] = 1'b1;
        n_win_new++;
      end
      if (mo && !mn && seen_new.exists(e.id)) begin
        error($sformatf(
              "lookup of cycle %0d saw the old table after a lookup saw the new one", e.cyc));
      end
    end
    if (vif.res.hit) n_hit++;
    if (vif.hit_evt.vld != vif.res.hit) begin
      error($sformatf("hit event vld %0d with result hit %0d", vif.hit_evt.vld, vif.res.hit));
    end else if (vif.res.hit) begin
      if (vif.hit_evt.idx != vif.res.index || vif.hit_evt.bytes != e.len) begin
        error($sformatf(
              "hit event idx %0d bytes %0d, expected idx %0d bytes %0d",
              vif.hit_evt.idx,
              vif.hit_evt.bytes,
              vif.res.index,
              e.len
              ));
      end
    end
  endfunction

  // Drive one lookup in this cycle (call after wait_cycle) and record its expected result.
  function void lookup(parse_result_t r, port_t p, vid_t v);
    lexp_t e;
    key_t  k;
    key_t  ku;
    vif.lkp_vld  = 1'b1;
    vif.lkp_res  = r;
    vif.lkp_port = p;
    vif.lkp_vid  = v;
    if (!vif.rst_n) return;
    k = ita_acl_model::form_key(r, p, v);
    ku = ita_acl_model::form_ukey(r);
    e.o = model.lookup(k, ku);
    e.two = (pending != null);
    e.n = e.two ? pending.lookup(k, ku) : e.o;
    e.id = pend_id;
    e.len = r.meta.len;
    e.cyc = cyc;
    exp_q[cyc] = e;
  endfunction

  // No lookup this cycle; the other lookup inputs get random values (they must not matter).
  function void idle();
    vif.lkp_vld  = 1'b0;
    vif.lkp_port = port_t'($urandom);
    vif.lkp_vid  = vid_t'($urandom);
  endfunction

  // One table access: request in the next cycle, response awaited; the latency is checked when
  // the init sweep had ended. Returns err and rdata.
  task access (bit wr, logic [7:0] tbl, int unsigned idx, logic [127:0] wd, int exp_lat,
               output bit err, output logic [127:0] rd);
    ta_req_t q;
    longint  rc;
    bit      done;
    int      n;
    wait_cycle();
    q.vld = 1'b1;
    q.tag = tag;
    q.wr = wr;
    q.clr = !wr && ($urandom_range(0, 3) == 0);  // read-and-clear has no effect
    q.table_id = table_id_e'(tbl);
    q.index = TA_INDEX_W'(idx);
    q.wdata = wd;
    vif.ta_req = q;
    ta_busy = 1'b1;
    rc = cyc;
    done = vif.init_done;
    wait_cycle();
    vif.ta_req.vld = 1'b0;
    n = 1;
    while (!vif.ta_rsp.vld) begin
      if (n > 2 * SPEC_NSLOTS + 64) begin
        error($sformatf("no table-access response to table %02h index %05h", tbl, idx));
        ta_busy = 1'b0;
        err = 1'b1;
        rd = '0;
        return;
      end
      wait_cycle();
      n++;
    end
    n_ta++;
    if (done && n != exp_lat) begin
      error($sformatf(
            "table %02h index %05h wr %0d: response after %0d cycles, expected %0d",
            tbl,
            idx,
            wr,
            n,
            exp_lat
            ));
    end
    if (vif.ta_rsp.tag != tag) error("table-access response with another tag");
    tag++;
    err = vif.ta_rsp.err;
    rd = vif.ta_rsp.rdata;
    ta_busy = 1'b0;
  endtask

  // Staging write (words 0 to 7), slot field random (the chapter: whatever the slot field).
  task stage(int unsigned w, logic [127:0] d);
    bit           err;
    logic [127:0] rd;
    access (1'b1, SPEC_TBL_ENTRY, {16'($urandom), 4'(w)}, d, SPEC_RSP_LAT, err, rd);
    if (err) error($sformatf("staging write word %0d refused", w));
    model.stage(w, d);
  endtask

  task stage_a(key_t v, key_t m);
    stage(0, v[127:0]);
    stage(1, v[255:128]);
    stage(2, m[127:0]);
    stage(3, m[255:128]);
  endtask

  task stage_b(key_t v, key_t m);
    stage(4, v[127:0]);
    stage(5, v[255:128]);
    stage(6, m[127:0]);
    stage(7, m[255:128]);
  endtask

  // Commit: word 8 at slot s. The model's new table is pending from the cycle before the
  // request until the response.
  task commit(int unsigned s, logic [127:0] cw);
    bit           e;
    bit           err;
    logic [127:0] rd;
    e = model.commit_err(s, cw);
    if (!e) begin
      pending = model.clone();
      pending.commit(s, cw);
      pend_id++;
    end
    access (1'b1, SPEC_TBL_ENTRY, {16'(s), 4'd8}, cw, e ? SPEC_RSP_LAT : SPEC_COMMIT_LAT, err, rd);
    if (err != e) begin
      error($sformatf("commit slot %0d control %010h: err %0d, expected %0d", s, cw[39:0], err, e));
    end
    if (!e) begin
      model   = pending;
      pending = null;
      n_commit++;
    end else begin
      n_refused++;
    end
  endtask

  // Read back value, mask and control word of slot s, and one refused word.
  task read_slot(int unsigned s);
    bit           err;
    logic [127:0] rd;
    logic [127:0] ex;
    logic [127:0] km;
    for (int w = 0; w < 4; w++) begin
      access (1'b0, SPEC_TBL_ENTRY, {16'(s), 4'(w)}, 128'($urandom), SPEC_RSP_LAT, err, rd);
      case (w)
        0: ex = model.slots[s].value[127:0];
        1: ex = model.slots[s].value[255:128];
        2: ex = model.slots[s].mask[127:0];
        default: ex = model.slots[s].mask[255:128];
      endcase
      if (err || rd != ex) begin
        error($sformatf("slot %0d word %0d read err %0d %032h, expected %032h", s, w, err, rd, ex));
      end
      n_read++;
    end
    access (1'b0, SPEC_TBL_ENTRY, {16'(s), 4'd8}, '0, SPEC_RSP_LAT, err, rd);
    ex = model.ctl_word(s);
    km = model.ctl_known(s);
    if (err || (rd & km) != (ex & km)) begin
      error($sformatf(
            "slot %0d control read err %0d %010h, expected %010h (defined bits %010h)",
            s,
            err,
            rd[39:0],
            ex[39:0],
            km[39:0]
            ));
    end
    n_read++;
  endtask

  task read_expect_err(int unsigned idx, string what);
    bit           err;
    logic [127:0] rd;
    access (1'b0, SPEC_TBL_ENTRY, idx, '0, SPEC_RSP_LAT, err, rd);
    if (!err) error({"read not refused: ", what});
    n_refused++;
  endtask

  task write_expect_err(logic [7:0] tbl, int unsigned idx, logic [127:0] d, string what);
    bit           err;
    logic [127:0] rd;
    access (1'b1, tbl, idx, d, SPEC_RSP_LAT, err, rd);
    if (!err) error({"write not refused: ", what});
    n_refused++;
  endtask

  // Default action write (only while no lookup is in flight: the bench does not time it).
  task set_default(act_t a);
    bit           err;
    logic [127:0] rd;
    logic [127:0] d;
    d = 128'($urandom) << 40;
    d[39:8] = a;
    d[7:0] = 8'($urandom);
    access (1'b1, SPEC_TBL_CFG, 0, d, SPEC_RSP_LAT, err, rd);
    if (err != !ita_acl_model::action_ok(a)) begin
      error($sformatf("default action %08h: err %0d", a, err));
    end
    if (!err) model.dflt = a;
  endtask

  task read_cfg();
    bit           err;
    logic [127:0] rd;
    logic [127:0] ex;
    access (1'b0, SPEC_TBL_CFG, 0, '0, SPEC_RSP_LAT, err, rd);
    ex = '0;
    ex[39:8] = model.dflt;
    if (err || rd != ex) error($sformatf("default action read %010h, expected %010h", rd, ex));
    access (1'b0, SPEC_TBL_CFG, 1, '0, SPEC_RSP_LAT, err, rd);
    if (err || rd[0] != 1'b1 || rd[31:16] != 16'(model.n_commits) ||
        rd[47:32] != 16'(SPEC_NSLOTS)) begin
      error($sformatf(
            "status read err %0d %012h: init_done 1, commits %0d, slots %0d expected",
            err,
            rd[47:0],
            model.n_commits % 65536,
            SPEC_NSLOTS
            ));
    end
    n_read += 2;
  endtask

  // Reset for n cycles (lookups in flight are dropped), then the model of the reset state.
  task do_reset(int n);
    wait_cycle();
    vif.rst_n = 1'b0;
    exp_q.delete();
    pending = null;
    wait_cycles(n);
    vif.rst_n = 1'b1;
    model.clear();
  endtask

  // Wait until no lookup is in flight.
  task drain();
    int n;
    n = 0;
    while (exp_q.size() != 0) begin
      wait_cycle();
      n++;
      if (n > 4 * SPEC_LAT) begin
        error($sformatf("%0d lookups without a result", exp_q.size()));
        exp_q.delete();
      end
    end
  endtask

  function void report();
    $display("ita_tb_acl: %0d lookups checked (%0d hits), %0d inside commit windows", n_lkp, n_hit,
             n_win);
    $display("ita_tb_acl: %0d of them saw the new table; %0d table responses (%0d commits,",
             n_win_new, n_ta, n_commit);
    $display("ita_tb_acl: %0d refused, %0d reads)", n_refused, n_read);
  endfunction
endclass : ita_acl_env
