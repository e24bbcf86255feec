// ita_core_bus_mon: observes a core bus (ita_core_bus_if). The handshake is sampled at the
// falling edge (the word moves at the next rising edge); the cycle number is that of the
// falling edge. Every accepted word goes to `words` (when keep_words is set); frames are
// rebuilt from the start and end marks (a word with an end before its start closes the
// previous frame first) and go to `frames` with their metadata, end marks, start lane,
// offer and acceptance cycles. Protocol errors (an end without a frame, a start inside a
// frame, a word outside every frame, a start lane or end byte outside the word, a word
// changed while waiting) are counted in n_err with a message.
class ita_core_bus_mon;
  virtual ita_core_bus_if vif;
  int unsigned nbytes;
  ita_core_word words[$];
  ita_frame frames[$];
  int unsigned n_err = 0;
  string name;
  bit keep_words = 1;  // collect words (the parser test compares them)
  bit stop = 0;

  local ita_frame open_f;
  local longint offer_t = -1;  // first cycle the pending word was offered
  local logic [8*MAX_CORE_B-1:0] offer_data;
  local core_ctl_t offer_ctl;

  function new(virtual ita_core_bus_if vif, int unsigned nbytes, string name);
    this.vif = vif;
    this.nbytes = nbytes;
    this.name = name;
  endfunction

  local function void err(string msg);
    n_err++;
    if (n_err <= 20) $display("ERROR: %s: %s (cycle %0d)", name, msg, vif.cyc);
  endfunction

  local function void finish_frame(ita_core_word w);
    open_f.mac_err   = w.ctl.err & ~w.ctl.err_trunc;
    open_f.err_trunc = w.ctl.err & w.ctl.err_trunc;
    if (w.ctl.err_trunc && !w.ctl.err) err("truncation mark without the error mark");
    open_f.t_last = w.t;
    frames.push_back(open_f);
    open_f = null;
  endfunction

  local function void close_frame(ita_core_word w, int unsigned last);
    if (open_f == null) begin
      err($sformatf("end mark at byte %0d without an open frame", last));
      return;
    end
    for (int unsigned i = 0; i <= last; i++) open_f.data.push_back(w.b[i]);
    finish_frame(w);
  endfunction

  // Take one accepted word.
  function void take(ita_core_word w);
    int unsigned s;
    if (keep_words) words.push_back(w);
    s = 8 * int'(w.ctl.sop_lane);
    if (w.ctl.sop && s >= nbytes) begin
      err($sformatf("start lane %0d outside the word", w.ctl.sop_lane));
      return;
    end
    if (w.ctl.eop && int'(w.ctl.eop_byte) >= nbytes) begin
      err("end byte outside the word");
      return;
    end
    if (!w.ctl.eop && (w.ctl.err || w.ctl.err_trunc)) err("error mark without an end mark");
    // the end of the previous frame, when it comes before the start
    if (w.ctl.eop && (!w.ctl.sop || int'(w.ctl.eop_byte) < s)) begin
      close_frame(w, w.ctl.eop_byte);
      if (!w.ctl.sop) return;
    end else if (!w.ctl.sop) begin
      if (open_f == null) err("word without a frame");
      else for (int unsigned i = 0; i < nbytes; i++) open_f.data.push_back(w.b[i]);
      return;
    end
    // a start
    if (open_f != null) begin
      err("start mark inside an open frame");
      open_f = null;
    end
    open_f = new();
    open_f.meta = w.ctl.meta;
    open_f.src_port = w.ctl.meta.src_port;
    open_f.start_lane = w.ctl.sop_lane;
    open_f.t_first = w.t;
    open_f.t_offer = w.t_offer;
    if (w.ctl.eop && int'(w.ctl.eop_byte) >= s) begin
      for (int unsigned i = s; i <= w.ctl.eop_byte; i++) open_f.data.push_back(w.b[i]);
      finish_frame(w);
    end else begin
      for (int unsigned i = s; i < nbytes; i++) open_f.data.push_back(w.b[i]);
    end
  endfunction

  function void reset();
    open_f  = null;
    offer_t = -1;
  endfunction

  function bit frame_open();
    return open_f != null;
  endfunction

  // The frame whose start word was taken and whose end was not: its source port (-1 when
  // none), the announced length and the bytes taken so far.
  function int open_src();
    return (open_f == null) ? -1 : int'(open_f.meta.src_port);
  endfunction

  function int unsigned open_len();
    return (open_f == null) ? 0 : int'(open_f.meta.len);
  endfunction

  function int unsigned open_bytes();
    return (open_f == null) ? 0 : open_f.data.size();
  endfunction

  task run();
    forever begin
      @(negedge vif.clk);
      if (stop) begin
        offer_t = -1;
        continue;
      end
      if (vif.vld === 1'b1) begin
        if (offer_t >= 0 && (vif.data !== offer_data || vif.ctl !== offer_ctl))
          err("word changed while it waited for ready");
        if (offer_t < 0) begin
          offer_t    = vif.cyc;
          offer_data = vif.data;
          offer_ctl  = vif.ctl;
        end
      end else if (offer_t >= 0) begin
        err("valid dropped before the word was taken");
        offer_t = -1;
      end
      if (vif.vld === 1'b1 && vif.rdy === 1'b1) begin
        ita_core_word w;
        w = new();
        w.from_vec(vif.data);
        w.ctl = vif.ctl;
        w.t = vif.cyc;
        w.t_offer = offer_t;
        offer_t = -1;
        for (int unsigned i = 0; i < nbytes; i++) w.in_frame[i] = 1;
        take(w);
      end
    end
  endtask
endclass : ita_core_bus_mon
