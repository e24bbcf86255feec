// ita_ped_mac: one egress MAC (or the CPU's trap stream receiver) in its own clock: random
// tready, a random pause level, resets of its clock domain, and the monitor. The monitor
// checks the AXI4-Stream rules (a beat not taken stays unchanged, tkeep full before the last
// beat and contiguous from bit 0 on it, tuser only with tlast) and that a started frame is
// never underrun: once its first beat is taken, tvalid stays high until its last beat is
// taken (except for a frame that a core reset ends with its abort beat, and across a reset of
// the port's own domain, which loses the frame). At a core reset it tells whether a frame was
// in progress on the stream (its first beat taken, or a beat shown that was not taken): that
// frame must end, complete or with the abort beat. A frame does not start while the pause level
// is high (a first beat enters the output slice only in a cycle with pause low, so a frame
// that starts from an empty slice needs pause low in the cycle before it shows). Each complete
// frame goes to the scoreboard.
class ita_ped_mac;
  virtual ita_tb_ped_mac_if vif;
  virtual ita_tb_ped_if cvif;
  ita_ped_sb sb;
  int unsigned port;
  // Knobs
  int unsigned ready_pct = 100;
  bit pause_on = 0;  // toggle the pause level now and then
  int unsigned pause_pct = 30;  // share of the hold periods spent paused
  int unsigned hold_min = 40;  // tx cycles a pause level is held
  int unsigned hold_max = 400;
  // Pause level as driven, and the time it last changed
  bit pause_level = 0;
  longint t_pause_change = 0;
  // Clock period, and the reset of this domain: cycles left
  int unsigned period_ps = 2560;
  int unsigned rst_left = 0;
  int unsigned n_resets = 0;
  // Frame being received
  bit in_frame = 0;
  bit no_underrun_chk = 0;  // this frame is ended by a core reset
  byte unsigned cur[$];
  longint t_start;
  // Previous cycle: a beat offered and not taken
  bit stalled = 0;
  logic [63:0] s_data;
  logic [7:0] s_keep;
  logic s_last;
  logic s_user;
  // Statistics
  int unsigned errors = 0;
  int unsigned n_frames = 0;
  int unsigned n_beats = 0;
  int unsigned n_underrun = 0;
  int unsigned n_lost_partial = 0;
  int unsigned n_start_checked = 0;  // frame starts from an empty slice, pause checked
  int unsigned n_start_paused = 0;  // cycles with the stream idle and the pause level high
  bit tv_prev = 0;  // tvalid in the previous cycle
  longint t_step = 0;  // time of the last step (a falling edge)
  bit took = 0;  // at the last step the beat shown was taken (moves at the next rising edge)
  longint cycles = 0;
  // Utilization window (measure set by a test)
  bit measure = 0;
  longint m_cycles = 0;
  longint m_beats = 0;
  local int unsigned hold_cnt = 0;

  function new(virtual ita_tb_ped_mac_if vif, virtual ita_tb_ped_if cvif, int unsigned port);
    this.vif  = vif;
    this.cvif = cvif;
    this.port = port;
  endfunction

  function void error(string msg);
    errors++;
    if (errors <= 20) $display("ERROR core cycle %0d: MAC %0d: %s", cvif.cyc, port, msg);
  endfunction

  // Reset of this clock domain for n of its cycles, from the next falling edge.
  function void start_reset(int unsigned n);
    rst_left = n;
  endfunction

  // Shortest reset of this domain, in its cycles: the integration chapter (Resets) asks for
  // every reset input to stay low for two cycles of the slowest clock, ctrl_clk (10 ns).
  function int unsigned min_reset();
    return (10_000 + period_ps - 1) / period_ps;
  endfunction

  // A core reset, at a rising core edge: returns 1 when a frame is in progress on the stream,
  // i.e. its first beat was taken, or a beat is shown that is not taken yet. Before the next
  // rising edge of this clock the beat shown is the one seen at the last step (taken or not,
  // as decided then); after it, a beat shown is a new one, not taken yet. A frame in progress
  // may end with the abort beat: its tvalid is not checked.
  function bit core_reset();
    bit shown;
    if ((rst_left > 0) || (vif.rst_n !== 1'b1)) return 0;
    if ($time < t_step + longint'(period_ps / 2)) shown = (vif.tvalid === 1'b1) && !took;
    else shown = (vif.tvalid === 1'b1);
    if (in_frame || shown) begin
      no_underrun_chk = 1;
      return 1;
    end
    return 0;
  endfunction

  function bit idle();
    return !in_frame && !vif.tvalid && (rst_left == 0);
  endfunction

  local function void drive_pause();
    if (!pause_on) begin
      if (pause_level) begin
        pause_level    = 0;
        t_pause_change = $time;
      end
    end else if (hold_cnt == 0) begin
      bit lv;
      lv = ($urandom_range(0, 99) < pause_pct);
      if (lv != pause_level) begin
        pause_level    = lv;
        t_pause_change = $time;
      end
      hold_cnt = $urandom_range(hold_min, hold_max);
    end else begin
      hold_cnt--;
    end
    vif.pause <= pause_level;
  endfunction

  local function void take(bit last, bit user, logic [7:0] keep, logic [63:0] data);
    int unsigned nb;
    if (!last && keep != 8'hff) error($sformatf("tkeep %02h before the last beat", keep));
    if (last && ((keep == 8'h00) || (((keep + 8'h01) & keep) != 8'h00))) begin
      error($sformatf("last beat tkeep %02h not contiguous from bit 0", keep));
    end
    if (user && !last) error("tuser without tlast");
    nb = $countones(keep);
    if (!in_frame) begin
      in_frame = 1;
      t_start  = cvif.cyc;
      cur.delete();
    end
    for (int unsigned i = 0; i < nb; i++) cur.push_back(data[8*i+:8]);
    n_beats++;
    if (measure) m_beats++;
    if (last) begin
      n_frames++;
      sb.rx(port, cur, user, keep, no_underrun_chk);
      in_frame        = 0;
      no_underrun_chk = 0;
    end
  endfunction

  // One cycle of the port clock, at its falling edge.
  function void step();
    bit rdy;
    bit pause_seen;  // the level the unit saw at the last rising edge
    cycles++;
    t_step = $time;
    took   = 0;
    if (measure) m_cycles++;
    pause_seen = pause_level;
    drive_pause();
    if (rst_left > 0) begin
      vif.rst_n <= 1'b0;
      rst_left--;
      if (rst_left == 0) n_resets++;
    end else begin
      vif.rst_n <= 1'b1;
    end
    if (!vif.rst_n) begin
      // This domain is in reset: the frame being received is lost.
      if (in_frame) begin
        n_lost_partial++;
        sb.lost_partial(port);
      end
      in_frame        = 0;
      no_underrun_chk = 0;
      stalled         = 0;
      tv_prev         = 0;
      vif.tready <= ($urandom_range(0, 99) < ready_pct);
      sb.port_in_reset(port);
      if (rst_left == 0) sb.port_reset_done(port);
      return;
    end
    if (stalled && (!vif.tvalid || (vif.tdata !== s_data) || (vif.tkeep !== s_keep) ||
                    (vif.tlast !== s_last) || (vif.tuser !== s_user))) begin
      error("beat changed or withdrawn before it was taken");
    end
    if (in_frame && !vif.tvalid && !no_underrun_chk) begin
      n_underrun++;
      if (n_underrun <= 5) error("underrun: tvalid low inside a frame");
    end
    if (!in_frame && vif.tvalid && !tv_prev) begin
      n_start_checked++;
      if (pause_seen) error("a frame started with the pause level high");
    end
    if (!in_frame && !vif.tvalid && pause_seen) n_start_paused++;
    tv_prev = vif.tvalid;
    rdy = ($urandom_range(0, 99) < ready_pct);
    vif.tready <= rdy;
    took = vif.tvalid && rdy;
    if (vif.tvalid && rdy) take(vif.tlast, vif.tuser, vif.tkeep, vif.tdata);
    stalled = vif.tvalid && !rdy;
    s_data  = vif.tdata;
    s_keep  = vif.tkeep;
    s_last  = vif.tlast;
    s_user  = vif.tuser;
  endfunction
endclass : ita_ped_mac
