// ita_prs_test_corpus: the scapy corpus (tests/cases/prs_corpus.txt) at every start lane (one
// frame per word start), then packed back to back with shared words, then at random lanes with
// idle cycles, output back-pressure, result holds and delayed credits. Expected results are
// the corpus's (scapy's dissection and the generator's rules); each corpus expectation is
// also checked against the reference model (values and care masks), and a difference fails
// the run.
class ita_prs_test_corpus extends ita_prs_test_base;
  string path;

  function new(ita_prs_env env, int unsigned nports, string path);
    super.new("corpus", env, 0, nports);
    this.path = path;
  endfunction

  function ita_frame copy(ita_frame c);
    ita_frame f;
    ita_mdl_parser m;
    f = new();
    f.stack_name = c.stack_name;
    f.id = c.id;
    f.data = c.data;
    f.meta = rand_meta(c.data.size());
    f.exp = new();
    f.exp.r = c.exp.r;
    f.exp.present_care = c.exp.present_care;
    f.exp.field_care = c.exp.field_care;
    f.exp.r.meta = f.meta;
    // header list (for collision and coverage bookkeeping only) from the model
    m = ita_mdl_parser::parse_full(f.data);
    f.exp.hdr_bit = m.hdr_bit;
    f.exp.hdr_off = m.hdr_off;
    f.exp.hdr_len = m.hdr_len;
    return f;
  endfunction

  task pass(ita_frame corpus[$]);
    ita_frame q[$];
    foreach (corpus[i]) q.push_back(copy(corpus[i]));
    env.drv.run(q);
  endtask

  virtual task body();
    ita_frame    corpus       [$];
    string       msg;
    int unsigned disagree = 0;
    if (!ita_prs_corpus::read(path, corpus, msg)) begin
      env.sb.error({"corpus: ", msg});
      return;
    end
    $display("corpus: %0d frames read from %s", corpus.size(), path);
    require(corpus.size() > 1000, "corpus too small");
    foreach (corpus[i]) begin
      ita_mdl_parser m;
      m = ita_mdl_parser::parse_full(corpus[i].data);
      if (!m.agrees(corpus[i].exp, msg)) begin
        disagree++;
        if (disagree <= 5)
          $display("ERROR: model and corpus disagree on %s:%s", corpus[i].stack_name, msg);
      end
    end
    $display("corpus: model and corpus disagree on %0d frames", disagree);
    require(disagree == 0, $sformatf("model and corpus disagree on %0d frames", disagree));
    env.drv.place = ita_core_bus_drv::PLACE_FIXED;
    for (int unsigned lane = 0; lane < env.lanes; lane++) begin
      env.drv.fix_lane = lane;
      pass(corpus);
      $display("corpus: pass at start lane %0d driven", lane);
    end
    env.drv.place = ita_core_bus_drv::PLACE_PACKED;
    pass(corpus);
    $display("corpus: packed pass driven");
    env.drv.place = ita_core_bus_drv::PLACE_RANDOM;
    env.drv.idle_pct = 10;
    env.rdy_pct = 80;
    env.stall_max = 4;
    env.credit_dmin = 1;
    env.credit_dmax = 40;
    env.hold_pct = 5;
    env.hold_max = 3;
    pass(corpus);
    $display("corpus: random-lane pass driven");
  endtask
endclass : ita_prs_test_corpus
