// ita_bmqm_core_drv: the parser's side of the core bus into BM: places frames into core
// words as the aggregator's packer does (a frame starts on any 8-byte lane, a word may carry
// the tail of one frame and the head of the next), drives one word per cycle with random
// idle cycles, and holds each word until BM takes it (i_vld and o_rdy at a rising edge).
// Frames are placed only when the scoreboard allows it (buffer flow control of a run that
// must not exhaust the buffer); a placed frame goes to the scoreboard and the resolver.
class ita_bmqm_core_drv;
  virtual ita_tb_bmqm_if vif;
  ita_bmqm_sb sb;
  ita_bmqm_res res;
  int unsigned nbytes;
  int unsigned lanes;
  // Knobs
  int unsigned gap_pct = 10;  // chance of an idle cycle before a word
  int unsigned share_pct = 60;  // chance that a frame starts in the open word
  int unsigned lane0_pct = 25;  // chance that a frame in a new word starts on lane 0
  bit hold = 0;  // drive no new word
  // Frames to send, in order
  ita_bmqm_frame todo[$];
  // Statistics
  int unsigned n_words = 0;
  int unsigned n_shared = 0;
  int unsigned n_flush = 0;
  int unsigned n_stall = 0;  // cycles a word waited for o_rdy
  int unsigned n_lane[8];
  int unsigned n_placed = 0;

  local ita_bmqm_word open;  // word still open for the start of the next frame
  local int unsigned open_lane;  // next free lane of it
  local ita_bmqm_word pend[$];  // words built, not yet driven
  local ita_bmqm_word cur;  // word on the bus
  local bit cur_rdy;  // o_rdy in the cycle cur was last driven

  function new(virtual ita_tb_bmqm_if vif, int unsigned nbytes);
    this.vif    = vif;
    this.nbytes = nbytes;
    this.lanes  = nbytes / 8;
    foreach (n_lane[i]) n_lane[i] = 0;
  endfunction

  function bit idle();
    return (todo.size() == 0) && (pend.size() == 0) && (open == null) && (cur == null);
  endfunction

  // Forget every frame and word (reset).
  function void flush();
    todo.delete();
    pend.delete();
    open = null;
    cur  = null;
  endfunction

  local function void close_open();
    if (open == null) return;
    pend.push_back(open);
    open = null;
  endfunction

  local function void place(ita_bmqm_frame f);
    int unsigned start;
    int unsigned pos;
    bit          shared;
    shared = 0;
    start  = 0;
    if (open != null) begin
      if ((f.force_lane < 0) && ($urandom_range(0, 99) < share_pct)) begin
        start  = ($urandom_range(0, 3) == 0) ? $urandom_range(open_lane, lanes - 1) : open_lane;
        shared = 1;
      end else if ((f.force_lane >= int'(open_lane)) && ($urandom_range(0, 1) == 0)) begin
        start  = f.force_lane;
        shared = 1;
      end else begin
        close_open();
      end
    end
    if (open == null) begin
      open = new();
      if (f.force_lane >= 0) start = f.force_lane;
      else if ($urandom_range(0, 99) < lane0_pct) start = 0;
      else start = $urandom_range(0, lanes - 1);
    end
    f.start_lane      = start;
    f.shared_start    = shared;
    f.nwords          = 1;
    f.t_placed        = vif.cyc;
    open.ctl.sop      = 1'b1;
    open.ctl.sop_lane = lane_t'(start);
    open.ctl.meta     = f.meta;
    open.first_f      = f;
    pos               = 8 * start;
    foreach (f.data[i]) begin
      if (pos == nbytes) begin
        pend.push_back(open);
        open = new();
        pos  = 0;
        f.nwords++;
      end
      open.b[pos] = f.data[i];
      pos++;
    end
    open.ctl.eop       = 1'b1;
    open.ctl.eop_byte  = byte_idx_t'(pos - 1);
    open.ctl.err       = f.err;
    open.ctl.err_trunc = f.err_trunc;
    open.last_f        = f;
    // The last word gives a second cell word when it holds bytes at or past the start lane
    // of a frame that did not start on lane 0 (specification, BM realignment).
    f.flush            = (start != 0) && (f.nwords > 1) && (((pos - 1) / 8) >= start);
    open_lane          = (pos + 7) / 8;
    n_placed++;
    n_lane[start]++;
    if (shared) n_shared++;
    if (f.flush) n_flush++;
    sb.placed(f);
    res.placed(f);
    if ((open_lane == lanes) || f.close_after) close_open();
  endfunction

  // One cycle: note the word taken at the last edge, drive the word of this cycle.
  function void step();
    if (!vif.rst_n) begin
      flush();
      drive_idle();
      return;
    end
    if ((cur != null) && vif.vld && cur_rdy) begin
      if (cur.first_f != null) cur.first_f.t_first = vif.cyc - 1;
      if (cur.last_f != null) cur.last_f.t_last = vif.cyc - 1;
      n_words++;
      cur = null;
    end else if (cur != null) begin
      n_stall++;
    end
    if (cur == null) begin
      while ((pend.size() == 0) && (todo.size() > 0) && sb.can_place(
          todo[0]
      )) begin
        place(todo.pop_front());
      end
      if ((pend.size() == 0) && (open != null)) close_open();
      if ((pend.size() > 0) && !hold && !(gap_pct != 0 && $urandom_range(0, 99) < gap_pct)) begin
        cur = pend.pop_front();
      end
    end
    cur_rdy = vif.rdy;
    if (cur != null) begin
      vif.vld  <= 1'b1;
      vif.data <= cur.vec();
      vif.ctl  <= cur.ctl;
    end else begin
      drive_idle();
    end
  endfunction

  function void drive_idle();
    ita_bmqm_word g;
    g = new();
    vif.vld  <= 1'b0;
    vif.data <= g.vec();
    vif.ctl  <= g.ctl;
  endfunction
endclass : ita_bmqm_core_drv
