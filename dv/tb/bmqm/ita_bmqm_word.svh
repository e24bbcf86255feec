// ita_bmqm_word: one core word built by the parser model: its bytes, its control record and
// the frames that start and end in it.
class ita_bmqm_word;
  byte unsigned  b                                                   [MAX_CORE_B];
  core_ctl_t     ctl;
  ita_bmqm_frame first_f;  // frame whose first word this is, or null
  ita_bmqm_frame last_f;  // frame whose last word this is, or null

  function new();
    foreach (b[i]) b[i] = 8'($urandom);  // bytes outside every frame are garbage
    // Fields without meaning in this word (no start: lane and metadata; no end: end byte
    // and error marks) carry garbage too.
    ctl     = core_ctl_t'($bits(core_ctl_t)'({$urandom, $urandom, $urandom, $urandom, $urandom}));
    ctl.sop = 1'b0;
    ctl.eop = 1'b0;
    first_f = null;
    last_f  = null;
  endfunction

  function logic [8*MAX_CORE_B-1:0] vec();
    logic [8*MAX_CORE_B-1:0] v;
    foreach (b[i]) v[8*i+:8] = b[i];
    return v;
  endfunction
endclass : ita_bmqm_word
