// ita_core_bus_drv: drives frames onto a core bus (ita_core_bus_if) as the aggregator's packer
// would: a frame starts on an 8-byte lane, and a word may carry the tail of one frame and the
// head of the next (specification, "Interfaces between units", core bus). Bytes of a word
// outside every frame carry random values.
// Placement knobs: packed (next free lane, shared words), random (packed, a later lane of the
// word, or a new word at a random lane) or one fixed start lane; idle cycles between words;
// a frame listed in pin_lane starts at that lane.
// A word is driven after a rising edge and held until taken; the handshake is sampled at the
// falling edge before the rising edge that takes it (all inputs of the receiver are settled
// then), and a cycle number is that of the falling edge. Accepted words go to `sent`, frames
// to `started` when their first word is accepted (t_offer, t_first).
class ita_core_bus_drv;
  typedef enum int unsigned {
    PLACE_PACKED = 0,  // next free lane of the current word
    PLACE_RANDOM = 1,  // random mix: packed, a later lane of the word, or a new word
    PLACE_FIXED  = 2   // every frame in a new word at lane fix_lane
  } place_e;

  virtual ita_core_bus_if vif;
  int unsigned nbytes;  // bytes in a core word of this configuration
  int unsigned lanes;
  place_e place = PLACE_PACKED;
  int unsigned fix_lane = 0;
  int unsigned idle_pct = 0;  // chance of an idle cycle before a word, percent
  bit abort = 0;  // stop at the next edge, the word left on the bus (reset follows)
  ita_core_word sent[$];  // accepted words, in order
  ita_frame started[$];  // frames whose first word was accepted, in order
  int unsigned n_words = 0;
  int unsigned n_shared = 0;  // accepted words with the end of one frame and the next's start
  int unsigned n_stall = 0;  // cycles a word waited for rdy
  longint placed_words = 0;  // words built so far (bus byte address / nbytes)
  int unsigned pin_lane[int unsigned];  // frame id -> start lane, whatever the placement

  local ita_core_word cur;
  local int unsigned cur_lane;  // next free lane of cur
  local ita_frame cur_first;  // the frame that starts in cur, if any
  local ita_core_word pend[$];  // words built, not yet driven
  local ita_frame pend_first[$];  // frame starting in each pending word, or null

  function new(virtual ita_core_bus_if vif, int unsigned nbytes);
    this.vif = vif;
    this.nbytes = nbytes;
    this.lanes = nbytes / 8;
  endfunction

  task idle();
    logic [8*MAX_CORE_B-1:0] g;
    for (int i = 0; i < MAX_CORE_B / 4; i++) g[32*i+:32] = $urandom;
    vif.vld  <= 1'b0;
    vif.data <= g;
    vif.ctl  <= core_ctl_t'({$urandom, $urandom, $urandom, $urandom});
  endtask

  // The end marks of a frame on the core bus.
  static function bit err_of(ita_frame f);
    return f.mac_err | f.err_trunc;
  endfunction

  // Place one frame into words; words that are complete are queued for driving.
  function void place_frame(ita_frame f);
    int unsigned start;
    int unsigned pos;
    start = 0;
    if (cur != null && place == PLACE_FIXED) close_word();
    if (cur != null && place == PLACE_RANDOM) begin
      case ($urandom_range(
          0, 3
      ))
        0, 1: start = cur_lane;
        2: start = $urandom_range(cur_lane, lanes - 1);
        default: close_word();
      endcase
    end
    if (cur != null && place == PLACE_PACKED) start = cur_lane;
    if (pin_lane.exists(f.id)) begin
      // pinned: in the open word when its free lanes allow, else in a new word
      if (cur != null && cur_lane > pin_lane[f.id]) close_word();
      start = pin_lane[f.id];
    end
    if (cur == null) begin
      cur = new();
      cur_first = null;
      if (pin_lane.exists(f.id)) start = pin_lane[f.id];
      else if (place == PLACE_FIXED) start = fix_lane;
      else if (place == PLACE_RANDOM) start = $urandom_range(0, lanes - 1);
      else start = 0;
    end
    f.start_lane = start;
    f.abs_start = placed_words * nbytes + 8 * start;
    f.words = 1;
    cur.ctl.sop = 1'b1;
    cur.ctl.sop_lane = lane_t'(start);
    cur.ctl.meta = f.meta;
    cur_first = f;
    pos = 8 * start;
    foreach (f.data[i]) begin
      if (pos == nbytes) begin
        close_word();
        cur = new();
        cur_first = null;
        pos = 0;
        f.words++;
      end
      cur.b[pos] = f.data[i];
      cur.in_frame[pos] = 1;
      pos++;
    end
    cur.ctl.eop = 1'b1;
    cur.ctl.eop_byte = byte_idx_t'(pos - 1);
    cur.ctl.err = err_of(f);
    cur.ctl.err_trunc = f.err_trunc;
    cur_lane = (pos + 7) / 8;
    if (cur_lane == lanes) close_word();
  endfunction

  // Queue the open word (otherwise a frame placed later may share it).
  function void close_word();
    if (cur == null) return;
    placed_words++;
    pend.push_back(cur);
    pend_first.push_back(cur_first);
    cur = null;
    cur_first = null;
  endfunction

  // Drive one word until it is taken; 0 when abort stopped it first.
  task automatic drive_word(ita_core_word w, ita_frame f);
    bit first;
    while (idle_pct != 0 && $urandom_range(
        0, 99
    ) < idle_pct && !abort) begin
      idle();
      @(posedge vif.clk);
    end
    if (abort) return;
    vif.vld  <= 1'b1;
    vif.data <= w.vec();
    vif.ctl  <= w.ctl;
    first = 1;
    forever begin
      @(negedge vif.clk);
      if (first) w.t_offer = vif.cyc;
      first = 0;
      if (vif.rdy === 1'b1) break;
      n_stall++;
      @(posedge vif.clk);
      // not taken at this edge; the word stays on the bus for the reset that follows
      if (abort) return;
    end
    w.t = vif.cyc;
    sent.push_back(w);
    n_words++;
    if (w.ctl.sop && w.ctl.eop && (int'(w.ctl.eop_byte) < 8 * int'(w.ctl.sop_lane))) n_shared++;
    if (f != null) begin
      f.t_offer = w.t_offer;
      f.t_first = w.t;
      started.push_back(f);
    end
    @(posedge vif.clk);
    idle();
  endtask

  // Drive every queued word; returns when all are accepted (or abort is set).
  task drive_pending();
    while (pend.size() > 0 && !abort) begin
      ita_core_word w;
      ita_frame     f;
      w = pend.pop_front();
      f = pend_first.pop_front();
      drive_word(w, f);
    end
  endtask

  // Drive a list of frames back to back under the placement knobs, then the last open word.
  task run(ita_frame frames[$]);
    foreach (frames[i]) begin
      if (abort) break;
      place_frame(frames[i]);
      // keep the open word: the next frame may share it
      drive_pending();
    end
    close_word();
    drive_pending();
    idle();
  endtask

  // Forget every word and frame not yet accepted (after a reset).
  function void flush();
    cur = null;
    cur_first = null;
    pend.delete();
    pend_first.delete();
  endfunction
endclass : ita_core_bus_drv
