// ita_cfg_pkg: configuration of the Itasca-ESW switch pipeline.
//
// One RTL serves every configuration. A module takes one parameter, CFG of type cfg_t, and
// derives its widths and depths from it through the functions below. The two shipped
// configurations are CFG_EDGE (the main configuration) and CFG_LAB (the smallest one).
//
// Interface types in ita_pkg are sized for the largest value any configuration may take
// (the MAX_* constants); RAMs store only the configured width. cfg_check() returns 1 when a
// configuration is within those limits and self-consistent; every top level calls it at
// elaboration.
package ita_cfg_pkg;

  // -----------------------------------------------------------------------------------------
  // Limits that size the interface types in ita_pkg
  // -----------------------------------------------------------------------------------------
  localparam int unsigned MAX_PORTS = 8;  // MAC ports; the CPU port is index NPORTS
  localparam int unsigned MAX_LANES = 8;  // 8-byte lanes in a core word
  localparam int unsigned MAX_CORE_B = 8 * MAX_LANES;  // bytes in a core word
  localparam int unsigned MAX_QUEUES = 8;  // queues per port
  localparam int unsigned MAX_CELLS = 16384;  // 64-byte buffer cells
  localparam int unsigned MAX_PDS = 16384;  // packet descriptors
  localparam int unsigned MAX_FRAME = 9216;  // largest frame, bytes, FCS excluded
  localparam int unsigned MAX_VLANS = 4096;
  localparam int unsigned MAX_NHOPS = 4096;
  localparam int unsigned MAX_GROUPS = 1024;
  localparam int unsigned MAX_REP = 4096;  // replication-list entries

  localparam int unsigned PORT_W = 4;  // port id, 0..MAX_PORTS (CPU port included)
  localparam int unsigned LANE_W = $clog2(MAX_LANES);  // lane index in a core word
  localparam int unsigned BYTE_W = $clog2(MAX_CORE_B);  // byte index in a core word
  localparam int unsigned QUEUE_W = $clog2(MAX_QUEUES);  // queue index within a port
  localparam int unsigned QID_W = 7;  // global queue id: port * NQUEUES + queue
  localparam int unsigned CELL_W = $clog2(MAX_CELLS);  // cell pointer {bank, index}
  localparam int unsigned PD_W = $clog2(MAX_PDS);  // packet descriptor pointer
  localparam int unsigned LEN_W = 14;  // frame length in bytes
  localparam int unsigned VID_W = 12;  // VLAN id
  localparam int unsigned NHOP_W = $clog2(MAX_NHOPS);  // next-hop index
  localparam int unsigned GROUP_W = $clog2(MAX_GROUPS);  // multicast group index
  localparam int unsigned REP_W = $clog2(MAX_REP);  // replication-list entry index
  localparam int unsigned TS_W = 32;  // core-clock timestamp
  localparam int unsigned TRACE_ID_W = 16;  // trace id of an injected frame

  localparam int unsigned CELL_B = 64;  // bytes in a buffer cell
  localparam int unsigned PARSE_WINDOW_B = 256;  // bytes of a frame the parser looks at
  localparam int unsigned MIN_FRAME = 60;  // shortest frame accepted, FCS excluded

  // -----------------------------------------------------------------------------------------
  // Configuration record
  // -----------------------------------------------------------------------------------------
  typedef struct packed {
    int unsigned NPORTS;         // MAC ports
    int unsigned CORE_W;         // core word width in bits (multiple of 64)
    int unsigned NQUEUES;        // queues per port, CPU port included
    int unsigned NCELLS;         // buffer cells over both banks
    int unsigned NPDS;           // packet descriptors
    int unsigned MAC_BUCKETS;    // buckets per hash table
    int unsigned MAC_WAYS;       // entries per bucket
    int unsigned MAC_CAM;        // overflow CAM entries
    int unsigned IPV4_PREFIXES;  // IPv4 prefixes the route mix of the specification holds
    int unsigned IPV6_PREFIXES;  // IPv6 prefixes (up to /64)
    int unsigned NHOPS;          // next hops
    int unsigned NGROUPS;        // multicast groups
    int unsigned REP_ENTRIES;    // replication-list entries over all groups
    int unsigned CAPTURE;        // capture buffer entries
    int unsigned TRACE_RECORDS;  // packet-tracer record buffer entries
    int unsigned VLANS;          // VLAN table entries (VIDs at or above: unknown VLAN)
    int unsigned MAX_FRAME_B;    // largest frame in bytes
    int unsigned ING_ROWS;       // rows (core words) of each MAC port's ingress packet FIFO
    int unsigned ING_CPU_ROWS;   // rows of the CPU inject FIFO
    int unsigned PRS_REG_MASK;   // parser stage-boundary register mask, bit i after stage i
  } cfg_t;

  // Edge-switch: 8x25G, 512-bit core, 1 MiB buffer.
  localparam cfg_t CFG_EDGE = '{
      NPORTS: 8,
      CORE_W: 512,
      NQUEUES: 8,
      NCELLS: 16384,
      NPDS: 16384,
      MAC_BUCKETS: 2048,
      MAC_WAYS: 4,
      MAC_CAM: 32,
      IPV4_PREFIXES: 4096,
      IPV6_PREFIXES: 1024,
      NHOPS: 4096,
      NGROUPS: 1024,
      REP_ENTRIES: 4096,
      CAPTURE: 256,
      TRACE_RECORDS: 512,
      VLANS: 4096,
      MAX_FRAME_B: 9216,
      ING_ROWS: 512,
      ING_CPU_ROWS: 512,
      PRS_REG_MASK: 32'h0000_01fd
  };

  // Lab-min: 4 ports, 128-bit core, 16 KiB buffer.
  localparam cfg_t CFG_LAB = '{
      NPORTS: 4,
      CORE_W: 128,
      NQUEUES: 4,
      NCELLS: 256,
      NPDS: 256,
      MAC_BUCKETS: 8,
      MAC_WAYS: 4,
      MAC_CAM: 4,
      IPV4_PREFIXES: 32,
      IPV6_PREFIXES: 8,
      NHOPS: 16,
      NGROUPS: 8,
      REP_ENTRIES: 32,
      CAPTURE: 16,
      TRACE_RECORDS: 64,
      VLANS: 64,
      MAX_FRAME_B: 2048,
      ING_ROWS: 256,
      ING_CPU_ROWS: 256,
      PRS_REG_MASK: 32'h0000_01fd
  };

  // -----------------------------------------------------------------------------------------
  // Derived values
  // -----------------------------------------------------------------------------------------
  function automatic int unsigned core_bytes(cfg_t c);
    return c.CORE_W / 8;
  endfunction

  function automatic int unsigned core_lanes(cfg_t c);
    return c.CORE_W / 64;
  endfunction

  // Core words in one 64-byte cell (1 for Edge-switch, 4 for Lab-min).
  function automatic int unsigned words_per_cell(cfg_t c);
    return CELL_B / core_bytes(c);
  endfunction

  // Port id of the CPU port.
  function automatic int unsigned cpu_port(cfg_t c);
    return c.NPORTS;
  endfunction

  // Ports including the CPU port.
  function automatic int unsigned all_ports(cfg_t c);
    return c.NPORTS + 1;
  endfunction

  // Queues over all ports, CPU port included.
  function automatic int unsigned total_queues(cfg_t c);
    return all_ports(c) * c.NQUEUES;
  endfunction

  function automatic int unsigned cells_per_bank(cfg_t c);
    return c.NCELLS / 2;
  endfunction

  function automatic int unsigned mac_entries(cfg_t c);
    return 2 * c.MAC_BUCKETS * c.MAC_WAYS;
  endfunction

  // Width of an index into a table of n entries (at least 1).
  function automatic int unsigned idx_w(int unsigned n);
    return (n > 1) ? $clog2(n) : 1;
  endfunction

  function automatic bit is_pow2(int unsigned n);
    return (n != 0) && ((n & (n - 1)) == 0);
  endfunction

  // 1 when the configuration fits the interface types and is self-consistent.
  function automatic bit cfg_check(cfg_t c);
    bit ok;
    ok = 1'b1;
    ok &= (c.NPORTS >= 2) && (c.NPORTS <= MAX_PORTS);
    ok &= (c.CORE_W >= 128) && (c.CORE_W <= 8 * MAX_CORE_B) && is_pow2(c.CORE_W);
    ok &= (c.NQUEUES >= 1) && (c.NQUEUES <= MAX_QUEUES) && is_pow2(c.NQUEUES);
    ok &= (all_ports(c) * c.NQUEUES) <= (1 << QID_W);
    ok &= (c.NCELLS >= 16) && (c.NCELLS <= MAX_CELLS) && is_pow2(c.NCELLS);
    ok &= (c.NPDS >= 16) && (c.NPDS <= MAX_PDS) && is_pow2(c.NPDS);
    ok &= is_pow2(c.MAC_BUCKETS) && (c.MAC_WAYS == 4) && (c.MAC_CAM >= 1);
    ok &= (c.NHOPS <= MAX_NHOPS) && (c.NGROUPS <= MAX_GROUPS) && (c.VLANS <= MAX_VLANS);
    ok &= is_pow2(c.REP_ENTRIES) && (c.REP_ENTRIES <= MAX_REP) && (c.REP_ENTRIES >= c.NGROUPS);
    ok &= is_pow2(c.VLANS);
    ok &= (c.MAX_FRAME_B >= 1518) && (c.MAX_FRAME_B <= MAX_FRAME);
    // The ingress packet FIFO holds at least two largest frames.
    ok &= is_pow2(c.ING_ROWS) && (c.ING_ROWS * core_bytes(c) >= 2 * c.MAX_FRAME_B);
    ok &= is_pow2(c.ING_CPU_ROWS) && (c.ING_CPU_ROWS * core_bytes(c) >= 2 * c.MAX_FRAME_B);
    return ok;
  endfunction

endpackage : ita_cfg_pkg
