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
class ita_core_monitor;
  virtual ita_core_probe_if vif;
  virtual ita_clk_rst_if    crif;
  int unsigned              core_bytes;
  mailbox #(ita_frame)      out;
  // Start lane and cycle of the last word of each rebuilt frame, by its tag
  int unsigned              lane_of[int unsigned];
  longint unsigned          last_of[int unsigned];
  // Acceptance statistics
  longint unsigned          words;
  longint unsigned          starts;
  longint unsigned          start_stalls;  // cycles with a start offered and not accepted
  int unsigned              cur_run;  // current run of cycles with a start accepted
  int unsigned              best_run;
  longint unsigned          best_run_end;  // cycle at which best_run ended
  int unsigned              cur_res_run;  // current run of cycles with a parse result
  int unsigned              best_res_run;
  int unsigned              cur_lkp_run;  // current run of cycles with a lookup
  int unsigned              best_lkp_run;
  int unsigned              cur_desc_run;  // current run of cycles with a descriptor
  int unsigned              best_desc_run;
  bit                       measure;  // statistics are taken while set
  longint unsigned          ef_first[int unsigned];
  longint unsigned          res_count;
  longint unsigned          desc_count;
  local byte unsigned       cur                                                           [$];
  local bit                 in_frame;
  local longint unsigned    t_first;
  local int unsigned        cur_lane;
  local bit                 ef_armed;

  function new(virtual ita_core_probe_if v, virtual ita_clk_rst_if cr, int unsigned cb);
    vif        = v;
    crif       = cr;
    core_bytes = cb;
    out        = new();
    measure    = 1'b0;
    ef_armed   = 1'b0;
    clear_stats();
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
    f.stack_code     = cur_lane;  // carries the start lane to the subscriber
    void'(out.try_put(f));
    cur.delete();
    in_frame = 1'b0;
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
        continue;
      end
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
      starts++;
      if (c.eop && eop_b >= sop_b) begin
        for (int unsigned i = sop_b; i <= eop_b; i++) cur.push_back(vif.prs_data[8*i+:8]);
        finish_frame();
      end else begin
        for (int unsigned i = sop_b; i < core_bytes; i++) cur.push_back(vif.prs_data[8*i+:8]);
      end
    end
  endfunction
endclass : ita_core_monitor
