// ita_prs_test_rate: acceptance rate. A burst of back-to-back 64-byte frames (random header
// stacks that fit 64 bytes, the rest payload), placed as the packer places them (each at lane
// 0 of a new word on Edge-switch), with the output always ready and every credit returned
// the cycle after its result. Asserted in cycles: no input stall over the burst (every word
// taken in the cycle after the one before), and on Edge-switch one frame taken and one result
// issued in every cycle of the burst (requirements: one packet per core cycle); on Lab-min a
// 64-byte frame is four words and the figure is one word per cycle.
class ita_prs_test_rate extends ita_prs_test_base;
  function new(ita_prs_env env, int unsigned n_frames, int unsigned nports);
    super.new("rate", env, n_frames, nports);
  endfunction

  function ita_frame frame64();
    ita_hdr_stack s;
    byte unsigned d [$];
    do begin
      s = new();
      s.want_min = 1'b1;
      s.tag = next_id;
      s.fill_urandom();
    end while (s.bytes.size() > 64);
    d = s.bytes;
    while (d.size() < 64) d.push_back(8'($urandom));
    return make_frame(d, s.name());
  endfunction

  virtual task body();
    ita_frame q[$];
    longint t0;
    longint t1;
    int unsigned stall0;
    int unsigned first_res;
    int unsigned words0;
    int unsigned words;
    longint r0;
    longint r1;
    for (int unsigned i = 0; i < n_frames; i++) q.push_back(frame64());
    env.drv.place = ita_core_bus_drv::PLACE_PACKED;
    env.rdy_pct = 100;
    env.credit_dmin = 1;
    env.credit_dmax = 1;
    env.hold_pct = 0;
    stall0 = env.drv.n_stall;
    first_res = env.res_t.size();
    words0 = env.drv.n_words;
    env.drv.run(q);
    env.drain(1000);
    t0 = longint'(q[0].t_first);
    t1 = longint'(q[q.size()-1].t_first);
    words = env.drv.n_words - words0;
    if (env.res_t.size() < first_res + q.size()) begin
      env.sb.error("rate: results missing");
      return;
    end
    r0 = env.res_t[first_res];
    r1 = env.res_t[env.res_t.size()-1];
    $display("one packet per cycle: %0d frames of 64 bytes, %0d words taken in %0d cycles",
             q.size(), words, t1 - t0 + q[q.size()-1].words);
    $display("one packet per cycle: %0d input stall cycles; %0d results in %0d cycles",
             env.drv.n_stall - stall0, env.res_t.size() - first_res, r1 - r0 + 1);
    require(env.drv.n_stall == stall0, "the input stalled during the burst");
    require(t1 - t0 == longint'(words - q[q.size()-1].words), "words not taken back to back");
    require(env.res_t.size() - first_res == q.size(), "results missing");
    if (env.is_edge) begin
      require(t1 - t0 + 1 == q.size(), "frames not taken one per cycle");
      require(r1 - r0 + 1 == q.size(), "results not one per cycle");
    end
  endtask
endclass : ita_prs_test_rate
