// ita_ped_pkg: internal types, sizes and rate rules of the packet editor and dispatcher (PED).
//
// Rate rule. A started frame must reach its MAC at no less than line rate. A port's read
// context has one cell read in flight per frame walk (the next-cell pointer returns with each
// read), and the cell reads of all ports share one slot per cycle in round robin, so a port
// waits at most cell_period() cycles per cell, plus one per BM read hold (at most one in
// BM_HOLD_GAP cycles, hold_rate_ok()). Where that covers the line rate (64 bits per
// tx_clk cycle, 40 bits per core cycle) the transmit FIFO starts a frame once CT_START_BEATS
// beats are in (cut-through); where it does not (Lab-min: 128-bit core), the transmit FIFO
// holds a whole frame and starts it only when it is complete (store-and-forward).
package ita_ped_pkg;

  import ita_cfg_pkg::*;
  import ita_pkg::*;

  localparam int unsigned BEAT_W = 64;  // MAC-side beat
  localparam int unsigned BEAT_B = 8;
  // Line rate of a MAC port in bits per core cycle: 64 bits at 390.625 MHz / 625 MHz.
  localparam int unsigned PORT_BITS_PER_CYCLE = 40;
  // Cut-through start threshold in beats (two 64-byte cells), and the transmit FIFO then. The
  // second cell covers the worst-case spread of the cells' arrival (round robin wait, pointer
  // loop, crossing jitter) and a realignment of up to one cell by the future shifter; the
  // FIFO holds two thresholds, so the core side keeps writing while the MAC starts.
  localparam int unsigned CT_START_BEATS = 16;
  localparam int unsigned CT_TX_AW = 5;
  // Entries of the DROP_TX_DISABLED event queue.
  localparam int unsigned DROP_EVT_SLOTS = 4;

  // Words of the core-side egress FIFO of each port (the read credits): two cells, at least
  // four words.
  function automatic int unsigned eg_words(cfg_t c);
    return (2 * words_per_cell(c) > 4) ? 2 * words_per_cell(c) : 4;
  endfunction

  // Worst-case cycles between the first reads of two consecutive cells of one frame: every
  // word of a cell waits at most for each other port once, and the next-cell pointer comes
  // back rd_lat + 1 cycles after the cell's first read.
  function automatic int unsigned cell_period(cfg_t c, int unsigned rd_lat);
    int unsigned by_words;
    int unsigned by_link;
    by_words = words_per_cell(c) * all_ports(c);
    by_link  = rd_lat + all_ports(c);
    return (by_words > by_link) ? by_words : by_link;
  endfunction

  function automatic bit cut_through(cfg_t c, int unsigned rd_lat);
    return cell_period(c, rd_lat) * PORT_BITS_PER_CYCLE <= CELL_B * 8;
  endfunction

  // The rate with BM's read hold: one cycle without a read in every hold_gap cycles at most
  // stretches the cell period by hold_gap / (hold_gap - 1) on average; a cut-through port must
  // still be fed faster than its line rate.
  function automatic bit hold_rate_ok(cfg_t c, int unsigned rd_lat, int unsigned hold_gap);
    return cell_period(c, rd_lat) * hold_gap * PORT_BITS_PER_CYCLE <= CELL_B * 8 * (hold_gap - 1);
  endfunction

  // Address width of a port's transmit FIFO: cut-through CT_TX_AW; store-and-forward the
  // largest frame, with the trap header on the CPU port.
  function automatic int unsigned tx_aw(cfg_t c, int unsigned rd_lat, bit is_cpu);
    int unsigned beats;
    if (cut_through(c, rd_lat)) begin
      return CT_TX_AW;
    end
    beats = (c.MAX_FRAME_B + (is_cpu ? TRAP_HDR_B : 0) + BEAT_B - 1) / BEAT_B;
    return $clog2(beats);
  endfunction

  // -----------------------------------------------------------------------------------------
  // Stage record: one core word between the cell read and the dispatcher. It is the boundary
  // at which the editor and the shifter stages go; the word's data travels beside it.
  // -----------------------------------------------------------------------------------------
  typedef struct packed {
    logic      vld;
    port_t     port;     // egress port (CPU port = NPORTS)
    logic      sop;      // first word of the frame
    logic      eop;      // last word of the frame
    logic      discard;  // frame of a disabled port: read to free its cells, never sent
    logic      bad;      // frame known bad: sent with tuser (abort) on its last beat
    byte_idx_t last_b;   // bytes in the frame's last word minus one (used with eop)
    qm_pkt_t   pkt;      // the frame's descriptor, on every word of the frame
  } ped_word_t;

  // Side information of a cell read in flight, aligned with BM's response.
  typedef struct packed {
    ped_word_t w;
    logic      want_next;  // the read context waits for the next-cell pointer of this read
  } ped_rd_tag_t;

  // Control of a core-side egress FIFO entry (the word beside it).
  typedef struct packed {
    logic      sop;
    logic      eop;
    logic      bad;
    byte_idx_t last_b;
  } ped_eg_ctl_t;

  // One beat of the transmit FIFO.
  typedef struct packed {
    logic              sop;    // first beat of a frame (trap header beat 0 on the CPU port)
    logic              last;   // last beat of the frame
    logic              user;   // abort: the frame is bad (with last)
    logic [2:0]        nb_m1;  // bytes in the beat minus one (below 7 only with last)
    logic [BEAT_W-1:0] data;
  } ped_beat_t;

  // One beat as it leaves on the AXI4-Stream side.
  typedef struct packed {
    logic              last;
    logic              user;
    logic [7:0]        keep;
    logic [BEAT_W-1:0] data;
  } ped_axis_t;

  localparam int unsigned TRAP_HDR_W = 8 * TRAP_HDR_B;

  // CPU trap header, byte 0 in bits 7:0 (the first byte on the stream), multi-byte fields
  // most significant byte first, as the layout in ita_pkg. It reads only some descriptor fields.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [TRAP_HDR_W-1:0] trap_header(qm_pkt_t p);
    logic [TRAP_HDR_W-1:0] h;
    h         = '0;
    h[7:0]    = 8'(p.trap_reason);
    h[15:8]   = 8'(p.src_port);
    h[23:16]  = 8'(p.len >> 8);
    h[31:24]  = p.len[7:0];
    h[39:32]  = p.trace_id[15:8];
    h[47:40]  = p.trace_id[7:0];
    h[55:48]  = 8'h00;
    h[63:56]  = 8'(p.drop_reason);
    h[71:64]  = p.ts_in[31:24];
    h[79:72]  = p.ts_in[23:16];
    h[87:80]  = p.ts_in[15:8];
    h[95:88]  = p.ts_in[7:0];
    h[127:96] = '0;
    return h;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A descriptor whose cell count is not that of its length, or whose length is zero: the
  // frame is walked by its length and sent with an abort on its last beat.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic desc_bad(qm_pkt_t p);
    logic [CELL_W-1:0] cells;
    cells = CELL_W'(p.len >> $clog2(CELL_B)) + CELL_W'(p.len[$clog2(CELL_B)-1:0] != '0);
    return (p.len == '0) || (p.ncells != cells);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // tkeep of a beat with nb_m1 + 1 bytes, contiguous from bit 0.
  function automatic logic [7:0] keep_of(logic [2:0] nb_m1);
    logic [7:0] k;
    for (int unsigned i = 0; i < 8; i++) begin
      k[i] = (3'(i) <= nb_m1);
    end
    return k;
  endfunction

endpackage : ita_ped_pkg
