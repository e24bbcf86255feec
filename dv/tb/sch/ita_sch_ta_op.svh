// ita_sch_ta_op: one table access of the scheduler's tables and what the chapter expects of
// it (section Tables): err, and for a read without err the data under a mask.
class ita_sch_ta_op;
  table_id_e           tbl;
  int unsigned         index;
  bit                  wr;
  logic        [127:0] wdata;
  logic        [ 15:0] tag;
  longint              req_cyc;
  bit                  exp_err;
  bit                  exp_none;  // not a table of this unit: no response expected
  logic        [127:0] exp_data;
  logic        [127:0] exp_mask;
  bit                  done;
  bit                  got_err;
  logic        [127:0] got_data;

  function new(table_id_e tbl, int unsigned index, bit wr, logic [127:0] wdata);
    this.tbl = tbl;
    this.index = index;
    this.wr = wr;
    this.wdata = wdata;
    done = 1'b0;
    exp_none = 1'b0;
    exp_err = 1'b0;
    exp_data = '0;
    exp_mask = '0;
  endfunction
endclass : ita_sch_ta_op
