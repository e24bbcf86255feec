// ita_seq_unicast: the random bridged traffic of the top-level tests: one frame per call,
// with a constrained-random header stack (ita_hdr_stack), a destination chosen among the
// hosts and special entries of ita_bridge_setup, a VLAN (untagged, tagged, filtered,
// unknown) and injected errors: tuser on the last beat, runts, oversize frames (on ports
// whose maximum is below the configuration's largest frame), malformed headers.
//
// Destination mix (per mille): 760 a host on another port, 30 a host on the ingress port,
// 30 unknown unicast, 25 broadcast, 25 reserved multicast, 15 discard entry, 30 trap entry,
// 15 group entry, 15 the CPU port's entry, 55 the router MAC (three quarters in the routed
// VLAN, half of those without an IP header); 2% of the sources are the source-discard entry.
// VLANs: half untagged, then tagged in the tagged, filtered or an unknown VLAN (on Lab-min
// also a VID beyond the VLAN table). Knobs: mac_err_pct, runt_pct, herr_pct, oversize_pct,
// mirror_pct (share of the mirror port as a source, pick_src()), rand_pct (share of stacks
// drawn by the solver; the others by ita_hdr_stack::fill_urandom() under the same
// constraints, as the solver costs about 0.1 s a call), full_range_pct and beyond_pct (the
// stack's own knobs: every header size and fragment kind; stacks past the parser's limits).
// len_cap: largest frame drawn (0: the port's maximum); oversize frames are not capped.
// dyn_macs and dyn_pct: that share (per cent) of the frames to a host on another port go to
// one of the stations in dyn_macs instead (entries the table-write test changes under
// traffic).
// gen_inject() draws a frame
// for the CPU inject port: 55% pipeline mode as if received on a random MAC port (to a host
// on another port), 30% directed to a random port (the CPU port included) and queue, 15% an
// inject header the aggregator refuses (port or queue out of range, mode 0 or 3).
class ita_seq_unicast;
  ita_env env;
  ita_bridge_setup bs;
  int unsigned mac_err_pct;
  int unsigned runt_pct;
  int unsigned herr_pct;
  int unsigned oversize_pct;
  int unsigned mirror_pct;
  int unsigned rand_pct;  // stacks drawn by the solver (randomize()), else fill_urandom()
  int unsigned full_range_pct;  // stacks with every header size and fragment kind
  int unsigned beyond_pct;  // stacks beyond the parser's limits (parse stop)
  bit [47:0] dyn_macs[$];  // stations whose entries are written under traffic
  int unsigned dyn_pct;  // share of the frames to a host that go to one of them instead
  int unsigned len_cap;  // largest frame drawn, 0 = the port's maximum (not oversize frames)
  // Further destinations (the multicast runs' entries with mirror and copy flags): extra_pct
  // per cent of the frames go to one of them instead of the mix above
  bit [47:0] extra_da[$];
  int unsigned extra_pct;
  int unsigned errors;

  function new(ita_env e, ita_bridge_setup b);
    env            = e;
    bs             = b;
    mac_err_pct    = 3;
    runt_pct       = 2;
    herr_pct       = 3;
    oversize_pct   = 4;
    mirror_pct     = 4;
    rand_pct       = 10;
    full_range_pct = 20;
    beyond_pct     = 2;
    dyn_pct        = 0;
    len_cap        = 0;
    extra_pct      = 0;
    errors         = 0;
  endfunction

  // Source port of the next frame: uniform over the MAC ports, but the mirror port of the
  // bridging setup (whose forwarded frames are all dropped) only mirror_pct per cent of the
  // time.
  function int unsigned pick_src();
    int unsigned n;
    int unsigned p;
    n = env.cfg.nports;
    if (bs.mirror_port >= n) return $urandom_range(n - 1);
    if ($urandom_range(99) < mirror_pct) return bs.mirror_port;
    p = $urandom_range(n - 2);
    return (p >= bs.mirror_port) ? p + 1 : p;
  endfunction

  // Chooses the frame's destination MAC and VLAN kind, builds the stack and returns it.
  function ita_frame gen_frame(int unsigned src);
    ita_hdr_stack hs;
    ita_frame f;
    int unsigned k;
    int unsigned vk;
    int unsigned nv;
    int unsigned vid;
    int unsigned want_err;
    int unsigned max_len;
    bit oversize;
    bit to_router;
    bit no_ip;
    hs = new();
    max_len = env.mdl.tbl.max_len[src];
    k = $urandom_range(999);
    to_router = (k >= 945);
    oversize = (max_len < env.cfg.max_frame) && ($urandom_range(99) < oversize_pct);
    hs.max_len = oversize ?
        max_len + 1 + $urandom_range(200) : (len_cap != 0 && len_cap < max_len) ? len_cap : max_len;
    hs.tag = env.new_id();
    // VLAN: untagged (default VLAN), tagged in VID_TAGGED, VID_FILTERED, an unknown VLAN or
    // (Lab-min) a VID beyond the VLAN table; frames to the router MAC mostly in VID_ROUTED.
    vk = $urandom_range(99);
    if (to_router && vk < 75) begin
      nv  = 1 + $urandom_range(1);
      vid = ita_bridge_setup::VID_ROUTED;
    end else if (vk < 50) begin
      nv  = 0;
      vid = ita_bridge_setup::VID_UNTAGGED;
    end else begin
      nv = 1 + $urandom_range(1);
      vid = (vk < 82) ? ita_bridge_setup::VID_TAGGED :
            (vk < 94) ? ita_bridge_setup::VID_FILTERED : ita_bridge_setup::VID_UNKNOWN;
      if (vk >= 97 && ita_bridge_setup::vid_beyond(env.cfg) != 0)
        vid = ita_bridge_setup::vid_beyond(env.cfg);
    end
    // Half of the frames to the router MAC carry no IP header (trapped instead of routed)
    no_ip = to_router && ($urandom_range(1) == 1);
    want_err = (!no_ip && $urandom_range(99) < herr_pct) ? 1 + $urandom_range(3) : 0;
    hs.want_vlans = nv;
    hs.want_vid = vid;
    hs.herr = ita_hdr_stack::herr_e'(want_err);
    hs.want_l3 = (want_err != 0);
    // Checksum and IHL faults exist in IPv4 only
    hs.want_v4 = (want_err == 1 || want_err == 3);
    hs.want_max = oversize;
    hs.full_range = ($urandom_range(99) < full_range_pct);
    hs.beyond_pct = beyond_pct;
    if ($urandom_range(99) < rand_pct) begin
      if (!hs.randomize()) begin
        errors++;
        $error("seq_unicast: header stack randomize failed");
      end
    end else begin
      hs.fill_urandom();
    end
    if (no_ip) begin
      hs.l3    = ita_hdr_stack::L3_NONE;
      hs.l4    = ita_hdr_stack::L4_NONE;
      hs.n_ext = 0;
    end
    // Destination
    begin
      int unsigned dst;
      bit [47:0] da;
      bit [47:0] sa;
      dst = (src + 1 + $urandom_range(env.cfg.nports - 2)) % env.cfg.nports;
      if (k < 760 && dyn_macs.size() > 0 && $urandom_range(99) < dyn_pct)
        da = dyn_macs[$urandom_range(dyn_macs.size()-1)];
      else if (k < 760) da = ita_bridge_setup::host_mac(dst, $urandom_range(bs.hosts_per_port - 1));
      else if (k < 790) da = ita_bridge_setup::host_mac(src, $urandom_range(bs.hosts_per_port - 1));
      else if (k < 820) da = ita_bridge_setup::MAC_UNKNOWN | 48'(hs.tag);
      else if (k < 845) da = '1;
      else if (k < 870) da = {44'h0180_c200_000, 4'($urandom)};
      else if (k < 885) da = ita_bridge_setup::MAC_DISCARD;
      else if (k < 915) da = ita_bridge_setup::MAC_TRAP;
      else if (k < 930) da = ita_bridge_setup::MAC_GROUP;
      else if (k < 945) da = ita_bridge_setup::MAC_CPU;
      else da = ita_bridge_setup::ROUTER_MAC;
      if (extra_da.size() > 0 && $urandom_range(99) < extra_pct)
        da = extra_da[$urandom_range(extra_da.size()-1)];
      sa = ($urandom_range(99) < 2) ? ita_bridge_setup::MAC_SRC_DISCARD :
          ita_bridge_setup::host_mac(src, $urandom_range(bs.hosts_per_port - 1));
      hs.da = da;
      hs.sa = sa;
      hs.build(hs.bytes.size());
    end
    f = hs.to_frame();
    f.src_port = src;
    f.mac_err = ($urandom_range(99) < mac_err_pct);
    // Runts: a short frame of random bytes
    if ($urandom_range(99) < runt_pct) begin
      int unsigned n;
      n = 1 + $urandom_range(ita_cfg_pkg::MIN_FRAME - 2);
      f.data.delete();
      repeat (n) f.data.push_back(8'($urandom));
      f.stack_name = "runt";
    end
    return f;
  endfunction

  function ita_frame gen_inject();
    ita_frame f;
    int unsigned as_port;
    int unsigned dst;
    int unsigned k;
    as_port = $urandom_range(env.cfg.nports - 1);
    dst = (as_port + 1 + $urandom_range(env.cfg.nports - 2)) % env.cfg.nports;
    f = ita_seq_fixed::udp_frame(env.new_id(), as_port, dst, 60 + $urandom_range(400));
    f.src_port = env.cfg.cpu_port;
    f.trace = $urandom_range(1);
    f.trace_id = $urandom_range(16'hffff);
    k = $urandom_range(99);
    if (k < 55) begin
      f.inj_mode   = ita_pkg::INJ_PIPELINE;
      f.inj_port   = as_port;
      f.stack_name = "inject pipeline";
    end else if (k < 85) begin
      f.inj_mode   = ita_pkg::INJ_DIRECTED;
      f.inj_port   = $urandom_range(env.cfg.cpu_port);
      f.inj_queue  = $urandom_range(env.cfg.nqueues - 1);
      f.stack_name = "inject directed";
    end else begin
      // An inject header the aggregator must refuse: directed to a port above the CPU port
      // or to a queue out of range, pipeline mode acting as the CPU port, mode 0 or 3.
      f.stack_name = "inject bad header";
      f.inj_mode   = ita_pkg::INJ_DIRECTED;
      f.inj_port   = $urandom_range(env.cfg.cpu_port);
      f.inj_queue  = $urandom_range(env.cfg.nqueues - 1);
      case (k % 5)
        0: f.inj_port = env.cfg.cpu_port + 1 + $urandom_range(3);
        1: f.inj_queue = env.cfg.nqueues + $urandom_range(3);
        2: begin
          f.inj_mode = ita_pkg::INJ_PIPELINE;
          f.inj_port = env.cfg.cpu_port;
        end
        default: begin
          f.inj_hdr_raw = 1'b1;
          foreach (f.inj_hdr_override[i]) f.inj_hdr_override[i] = 8'd0;
          f.inj_hdr_override[0] = (k % 5 == 3) ? 8'd0 : 8'd3;
          f.inj_hdr_override[2] = 8'(as_port);
        end
      endcase
    end
    return f;
  endfunction
endclass : ita_seq_unicast
