// ita_ped_ta: the table-access master towards the unit and the bench's copy of the next-hop
// rewrite half (specification, chapter "Packet editor and dispatcher", "Next-hop rewrite
// half", Table access; latency table "table access request to response"). TBL_PED_NHOP,
// index = next hop x 2 + half: a write is answered 1 cycle after the request with err 0 and
// takes effect at once; a read is answered 3 to TA_CLAIM_WAIT + 4 (20) cycles after the
// request with err 0 and the entry's half (bits not listed read as 0); an index at or above
// 2 x NHOPS is answered with err 1 (the chapter gives no figure for its timing: 1 to 20
// cycles is accepted). A request for any other table gets no response. o_ta_rsp is all zero
// except in a response cycle. Requests start only once o_init_done is high. A write goes
// only to an entry that no frame in flight uses (the bench's expected frames are computed
// from this copy when the frame is dequeued); the copy is cleared by a core reset (the
// unit's sweep writes zero to every entry).
class ita_ped_ta;
  localparam int unsigned RD_MIN = 3;
  localparam int unsigned RD_MAX = 20;
  localparam int unsigned WR_LAT = 1;

  virtual ita_tb_ped_if vif;
  ita_ped_sched sched;
  ita_ped_sb sb;
  int unsigned pct = 2;  // chance of a request in an idle cycle
  int unsigned nh_used = (CFG.NHOPS < 64) ? CFG.NHOPS : 64;  // entries frames use
  ita_ped_nh tbl[CFG.NHOPS];
  int unsigned preload_q[$];  // indexes to write first (table load at the start of a run)
  logic [TA_DATA_W-1:0] preload_d[int unsigned];  // data of a preload write (else random)
  int unsigned wr_lo = 0;  // random writes go to next hops from this one on
  logic [TA_TAG_W-1:0] tag = '0;
  // The access in flight
  longint t_req = -1;
  longint due_lo;
  longint due_hi;
  logic [TA_TAG_W-1:0] due_tag;
  bit due_err;
  bit chk_data;
  logic [TA_DATA_W-1:0] due_data;
  longint quiet_until = 0;  // no new request before (a foreign request is waited out)
  int wr_idx = -1;  // entry written by the access in flight
  // Statistics
  int unsigned errors = 0;
  int unsigned n_nhop = 0;
  int unsigned n_wr = 0;
  int unsigned n_rd = 0;
  int unsigned n_oor = 0;
  int unsigned n_other = 0;
  int unsigned n_wr_busy = 0;  // writes while frames were in flight
  int rd_lat_lo = 1000;
  int rd_lat_hi = -1;
  int wr_lat_lo = 1000;
  int wr_lat_hi = -1;

  function new(virtual ita_tb_ped_if vif);
    this.vif = vif;
    foreach (tbl[i]) tbl[i] = new();
  endfunction

  function void error(string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: table access: %s", vif.cyc, msg);
  endfunction

  // Core reset: the access in flight is lost, the unit's sweep clears every entry.
  function void flush();
    t_req = -1;
    quiet_until = 0;
    wr_idx = -1;
    preload_q.delete();
    foreach (tbl[i]) tbl[i] = new();
  endfunction

  function void preload_all();
    for (int unsigned i = 0; i < 2 * nh_used; i++) preload_q.push_back(i);
  endfunction

  // Every preload write issued and answered.
  function bit preload_done();
    return (preload_q.size() == 0) && (t_req < 0);
  endfunction

  // A frame not yet received uses next hop n.
  function bit in_use(int unsigned n);
    foreach (sched.pend[p]) foreach (sched.pend[p][i]) if (sched.pend[p][i].uses_nhop(n)) return 1;
    foreach (sb.exp[p]) foreach (sb.exp[p][i]) if (sb.exp[p][i].uses_nhop(n)) return 1;
    return 0;
  endfunction

  function logic [TA_DATA_W-1:0] half(int unsigned idx);
    logic [TA_DATA_W-1:0] d;
    d = '0;
    if (idx % 2 == 0) d[96:0] = tbl[idx/2].h0;
    else d[69:0] = tbl[idx/2].h1;
    return d;
  endfunction

  function void sample ();
    ta_rsp_t r;
    longint  lat;
    r = vif.ta_rsp;
    if (t_req >= 0 && r.vld) begin
      lat = vif.cyc - t_req;
      if (lat < due_lo || lat > due_hi || r.tag != due_tag || r.err != due_err ||
          (chk_data && r.rdata != due_data)) begin
        error($sformatf(
              "TBL_PED_NHOP response %0d cycles after the request (%0d to %0d), tag %0d (%0d), %s",
              lat,
              due_lo,
              due_hi,
              r.tag,
              due_tag,
              $sformatf(
                  "err %0d (%0d), data %h (%h)", r.err, due_err, r.rdata, chk_data ? due_data : '0
              )
              ));
      end
      if (!due_err && chk_data) begin
        if (lat < rd_lat_lo) rd_lat_lo = int'(lat);
        if (lat > rd_lat_hi) rd_lat_hi = int'(lat);
      end else if (!due_err) begin
        if (lat < wr_lat_lo) wr_lat_lo = int'(lat);
        if (lat > wr_lat_hi) wr_lat_hi = int'(lat);
      end
      t_req  = -1;
      wr_idx = -1;
    end else if (t_req >= 0 && vif.cyc - t_req > due_hi) begin
      error($sformatf("no TBL_PED_NHOP response %0d cycles after the request", due_hi));
      t_req  = -1;
      wr_idx = -1;
    end else if (r != '0) begin
      error($sformatf("response (vld %0d tag %0d) with no request due", r.vld, r.tag));
    end
  endfunction

  function void step();
    ta_req_t     q;
    int          kind;
    int unsigned idx;
    q = ta_req_t'($bits(
        ta_req_t
    )'({
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    }));
    q.vld = 1'b0;
    if (vif.rst_n && vif.init_done && (t_req < 0) && (vif.cyc >= quiet_until) &&
        ((preload_q.size() > 0) || ($urandom_range(
            0, 99
        ) < pct))) begin
      if (preload_q.size() > 0) begin
        kind = 0;
        idx  = preload_q.pop_front();
        if (preload_d.exists(idx)) q.wdata = preload_d[idx];
      end else begin
        kind = $urandom_range(0, 9);
        idx  = $urandom_range(0, 2 * nh_used - 1);
        // Mostly entries the frames use; now and then one of the rest of the table.
        if ($urandom_range(0, 3) == 0) idx = $urandom_range(0, 2 * CFG.NHOPS - 1);
        if (kind <= 3 && (in_use(idx / 2) || (idx / 2 < wr_lo))) kind = 4;  // a read instead
      end
      q.vld = 1'b1;
      q.tag = tag;
      q.clr = 1'b0;
      tag++;
      due_tag  = q.tag;
      chk_data = 0;
      due_err  = 0;
      if (kind <= 3) begin
        // Write of one half
        q.table_id = TBL_PED_NHOP;
        q.wr       = 1'b1;
        q.index    = TA_INDEX_W'(idx);
        if (idx % 2 == 0) tbl[idx/2].h0 = q.wdata[96:0];
        else tbl[idx/2].h1 = q.wdata[69:0];
        if (sb.waiting() != 0) n_wr_busy++;
        wr_idx = int'(idx / 2);
        due_lo = WR_LAT;
        due_hi = WR_LAT;
        n_wr++;
        n_nhop++;
        t_req = vif.cyc;
      end else if (kind <= 7) begin
        q.table_id = TBL_PED_NHOP;
        q.wr       = 1'b0;
        q.index    = TA_INDEX_W'(idx);
        chk_data   = 1;
        due_data   = half(idx);
        due_lo     = RD_MIN;
        due_hi     = RD_MAX;
        n_rd++;
        n_nhop++;
        t_req = vif.cyc;
      end else if (kind == 8) begin
        q.table_id = TBL_PED_NHOP;
        q.index    = TA_INDEX_W'($urandom_range(2 * CFG.NHOPS, (1 << TA_INDEX_W) - 1));
        due_err    = 1;
        due_lo     = 1;
        due_hi     = RD_MAX;
        n_oor++;
        n_nhop++;
        t_req = vif.cyc;
      end else begin
        do q.table_id = table_id_e'($urandom_range(0, 255)); while (q.table_id == TBL_PED_NHOP);
        quiet_until = vif.cyc + 24;
        n_other++;
      end
    end
    vif.ta_req <= q;
  endfunction
endclass : ita_ped_ta
