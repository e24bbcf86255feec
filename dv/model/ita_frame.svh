// ita_frame: one frame as a test offers it or as a monitor receives it, at any point of the
// pipeline (MAC port, CPU port, core bus).
//
// data holds the MAC-client bytes, byte 0 first, without FCS (the MAC model strips it). The
// ingress side fills src_port, mac_err and, for an injected frame, the inject fields (the
// inject header itself is built by the CPU agent from them). On the core bus (unit benches
// and core-bus monitors) meta is the frame's sop_meta_t, mac_err and err_trunc its end marks
// (err = mac_err | err_trunc), start_lane / words / abs_start its placement and exp its
// expected parse. The egress monitors fill dst_port, aborted and the cycle stamps.
typedef class ita_mdl_parser;

class ita_frame;
  localparam int unsigned INJ_HDR_B = 16;  // the CPU inject header (ingress chapter)
  byte unsigned data[$];
  int unsigned id;  // testbench sequence number, unique per run
  int unsigned src_port;  // MAC port, or the CPU port for an injected frame
  bit mac_err;  // tuser on the last ingress beat (core bus: err without err_trunc)
  bit err_trunc;  // truncated at the port maximum (core bus: err and err_trunc)
  // Injected frames (CPU port)
  ita_pkg::inject_mode_e inj_mode;
  int unsigned inj_port;
  int unsigned inj_queue;
  bit trace;
  int unsigned trace_id;
  bit [7:0] inj_hdr_override[16];  // used when inj_hdr_raw is set
  bit inj_hdr_raw;  // send inj_hdr_override as the inject header
  // Bytes of the inject stream the CPU agent sends, inject header included, when below the
  // header and data together (a frame cut short, down to inside its header); 0: all of them
  int unsigned inj_cut;
  // Core bus
  ita_pkg::sop_meta_t meta;  // metadata carried with the start word
  int unsigned start_lane;  // lane of byte 0 in its first word
  int unsigned words;  // core words the frame touches
  longint abs_start;  // bus byte address of byte 0 (word number * word bytes + offset)
  ita_mdl_parser exp;  // expected parse with its care masks (null where not used)
  // Egress side
  int unsigned dst_port;
  bit aborted;  // tuser (abort) seen on the egress last beat
  // Cycle stamps (core cycles of the testbench counter)
  longint unsigned t_first;  // first beat driven or received; core bus: start word taken
  longint unsigned t_last;  // last beat driven or received
  longint unsigned t_offer;  // core bus: first cycle the start word was offered
  // Header stack description, for coverage and messages
  string stack_name;
  int unsigned stack_code;  // ita_hdr_stack encoding, see there

  function new();
    inj_mode    = ita_pkg::INJ_NONE;
    inj_hdr_raw = 1'b0;
    inj_cut     = 0;
    stack_name  = "";
    meta        = '0;
    exp         = null;
  endfunction

  // The 16-byte inject header of an injected frame (ita_pkg, "CPU inject header"): byte 0
  // mode, byte 1 flags (bit 0 trace), byte 2 port, byte 3 queue, bytes 4-5 trace id (most
  // significant first), bytes 6-15 zero; inj_hdr_override when inj_hdr_raw is set.
  function void inject_header(ref byte unsigned h[16]);
    foreach (h[i]) h[i] = 8'd0;
    if (inj_hdr_raw) begin
      foreach (h[i]) h[i] = inj_hdr_override[i];
      return;
    end
    h[0] = 8'(inj_mode);
    h[1] = {7'd0, trace};
    h[2] = 8'(inj_port);
    h[3] = 8'(inj_queue);
    h[4] = 8'(trace_id >> 8);
    h[5] = 8'(trace_id);
  endfunction

  function int unsigned len();
    return data.size();
  endfunction

  // Bytes on the inject stream of an injected frame: the 16-byte inject header and the data,
  // or inj_cut of them.
  function int unsigned inj_stream_len();
    int unsigned n;
    n = INJ_HDR_B + data.size();
    return (inj_cut != 0 && inj_cut < n) ? inj_cut : n;
  endfunction

  function ita_frame copy();
    ita_frame f;
    f                  = new();
    f.data             = data;
    f.id               = id;
    f.src_port         = src_port;
    f.mac_err          = mac_err;
    f.err_trunc        = err_trunc;
    f.inj_mode         = inj_mode;
    f.inj_port         = inj_port;
    f.inj_queue        = inj_queue;
    f.trace            = trace;
    f.trace_id         = trace_id;
    f.inj_hdr_override = inj_hdr_override;
    f.inj_hdr_raw      = inj_hdr_raw;
    f.inj_cut          = inj_cut;
    f.meta             = meta;
    f.start_lane       = start_lane;
    f.words            = words;
    f.abs_start        = abs_start;
    f.exp              = exp;
    f.dst_port         = dst_port;
    f.aborted          = aborted;
    f.t_first          = t_first;
    f.t_last           = t_last;
    f.t_offer          = t_offer;
    f.stack_name       = stack_name;
    f.stack_code       = stack_code;
    return f;
  endfunction

  // The testbench tag of a frame: its last four bytes, most significant first. The generators
  // write the frame id there (every generated frame keeps at least four payload bytes), and
  // edits and the trap header leave the tail of a frame unchanged.
  function int unsigned tag();
    int unsigned n;
    n = data.size();
    if (n < 4) return 32'hffff_ffff;
    return {data[n-4], data[n-3], data[n-2], data[n-1]};
  endfunction

  // Writes id into the last four bytes (see tag()).
  function void set_tag(int unsigned v);
    int unsigned n;
    n = data.size();
    if (n < 4) return;
    data[n-4] = v[31:24];
    data[n-3] = v[23:16];
    data[n-2] = v[15:8];
    data[n-1] = v[7:0];
  endfunction

  // Compare the bytes of two frames; msg tells the first difference.
  function bit same_bytes(ita_frame o, output string msg);
    msg = "";
    if (o.data.size() != data.size()) begin
      msg = $sformatf("length %0d, expected %0d", o.data.size(), data.size());
      return 0;
    end
    foreach (data[i]) begin
      if (o.data[i] != data[i]) begin
        msg = $sformatf("byte %0d is %02x, expected %02x", i, o.data[i], data[i]);
        return 0;
      end
    end
    return 1;
  endfunction

  function string brief();
    return $sformatf(
        "frame id %0d len %0d src %0d%s%s",
        id,
        data.size(),
        src_port,
        mac_err ? " mac_err" : "",
        stack_name != "" ? {" ", stack_name} : ""
    );
  endfunction

  // First bytes in hex, for failure messages.
  function string hex(int unsigned n = 64);
    string s;
    s = "";
    foreach (data[i]) begin
      if (i >= n) break;
      s = {s, $sformatf("%02x", data[i]), ((i % 16) == 15) ? "\n" : " "};
    end
    return s;
  endfunction
endclass : ita_frame
