// ita_bmqm_frame: one frame of the BM/QM testbench: its bytes and core-bus marks, the
// descriptor the resolver gives it, what the model expects of it and what was observed.
class ita_bmqm_frame;
  // What the model allows for buffer exhaustion of this frame.
  typedef enum int unsigned {
    EXH_NEVER = 0,  // the bench kept the buffer from running out
    EXH_MUST  = 1,  // no free cell is left for it (no cell freed while it is written)
    EXH_MAY   = 2   // frees and allocations race: either outcome
  } exh_e;

  int unsigned id;
  int unsigned len;
  byte unsigned data[];
  sop_meta_t meta;
  bit err;
  bit err_trunc;
  pkt_desc_t desc;
  exh_e exh = EXH_NEVER;
  int unsigned desc_delay = 0;  // cycles from placement to the descriptor's release
  bit desc_hold = 0;  // the descriptor waits until the test clears this
  bit close_after = 0;  // the next frame starts in a new word
  int force_lane = -1;  // start lane, or -1 for the driver's choice
  // Buffer exhaustion seen through table access (exhaust test): the free cells that
  // TBL_BM_STATUS showed just before the frame, and that it showed no free cell left while
  // the frame's record waited for its descriptor.
  int free_before = -1;
  bit free0_seen = 0;
  // Placement on the core bus
  int unsigned start_lane;
  bit shared_start;  // starts in the word that ends the previous frame
  bit flush;  // its last word holds bytes at or past its start lane
  int unsigned nwords;
  // Times (core cycles)
  longint t_placed = -1;
  longint t_first = -1;  // first word taken
  longint t_last = -1;  // last word taken
  longint t_desc = -1;  // descriptor issued
  longint t_adm = -1;  // o_enq or drop event
  longint t_deq = -1;  // dequeue request
  longint t_rsp = -1;  // dequeue response
  // Outcome
  bit enqueued;
  drop_reason_e drop;
  enq_req_t enq;
  cell_ptr_t cells[$];  // cell chain as read back
  cell_ptr_t exp_next[int];  // link entries read by table access, by cell index
  byte unsigned got[];
  int unsigned reads_total;
  int unsigned reads_done;
  bit same_cycle_deq;  // dequeued in the cycle of its enqueue
  // Multicast (replicator chapter): a frame handed to the replicator holds its expected
  // copies; each copy is an object of its own (mc = 1, parent = the frame) that shares the
  // frame's bytes and cells.
  bit mc = 0;  // this object is a copy of a multicast frame
  ita_bmqm_frame parent = null;
  int unsigned copy_no = 0;  // position in the frame's copy order
  bit cand_empty = 0;  // the frame: every candidate excluded
  int unsigned n_exp_req = 0;  // the frame: copy requests expected (excluded ones not)
  int unsigned n_dec = 0;  // the frame: copy outcomes seen
  int unsigned n_cenq = 0;  // the frame: copies enqueued
  int unsigned n_cread = 0;  // the frame: copies read back
  bit released = 0;
  cell_ptr_t mc_head;  // head cell handed to the replicator
  longint t_join = -1;
  longint prev_join = -1;  // join of the frame before it
  bit mc_cells[int];  // the frame: its cells learnt by the copies' reads
  int unsigned n_cand = 0;  // the frame: candidates (list entries) looked at
  qm_pkt_t exp_pkt;  // a copy: the packet the model expects (ts_enq not compared)
  // Admission predictions of a test (unicast: one; multicast: one per copy request, in copy
  // order); an empty list: the default configuration (every frame admitted while descriptors
  // last).
  drop_reason_e exp_adm[$];

  function new(int unsigned id, int unsigned len);
    this.id  = id;
    this.len = len;
    data     = new[len];
    foreach (data[i]) data[i] = 8'($urandom);
    meta = sop_meta_t'($bits(sop_meta_t)'({$urandom, $urandom, $urandom}));
    meta.len = len_t'(len);
    desc = pkt_desc_t'($bits(
        pkt_desc_t
    )'({
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    }));
    desc.len = len_t'(len);
    desc.copy_cpu = 1'b0;
    desc.mirror = 1'b0;
    err = 0;
    err_trunc = 0;
  endfunction

  // Source port p (the CPU port for an injected frame). The descriptor carries the port the
  // frame acts as: for a pipeline inject, the ingress port its inject header names (buffer
  // manager chapter, Join; as the resolver builds the descriptor).
  function void set_src(int unsigned p);
    meta.src_port = port_t'(p);
    meta.inj_port = port_t'($urandom_range(0, CFG.NPORTS - 1));
    if (p != CFG.NPORTS) meta.inj_mode = INJ_NONE;
    desc.src_port = (meta.inj_mode == INJ_PIPELINE) ? meta.inj_port : meta.src_port;
  endfunction

  // A copy of this frame to port/queue, with its own descriptor fields (set by the model).
  function ita_bmqm_frame make_copy(int unsigned no);
    ita_bmqm_frame c;
    c         = new(id, len);
    c.data    = data;
    c.meta    = meta;
    c.desc    = desc;
    c.err     = 0;
    c.mc      = 1;
    c.parent  = this;
    c.copy_no = no;
    c.t_desc  = t_desc;
    c.t_last  = t_last;
    return c;
  endfunction

  // A multicast kind (replicator chapter, Which frames come here).
  function bit is_mc_kind();
    return (desc.action == ACT_GROUP) ||
        ((desc.action == ACT_FORWARD) && (desc.mirror || desc.copy_cpu));
  endfunction

  function int unsigned ncells();
    return (len + CELL_B - 1) / CELL_B;
  endfunction

  // Drop reason that needs no buffer resource, in the admission's precedence, or DROP_NONE.
  function drop_reason_e static_drop();
    if (err) return err_trunc ? DROP_OVERSIZE : DROP_MAC_ERROR;
    if (desc.action == ACT_DROP) return desc.drop_reason;
    return DROP_NONE;
  endfunction

  function string str();
    return $sformatf(
        "frame %0d (%0d B, src %0d, lane %0d, %s)",
        id,
        len,
        meta.src_port,
        start_lane,
        (desc.action == ACT_DROP) ? $sformatf(
            "drop %0d", desc.drop_reason
        ) : ((desc.action == ACT_GROUP) ? $sformatf(
            "group %0d+%0d excl %0d mir %0d cpu %0d",
            desc.rep_base,
            desc.rep_len,
            desc.excl_src,
            desc.mirror,
            desc.copy_cpu
        ) : $sformatf(
            "to %0d/%0d mir %0d cpu %0d", desc.dst_port, desc.dst_queue, desc.mirror, desc.copy_cpu
        ))
    );
  endfunction
endclass : ita_bmqm_frame
