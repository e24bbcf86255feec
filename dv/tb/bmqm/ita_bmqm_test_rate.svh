// ita_bmqm_test_rate: the buffer manager's write rate under cell reads (architecture chapter,
// throughput budget: one cell write plus one cell read per cycle; chapter "Buffer manager",
// Function, Two banks). The scheduler is stopped; the dispatcher model reads the first cell
// of one enqueued frame (a queue locked against dequeues, no free) in a set share of the
// cycles, so that one bank is read in half or more of the cycles, and issues no other read.
// Meanwhile long frames (half of them the largest frame, the others from half the largest
// frame up) are written back to back: each starts on lane 0 of a new word, its descriptor
// comes when it is placed, and the driver offers a word in every cycle. Half the time a frame
// is forwarded to the locked queue while a quarter of the buffer is left for such frames;
// the others are dropped by their descriptor (the walker returns their cells while the reads
// go on). The cells of the first forwarded frames are read through TBL_BM_CELL under the
// reads after the windows, and every frame is read back byte for byte after that. Over two
// measurement windows (reads in 55 % and 70 % of the cycles) the test counts the cycles with
// a word offered and the words taken: the budget is one core word per cycle while the input
// offers one, so every cycle of the window must carry a word that is taken in it (no input
// hold). Each window prints its figure with the window's cycles and read share.
class ita_bmqm_test_rate extends ita_bmqm_test_base;
  // Cycles of each measurement window, after WARM cycles at its read share
  localparam int unsigned WIN = 2000;
  localparam int unsigned WARM = 300;
  int unsigned pct      [2]  = '{55, 70};
  // Per window: words taken, cycles a word waited, cycles without a word, reads of the read
  // bank, frames that started in it
  int unsigned w_words  [2];
  int unsigned w_stall  [2];
  int unsigned w_idle   [2];
  int unsigned w_reads  [2];
  int unsigned w_frames [2];
  int unsigned n_win         = 0;
  int unsigned n_fwd         = 0;
  int unsigned n_drop_d      = 0;
  int unsigned fwd_cells     = 0;
  int unsigned n_qt          = 0;  // cell quarters read through TBL_BM_CELL
  local int    hold_q;
  local bit    feeding       = 0;
  local bit    feed_busy     = 0;

  function new(ita_bmqm_env env, int unsigned n_frames);
    super.new("rate", env, n_frames);
    drop_pct = 0;
  endfunction

  // A long frame of the test: on lane 0 of a new word, the next frame in a new word, its
  // descriptor when it is placed; forwarded to the locked queue while a quarter of the
  // buffer is left for them, half the time, otherwise dropped by its descriptor.
  function ita_bmqm_frame rate_frame();
    ita_bmqm_frame f;
    int unsigned   len;
    len = $urandom_range(0, 1) ? max_len() : $urandom_range(max_len() / 2, max_len());
    f = new_frame(len, 1);
    f.force_lane = 0;
    f.close_after = 1;
    f.desc_delay = 0;
    if ((fwd_cells + f.ncells() <= env.ncells / 4) && $urandom_range(0, 1)) begin
      set_forward(f, hold_q);
      fwd_cells += f.ncells();
      n_fwd++;
    end else begin
      set_drop(f);
      n_drop_d++;
    end
    return f;
  endfunction

  task feed();
    feed_busy = 1;
    while (feeding) send(rate_frame());
    feed_busy = 0;
  endtask

  // Window k at pct[k] percent reads: WARM cycles, then WIN cycles counted.
  task window(int unsigned k);
    int unsigned words0;
    int unsigned stall0;
    int unsigned reads0;
    int unsigned placed0;
    longint      t0;
    real         rate;
    real         share;
    env.disp.hammer_pct = pct[k];
    env.wait_cycles(WARM);
    words0  = env.drv.n_words;
    stall0  = env.drv.n_stall;
    reads0  = env.disp.n_hammer;
    placed0 = env.drv.n_placed;
    t0      = env.vif.cyc;
    env.wait_cycles(WIN);
    w_words[k]  = env.drv.n_words - words0;
    w_stall[k]  = env.drv.n_stall - stall0;
    w_idle[k]   = WIN - w_words[k] - w_stall[k];
    w_reads[k]  = env.disp.n_hammer - reads0;
    w_frames[k] = env.drv.n_placed - placed0;
    rate        = real'(w_words[k]) / real'(WIN);
    share       = 100.0 * real'(w_reads[k]) / real'(WIN);
    $write("RATE window %0d: %0d cycles from cycle %0d, reads of bank %0d in %0.1f%% of them; ", k,
           WIN, t0, env.disp.hammer_f.enq.pkt.head[$clog2(env.ncells)-1], share);
    $write("%0d words taken, %0d cycles a word waited, %0d cycles without a word offered: ",
           w_words[k], w_stall[k], w_idle[k]);
    $display("%0.3f words per cycle, budget 1 word per cycle: %s", rate, ita_bmqm_env::verdict(
             w_words[k] == WIN));
    if (w_stall[k] != 0) begin
      error($sformatf(
            "window %0d: the input was held in %0d of %0d cycles (one word per cycle budget)",
            k,
            w_stall[k],
            WIN
            ));
    end
    if (w_idle[k] != 0) begin
      error($sformatf(
            "window %0d: the bench offered no word in %0d cycles (the measurement is void)",
            k,
            w_idle[k]
            ));
    end
    if (w_reads[k] * 2 < WIN) begin
      error($sformatf("window %0d: reads of the bank in only %0d of %0d cycles", k, w_reads[k], WIN
            ));
    end
    n_win++;
  endtask

  task body();
    ita_bmqm_frame h;
    int unsigned   nqt;
    env.sched.stop    = 1;
    env.disp.stall    = 1;
    env.drv.gap_pct   = 0;
    env.drv.share_pct = 0;
    env.ped.pct       = 0;
    hold_q            = $urandom_range(0, env.tq - 1);
    // The frame whose first cell is read; its queue is not dequeued.
    h                 = new_frame($urandom_range(60, 3 * CELL_B), 1);
    set_forward(h, hold_q);
    h.close_after = 1;
    send(h);
    while (h.t_adm < 0) @(posedge env.vif.clk);
    if (!h.enqueued) begin
      error("the frame to be read was not enqueued");
      return;
    end
    env.sched.lock[hold_q] = 1;
    fwd_cells = h.ncells();
    env.disp.set_hammer(h, pct[0]);
    $display("RATE reads of cell %0d (bank %0d), frames of %0d to %0d bytes on lane 0",
             h.enq.pkt.head, h.enq.pkt.head[$clog2(env.ncells)-1], max_len() / 2, max_len());
    feeding = 1;
    fork
      feed();
    join_none
    for (int k = 0; k < 2; k++) window(k);
    feeding = 0;
    while (feed_busy) @(posedge env.vif.clk);
    wait_admitted(1_000_000);
    // The cells of the first forwarded frames through table access, every quarter against
    // the frame as sent, while the reads go on.
    for (int i = 0; i < env.sb.mq[hold_q].size() && i < 4; i++) begin
      check_frame_cells(env.sb.mq[hold_q][i], env.sb.mq[hold_q][i].enq.pkt.head, nqt);
      n_qt += nqt;
    end
    env.disp.set_hammer(null, 0);
    env.sched.lock[hold_q] = 0;
    env.sched.stop         = 0;
    env.disp.stall         = 0;
    env.drv.gap_pct        = 10;
    env.drv.share_pct      = 60;
  endtask

  virtual function void check_goals();
    $display("SUMMARY rate: %0d frames forwarded and read back after the windows, %0d dropped %s",
             n_fwd, n_drop_d, "by their descriptor under the reads");
    require(n_win == 2, "two measurement windows");
    require(w_frames[0] > 0 && w_frames[1] > 0, "frames started in every window");
    require(n_fwd > 0 && n_drop_d > 0, "frames forwarded and dropped under the reads");
    require(n_qt > 0, "forwarded frames' cells read through TBL_BM_CELL under the reads");
  endfunction
endclass : ita_bmqm_test_rate
