// ita_bm_pkg: types and constants internal to the buffer manager, and the layouts of its
// tables on the table-access bus (specification, chapter "Buffer manager").
//
// Cell pointers (cell_ptr_t) of a configuration use the low cptr_w(CFG) bits: the top one of
// them is the bank, the rest the cell index within the bank; the bits above are zero.
package ita_bm_pkg;

  import ita_cfg_pkg::*;
  import ita_pkg::*;

  // Cycles from a cell read request (i_rd_req.vld) to its response (o_rd_rsp.vld, o_rd_data).
  localparam int unsigned BM_RD_LAT = 3;
  // Cycles a table access waits for an idle slot before it claims one.
  localparam int unsigned BM_TA_WAIT = 16;
  // Cycles in a row a cell write is held back before it asks for the read hold.
  localparam int unsigned BM_W_WAIT = 16;
  // Cycles from one read hold (o_rd_hold) to the next, at least: the editor loses at most one
  // cell read cycle in any BM_HOLD_GAP cycles (its rate rule depends on it).
  localparam int unsigned BM_HOLD_GAP = 32;
  // Entries of the queue of dropped frames waiting for their cells to be freed.
  localparam int unsigned BM_WALK_D = 16;
  // Width of the table-access RAM slices of a buffer cell.
  localparam int unsigned BM_QUARTER_W = 128;

  /* verilator lint_off UNUSEDSIGNAL */
  // The functions take the whole configuration record and read only some of its fields.

  // Bits of a cell pointer in a configuration: {bank, index}.
  function automatic int unsigned cptr_w(cfg_t c);
    return $clog2(c.NCELLS);
  endfunction

  // Bits of a cell index within one bank.
  function automatic int unsigned bidx_w(cfg_t c);
    return $clog2(c.NCELLS) - 1;
  endfunction

  // RAM address bits within one bank: cell index, and the word of the cell where a cell is
  // more than one core word.
  function automatic int unsigned baddr_w(cfg_t c);
    return $clog2(c.NCELLS) - 1 + $clog2(words_per_cell(c));
  endfunction

  // 128-bit RAMs side by side in a bank (one per 128-bit quarter of the core word).
  function automatic int unsigned nsub(cfg_t c);
    return c.CORE_W / BM_QUARTER_W;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Frame information that the aligner hands to the writer with a frame's last cell word.
  typedef struct packed {
    len_t  len;        // frame length counted from the words
    port_t src_port;   // from the start-of-frame metadata
    logic  err;        // error mark on the last word
    logic  err_trunc;  // ... and the error is truncation
  } bm_finfo_t;

  // One frame whose cells are written, waiting for its descriptor (writer to admission).
  typedef struct packed {
    cell_ptr_t         head;       // first cell (valid where ncells is not zero)
    logic [CELL_W-1:0] ncells;     // cells allocated to the frame
    logic              exhausted;  // a cell could not be allocated, the rest was discarded
    bm_finfo_t         info;
  } bm_rec_t;

  // A dropped frame whose cells the walker returns to the free lists.
  typedef struct packed {
    cell_ptr_t         head;
    logic [CELL_W-1:0] ncells;
  } bm_walk_t;

  // Table TBL_BM_LINK (index = cell pointer), read and write: the link entry of the cell.
  //   bits 13:0   next cell pointer
  //   bits 127:14 reserved, zero
  typedef struct packed {
    logic [TA_DATA_W-CELL_W-1:0] rsvd;
    cell_ptr_t                   next;
  } bm_ta_link_t;

  // Table TBL_BM_STATUS (index 0), read only.
  //   bits 15:0   free cells of bank 0
  //   bits 31:16  free cells of bank 1
  //   bits 47:32  frames written and waiting for their descriptor
  //   bits 63:48  descriptors waiting for their frame
  //   bits 79:64  dropped frames waiting for their cells to be freed
  //   bit  80     init sweep done
  //   bits 127:81 reserved, zero
  typedef struct packed {
    logic [TA_DATA_W-81-1:0] rsvd;
    logic                    init_done;
    logic [15:0]             walk_pending;
    logic [15:0]             desc_pending;
    logic [15:0]             frames_pending;
    logic [15:0]             free_bank1;
    logic [15:0]             free_bank0;
  } bm_ta_status_t;

endpackage : ita_bm_pkg
