// ita_ped_test_smoke: the unit's fixed latencies on an idle dispatcher, one frame at a time on
// each port: dequeue response to the first read 1 (the load and its credit pulse 0 + 1,
// checked by the scheduler model); every read of the frame while its egress credits last
// (EG_WORDS reads, the egress FIFO empty at the start): the words of one cell in consecutive
// cycles, each next cell's first read BM_RD_LAT + 1 after the first read of the cell before
// (the next-cell loop, one port alone). Reads after those wait for the credits that the
// gearbox returns and are not timed. Then two frames queued on each port (the second frame's
// first read in the cycle after the first frame's final read, sent and discarded), one
// discarded frame per MAC port, and a short random run with back-pressure, pause, multicast
// and bad cell counts. A discarded frame has no bubbles: its next frame's first read comes 1
// cycle after its final read. The transmit events (after the MAC took a frame's last beat),
// the final read to the drop event and the trace records are checked by the scoreboard on
// every frame. Each LATENCY line prints the measured
// minimum and maximum against the chapter's figure.
class ita_ped_test_smoke extends ita_ped_test_base;
  // Measured latencies: samples, minimum, maximum
  int unsigned n_first     = 0;
  int          first_lo    = 1000;
  int          first_hi    = -1;
  int unsigned n_word      = 0;  // next word of the same cell (Lab-min)
  int          word_lo     = 1000;
  int          word_hi     = -1;
  int unsigned n_cell      = 0;  // next cell's first read after the first read of the cell before
  int          cell_lo     = 1000;
  int          cell_hi     = -1;
  int unsigned n_next      = 0;  // final read to the port's next frame's first read
  int          next_lo     = 1000;
  int          next_hi     = -1;
  int unsigned n_next_disc = 0;  // ... of them after a discarded frame
  // Figures of the chapter's latency table: dequeue response to the first read request 1,
  // next word of a cell 1, the next-cell loop BM_RD_LAT + 1, final read to the next frame 1
  // to 5 (the wait for the plan), plus one cycle per bubble of the first frame.
  localparam int unsigned RSP_TO_READ = 1;
  localparam int unsigned WORD_TO_WORD = 1;
  localparam int unsigned CELL_LOOP = RD_LAT + 1;
  localparam int unsigned FINAL_TO_NEXT = 1;
  localparam int unsigned FINAL_TO_NEXT_MAX = 5;

  function new(ita_ped_env env, int unsigned n_frames);
    super.new("smoke", env, n_frames);
    // The chapter's idle latency figures hold for a switch without read holds: none here.
    env.bm.hold_pct = 0;
  endfunction

  static function void minmax(int v, ref int unsigned n, ref int lo, ref int hi);
    n++;
    if (v < lo) lo = v;
    if (v > hi) hi = v;
  endfunction

  // One latency line from the samples; no sample or a figure other than the chapter's is an
  // error.
  function void lat_line(string what, int unsigned n, int lo, int hi, int unsigned spec);
    if (n == 0) begin
      $display("LATENCY %s: no sample, specification %0d: MISMATCH", what, spec);
      error($sformatf("latency %s not measured", what));
      return;
    end
    $display("LATENCY %s: min %0d max %0d over %0d, specification %0d: %s", what, lo, hi, n, spec,
             verdict(lo == int'(spec) && hi == int'(spec)));
    if (lo != int'(spec) || hi != int'(spec)) begin
      error($sformatf("latency %s differs from the specification", what));
    end
  endfunction

  task one(int unsigned p, int unsigned len);
    ita_ped_frame f;
    int unsigned ports[$];
    int unsigned n_timed;
    ports.push_back(p);
    send_buf(len, ports, 0);
    f = last_sent;
    env.drain();
    if (f.t_rd.size() != f.words_total()) begin
      error($sformatf("%s: %0d reads seen, %0d expected", f.str(), f.t_rd.size(), f.words_total()));
      return;
    end
    minmax(f.t_rd[0] - f.t_rsp, n_first, first_lo, first_hi);
    if (f.t_rd[0] - f.t_rsp != RSP_TO_READ) begin
      error($sformatf(
            "%s: dequeue response to first read %0d cycles, specification %0d",
            f.str(),
            f.t_rd[0] - f.t_rsp,
            RSP_TO_READ
            ));
    end
    // Reads within the egress credits: a word of the cell before (WPC reads back), or the
    // word before in the same cell.
    n_timed = (f.words_total() < EG_WORDS) ? f.words_total() : EG_WORDS;
    for (int unsigned i = 1; i < n_timed; i++) begin
      if (i % WPC != 0) begin
        minmax(f.t_rd[i] - f.t_rd[i-1], n_word, word_lo, word_hi);
        if (f.t_rd[i] - f.t_rd[i-1] != WORD_TO_WORD) begin
          error($sformatf(
                "%s: read %0d (same cell) %0d cycles after read %0d, specification %0d",
                f.str(),
                i,
                f.t_rd[i] - f.t_rd[i-1],
                i - 1,
                WORD_TO_WORD
                ));
        end
      end else begin
        minmax(f.t_rd[i] - f.t_rd[i-WPC], n_cell, cell_lo, cell_hi);
        if (f.t_rd[i] - f.t_rd[i-WPC] != CELL_LOOP) begin
          error($sformatf(
                "%s: first read of cell %0d %0d cycles after that of cell %0d, specification %0d",
                f.str(),
                i / WPC,
                f.t_rd[i] - f.t_rd[i-WPC],
                i / WPC - 1,
                CELL_LOOP
                ));
        end
      end
    end
  endtask

  // Two short frames queued on port p before the first is read: the second frame's first
  // read comes in the cycle after the first frame's final read ("final read of a frame to the
  // first read of the port's next frame": 1). Short frames leave egress credits for both.
  task pair(int unsigned p, bit disabled);
    ita_ped_frame f[2];
    int unsigned ports[$];
    int unsigned nb;
    int unsigned hi;
    ports.push_back(p);
    if (p < NM) env.tx_en[p] = !disabled;
    env.sched.rsp_pct = 0;
    for (int i = 0; i < 2; i++) begin
      send_buf($urandom_range(60, 64), ports, 0);
      f[i] = last_sent;
    end
    env.sched.rsp_pct = 100;
    env.drain();
    env.tx_en = '1;
    // A discarded frame has no plan and no bubbles (chapter, Read contexts; latency table:
    // "A discarded frame has no plan and no bubbles: 1"): its next frame's first read comes
    // exactly FINAL_TO_NEXT cycles after its final read.
    nb = f[0].slot_bubbles();
    hi = f[0].discard ? FINAL_TO_NEXT : FINAL_TO_NEXT_MAX;
    if (f[0].discard != disabled)
      error($sformatf(
            "%s: discard mark %0d on a pair with the port %s",
            f[0].str(),
            f[0].discard,
            disabled ? "disabled" : "enabled"
            ));
    if (disabled) n_next_disc++;
    minmax(f[1].t_rd_first - f[0].t_rd_last - nb, n_next, next_lo, next_hi);
    if (f[1].t_rd_first - f[0].t_rd_last < FINAL_TO_NEXT + nb ||
        f[1].t_rd_first - f[0].t_rd_last > hi + nb) begin
      error($sformatf(
            "%s: first read %0d cycles after the final read of %s (%0d bubbles%s), %s %0d to %0d",
            f[1].str(),
            f[1].t_rd_first - f[0].t_rd_last,
            f[0].str(),
            nb,
            f[0].discard ? ", discarded" : "",
            "specification",
            FINAL_TO_NEXT + nb,
            hi + nb
            ));
    end
  endtask

  task body();
    macs(100, 0);
    env.sched.rsp_pct = 100;
    for (int unsigned p = 0; p < NP; p++) begin
      one(p, $urandom_range(60, CELL_B));
      one(p, $urandom_range(2 * CELL_B + 1, 4 * CELL_B));
      one(p, rand_len());
    end
    lat_line("dequeue response to first read", n_first, first_lo, first_hi, RSP_TO_READ);
    if (WPC > 1) begin
      lat_line("read to the next read of the same cell, within the egress credits", n_word, word_lo,
               word_hi, WORD_TO_WORD);
    end
    lat_line("first read of a cell to the first read of the next cell (next-cell loop)", n_cell,
             cell_lo, cell_hi, CELL_LOOP);
    for (int unsigned p = 0; p < NP; p++) pair(p, 0);
    for (int unsigned p = 0; p < NM; p++) pair(p, 1);
    $display("LATENCY final read to the next frame's first read, less bubbles: min %0d max %0d %s",
             next_lo, next_hi,
             $sformatf("over %0d, specification %0d to %0d: %s", n_next, FINAL_TO_NEXT,
                       FINAL_TO_NEXT_MAX, verdict(
                       next_lo >= int'(FINAL_TO_NEXT) && next_hi <= int'(FINAL_TO_NEXT_MAX))));
    for (int unsigned p = 0; p < NM; p++) begin
      int unsigned ports[$];
      ports.push_back(p);
      env.tx_en[p] = 0;
      send_buf(rand_len(), ports, 0);
      env.drain();
      env.tx_en[p] = 1;
    end
    macs(70, 1);
    env.busy_pct = 20;
    env.sched.rsp_pct = 50;
    send_random(n_frames);
  endtask

  virtual function void check_goals();
    require(n_first == 3 * NP && n_cell > 0 && ((WPC == 1) || (n_word > 0)),
            "idle latencies on every port");
    require(n_next == NP + NM, "final read to the next frame's first read, sent and discarded");
    require(n_next_disc == NM, "final read of a discarded frame to the next frame's first read");
    require(env.sched.n_idle_load >= 3 * NP, "loads of descriptors that reach an idle context");
    require(env.sb.n_drop_evt >= NM, "a discarded frame on every MAC port");
    require(env.sb.n_cpu_rx > 0 && env.sb.n_mcast_rx > 0 && env.sb.n_bad_rx > 0,
            "trap stream, multicast copies and bad cell counts");
    require(env.ta.n_nhop > 0, "table access");
    require(env.n_pause_changes > 0, "pause crossing measured");
  endfunction
endclass : ita_ped_test_smoke
