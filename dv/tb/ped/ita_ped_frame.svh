// ita_ped_frame: one frame dequeued to one egress port: the dequeue response's descriptor,
// its cells (ita_ped_buf), what the model expects at the port and what was observed.
class ita_ped_frame;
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
  longint t_rd[$];  // every read request, in walk order
  bit idle_at_rsp = 0;  // the port's context was idle with an empty FIFO at t_rsp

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
    foreach (b.data[i]) s.push_back(b.data[i]);
  endfunction

  // Bytes counted on the transmit event.
  function int unsigned stream_len();
    return b.len + (is_cpu() ? TRAP_HDR_B : 0);
  endfunction

  function string str();
    string m;
    string k;
    m = "";
    k = "";
    if (b.mcast) m = ", multicast";
    if (bad) k = ", bad cell count";
    return $sformatf(
        "frame %0d (%0d B, port %0d, queue %0d%s%s, head %0d)",
        id,
        b.len,
        port,
        queue,
        m,
        k,
        pkt.head
    );
  endfunction
endclass : ita_ped_frame
