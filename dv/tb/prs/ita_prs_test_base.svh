// ita_prs_test_base: base of the parser tests: frame makers (random metadata, error marks,
// the expectation from the reference model) and the common end of a run (drain, coverage,
// report).
virtual class ita_prs_test_base;
  ita_prs_env  env;
  string       name;
  int unsigned n_frames;
  int unsigned next_id      = 0;
  int unsigned nports;
  int unsigned solver_every = 50;  // one stack in this many from randomize()
  int unsigned n_solved     = 0;

  function new(string name, ita_prs_env env, int unsigned n_frames, int unsigned nports);
    this.name = name;
    this.env = env;
    this.n_frames = n_frames;
    this.nports = nports;
  endfunction

  pure virtual task body();

  // Checks of a test after the drain and the coverage sampling.
  virtual function void post_check();
  endfunction

  // Random metadata: the parser passes it through unchanged, whatever it holds.
  function sop_meta_t rand_meta(int unsigned len);
    sop_meta_t m;
    m = '0;
    m.src_port = port_t'($urandom_range(0, nports));
    m.len = len_t'(len);
    m.inj_mode = inject_mode_e'($urandom_range(0, 2));
    m.inj_port = port_t'($urandom_range(0, nports));
    m.inj_queue = queue_t'($urandom);
    m.trace = 1'($urandom);
    m.trace_id = trace_id_t'($urandom);
    m.ts = ts_t'($urandom);
    return m;
  endfunction

  // A frame from bytes: metadata, end marks (err_pct per cent in error, half of them
  // truncation), expected parse from the reference model.
  function ita_frame make_frame(byte unsigned data[$], string nm, int unsigned err_pct = 0);
    ita_frame f;
    f = new();
    f.stack_name = nm;
    f.id = next_id++;
    f.data = data;
    f.meta = rand_meta(data.size());
    if ($urandom_range(0, 99) < err_pct) begin
      if ($urandom_range(0, 1) == 1) f.err_trunc = 1'b1;
      else f.mac_err = 1'b1;
    end
    f.exp = ita_mdl_parser::parse_full(f.data);
    f.exp.r.meta = f.meta;
    return f;
  endfunction

  // A frame with a constrained-random header stack: every header size and fragment kind,
  // beyond_pct per cent of stacks past the parser's limits, herr_pct per cent with one
  // header fault; want_min asks for the smallest size, bare_pct per cent of the frames end
  // right after their last header. Every solver_every-th stack comes from
  // randomize(), the others from the same constraints without the solver (ita_hdr_stack::
  // fill_urandom(); the solver manages only a few calls a second).
  function ita_frame random_frame(bit want_min = 0, int unsigned err_pct = 0,
                                  int unsigned beyond_pct = 8, int unsigned herr_pct = 12,
                                  int unsigned max_len = 2048, int unsigned bare_pct = 0);
    ita_hdr_stack s;
    s = new();
    s.tag = next_id;
    s.max_len = max_len;
    s.want_min = want_min;
    s.full_range = 1'b1;
    s.beyond_pct = beyond_pct;
    if ($urandom_range(0, 99) < herr_pct) begin
      s.herr = ita_hdr_stack::herr_e'($urandom_range(1, 5));
      s.want_l3 = 1'b1;
      s.want_v4 = (s.herr == ita_hdr_stack::HERR_CHECKSUM || s.herr == ita_hdr_stack::HERR_IHL);
    end
    if (next_id % solver_every == 0) begin
      if (!s.randomize()) env.sb.error({name, ": header stack randomize failed"});
      n_solved++;
    end else begin
      s.fill_urandom();
    end
    // bare_pct per cent end right after their last header (at least 60 bytes)
    if ($urandom_range(0, 99) < bare_pct && s.bytes.size() > 60)
      s.trim((s.hdr_len > 60) ? s.hdr_len : 60);
    return make_frame(s.bytes, s.name(), err_pct);
  endfunction

  task run(int unsigned drain_cycles);
    body();
    env.drain(drain_cycles);
    env.sample_coverage();
    env.cov.report(env.lanes);
    env.report();
    if (n_solved != 0) $display("%s: %0d header stacks from randomize()", name, n_solved);
    check_coll_probe();
    post_check();
  endtask

  // Every run: the stages' collision outputs (probe) against the collisions counted from the
  // placement. Each counted collision raises a collision output in at least one cycle (a
  // word that also carries a header the model does not report, e.g. a truncated one, may
  // collide at an earlier stage, so the totals are compared); where the chapter excludes a
  // collision (inner tag and second extension header on Edge-switch, every stage on Lab-min)
  // the output is never raised.
  function void check_coll_probe();
    int unsigned n_probe = 0;
    int unsigned n_count = 0;
    for (int unsigned s = 0; s < ita_prs_cov::NSTAGES; s++) begin
      n_probe += env.coll_cyc[s];
      n_count += env.cov.n_coll_stage[s];
      if (!env.is_edge || s == 2 || s == 7) begin
        require(env.coll_cyc[s] == 0, $sformatf(
                "collision output of stage %0d high in %0d cycles where the chapter excludes one",
                s,
                env.coll_cyc[s]
                ));
      end
    end
    require(n_probe >= n_count, $sformatf(
            "collision outputs high in %0d cycles for %0d collisions counted", n_probe, n_count));
  endfunction

  function void require(bit cond, string what);
    if (!cond) env.sb.error({name, ": ", what});
  endfunction
endclass : ita_prs_test_base
