// ita_em_lkp: one lookup cycle of the EM testbench: what was presented and what came back.
class ita_em_lkp;
  longint      cyc;  // cycle the lookup was presented in
  bit          vld;  // a lookup pair was presented
  em_key_t     dkey;
  em_key_t     skey;
  bit          learn;
  port_t       port;  // ingress port
  int unsigned dkind;  // how each key was drawn (ita_em_env KEY_*)
  int unsigned skind;
  bit          cancelled;  // a reset came while it was in flight
  bit          got;  // o_res_vld seen in cycle cyc + EM_LATENCY
  em_result_t  got_dst;
  em_result_t  got_src;
  em_result_t  exp_src;  // source result, known in cycle cyc + 6 (hit-bit set)
  bit          lev;  // it made a learn event at stage S
  bit          lev_move;  // the event is a move (the source hit)
endclass : ita_em_lkp
