// ita_ing_ta: table-access agent of the aggregator testbench: issues requests on the
// table-access bus and checks every response against the aggregator chapter ("Table
// TBL_ING_PORT") and the interfaces chapter (table-access bus), in every run:
// * a request for TBL_ING_PORT is answered exactly one core cycle later, once, with its tag;
//   err = 1 for a write or an index above the CPU port (NPORTS), else err = 0;
// * a request for another table is not answered; between responses the response bus is all
//   zeros (the top level ORs the units' responses);
// * the read data of an answer without err: bits 127:34 (reserved) zero.
// Requests and responses are sampled at the falling edge of the core clock; between requests
// the request fields other than vld carry random values. The layout (LSB first): rows 15:0,
// frames 31:16, rx_enable 32, evt_lost 33.
class ita_ing_ta;
  virtual ita_tb_ing_ta_if vif;
  ita_ing_env env;  // for its in_reset flag and the core reset
  ita_ing_sb sb;
  int unsigned nports;
  logic [3:0] tag;
  int unsigned n_req = 0;
  int unsigned n_rsp = 0;
  int unsigned n_err_rsp = 0;
  int unsigned n_other = 0;  // requests for other tables (never answered)
  // the request seen at the last falling edge, due for an answer at the next one
  local bit due = 0;
  local ta_req_t due_req;
  // the answer to the access in progress
  local bit got = 0;
  local ta_rsp_t got_rsp;

  function new(virtual ita_tb_ing_ta_if vif, ita_ing_env env, ita_ing_sb sb, int unsigned nports);
    this.vif = vif;
    this.env = env;
    this.sb = sb;
    this.nports = nports;
    tag = 4'($urandom);
  endfunction

  static function int unsigned f_rows(ta_rsp_t r);
    return int'(r.rdata[15:0]);
  endfunction
  static function int unsigned f_frames(ta_rsp_t r);
    return int'(r.rdata[31:16]);
  endfunction
  static function bit f_rx_enable(ta_rsp_t r);
    return r.rdata[32];
  endfunction
  static function bit f_evt_lost(ta_rsp_t r);
    return r.rdata[33];
  endfunction

  task idle();
    ta_req_t q;
    q = ta_req_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    q.vld = 1'b0;
    vif.req <= q;
  endtask

  task run();
    forever begin
      @(negedge vif.clk);
      if (env.in_reset || env.vcfg.rst_n !== 1'b1) begin
        due = 0;
        continue;
      end
      check_rsp();
      due = 0;
      if (vif.req.vld === 1'b1) begin
        n_req++;
        if (vif.req.table_id == TBL_ING_PORT) begin
          due = 1;
          due_req = vif.req;
        end else begin
          n_other++;
        end
      end
    end
  endtask

  local function void check_rsp();
    ta_rsp_t r;
    r = vif.rsp;
    if (r.vld === 1'b1) begin
      bit exp_err;
      n_rsp++;
      if (!due) begin
        sb.error($sformatf(
                 "table access: response (tag %0d) without a request one cycle before", r.tag));
        return;
      end
      exp_err = due_req.wr || (due_req.index > nports);
      if (r.err) n_err_rsp++;
      if (r.tag !== due_req.tag)
        sb.error($sformatf("table access: response tag %0d, request tag %0d", r.tag, due_req.tag));
      if (r.err !== exp_err)
        sb.error($sformatf(
                 "table access: err %b for %s of index %0d, expected %b",
                 r.err,
                 due_req.wr ? "a write" : "a read",
                 due_req.index,
                 exp_err
                 ));
      if (!exp_err && r.rdata[127:34] !== '0)
        sb.error(
            $sformatf(
            "table access: index %0d: reserved bits 127:34 not zero: %h", due_req.index, r.rdata));
      got = 1;
      got_rsp = r;
    end else begin
      if (r !== '0)
        sb.error($sformatf("table access: response bus not zero without a response: %h", r));
      if (due)
        sb.error($sformatf(
                 "table access: no response one cycle after the request (index %0d)", due_req.index
                 ));
    end
  endfunction

  // One access: the request in one cycle, then the answer (ok = 0 when none came within
  // four cycles, which is right only for another table's id). Returns after the falling
  // edge of the answer's cycle.
  task automatic access (input bit wr, input bit clr, input table_id_e id, input int unsigned index,
                         input logic [127:0] wdata, output ta_rsp_t rsp, output bit ok);
    ta_req_t q;
    q = '0;
    q.vld = 1'b1;
    tag = tag + 4'd1;
    q.tag = tag;
    q.wr = wr;
    q.clr = clr;
    q.table_id = id;
    q.index = TA_INDEX_W'(index);
    q.wdata = wdata;
    @(posedge vif.clk);
    got = 0;
    vif.req <= q;
    @(posedge vif.clk);
    idle();
    ok  = 0;
    rsp = '0;
    repeat (4) begin
      @(negedge vif.clk);
      #1;
      if (got) begin
        ok  = 1;
        rsp = got_rsp;
        break;
      end
    end
  endtask

  // A read of TBL_ING_PORT; fails the run when it is not answered.
  task automatic read(input int unsigned index, output ta_rsp_t rsp, input bit clr = 0);
    bit ok;
    access (0, clr, TBL_ING_PORT, index, {$urandom, $urandom, $urandom, $urandom}, rsp, ok);
    if (!ok) sb.error($sformatf("table access: read of index %0d not answered", index));
  endtask
endclass : ita_ing_ta
