// ita_ped_frame: one frame dequeued to one egress port: the dequeue response's descriptor,
// its cells (ita_ped_buf), what the model expects at the port and what was observed. The
// descriptor is random but for its length, cells, presence bits and offsets (the buffer's
// header shape) and a next hop among the entries the table-access model loads; the edited
// frame expected at the port comes from ita_ped_edit_model with the bench's copy of the
// next-hop entry as it stands when the frame is dequeued.
class ita_ped_frame;
  static int unsigned nh_used = 1;  // next hops 0 .. nh_used - 1 are loaded
  static bit no_edit = 0;  // descriptors that ask for no edit (a test's choice)
  int unsigned id;
  int unsigned port;
  int unsigned queue;
  ita_ped_buf b;
  qm_pkt_t pkt;
  bit bad;  // cell count not that of the length: sent with an abort
  // Decided when the read context loads it (transmit enable sampled then)
  bit loaded = 0;
  bit discard = 0;
  // Walk position of the buffer model (reads seen)
  int unsigned rd_k = 0;  // cell
  int unsigned rd_w = 0;  // word of the cell
  int unsigned rd_n = 0;  // reads seen
  // Times, core cycles
  longint t_rsp = -1;  // dequeue response
  longint t_load = -1;  // read context load (credit pulse - 1)
  longint t_rd_first = -1;  // first read request
  longint t_rd_second = -1;  // second read request
  longint t_rd_last = -1;  // final read request
  longint t_evt = -1;  // its o_evt_tx
  longint t_rd[$];  // every read request, in walk order
  // Expected edit, decided at the dequeue response
  byte unsigned edata[$];  // the frame as the port must send it (trap header apart)
  int delta = 0;  // length change
  int unsigned nbub = 0;  // bubbles of the frame's walk (chapter, Realigning shifter)
  bit edited = 0;  // the descriptor asks for an edit (a MAC port's frame)
  bit resolved = 0;
  bit exp_fixed = 0;  // the expected frame is given (corpus), not the model's
  byte unsigned fixed[$];
  bit idle_at_rsp = 0;  // the port's context was idle with an empty FIFO at t_rsp
  // The editor's trace record expected for a traced frame (chapter, Trace records), from the
  // bench's editor model
  bit tr_routed = 0;
  vlan_op_e tr_op0 = VOP_NONE;
  vlan_op_e tr_op1 = VOP_NONE;
  mpls_op_e tr_mop = MOP_NONE;
  byte unsigned tr_ttl = 0;
  logic [11:0] tr_vid = '0;
  // Transmit side: the MAC took the frame's last beat (core cycle of the model's step)
  longint t_rx = -1;

  function new(int unsigned id, int unsigned port, int unsigned queue, ita_ped_buf b);
    this.id = id;
    this.port = port;
    this.queue = queue;
    this.b = b;
    pkt = qm_pkt_t'($bits(qm_pkt_t)'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                                      $urandom, $urandom, $urandom}));
    pkt.len = len_t'(b.len);
    pkt.ncells = CELL_W'(b.ncells());
    pkt.mcast = b.mcast;
    pkt.present = b.present;
    pkt.off = b.off;
    pkt.rw.nhop = nhop_t'($urandom_range(0, nh_used - 1));
    if (no_edit) begin
      pkt.rw.routed   = 1'b0;
      pkt.rw.vlan_op  = VOP_NONE;
      pkt.rw.vlan1_op = VOP_NONE;
    end
    bad = 0;
  endfunction

  // Head cell, once the buffer model has placed the frame.
  function void placed();
    pkt.head = b.cells[0];
  endfunction

  // Corrupt the cell count (a descriptor the dispatcher must send with an abort).
  function void make_bad();
    int unsigned n;
    do n = $urandom_range(0, 2 * b.ncells() + 2); while (n == b.ncells());
    pkt.ncells = CELL_W'(n);
    bad = 1;
  endfunction

  function bit is_cpu();
    return port == NM;
  endfunction

  function bit uses_nhop(int unsigned n);
    return !is_cpu() && pkt.rw.routed && (int'(pkt.rw.nhop) == int'(n));
  endfunction

  // The expected edit from the next-hop entry nh as it stands now and the router MAC.
  function void resolve(ita_ped_nh nh, logic [47:0] rmac);
    edata.delete();
    // A frame to the CPU port, and a frame known bad (sent by its length with the abort), are
    // not edited (editor chapter, "Which frames are edited").
    if (is_cpu() || bad) begin
      foreach (b.data[i]) edata.push_back(b.data[i]);
      delta  = 0;
      edited = 0;
      nbub   = 0;
      ita_ped_edit_model::as_stored(b.data, pkt.present);
      // The editor record of a CPU-port frame reports no tag (editor chapter, "Trace
      // records": vid_out is 0 on the CPU port).
      if (is_cpu()) ita_ped_edit_model::ap_vid = '0;
      tr_routed = 0;
    end else begin
      delta = ita_ped_edit_model::edit(b.data, pkt.present, pkt.off, pkt.rw, nh, rmac, edata);
      tr_routed = pkt.rw.routed;
      if (exp_fixed) begin
        edata = fixed;
        delta = int'(fixed.size()) - int'(b.len);
      end
      edited = ita_ped_edit_model::edits(pkt.present, pkt.rw);
      nbub   = ita_ped_edit_model::bubbles(b.len, delta, edited);
    end
    tr_op0   = ita_ped_edit_model::ap_op0;
    tr_op1   = ita_ped_edit_model::ap_op1;
    tr_mop   = ita_ped_edit_model::ap_mop;
    tr_ttl   = ita_ped_edit_model::ap_ttl;
    tr_vid   = ita_ped_edit_model::ap_vid;
    resolved = 1;
  endfunction

  // Bubble slots the read context issues for this frame: none for a discarded frame (chapter,
  // Read contexts: a discarded frame has no plan and no bubbles).
  function int unsigned slot_bubbles();
    return discard ? 0 : nbub;
  endfunction

  function int unsigned words_total();
    return (b.len + CB - 1) / CB;
  endfunction

  // Reads of cell k: every word of a full cell, the words the frame uses of its last cell.
  function int unsigned words_of(int unsigned k);
    int unsigned rem;
    if (k + 1 < b.ncells()) return WPC;
    rem = b.len - CELL_B * k;
    return (rem + CB - 1) / CB;
  endfunction

  // The CPU trap header of the specification ("CPU trap header" of the interface types):
  // byte 0 trap reason, byte 1 ingress port, bytes 2-3 original length, bytes 4-5 trace id,
  // bytes 6-7 drop reason, bytes 8-11 ingress timestamp, bytes 12-15 zero; multi-byte
  // fields most significant byte first.
  function void trap_header(ref byte unsigned h[16]);
    foreach (h[i]) h[i] = 8'h00;
    h[0]  = 8'(pkt.trap_reason);
    h[1]  = 8'(pkt.src_port);
    h[2]  = 8'(16'(pkt.len) >> 8);
    h[3]  = 8'(pkt.len);
    h[4]  = pkt.trace_id[15:8];
    h[5]  = pkt.trace_id[7:0];
    h[6]  = 8'(16'(pkt.drop_reason) >> 8);
    h[7]  = 8'(pkt.drop_reason);
    h[8]  = pkt.ts_in[31:24];
    h[9]  = pkt.ts_in[23:16];
    h[10] = pkt.ts_in[15:8];
    h[11] = pkt.ts_in[7:0];
  endfunction

  // Bytes expected on the egress stream: the frame, after the trap header on the CPU port.
  function void stream(ref byte unsigned s[$]);
    byte unsigned h[16];
    s.delete();
    if (is_cpu()) begin
      trap_header(h);
      foreach (h[i]) s.push_back(h[i]);
    end
    foreach (edata[i]) s.push_back(edata[i]);
  endfunction

  // Bytes counted on the transmit event (the edited length).
  function int unsigned stream_len();
    return edata.size() + (is_cpu() ? TRAP_HDR_B : 0);
  endfunction

  function string str();
    string m;
    string k;
    m = "";
    k = "";
    if (b.mcast) m = ", multicast";
    if (bad) k = ", bad cell count";
    return $sformatf(
        "frame %0d (%0d B, edited %0d B, %0d bubbles, port %0d, queue %0d%s%s, head %0d, %s)",
        id,
        b.len,
        edata.size(),
        nbub,
        port,
        queue,
        m,
        k,
        pkt.head,
        $sformatf(
            "present %03h routed %0d nhop %0d vlan_op %0d vlan1_op %0d",
            pkt.present,
            pkt.rw.routed,
            pkt.rw.nhop,
            pkt.rw.vlan_op,
            pkt.rw.vlan1_op
        )
    );
  endfunction
endclass : ita_ped_frame
