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
  // loop, crossing jitter) and the editor holding back one word (a frame that shrinks); the
  // FIFO holds two thresholds, so the core side keeps writing while the MAC starts.
  localparam int unsigned CT_START_BEATS = 16;
  localparam int unsigned CT_TX_AW = 5;
  // Entries of the DROP_TX_DISABLED event queue.
  localparam int unsigned DROP_EVT_SLOTS = 4;

  // Words of the core-side egress FIFO of each port (the read credits): two cells, at least
  // four words; with four or more words per cell, EG_RAM_WORDS (four cells of four words), so
  // that the FIFO is a RAM array (ita_ram_fifo) of the depth that the RAM wrapper puts into a
  // register file rather than a flop array of eight words and its read multiplexer.
  localparam int unsigned EG_RAM_WORDS = 16;

  function automatic int unsigned eg_words(cfg_t c);
    if (words_per_cell(c) >= 4) begin
      return EG_RAM_WORDS;
    end
    return (2 * words_per_cell(c) > 4) ? 2 * words_per_cell(c) : 4;
  endfunction

  // Entries of the CPU port's trap header FIFO: one per frame whose first word is in the
  // egress FIFO (the dispatcher writes the header with it; the gearbox takes the header with
  // the frame's second header beat, before that word leaves). A CPU-port frame is not edited
  // and has at least MIN_FRAME bytes, so the egress FIFO holds the first words of at most
  // (EGW - 1) / (its words) + 1 frames (Lab-min: 16 words, frames of four or more: 4;
  // Edge-switch: 4 words: 4); the FIFO takes the power of two at or above it.
  function automatic int unsigned hdr_slots(cfg_t c);
    int unsigned words;
    words = (MIN_FRAME + core_bytes(c) - 1) / core_bytes(c);
    return 1 << $clog2((eg_words(c) - 1) / words + 1);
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

  // Length change of the editor: the range of the architecture chapter.
  localparam int unsigned EDIT_GROW_B = 16;  // two tags and two labels pushed
  localparam int unsigned EDIT_SHRINK_B = 12;  // two tags and one label popped

  // Address width of a port's transmit FIFO: cut-through CT_TX_AW; store-and-forward the
  // largest frame, with the editor's growth on a MAC port and the trap header on the CPU
  // port (whose frames are not edited).
  function automatic int unsigned tx_aw(cfg_t c, int unsigned rd_lat, bit is_cpu);
    int unsigned beats;
    if (cut_through(c, rd_lat)) begin
      return CT_TX_AW;
    end
    beats = (c.MAX_FRAME_B + (is_cpu ? TRAP_HDR_B : EDIT_GROW_B) + BEAT_B - 1) / BEAT_B;
    return $clog2(beats);
  endfunction

  // -----------------------------------------------------------------------------------------
  // The dispatcher's descriptor: the fields of the queue manager's qm_pkt_t that the unit
  // uses (walk, edit plan, trap header, trace), taken at the read context's input; the
  // enqueue timestamp and the header offsets other than the network header's are not kept.
  // The read contexts keep the walk and trace fields and the next hop; the side fields (the
  // rewrite instruction's VLAN operations, the headers present and the network header offset
  // of a MAC port's frame; the trap header's fields of a CPU port's) wait in the side RAM
  // (ita_ped_side), at entry sidx of the port, until the frame's first read (read tag stage
  // 0), and join the descriptor in read tag stage 1.
  // -----------------------------------------------------------------------------------------
  localparam int unsigned SIDE_IDX_W = 3;  // side RAM entries per port: 8

  typedef struct packed {
    cell_ptr_t             head;
    logic [CELL_W-1:0]     ncells;
    len_t                  len;
    logic                  mcast;
    rewrite_t              rw;
    hdr_vec_t              present;
    hdr_off_t              l3;           // offset of the IPv4 or IPv6 header
    port_t                 src_port;
    trap_reason_e          trap_reason;
    drop_reason_e          drop_reason;
    logic                  trace;
    trace_id_t             trace_id;
    ts_t                   ts_in;
    logic [SIDE_IDX_W-1:0] sidx;         // side RAM entry of the port (ita_ped_side)
  } ped_desc_t;

  // Side fields in one side RAM word: a MAC port's, or a CPU port's in the same bits.
  localparam int unsigned SIDE_MAC_W = 2 * $bits(
      vlan_op_e
  ) + 2 * VID_W + 3 + NUM_HDR + $bits(
      hdr_off_t
  );
  localparam int unsigned SIDE_CPU_W = $bits(
      port_t
  ) + $bits(
      trap_reason_e
  ) + $bits(
      drop_reason_e
  ) + $bits(
      ts_t
  );
  localparam int unsigned SIDE_W = (SIDE_MAC_W > SIDE_CPU_W) ? SIDE_MAC_W : SIDE_CPU_W;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SIDE_W-1:0] side_pack(qm_pkt_t q, logic is_cpu);
    logic [SIDE_W-1:0] v;
    if (is_cpu) begin
      v = SIDE_W'({q.src_port, q.trap_reason, q.drop_reason, q.ts_in});
    end else begin
      v = SIDE_W'({
        q.rw.vlan_op,
        q.rw.vlan_vid,
        q.rw.vlan_pcp,
        q.rw.vlan1_op,
        q.rw.vlan1_vid,
        q.present,
        q.off.l3
      });
    end
    return v;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off UNUSEDSIGNAL */
  // The descriptor d (its side fields zero) with the side fields of word v.
  function automatic ped_desc_t side_join(ped_desc_t d, logic [SIDE_W-1:0] v, logic is_cpu);
    ped_desc_t r;
    r = d;
    if (is_cpu) begin
      {r.src_port, r.trap_reason, r.drop_reason, r.ts_in} = v[SIDE_CPU_W-1:0];
    end else begin
      {r.rw.vlan_op, r.rw.vlan_vid, r.rw.vlan_pcp, r.rw.vlan1_op, r.rw.vlan1_vid, r.present,
       r.l3} = v[SIDE_MAC_W-1:0];
    end
    return r;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Bits of the cell pointers, cell counts and lengths that a configuration uses: the cells
  // of its buffer, the bytes of its largest frame, and for the cell count one bit more than
  // the largest frame's cells need, so that all ones is the cell count of no length of
  // len_bits() bits.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned ptr_bits(cfg_t c);
    return $clog2(c.NCELLS);
  endfunction

  function automatic int unsigned ncell_bits(cfg_t c);
    int unsigned n;
    n = $clog2((c.MAX_FRAME_B + CELL_B - 1) / CELL_B) + 2;
    return (n < CELL_W) ? n : CELL_W;
  endfunction

  function automatic int unsigned len_bits(cfg_t c);
    int unsigned n;
    n = $clog2(c.MAX_FRAME_B) + 1;
    return (n < LEN_W) ? n : LEN_W;
  endfunction

  // A cell pointer of the configuration's buffer (the bits above it zero).
  function automatic cell_ptr_t cfg_ptr(cfg_t c, cell_ptr_t p);
    return p & cell_ptr_t'((1 << ptr_bits(c)) - 1);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off UNUSEDSIGNAL */
  // The descriptor as a read context keeps it (desc_trim), with side RAM entry sidx. A cell
  // count or length beyond the configuration's bits gives a cell count of all ones in those
  // bits, which desc_bad() finds wrong (the frame is sent with the abort); the queue manager
  // never issues such a length (ita_ped asserts it at its input).
  function automatic ped_desc_t ped_desc(cfg_t c, qm_pkt_t q, logic [SIDE_IDX_W-1:0] sidx);
    ped_desc_t d;
    logic      ovf;
    ovf        = ((q.ncells >> ncell_bits(c)) != '0) || ((q.len >> len_bits(c)) != '0);
    d          = '0;
    d.head     = q.head;
    d.ncells   = ovf ? CELL_W'((1 << ncell_bits(c)) - 1) : q.ncells;
    d.len      = q.len;
    d.mcast    = q.mcast;
    d.rw       = q.rw;
    d.trace    = q.trace;
    d.trace_id = q.trace_id;
    d.sidx     = sidx;
    return desc_trim(c, d);
  endfunction

  // The bits of a descriptor that a read context keeps (the others zero): the configuration's
  // bits of the head cell, cell count, length and next hop, the multicast mark, whether the
  // frame is routed (the next-hop read in read tag stage 0), the trace fields and the side RAM
  // entry; the side fields are in the side RAM. Applied wherever a context's descriptor is
  // stored or selected, so that synthesis finds the other bits constant.
  function automatic ped_desc_t desc_trim(cfg_t c, ped_desc_t d);
    ped_desc_t t;
    t           = '0;
    t.head      = cfg_ptr(c, d.head);
    t.ncells    = d.ncells & CELL_W'((1 << ncell_bits(c)) - 1);
    t.len       = d.len & len_t'((1 << len_bits(c)) - 1);
    t.mcast     = d.mcast;
    t.rw.routed = d.rw.routed;
    t.rw.nhop   = d.rw.nhop & nhop_t'(c.NHOPS - 1);
    t.trace     = d.trace;
    t.trace_id  = d.trace_id;
    t.sidx      = d.sidx;
    return t;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Entries per port of the editor's plan RAM: the sent frames of a port take them in turn
  // (ita_ped_rdctx numbers them in ped_word_t.pidx). A frame's plan is written in read tag
  // stage 1 of its first slot (2 cycles after the grant) and read by each of its slots at the
  // editor's input (read tag stage rd_lat, rd_lat + 1 cycles after the grant). Each frame
  // takes one grant or more, so frame f + E is granted E cycles or more after the last slot
  // of frame f: with E >= rd_lat its write comes after frame f's last read of the entry.
  localparam int unsigned PLAN_IDX_W = 3;

  function automatic int unsigned plan_frames(int unsigned rd_lat);
    return 1 << $clog2(rd_lat);
  endfunction

  // -----------------------------------------------------------------------------------------
  // Stage record: one core word between the cell read and the dispatcher. It is the boundary
  // at which the editor and the shifter stages go; the word's data travels beside it.
  // -----------------------------------------------------------------------------------------
  typedef struct packed {
    logic vld;
    port_t port;  // egress port (CPU port = NPORTS)
    logic bubble;  // a slot without a BM read (the editor emits a held word in it)
    logic bub_last;  // bubble: the frame's last slot
    logic sop;  // first word of the frame
    logic eop;  // last word of the frame (the final read)
    logic discard;  // frame of a disabled port: read to free its cells, never sent
    logic bad;  // frame known bad: sent with tuser (abort) on its last beat
    byte_idx_t last_b;  // bytes in the frame's last word minus one (used with eop)
    len_t olen;  // editor output: length of the edited frame
    logic [PLAN_IDX_W-1:0] pidx;  // the frame's entry of its port in the editor's plan RAM
    ped_desc_t pkt;  // the frame's descriptor, on every word of the frame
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

  // One beat as it leaves on the AXI4-Stream side (tkeep from nb_m1 after the slice).
  typedef struct packed {
    logic              cnt;    // the beat entered the output slice with the core domain up
    logic              last;
    logic              user;
    logic [2:0]        nb_m1;  // bytes in the beat minus one
    logic [BEAT_W-1:0] data;
  } ped_axis_t;

  // -----------------------------------------------------------------------------------------
  // Transmit records: one per frame that leaves on the egress stream, from the port clock back
  // into core_clk (chapter "Packet editor and dispatcher", "Transmit records").
  // -----------------------------------------------------------------------------------------
  typedef struct packed {
    logic bad;    // the frame left with tuser (abort): known bad
    len_t bytes;  // bytes the MAC took (the trap header included on the CPU port)
  } ped_tx_rec_t;

  // Entries of a port's transmit record crossing (the core side takes one per cycle, far
  // faster than frames of at least six beats end in the port clock).
  localparam int unsigned TX_REC_AW = 2;
  // Sequence number of a frame on its port's egress path (mod 2^8; at most about 90 frames
  // are between the dispatcher and their transmit record on any configuration).
  localparam int unsigned TX_SEQ_W = 8;
  // Frames of one port that can be between the dispatcher's first-word write and their
  // transmit event, in frames of the shortest length (MIN_FRAME less the editor's shrink on
  // a MAC port, MIN_FRAME and the trap header on the CPU port): the egress FIFO (the oldest
  // frame's first word and whole frames behind it), the transmit FIFO, the transmit side
  // (the frame on the stream and the next one's first beat in the output slice) and the
  // record crossing with the record the core side has not taken yet.
  function automatic int unsigned tx_frames(cfg_t c, int unsigned rd_lat, bit is_cpu);
    int unsigned min_b;
    int unsigned words;
    int unsigned beats;
    min_b = is_cpu ? (MIN_FRAME + TRAP_HDR_B) : (MIN_FRAME - EDIT_SHRINK_B);
    words = (min_b - (is_cpu ? TRAP_HDR_B : 0) + (c.CORE_W / 8) - 1) / (c.CORE_W / 8);
    beats = (min_b + BEAT_B - 1) / BEAT_B;
    return (eg_words(
        c
    ) - 1) / words + 1 + ((1 << tx_aw(
        c, rd_lat, is_cpu
    )) + beats - 1) / beats + 2 + (1 << TX_REC_AW) + 1;
  endfunction

  // Entries per port of the transmit trace table (ita_ped_txev): the power of two at or above
  // the larger of tx_frames() of a MAC port and of the CPU port, so that a frame's entry,
  // indexed by its sequence number, is not written again before its transmit event.
  function automatic int unsigned trc_seq_depth(cfg_t c, int unsigned rd_lat);
    int unsigned n;
    n = tx_frames(c, rd_lat, 1'b0);
    if (tx_frames(c, rd_lat, 1'b1) > n) begin
      n = tx_frames(c, rd_lat, 1'b1);
    end
    return 1 << $clog2(n);
  endfunction

  // Causes of an aborted frame in the packet-trace transmit record (trc_tx_t.cause).
  localparam logic [1:0] TXC_BAD = 2'd0;  // frame known bad, sent with the abort
  localparam logic [1:0] TXC_PORT_RESET = 2'd1;  // cut or flushed by a reset of the port clock
  localparam logic [1:0] TXC_TX_DISABLED = 2'd2;  // discarded: transmit disabled on the port

  // Kinds of a port's next transmit event towards the event merge.
  typedef enum logic [1:0] {
    TXE_SENT  = 2'd0,  // frame sent: evt.tx
    TXE_BAD   = 2'd1,  // frame sent with the abort: DROP_TX_ABORT_BAD
    TXE_RESET = 2'd2   // frame lost to a port-clock reset: DROP_TX_ABORT_RESET
  } ped_txe_e;

  localparam int unsigned TRAP_HDR_W = 8 * TRAP_HDR_B;

  // CPU trap header, byte 0 in bits 7:0 (the first byte on the stream), multi-byte fields
  // most significant byte first, as the layout in ita_pkg. It reads only some descriptor fields.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [TRAP_HDR_W-1:0] trap_header(ped_desc_t p);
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
  function automatic logic desc_bad(ped_desc_t p);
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

  // -----------------------------------------------------------------------------------------
  // Editor: next-hop rewrite half (TBL_PED_NHOP), edit plan
  // -----------------------------------------------------------------------------------------
  // Bytes of a frame the editor reads into its header snapshot (every input field it uses),
  // and bytes of the rebuilt part it forms (at most 38, rounded up to 4-byte units).
  localparam int unsigned HDR_SNAP_B = 32;
  localparam int unsigned HDR_OUT_B = 40;
  localparam int unsigned TAG_B = 4;  // a VLAN tag (TPID, TCI) or an MPLS label stack entry
  localparam int unsigned ETH_MAC_B = 12;  // DA and SA

  // Half 0 of an entry: table-access bits 47:0 dmac, 95:48 smac, 96 smac_router.
  typedef struct packed {
    logic smac_router;  // the source MAC is the router MAC
    mac_t smac;
    mac_t dmac;
  } ped_nh_mac_t;

  // Half 1 of an entry: bits 19:0 label0, 39:20 label1, 41:40 mpls_op, 42 push2, 45:43 tc,
  // 46 tc_set, 54:47 ttl, 55 ttl_set, 67:56 evid, 68 evid_en, 69 evid_untag.
  typedef struct packed {
    logic        evid_untag;  // with evid_en: no outer tag on the routed frame
    logic        evid_en;     // the next hop decides the routed frame's outer tag
    vid_t        evid;
    logic        ttl_set;     // pushed labels get ttl (else a copy, decremented)
    logic [7:0]  ttl;
    logic        tc_set;      // pushed or swapped labels get tc (else a copy)
    logic [2:0]  tc;
    logic        push2;       // push two labels
    mpls_op_e    mpls_op;
    logic [19:0] label1;      // second pushed label
    logic [19:0] label0;      // swap label, outermost pushed label
  } ped_nh_lbl_t;

  localparam int unsigned NH_MAC_W = $bits(ped_nh_mac_t);
  // Width of the narrowest register-file tile (32 x 46) of the platform that the RAM wrapper
  // maps small arrays to: a small next-hop table is split at a multiple of it.
  localparam int unsigned NH_LANE_W = 46;
  localparam int unsigned NH_LBL_W = $bits(ped_nh_lbl_t);

  // Source of an output tag.
  typedef enum logic [1:0] {
    TSRC_N0 = 2'd0,  // pushed outer tag
    TSRC_N1 = 2'd1,  // pushed inner tag
    TSRC_T0 = 2'd2,  // input outer tag (VID rewritten or not)
    TSRC_T1 = 2'd3   // input inner tag
  } ped_tag_src_e;

  // EtherType after the tags.
  typedef enum logic [1:0] {
    ETS_INPUT = 2'd0,  // the input's
    ETS_MPLS  = 2'd1,  // 0x8847 (labels pushed on an unlabelled frame)
    ETS_IPV4  = 2'd2,  // 0x0800 (bottom label popped)
    ETS_IPV6  = 2'd3   // 0x86DD
  } ped_et_sel_e;

  // Merge sources of an output word: the earlier and the later input word of its bytes.
  typedef enum logic [1:0] {
    MSEL_PREV_CUR = 2'd0,  // previous word and this slot's word
    MSEL_PREV2    = 2'd1,  // the word before the previous and the previous word
    MSEL_CUR      = 2'd2   // this slot's word only (one-word frame that shrinks)
  } ped_msel_e;

  // Edit plan of one frame: decided from the descriptor and the next hop's rewrite half,
  // without the frame's bytes (chapter "Packet editor and dispatcher", "Editor").
  typedef struct packed {
    logic               edit;      // the frame is edited (else an identity plan)
    logic               routed;    // MAC rewrite from the next hop
    ped_nh_mac_t        mac;
    logic [1:0]         nt_in;     // input tags
    logic [2:0]         nt_out;    // output tags, 0 to 4
    ped_tag_src_e [3:0] tsrc;      // source of output tag u (u < nt_out)
    logic               t0_rw;     // VID of the input outer tag rewritten to vid0
    vid_t               vid0;
    logic               t1_rw;     // VID of the input inner tag rewritten to vid1
    vid_t               vid1;
    logic [2:0]         pcp;       // PCP of pushed tags
    ped_et_sel_e        et_sel;
    logic [1:0]         n_lbl;     // labels in the rebuilt part (pushed, or the swapped one)
    logic               lbl_swap;  // the rebuilt label is the swapped top label
    logic               has_m;     // the input has a label stack
    logic               ip;        // IPv4 or IPv6 present
    logic               ip_v4;
    ped_nh_lbl_t        lbl;
    logic               ip_dec;    // TTL or hop-limit decrement (and IPv4 checksum)
    hdr_off_t           l3;
    logic [5:0]         p_out;     // bytes of the rebuilt part (0 when not edited)
    logic               dly;       // output word k is emitted with slot k + 1
    ped_msel_e          msel;
    logic [3:0]         rot;       // rotation of the tail in 4-byte units (mod the word)
    logic [4:0]         mask_u;    // 4-byte units of an output word from the earlier word
    logic [1:0]         bubbles;   // slots after the final read
    byte_idx_t          last_b;    // last byte of the edited frame's last word
    len_t               olen;      // edited length
    // The operations applied, for the editor's trace record (VOP_NONE / MOP_NONE where an
    // operation does not apply or the frame is not edited)
    vlan_op_e           op0_app;
    vlan_op_e           op1_app;
    mpls_op_e           mop_app;
  } ped_plan_t;

  // The part of a plan that the editor's stage A needs for every word of the frame (the
  // positions of the IP fields), and the bubble count that goes back to the read context; the
  // whole plan is in the editor's plan RAM.
  typedef struct packed {
    logic       edit;
    logic       ip_dec;
    logic       ip_v4;
    hdr_off_t   l3;
    logic [1:0] bubbles;
  } ped_plan_ip_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ped_plan_ip_t plan_ip(ped_plan_t pl);
    ped_plan_ip_t r;
    r.edit    = pl.edit;
    r.ip_dec  = pl.ip_dec;
    r.ip_v4   = pl.ip_v4;
    r.l3      = pl.l3;
    r.bubbles = pl.bubbles;
    return r;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off UNUSEDSIGNAL */
  // The plan. is_cpu: frame to the CPU port; disc: discarded frame; bad: known bad (both sent
  // or dropped unedited); mac, lbl: the next hop's rewrite half (read when rw.routed).
  function automatic ped_plan_t edit_plan(cfg_t c, ped_desc_t p, logic is_cpu, logic disc,
                                          logic bad, byte_idx_t walk_last_b, ped_nh_mac_t mac,
                                          ped_nh_lbl_t lbl);
    ped_plan_t       pl;
    logic            has0;
    logic            has1;
    vlan_op_e        op0;
    vlan_op_e        op1;
    logic            push0;
    logic            pop0;
    logic            push1;
    logic            pop1;
    logic            keep0;
    logic            keep1;
    logic            bottom;
    mpls_op_e        mop;
    logic            m_push;
    logic            m_swap;
    logic            m_pop;
    logic      [2:0] n;
    int              p_out;
    int              du;  // length change in 4-byte units
    int              delta;
    int              cb;
    int              cbu;  // 4-byte units in a core word
    int              lcb;
    len_t            len1;
    len_t            olen1;
    logic      [8:0] nw_in;  // input words - 1
    logic      [8:0] nw_out;  // output words - 1
    logic      [2:0] bub;
    logic            many;  // two or more input words

    cb        = int'(core_bytes(c));
    cbu       = cb / 4;
    lcb       = $clog2(core_bytes(c));
    pl        = '0;
    pl.mac    = mac;
    pl.lbl    = lbl;
    pl.routed = p.rw.routed;
    pl.l3     = p.l3;
    has0      = p.present[HDR_VLAN0];
    has1      = p.present[HDR_VLAN1] && has0;
    pl.nt_in  = 2'(has0) + 2'(has1);
    pl.ip_v4  = p.present[HDR_IPV4];
    pl.ip     = p.present[HDR_IPV4] || p.present[HDR_IPV6];
    pl.has_m  = p.present[HDR_MPLS0];
    bottom    = !p.present[HDR_MPLS1];

    // VLAN operations
    if (p.rw.routed && lbl.evid_en) begin
      op0 = has0 ? (lbl.evid_untag ? VOP_POP : VOP_REWRITE) :
                   (lbl.evid_untag ? VOP_NONE : VOP_PUSH);
      pl.vid0 = lbl.evid;
    end else begin
      op0 = p.rw.vlan_op;
      pl.vid0 = p.rw.vlan_vid;
    end
    op1      = p.rw.vlan1_op;
    pl.vid1  = p.rw.vlan1_vid;
    pl.pcp   = p.rw.vlan_pcp;
    push0    = (op0 == VOP_PUSH);
    pop0     = (op0 == VOP_POP) && has0;
    pl.t0_rw = (op0 == VOP_REWRITE) && has0;
    push1    = (op1 == VOP_PUSH);
    pop1     = (op1 == VOP_POP) && has1;
    pl.t1_rw = (op1 == VOP_REWRITE) && has1;
    keep0    = has0 && !pop0;
    keep1    = has1 && !pop1;
    n        = '0;
    if (push0) begin
      pl.tsrc[n[1:0]] = TSRC_N0;
      n = n + 3'd1;
      if (push1) begin
        pl.tsrc[n[1:0]] = TSRC_N1;
        n = n + 3'd1;
      end
      if (keep0) begin
        pl.tsrc[n[1:0]] = TSRC_T0;
        n = n + 3'd1;
      end
    end else begin
      if (keep0) begin
        pl.tsrc[n[1:0]] = TSRC_T0;
        n = n + 3'd1;
      end
      if (push1) begin
        pl.tsrc[n[1:0]] = TSRC_N1;
        n = n + 3'd1;
      end
    end
    if (keep1) begin
      pl.tsrc[n[1:0]] = TSRC_T1;
      n = n + 3'd1;
    end
    pl.nt_out = n;

    // MPLS operation and EtherType
    mop    = p.rw.routed ? lbl.mpls_op : MOP_NONE;
    m_push = (mop == MOP_PUSH);
    m_swap = (mop == MOP_SWAP) && pl.has_m;
    m_pop  = (mop == MOP_POP) && pl.has_m && (!bottom || pl.ip);
    pl.lbl_swap = m_swap;
    pl.n_lbl = m_push ? (lbl.push2 ? 2'd2 : 2'd1) : (m_swap ? 2'd1 : 2'd0);
    if (m_push && !pl.has_m) begin
      pl.et_sel = ETS_MPLS;
    end else if (m_pop && bottom) begin
      pl.et_sel = pl.ip_v4 ? ETS_IPV4 : ETS_IPV6;
    end else begin
      pl.et_sel = ETS_INPUT;
    end
    pl.ip_dec = p.rw.routed && pl.ip && (!pl.has_m || (m_pop && bottom));

    // Geometry, in 4-byte units where it can be (no divide on signals)
    p_out = 14 + 4 * int'(pl.nt_out) + 4 * int'(pl.n_lbl);
    pl.edit = !is_cpu && !disc && !bad &&
              (p.rw.routed || push0 || pop0 || pl.t0_rw || push1 || pop1 || pl.t1_rw);
    du = int'(pl.nt_out) + int'(pl.n_lbl) - int'(pl.nt_in) - ((m_swap || m_pop) ? 1 : 0);
    if (!pl.edit) begin
      du = 0;
    end
    delta    = 4 * du;
    pl.p_out = pl.edit ? 6'(p_out) : 6'd0;
    pl.olen  = len_t'(int'(p.len) + delta);
    if (pl.edit) begin
      pl.op0_app = push0 ? VOP_PUSH : (pop0 ? VOP_POP : (pl.t0_rw ? VOP_REWRITE : VOP_NONE));
      pl.op1_app = push1 ? VOP_PUSH : (pop1 ? VOP_POP : (pl.t1_rw ? VOP_REWRITE : VOP_NONE));
      pl.mop_app = m_push ? MOP_PUSH : (m_swap ? MOP_SWAP : (m_pop ? MOP_POP : MOP_NONE));
    end
    len1   = p.len - len_t'(1);
    olen1  = pl.olen - len_t'(1);
    nw_in  = 9'(len1 >> lcb);
    nw_out = 9'(olen1 >> lcb);
    many   = (nw_in != '0);
    // An output word needs the next input word: a shrink of a frame of several words; on a
    // core word narrower than the snapshot, every edited frame (its rebuilt part needs input
    // bytes of the second word before the first output word).
    if (cb >= int'(HDR_SNAP_B)) begin
      pl.dly = pl.edit && many && (delta < 0);
    end else begin
      pl.dly = pl.edit && many;
    end
    bub = 3'(nw_out - nw_in) + 3'(pl.dly);
    pl.bubbles = pl.edit ? bub[1:0] : 2'd0;
    pl.last_b = pl.edit ? (byte_idx_t'(olen1) & byte_idx_t'(cb - 1)) : walk_last_b;
    // Rotation and merge: delta = q * CB + r; the earlier word gives the bytes below r.
    if (du >= 0) begin
      pl.mask_u = 5'(du);
      pl.rot    = 4'(du) & 4'(cbu - 1);
      pl.msel   = pl.dly ? MSEL_PREV2 : MSEL_PREV_CUR;
    end else begin
      pl.mask_u = 5'(cbu + du);
      pl.rot    = 4'(cbu + du);
      pl.msel   = pl.dly ? MSEL_PREV_CUR : MSEL_CUR;
    end
    return pl;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage : ita_ped_pkg
