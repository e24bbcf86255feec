// ita_bmqm_res: the resolver's side of BM: one descriptor per frame, in frame order, at most
// one per cycle, each a random delay after the frame was placed on the core bus (it may come
// before the frame's first word reaches BM or long after its last). It holds DESC_CREDITS
// credits, takes one per descriptor and gets one back per o_res_credit pulse, as the parser
// does for the fixed-latency lookup path.
class ita_bmqm_res;
  virtual ita_tb_bmqm_if vif;
  ita_bmqm_frame q[$];  // placed frames waiting for their descriptor
  int credits = DESC_CREDITS;
  int unsigned n_issued = 0;
  int unsigned n_credit_wait = 0;  // cycles a due descriptor waited for a credit
  int unsigned errors = 0;

  function new(virtual ita_tb_bmqm_if vif);
    this.vif = vif;
  endfunction

  function void placed(ita_bmqm_frame f);
    q.push_back(f);
  endfunction

  function void flush();
    q.delete();
    credits = DESC_CREDITS;
  endfunction

  // Credit returned by BM in this cycle.
  function void sample ();
    if (vif.res_credit) begin
      credits++;
      if (credits > DESC_CREDITS) begin
        errors++;
        $display("ERROR cycle %0d: o_res_credit returned a credit that was not taken", vif.cyc);
        credits = DESC_CREDITS;
      end
    end
  endfunction

  // No descriptor this cycle (the fields carry garbage).
  function void drive_idle();
    vif.desc_vld <= 1'b0;
    vif.desc <= pkt_desc_t'($bits(
        pkt_desc_t
    )'({
      $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
    }));
  endfunction

  function void step();
    drive_idle();
    if (!vif.rst_n) begin
      flush();
      return;
    end
    if ((q.size() > 0) && !q[0].desc_hold && (vif.cyc >= q[0].t_placed + q[0].desc_delay)) begin
      if (credits == 0) begin
        n_credit_wait++;
        return;
      end
      credits--;
      q[0].t_desc = vif.cyc;
      vif.desc_vld <= 1'b1;
      vif.desc     <= q[0].desc;
      void'(q.pop_front());
      n_issued++;
    end
  endfunction
endclass : ita_bmqm_res
