// ita_prs_sb: scoreboard of the parser testbench. Words leaving the parser must be the words
// that entered it, in order (control exactly, data on the frame bytes); results must come one
// per frame, in frame order, equal to the frame's expectation (ita_mdl_parser: the reference
// model's parse, or the corpus's) on every compared field, metadata exactly.
class ita_prs_sb;
  ita_core_bus_drv drv;
  int unsigned nbytes;
  int unsigned errors = 0;
  int unsigned n_words = 0;
  int unsigned n_results = 0;
  int unsigned n_malformed = 0;  // results with the malformed flag
  longint lat[$];  // latency of each result: result cycle - first word cycle
  ita_frame done[$];  // frames whose result was checked, in order

  function new(ita_core_bus_drv drv, int unsigned nbytes);
    this.drv = drv;
    this.nbytes = nbytes;
  endfunction

  function void error(string msg);
    errors++;
    if (errors <= 30) $display("ERROR: prs sb: %s", msg);
  endfunction

  function void word_out(ita_core_word g);
    ita_core_word e;
    string        msg;
    n_words++;
    if (drv.sent.size() == 0) begin
      error($sformatf("word %0d left the parser before any word entered: ctl=%h", n_words, g.ctl));
      return;
    end
    e = drv.sent.pop_front();
    if (!e.compare(g, nbytes, msg))
      error($sformatf("word %0d (cycle %0d) differs:%s", n_words, g.t, msg));
  endfunction

  function void result_out(parse_result_t r, longint t);
    ita_frame f;
    string    msg;
    n_results++;
    if (r.malformed === 1'b1) n_malformed++;
    if (drv.started.size() == 0) begin
      error($sformatf("result %0d (cycle %0d) for a frame that has not started", n_results, t));
      return;
    end
    f = drv.started.pop_front();
    lat.push_back(t - longint'(f.t_first));
    if (!f.exp.compare(r, msg)) begin
      error($sformatf(
            "result %0d (cycle %0d), frame %0d '%s' (%0d bytes, lane %0d) differs:%s",
            n_results,
            t,
            f.id,
            f.stack_name,
            f.len(),
            f.start_lane,
            msg
            ));
      if (errors <= 10) begin
        $display("  frame: %s", f.hex(256));
        $display("  expected: %s", f.exp.sprint());
      end
    end
    done.push_back(f);
  endfunction

  function bit drained();
    return drv.sent.size() == 0 && drv.started.size() == 0;
  endfunction

  function void flush();
    drv.sent.delete();
    drv.started.delete();
  endfunction
endclass : ita_prs_sb
