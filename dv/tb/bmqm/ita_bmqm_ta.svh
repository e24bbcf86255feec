// ita_bmqm_ta: the table-access master (the control unit's side of the ta bus): one access
// at a time, a one-cycle request pulse with a new tag, then exactly one response from the
// owning unit with that tag. Checks on every cycle: a unit's response bus is all zero
// between responses, only the owner answers, never two answers, an access to another unit's
// table gets none. When it has nothing else to do and the scoreboard asks for it, it reads
// TBL_BM_STATUS for the scoreboard (to learn that dropped frames' cells are back), after a
// TBL_BM_ADM read where released multicast frames wait (no final of a frame waiting).
class ita_bmqm_ta;
  virtual ita_tb_bmqm_if vif;
  ita_bmqm_sb sb;
  ita_bmqm_ta_item q[$];
  ita_bmqm_ta_item cur;
  int unsigned timeout = 20000;  // cycles an access may wait for its response
  int unsigned none_wait = 100;  // cycles without answer that end a foreign access
  int unsigned poll_gap = 24;  // cycles between the scoreboard's status reads
  logic [3:0] next_tag = 4'd1;
  longint last_poll = 0;
  int unsigned n_done = 0;
  int unsigned n_polls = 0;
  int unsigned lat_max = 0;
  int unsigned errors = 0;
  bit sent_now;

  function new(virtual ita_tb_bmqm_if vif);
    this.vif = vif;
  endfunction

  function void error(string msg);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: table access: %s", vif.cyc, msg);
  endfunction

  function void flush();
    foreach (q[i]) begin
      q[i].done      = 1;
      q[i].cancelled = 1;
    end
    if (cur != null) begin
      cur.done      = 1;
      cur.cancelled = 1;
    end
    q.delete();
    cur = null;
  endfunction

  function bit idle();
    return (cur == null) && (q.size() == 0);
  endfunction

  local function void check_rsp(ta_rsp_t r, ita_bmqm_ta_item::owner_e who, string name);
    if (!r.vld) begin
      if (r != '0) error($sformatf("%s response bus not zero between responses", name));
      return;
    end
    if (cur == null || sent_now) begin
      error($sformatf("%s response (tag %0d) without an access", name, r.tag));
      return;
    end
    if (cur.owner != who) begin
      error($sformatf("%s answered an access to table %s", name, cur.table_id.name()));
      return;
    end
    if (r.tag != cur.tag) begin
      error($sformatf("%s response tag %0d, access tag %0d", name, r.tag, cur.tag));
      return;
    end
    cur.err   = r.err;
    cur.rdata = r.rdata;
    cur.t_rsp = vif.cyc;
    cur.done  = 1;
    if (vif.cyc - cur.t_req > lat_max) lat_max = vif.cyc - cur.t_req;
    n_done++;
    if (cur.poll && (cur.table_id == TBL_BM_ADM)) sb.adm_polled(cur);
    else if (cur.poll) sb.status_polled(cur);
    cur = null;
  endfunction

  function void sample ();
    sent_now = 0;
    if (int'(vif.bm_ta_rsp.vld) + int'(vif.qm_ta_rsp.vld) + int'(vif.mcr_ta_rsp.vld) > 1)
      error("two of BM, QM and MCR answer in the same cycle");
    check_rsp(vif.bm_ta_rsp, ita_bmqm_ta_item::OWNER_BM, "BM");
    check_rsp(vif.qm_ta_rsp, ita_bmqm_ta_item::OWNER_QM, "QM");
    check_rsp(vif.mcr_ta_rsp, ita_bmqm_ta_item::OWNER_MCR, "MCR");
    if (cur != null) begin
      if ((cur.owner == ita_bmqm_ta_item::OWNER_NONE) && (vif.cyc - cur.t_req > none_wait)) begin
        cur.done = 1;
        n_done++;
        cur = null;
      end else if (vif.cyc - cur.t_req > timeout) begin
        error(
            $sformatf(
            "no response to %s index %0d within %0d cycles", cur.table_id.name(), cur.index, timeout
            ));
        cur.done = 1;
        cur.err = 1;
        cur = null;
      end
    end
  endfunction

  function void step();
    ta_req_t r;
    r = ta_req_t'($bits(ta_req_t)'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom}));
    r.vld = 1'b0;
    if (vif.rst_n && (cur == null)) begin
      if ((q.size() == 0) && sb.wants_poll() && (vif.cyc - last_poll > poll_gap)) begin
        ita_bmqm_ta_item p;
        if (sb.wants_adm_poll()) begin
          p      = new(TBL_BM_ADM, 0);
          p.poll = 1;
          q.push_back(p);
        end
        p      = new(TBL_BM_STATUS, 0);
        p.poll = 1;
        q.push_back(p);
        last_poll = vif.cyc;
        n_polls++;
      end
      if (q.size() > 0) begin
        cur           = q.pop_front();
        cur.tag       = next_tag;
        cur.t_req     = vif.cyc;
        cur.in_flight = sb.in_flight();
        next_tag      = next_tag + 4'd1;
        r.vld         = 1'b1;
        r.tag         = cur.tag;
        r.wr          = cur.wr;
        r.clr         = 1'b0;
        r.table_id    = cur.table_id;
        r.index       = cur.index;
        r.wdata       = cur.wdata;
        sent_now      = 1;
      end
    end
    vif.ta_req <= r;
  endfunction
endclass : ita_bmqm_ta
