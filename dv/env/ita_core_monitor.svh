// ita_core_monitor: observes the core bus at the parser input and the egress FIFO writes
// through ita_core_probe_if (core_clk).
//
// It rebuilds each frame from the words (start lane, end byte, shared words), stamps the
// cycles of its first and last word, and, while measure is set, measures the acceptance of
// the parser and the lookups: the longest run of consecutive cycles in which a new packet
// entered the parser (best_run), in which a parse result left the parser (best_res_run), in
// which a lookup pair entered the exact-match engine (best_lkp_run) and in which a packet
// descriptor left the resolver (best_desc_run), and the cycles in which a
// frame start was offered but not taken. Each rebuilt frame goes to out with its start lane
// (for coverage). ef_first[p] records the cycle of the first egress FIFO write of port p after
// arm_ef() (idle-latency measurement).
//
// Parse results (track_res): parse results leave in frame order, one per frame (the parser
// chapter), so the n-th result belongs to the n-th frame that started at the parser input;
// the result's metadata must equal that frame's start-word metadata (an error otherwise). The
// cycle of each frame's result at the resolver is res_of[tag] and is also queued in res_log
// (for deferred decisions). A lookup pair must enter the exact-match engine only two cycles
// after a parse result (resolver stage 2).
// Egress FIFO writes: the frames written into each port's core-side egress FIFO are rebuilt
// far enough to know their tag: ef_start_of[tag] is the cycle of a frame's first word,
// ef_log lists (port, tag, first word, last word) in write order (the reset tests).
// Ingress timestamps: every frame rebuilt at the parser input records its start word's
// ingress timestamp by its tag (ts_of). The packer starts at most one frame per core cycle, so
// the timestamp names the frame; the queue manager's dequeue response carries it in the
// descriptor, and the scoreboard finds the dequeue of each frame that leaves a MAC port by it.
// Same-type collisions: cycles in which a parser stage's o_coll is high, per stage, also with
// egress back-pressure from a MAC (eg_bp) and with the buffer manager not taking the parser's
// words; each is sampled into the coverage (cg_coll).
class ita_core_monitor;
  typedef struct {
    int unsigned     port;
    int unsigned     tag;
    longint unsigned first;
    longint unsigned last;
  } ef_rec_t;
  typedef struct {
    int unsigned     tag;
    longint unsigned cycle;
  } res_rec_t;
  // A frame at the parser input waiting for its parse result or its tag
  typedef struct {
    ita_pkg::sop_meta_t meta;
    bit                 have_tag;
    int unsigned        tag;
    bit                 have_res;
    longint unsigned    res_cycle;
  } slot_t;
  localparam int unsigned STAGES = 9;
  virtual ita_core_probe_if vif;
  virtual ita_clk_rst_if crif;
  int unsigned core_bytes;
  mailbox #(ita_frame) out;
  // Start lane and cycle of the last word of each rebuilt frame, by its tag
  int unsigned lane_of[int unsigned];
  longint unsigned last_of[int unsigned];
  // Ingress timestamp of each rebuilt frame's start word, by its tag
  bit [31:0] ts_of[int unsigned];
  // Acceptance statistics
  longint unsigned words;
  longint unsigned starts;
  longint unsigned start_stalls;  // cycles with a start offered and not accepted
  int unsigned cur_run;  // current run of cycles with a start accepted
  int unsigned best_run;
  longint unsigned best_run_end;  // cycle at which best_run ended
  int unsigned cur_res_run;  // current run of cycles with a parse result
  int unsigned best_res_run;
  int unsigned cur_lkp_run;  // current run of cycles with a lookup
  int unsigned best_lkp_run;
  int unsigned cur_desc_run;  // current run of cycles with a descriptor
  int unsigned best_desc_run;
  bit measure;  // statistics are taken while set
  longint unsigned ef_first[int unsigned];
  longint unsigned res_count;
  longint unsigned desc_count;
  local byte unsigned cur[$];
  local bit in_frame;
  local longint unsigned t_first;
  local int unsigned cur_lane;
  local ita_pkg::sop_meta_t cur_meta;
  local bit ef_armed;
  // Parse results
  bit track_res;
  int unsigned errors;
  longint unsigned res_of[int unsigned];
  res_rec_t res_log[$];
  local int unsigned slot_res;  // index into slots of the oldest frame without result
  local slot_t slots[$];
  local int cur_slot;
  local longint unsigned res_cycles[$];  // cycles of recent parse results (lookup check)
  // Egress FIFO frames
  longint unsigned ef_start_of[int unsigned];
  ef_rec_t ef_log[$];
  local longint unsigned ef_t0[int unsigned];
  local bit [31:0] ef_tail[int unsigned];  // last four bytes of a port's last word
  // Same-type collisions
  ita_coverage cov;
  longint unsigned coll_cycles[STAGES];
  longint unsigned coll_eg_bp[STAGES];
  longint unsigned coll_bm_bp[STAGES];

  function new(virtual ita_core_probe_if v, virtual ita_clk_rst_if cr, int unsigned cb);
    vif        = v;
    crif       = cr;
    core_bytes = cb;
    out        = new();
    measure    = 1'b0;
    ef_armed   = 1'b0;
    track_res  = 1'b0;
    errors     = 0;
    slot_res   = 0;
    cur_slot   = -1;
    cov        = null;
    foreach (coll_cycles[k]) begin
      coll_cycles[k] = 0;
      coll_eg_bp[k]  = 0;
      coll_bm_bp[k]  = 0;
    end
    clear_stats();
  endfunction

  function longint unsigned coll_total();
    longint unsigned n;
    n = 0;
    foreach (coll_cycles[k]) n += coll_cycles[k];
    return n;
  endfunction

  function longint unsigned coll_eg_bp_total();
    longint unsigned n;
    n = 0;
    foreach (coll_eg_bp[k]) n += coll_eg_bp[k];
    return n;
  endfunction

  function void clear_stats();
    words         = 0;
    starts        = 0;
    start_stalls  = 0;
    cur_run       = 0;
    best_run      = 0;
    best_run_end  = 0;
    cur_res_run   = 0;
    best_res_run  = 0;
    cur_lkp_run   = 0;
    best_lkp_run  = 0;
    cur_desc_run  = 0;
    best_desc_run = 0;
    res_count     = 0;
    desc_count    = 0;
  endfunction

  function void arm_ef();
    ef_first.delete();
    ef_armed = 1'b1;
  endfunction

  local function void finish_frame();
    ita_frame f;
    f                = new();
    f.data           = cur;
    f.t_first        = t_first;
    f.t_last         = crif.core_cycle;
    lane_of[f.tag()] = cur_lane;
    last_of[f.tag()] = crif.core_cycle;
    ts_of[f.tag()]   = 32'(cur_meta.ts);
    f.stack_code     = cur_lane;  // carries the start lane to the subscriber
    void'(out.try_put(f));
    cur.delete();
    in_frame = 1'b0;
    if (track_res && cur_slot >= 0) begin
      slots[cur_slot].have_tag = 1'b1;
      slots[cur_slot].tag      = f.tag();
      slot_done(cur_slot);
      cur_slot = -1;
    end
  endfunction

  // A frame has its tag and its result: record them; drop finished slots at the front.
  local function void slot_done(int i);
    if (!slots[i].have_tag || !slots[i].have_res) return;
    res_of[slots[i].tag] = slots[i].res_cycle;
    res_log.push_back('{tag: slots[i].tag, cycle: slots[i].res_cycle});
    while (slots.size() > 0 && slots[0].have_tag && slots[0].have_res) begin
      void'(slots.pop_front());
      slot_res--;
      if (cur_slot >= 0) cur_slot--;
    end
  endfunction

  local function void take_result();
    int i;
    i = int'(slot_res);
    if (i >= slots.size()) begin
      errors++;
      $error("core_monitor: parse result with no frame waiting for one at the parser input");
      return;
    end
    if (vif.res.meta != slots[i].meta) begin
      errors++;
      $error("core_monitor: parse result metadata %0h, the frame in its place started with %0h",
             vif.res.meta, slots[i].meta);
    end
    slots[i].have_res  = 1'b1;
    slots[i].res_cycle = crif.core_cycle;
    slot_res++;
    slot_done(i);
  endfunction

  local function void check_lookup();
    while (res_cycles.size() > 0 && res_cycles[0] + 2 < crif.core_cycle)
    void'(res_cycles.pop_front());
    if (vif.res_vld) res_cycles.push_back(crif.core_cycle);
    if (vif.lkp_vld && !(res_cycles.size() > 0 && res_cycles[0] + 2 == crif.core_cycle)) begin
      errors++;
      $error("core_monitor: lookup pair without a parse result two cycles before");
    end
  endfunction

  // Egress FIFO writes of one cycle: per port the first word's cycle, and the tag at the last.
  local function void take_egress();
    for (int unsigned p = 0; p <= ita_cfg_pkg::MAX_PORTS; p++) begin
      bit [31:0] tl;
      int unsigned lb;
      if (!vif.ef_wr[p]) continue;
      if (vif.ef_sop) ef_t0[p] = crif.core_cycle;
      if (!ef_tail.exists(p)) ef_tail[p] = '0;
      lb = vif.ef_last_b;
      if (vif.ef_eop) begin
        // The frame's last four bytes: from this word, and from the last word before it when
        // the frame ends in this word's first three bytes.
        tl = ef_tail[p];
        for (int unsigned i = 0; i <= lb && i < core_bytes; i++)
        tl = {tl[23:0], vif.ef_data[8*i+:8]};
        ef_start_of[tl] = ef_t0.exists(p) ? ef_t0[p] : crif.core_cycle;
        ef_log.push_back('{port: p, tag: tl, first: ef_start_of[tl], last: crif.core_cycle});
      end else begin
        for (int unsigned i = core_bytes - 4; i < core_bytes; i++)
        ef_tail[p] = {ef_tail[p][23:0], vif.ef_data[8*i+:8]};
      end
    end
  endfunction

  local function void take_collisions();
    for (int unsigned k = 0; k < STAGES; k++) begin
      if (!vif.prs_coll[k]) continue;
      coll_cycles[k]++;
      if (vif.eg_bp) coll_eg_bp[k]++;
      if (!vif.prs_out_rdy) coll_bm_bp[k]++;
      if (cov != null) cov.sample_coll(k, vif.eg_bp, !vif.prs_out_rdy);
    end
  endfunction

  task run();
    in_frame = 1'b0;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        in_frame = 1'b0;
        cur.delete();
        cur_run      = 0;
        cur_res_run  = 0;
        cur_lkp_run  = 0;
        cur_desc_run = 0;
        slots.delete();
        slot_res = 0;
        cur_slot = -1;
        res_cycles.delete();
        ef_t0.delete();
        ef_tail.delete();
        continue;
      end
      if (track_res) begin
        check_lookup();
        if (vif.res_vld) take_result();
      end
      if (|vif.ef_wr) take_egress();
      if (|vif.prs_coll) take_collisions();
      if (vif.res_vld) res_count++;
      if (vif.desc_vld) desc_count++;
      if (ef_armed) begin
        for (int unsigned p = 0; p <= ita_cfg_pkg::MAX_PORTS; p++)
        if (vif.ef_wr[p] && !ef_first.exists(p)) ef_first[p] = crif.core_cycle;
      end
      if (measure) begin
        if (vif.prs_vld && vif.prs_ctl.sop && !vif.prs_rdy) start_stalls++;
        if (vif.prs_vld && vif.prs_rdy && vif.prs_ctl.sop) begin
          cur_run++;
          if (cur_run > best_run) begin
            best_run     = cur_run;
            best_run_end = crif.core_cycle;
          end
        end else cur_run = 0;
        if (vif.res_vld) begin
          cur_res_run++;
          if (cur_res_run > best_res_run) best_res_run = cur_res_run;
        end else cur_res_run = 0;
        if (vif.lkp_vld) begin
          cur_lkp_run++;
          if (cur_lkp_run > best_lkp_run) best_lkp_run = cur_lkp_run;
        end else cur_lkp_run = 0;
        if (vif.desc_vld) begin
          cur_desc_run++;
          if (cur_desc_run > best_desc_run) best_desc_run = cur_desc_run;
        end else cur_desc_run = 0;
      end
      if (vif.prs_vld && vif.prs_rdy) take_word();
    end
  endtask

  local function void take_word();
    int unsigned sop_b;
    int unsigned eop_b;
    ita_pkg::core_ctl_t c;
    c = vif.prs_ctl;
    words++;
    sop_b = 8 * int'(c.sop_lane);
    eop_b = int'(c.eop_byte);
    // A word with an end before its start carries the tail of one frame and the head of the
    // next (shared word); an end at or after the start belongs to the frame starting here.
    if (c.eop && in_frame && (!c.sop || eop_b < sop_b)) begin
      for (int unsigned i = 0; i <= eop_b; i++) cur.push_back(vif.prs_data[8*i+:8]);
      finish_frame();
    end else if (in_frame && !c.sop) begin
      for (int unsigned i = 0; i < core_bytes; i++) cur.push_back(vif.prs_data[8*i+:8]);
    end
    if (c.sop) begin
      if (in_frame) begin
        $error("core_monitor: frame start in lane %0d while a frame is open", c.sop_lane);
        cur.delete();
      end
      in_frame = 1'b1;
      t_first  = crif.core_cycle;
      cur_lane = c.sop_lane;
      cur_meta = c.meta;
      starts++;
      if (track_res) begin
        slots.push_back('{meta: c.meta, have_tag: 1'b0, tag: 0, have_res: 1'b0, res_cycle: 0});
        cur_slot = slots.size() - 1;
      end
      if (c.eop && eop_b >= sop_b) begin
        for (int unsigned i = sop_b; i <= eop_b; i++) cur.push_back(vif.prs_data[8*i+:8]);
        finish_frame();
      end else begin
        for (int unsigned i = sop_b; i < core_bytes; i++) cur.push_back(vif.prs_data[8*i+:8]);
      end
    end
  endfunction
  // The queue of global id qid holds a packet not yet dequeue-requested (probe q_ne).
  function bit q_nonempty(int unsigned qid);
    return vif.q_ne[qid];
  endfunction
endclass : ita_core_monitor
