// ita_em_ta_op: one table-access request of the EM testbench (the bench acts as CTL) and what
// the bench expects and saw.
class ita_em_ta_op;
  // request
  bit                  wr;
  table_id_e           table_id;
  int unsigned         index;
  logic        [127:0] wdata;
  logic        [  3:0] tag;
  longint              not_before;  // issued in this cycle or later
  int unsigned         replace_delay;  // > 0: issue `next_op` this many cycles later, unanswered
  ita_em_ta_op         next_op;
  // derived at issue
  bit                  owned;  // a table of EM
  int unsigned         tbl;  // 0, 1, 2 = CAM
  bit                  exp_err;
  bit                  in_init;  // requested before o_init_done
  longint              req_cyc;
  longint              chain_req;  // request cycle of the oldest held request it replaced
  longint              serve_cyc;  // predicted serve cycle (-1 until known)
  int unsigned         stall_delay;  // stall-to-gap delay in force at issue
  bit                  deaf;  // stalls ignored while it waited
  bit                  maint;  // a maintenance slot could compete while it waited
  bit                  replaced;  // replaced by a newer request: must not be answered
  // response
  bit                  done;
  longint              rsp_cyc;
  bit                  rsp_err;
  logic        [127:0] rdata;
  logic        [127:0] exp_rdata;

  function new(bit wr, table_id_e table_id, int unsigned index, logic [127:0] wdata);
    this.wr = wr;
    this.table_id = table_id;
    this.index = index;
    this.wdata = wdata;
    serve_cyc = -1;
    rsp_cyc = -1;
    replace_delay = 0;
    next_op = null;
    not_before = 0;
  endfunction
endclass : ita_em_ta_op
