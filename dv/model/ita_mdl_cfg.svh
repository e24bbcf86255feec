// ita_mdl_cfg: the configuration values the reference model and the environment use, taken
// from the shipped configuration record that the testbench top elaborates.
class ita_mdl_cfg;
  ita_cfg_pkg::cfg_t cfg;
  int unsigned       nports;  // MAC ports
  int unsigned       cpu_port;  // port id of the CPU port
  int unsigned       nqueues;  // queues per port
  int unsigned       core_bytes;  // bytes in a core word
  int unsigned       max_frame;  // largest frame of the configuration
  int unsigned       vlans;  // VLAN table entries
  int unsigned       mac_buckets;  // buckets per hash table
  int unsigned       mac_ways;
  int unsigned       mac_cam;
  int unsigned       ncells;

  function new(ita_cfg_pkg::cfg_t c);
    cfg         = c;
    nports      = c.NPORTS;
    cpu_port    = ita_cfg_pkg::cpu_port(c);
    nqueues     = c.NQUEUES;
    core_bytes  = ita_cfg_pkg::core_bytes(c);
    max_frame   = c.MAX_FRAME_B;
    vlans       = c.VLANS;
    mac_buckets = c.MAC_BUCKETS;
    mac_ways    = c.MAC_WAYS;
    mac_cam     = c.MAC_CAM;
    ncells      = c.NCELLS;
  endfunction

  // Global queue id: port * queues per port + queue (ita_pkg qid_t).
  function int unsigned qid(int unsigned port, int unsigned q);
    return port * nqueues + q;
  endfunction

  function int unsigned total_queues();
    return (nports + 1) * nqueues;
  endfunction
endclass : ita_mdl_cfg
