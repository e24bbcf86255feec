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
  // Cycles from a copy request taken (i_mc_copy.vld and o_mc_copy_rdy) to its result and its
  // enqueue.
  localparam int unsigned BM_MC_RES_LAT = 3;
  // Entries of the FIFO of multicast frame finals waiting for the reference count.
  localparam int unsigned BM_FIN_D = 8;
  // Most cycles a held cell write, a walker step or a final waits while the editor honours the
  // read hold: claim time, the gap after an earlier hold, the slot, and one more hold when a
  // table access had the slot (specification, "Wait bounds").
  localparam int unsigned BM_CLAIM_MAX = 96;
  // Bits of the largest number of copies of one frame (all list entries, mirror, CPU).
  localparam int unsigned BM_COPIES_W = $clog2(MAX_REP + 3);
  // Bits of the sum of every queue's reserve.
  localparam int unsigned BM_RSUM_W = QID_W + CELL_W + 1;

  // Admission alpha codes (TBL_BM_QADM): 0 off, 1..10 alpha = 2^(code - 7), above closed.
  localparam logic [3:0] BM_ALPHA_OFF = 4'd0;
  localparam logic [3:0] BM_ALPHA_ONE = 4'd7;
  localparam logic [3:0] BM_ALPHA_MAX = 4'd10;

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

  // RAM address bits within one bank: a bank holds one cell per address in every
  // configuration, so the address is the cell index.
  function automatic int unsigned baddr_w(cfg_t c);
    return $clog2(c.NCELLS) - 1;
  endfunction

  // 128-bit RAMs side by side in a bank, one per 128-bit quarter of the cell.
  function automatic int unsigned nsub(cfg_t c);
    return (CELL_B * 8) / BM_QUARTER_W;
  endfunction

  // RAMs of a bank that hold one core word of a cell (Edge-switch 4, Lab-min 1).
  function automatic int unsigned subs_per_word(cfg_t c);
    return c.CORE_W / BM_QUARTER_W;
  endfunction

  // Bits of a reference count's magnitude in a configuration: the largest number of copies of
  // one frame is REP_ENTRIES + 2 (every list entry, the mirror copy, the CPU copy).
  function automatic int unsigned ref_w(cfg_t c);
    return $clog2(c.REP_ENTRIES + 3);
  endfunction

  // Bits of a frame's cell count in a configuration (largest frame).
  function automatic int unsigned fcell_w(cfg_t c);
    return $clog2(c.MAX_FRAME_B / CELL_B + 2);
  endfunction

  // Entries of the release queue: as many as the buffer has cells. Every live multicast frame
  // and every queued release holds at least its head cell, so the queue can never overflow.
  function automatic int unsigned bm_rel_d(cfg_t c);
    return c.NCELLS;
  endfunction

  // Bits of a release-queue entry as stored (head cell pointer and cell count of the
  // configuration).
  function automatic int unsigned bm_rel_w(cfg_t c);
    return cptr_w(c) + fcell_w(c);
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

  // A multicast frame's final (enqueue stage to the reference count): the copies enqueued.
  typedef struct packed {
    cell_ptr_t              head;
    logic [CELL_W-1:0]      ncells;
    logic [BM_COPIES_W-1:0] copies;
  } bm_fin_t;

  // Table TBL_BM_QADM (index = global queue id), read and write.
  //   bits 3:0    alpha code: 0 off, 1..10 alpha = 2^(code - 7) (1/64 .. 8), 11..15 closed
  //   bits 18:4   reserve, cells
  //   bits 127:19 reserved, zero
  typedef struct packed {
    logic [TA_DATA_W-19-1:0] rsvd;
    cell_cnt_t               reserve;
    logic [3:0]              alpha;
  } bm_ta_qadm_t;

  // Table TBL_BM_PADM (index = port, CPU port last), read and write.
  //   bits 14:0   limit, cells of all the port's queues
  //   bit  15     limit enabled
  //   bits 127:16 reserved, zero
  typedef struct packed {
    logic [TA_DATA_W-16-1:0] rsvd;
    logic                    en;
    cell_cnt_t               limit;
  } bm_ta_padm_t;

  // Table TBL_BM_ADM (index 0), read only.
  //   bits 15:0   free cells of both banks
  //   bits 31:16  sum of the queues' reserves (saturates)
  //   bits 47:32  shared free cells
  //   bits 63:48  live multicast frames
  //   bits 79:64  release-queue entries
  //   bits 95:80  finals waiting
  //   bits 127:96 reserved, zero
  typedef struct packed {
    logic [TA_DATA_W-96-1:0] rsvd;
    logic [15:0]             fin_pending;
    logic [15:0]             rel_pending;
    logic [15:0]             live;
    logic [15:0]             shared_free;
    logic [15:0]             reserve_sum;
    logic [15:0]             free_cells;
  } bm_ta_adm_t;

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
