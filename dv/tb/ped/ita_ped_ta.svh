// ita_ped_ta: the table-access master towards the dispatcher (specification, dispatcher
// chapter, Tables): TBL_PED_NHOP, whose owner (the editor) is not in this release, is answered
// one cycle after the request with the request's tag, err = 1 and zero data; a request for any
// other table gets no response. o_ta_rsp is all zero except in a response cycle.
class ita_ped_ta;
  virtual ita_tb_ped_if vif;
  int unsigned pct = 2;  // chance of a request in an idle cycle
  logic [3:0] tag = 4'd0;
  longint due = -1;  // cycle of the expected response
  logic [3:0] due_tag;
  longint quiet_until = 0;  // no new request before (a foreign request is waited out)
  int unsigned errors = 0;
  int unsigned n_nhop = 0;
  int unsigned n_other = 0;

  function new(virtual ita_tb_ped_if vif);
    this.vif = vif;
  endfunction

  function void error(string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: table access: %s", vif.cyc, msg);
  endfunction

  function void flush();
    due = -1;
    quiet_until = 0;
  endfunction

  function void sample ();
    ta_rsp_t r;
    r = vif.ta_rsp;
    if (due == vif.cyc) begin
      if (!r.vld || r.tag != due_tag || !r.err || r.rdata != '0) begin
        error($sformatf(
              "TBL_PED_NHOP response vld %0d tag %0d (expected %0d) err %0d data %h",
              r.vld,
              r.tag,
              due_tag,
              r.err,
              r.rdata
              ));
      end
      due = -1;
    end else if (r != '0) begin
      error($sformatf("response (vld %0d tag %0d) with no request due", r.vld, r.tag));
    end
  endfunction

  function void step();
    ta_req_t q;
    q = ta_req_t'($bits(ta_req_t)'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom}));
    q.vld = 1'b0;
    if (vif.rst_n && (due < 0) && (vif.cyc >= quiet_until) && ($urandom_range(0, 99) < pct)) begin
      q.vld = 1'b1;
      q.tag = tag;
      tag++;
      if ($urandom_range(0, 2) != 0) begin
        q.table_id = TBL_PED_NHOP;
        due        = vif.cyc + 1;
        due_tag    = q.tag;
        n_nhop++;
      end else begin
        do q.table_id = table_id_e'($urandom_range(0, 255)); while (q.table_id == TBL_PED_NHOP);
        quiet_until = vif.cyc + 8;
        n_other++;
      end
    end
    vif.ta_req <= q;
  endfunction
endclass : ita_ped_ta
