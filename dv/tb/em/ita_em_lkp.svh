// ita_em_lkp: one lookup cycle of the EM testbench: what was presented and what came back.
class ita_em_lkp;
  longint      cyc;  // cycle the lookup was presented in
  bit          vld;  // a lookup pair was presented
  em_key_t     dkey;
  em_key_t     skey;
  bit          learn;
  int unsigned dkind;  // how each key was drawn (ita_em_env KEY_*)
  int unsigned skind;
  bit          cancelled;  // a reset came while it was in flight
  bit          got;  // o_res_vld seen in cycle cyc + EM_LATENCY
  em_result_t  got_dst;
  em_result_t  got_src;
  em_result_t  exp_src;  // source result, known in cycle cyc + 3 (hit-bit set)
endclass : ita_em_lkp
