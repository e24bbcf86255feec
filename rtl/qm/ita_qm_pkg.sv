// ita_qm_pkg: constants internal to the queue manager and the layouts of its tables on the
// table-access bus (specification, chapter "Queue manager").
package ita_qm_pkg;

  import ita_cfg_pkg::*;
  import ita_pkg::*;

  // Cycles from a dequeue request (i_deq.vld) to its response (o_deq_rsp.vld).
  localparam int unsigned QM_DEQ_LAT = 2;

  // Descriptor RAM write buffer: entries, and the fill from which the queue manager asks for
  // a cycle without a dequeue (reads stop within three cycles, so WB_D = WB_TH + 3 suffice).
  localparam int unsigned WB_TH = 3;
  localparam int unsigned WB_D = WB_TH + 3;

  // Depth of the deepest one-port macro shape of the ASAP7 flow (fakeram7_2048x39): the
  // descriptor RAM is split into banks of at most this many descriptors, two at least.
  localparam int unsigned QM_BANK_MAX_D = 2048;

  /* verilator lint_off UNUSEDSIGNAL */
  // The functions take the whole configuration record and read only some of its fields.

  // Bits of a packet-descriptor pointer in a configuration.
  function automatic int unsigned pdp_w(cfg_t c);
    return $clog2(c.NPDS);
  endfunction

  // Bits of the queue index within a port.
  function automatic int unsigned qsel_w(cfg_t c);
    return (c.NQUEUES > 1) ? $clog2(c.NQUEUES) : 0;
  endfunction

  // Banks of the descriptor RAM (descriptor d in bank d mod banks).
  function automatic int unsigned qm_desc_banks(cfg_t c);
    return (c.NPDS > 2 * QM_BANK_MAX_D) ? (c.NPDS / QM_BANK_MAX_D) : 2;
  endfunction

  // Cells of the largest frame: no packet has more (the buffer manager writes at most
  // CFG.MAX_FRAME_B bytes per frame).
  function automatic int unsigned qm_frame_cells(cfg_t c);
    return (c.MAX_FRAME_B + CELL_B - 1) / CELL_B;
  endfunction

  // Largest cell count of one queue, and of all queues of one port: every descriptor of the
  // pool in it, and the QM_DEQ_LAT packets dequeued whose cells are not yet subtracted, each
  // of the largest frame. Copies of a multicast frame count its cells once each, so this
  // exceeds the buffer (Edge-switch 2,359,584 against 16,384 cells).
  function automatic int unsigned qm_cells_max(cfg_t c);
    return (c.NPDS + QM_DEQ_LAT) * qm_frame_cells(c);
  endfunction

  // Bits of a count from 0 to qm_cells_max (Edge-switch 22, Lab-min 14).
  function automatic int unsigned qm_cells_w(cfg_t c);
    return $clog2(qm_cells_max(c) + 1);
  endfunction

  // Largest operand that the buffer manager's admission compares with a queue's or a port's
  // cell count: the dynamic threshold, alpha x shared free cells with alpha at most
  // 2^(BM_ALPHA_MAX - BM_ALPHA_ONE) = 8 and the shared free cells at most the buffer's
  // cells; a reserve or a port limit less a frame's cells, at most the largest cell_cnt_t
  // (Edge-switch 131,072, Lab-min 32,767).
  function automatic int unsigned qm_adm_ref_max(cfg_t c);
    int unsigned thr_max;
    int unsigned lim_max;
    thr_max = c.NCELLS << 32'(ita_bm_pkg::BM_ALPHA_MAX - ita_bm_pkg::BM_ALPHA_ONE);
    lim_max = (1 << $bits(cell_cnt_t)) - 1;
    return (thr_max > lim_max) ? thr_max : lim_max;
  endfunction

  // Saturation of the cell counts given to the admission: all ones in the fewest bits that hold
  // a value above qm_adm_ref_max (Edge-switch 262,143 = 2^18 - 1, Lab-min 65,535, above every
  // Lab-min count). A count at or above it reads as it, which is above every operand, so each
  // compare answers as with the exact count.
  function automatic int unsigned qm_adm_sat(cfg_t c);
    return (1 << $clog2(qm_adm_ref_max(c) + 2)) - 1;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Table TBL_QM_QUEUE (index = global queue id), read only. Pointers are valid where the
  // queue holds packets: head from 1 packet, next of head from 2, tail from 1.
  //   bits 13:0   head descriptor
  //   bits 27:14  descriptor after the head
  //   bits 41:28  tail descriptor
  //   bits 56:42  packets in the queue
  //   bits 71:57  cells of those packets, saturated at the field's maximum
  //   bits 127:72 reserved, zero
  typedef struct packed {
    logic [TA_DATA_W-72-1:0] rsvd;
    cell_cnt_t               cells;
    pd_cnt_t                 pkts;
    pd_ptr_t                 tail;
    pd_ptr_t                 nhead;
    pd_ptr_t                 head;
  } qm_ta_queue_t;

  // Table TBL_QM_PD (index = descriptor), read only: the descriptor's link and the fields
  // that locate its frame (the editor's fields are not shown).
  //   bits 13:0    next descriptor in the queue (valid unless the descriptor is a tail)
  //   bits 27:14   first cell of the frame
  //   bits 41:28   cells of the frame
  //   bits 55:42   frame length in bytes
  //   bit  56      cells shared by reference
  //   bits 60:57   ingress port
  //   bits 92:61   ingress timestamp
  //   bits 124:93  enqueue timestamp
  //   bits 127:125 reserved, zero
  typedef struct packed {
    logic [2:0]        rsvd;
    ts_t               ts_enq;
    ts_t               ts_in;
    port_t             src_port;
    logic              mcast;
    len_t              len;
    logic [CELL_W-1:0] ncells;
    cell_ptr_t         head;
    pd_ptr_t           next;
  } qm_ta_pd_t;

endpackage : ita_qm_pkg
