// ita_bmqm_ta_item: one table access of the testbench: the request, who must answer it, and
// the response with its timing.
class ita_bmqm_ta_item;
  typedef enum int unsigned {
    OWNER_BM   = 0,
    OWNER_QM   = 1,
    OWNER_MCR  = 2,
    OWNER_NONE = 3   // a table of another unit: none answers
  } owner_e;

  table_id_e                  table_id;
  logic      [TA_INDEX_W-1:0] index;
  bit                         wr;
  logic      [ TA_DATA_W-1:0] wdata;
  owner_e                     owner;
  bit                         poll;  // the scoreboard's own status read
  // Filled in by the master
  logic      [           3:0] tag;
  longint                     t_req;
  bit                         in_flight;  // frames were in flight when the request went out
  longint                     t_rsp;
  bit                         done;
  bit                         cancelled;  // dropped by a reset before its response
  bit                         err;
  logic      [ TA_DATA_W-1:0] rdata;

  function new(table_id_e table_id, int unsigned index, bit wr = 0,
               logic [TA_DATA_W-1:0] wdata = '0);
    this.table_id = table_id;
    this.index    = TA_INDEX_W'(index);
    this.wr       = wr;
    this.wdata    = wdata;
    case (table_id)
      TBL_BM_CELL, TBL_BM_LINK, TBL_BM_STATUS, TBL_BM_QADM, TBL_BM_PADM, TBL_BM_ADM:
      owner = OWNER_BM;
      TBL_MCR_LIST, TBL_MCR_STATUS: owner = OWNER_MCR;
      TBL_QM_QUEUE, TBL_QM_PD: owner = OWNER_QM;
      default: owner = OWNER_NONE;
    endcase
    poll = 0;
    done = 0;
    cancelled = 0;
  endfunction
endclass : ita_bmqm_ta_item
