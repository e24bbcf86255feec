// ita_bmqm_test_random: random traffic in phases of changing knobs (core-bus gaps and
// sharing, descriptor delays, dequeue rates, same-cycle dequeues, dispatcher idle cycles and
// stalls, editor drop events, drop descriptors, long frames, hot queues) with table reads
// beside it. Descriptor delays per phase: all 0 (every descriptor before its frame's words),
// short (0-40 cycles), the default mix (20 % 0, 65 % 1-40, 15 % 41-300 cycles) or mostly
// long (60 % 41-600 cycles), the four kinds in turn. The bench never lets the buffer run out.
class ita_bmqm_test_random extends ita_bmqm_test_base;
  bit ta_busy = 0;
  int unsigned n_dly_kinds[4] = '{0, 0, 0, 0};  // phases per kind of descriptor delays
  int unsigned dly_start = 0;
  // The current phase: tag id of its first frame and its number of frames
  int unsigned ph_first = 0;
  int unsigned ph_n = 0;

  function new(ita_bmqm_env env, int unsigned n_frames);
    super.new("random", env, n_frames);
    err_pct = 5;
    lat_byp = 1;
    lat_d2e = 1;
  endfunction

  // Knobs of phase ph; the descriptor delays take the four kinds in turn from a random start.
  function void knobs(int unsigned ph);
    int unsigned pick[$];
    pick = '{0, 2, 10, 40};
    env.drv.gap_pct = pick[$urandom_range(0, 3)];
    env.drv.share_pct = $urandom_range(0, 100);
    pick = '{3, 20, 60, 100};
    env.sched.deq_pct = pick[$urandom_range(0, 3)];
    env.sched.same_pct = $urandom_range(0, 50);
    pick = '{0, 10, 50, 85};
    env.disp.idle_pct = pick[$urandom_range(0, 3)];
    env.ped.pct = $urandom_range(0, 20);
    drop_pct = $urandom_range(0, 30);
    long_pct = $urandom_range(0, 30);
    hot_pct = $urandom_range(0, 90);
    // Descriptor delays: percent at 0, percent long, longest short and long delay
    case ((ph + dly_start) % 4)
      0: begin
        dly_zero_pct = 100;
        dly_long_pct = 0;
      end
      1: begin
        dly_zero_pct = 20;
        dly_long_pct = 0;
      end
      2: begin
        dly_zero_pct = 20;
        dly_long_pct = 15;
        dly_long_max = 300;
      end
      default: begin
        dly_zero_pct = 5;
        dly_long_pct = 60;
        dly_long_max = 600;
      end
    endcase
    n_dly_kinds[(ph+dly_start)%4]++;
    $write("PHASE cycle %0d: gap %0d share %0d deq %0d same %0d idle %0d ", env.vif.cyc,
           env.drv.gap_pct, env.drv.share_pct, env.sched.deq_pct, env.sched.same_pct,
           env.disp.idle_pct);
    $display("ped %0d drop %0d long %0d hot %0d descriptor delay 0:%0d%% long:%0d%% (to %0d)",
             env.ped.pct, drop_pct, long_pct, hot_pct, dly_zero_pct, dly_long_pct, dly_long_max);
  endfunction

  task body();
    int unsigned left;
    int unsigned n;
    int unsigned ph;
    ta_run = 1;
    fork
      begin
        ta_busy = 1;
        ta_background();
        ta_busy = 0;
      end
    join_none
    left = n_frames;
    ph = 0;
    dly_start = $urandom_range(0, 3);
    while (left > 0) begin
      knobs(ph++);
      n = (left < 250) ? left : 250;
      ph_first = next_id;
      ph_n = n;
      if ($urandom_range(0, 4) == 0) begin
        // A dispatcher stall: the buffer fills to the bench's limit (the frames wait for the
        // stall to end when it is reached).
        env.disp.stall = 1;
        fork
          send_random(n / 2);
          begin
            env.wait_cycles($urandom_range(200, 2000));
            env.disp.stall = 0;
          end
        join
        send_random(n - n / 2);
      end else begin
        send_random(n);
      end
      left -= n;
    end
    wait_admitted(2_000_000);
    ta_run = 0;
    while (ta_busy) @(posedge env.vif.clk);
  endtask

  virtual function void check_goals();
    require(env.drv.n_shared > 0 && env.drv.n_flush > 0, "shared words and flush cycles");
    for (int l = 0; l < int'(env.nbytes / 8); l++) begin
      require(env.drv.n_lane[l] > 0, $sformatf("frames starting on lane %0d", l));
    end
    require(env.sched.same_case[0] > 0 && env.sched.same_case[1] > 0,
            "same-cycle enqueue and dequeue on an empty and a one-packet queue");
    require(env.sb.n_ped_pass > 0 && env.ped.n_held > 0, "editor drop events, passed and held");
    require(env.drv.n_stall > 0, "core-bus back-pressure");
    require(n_ta_queue_tr > 0 && n_ta_pd_tr > 0 && n_ta_cell_tr > 0 && n_ta_link_tr > 0,
            "table reads while frames are in flight");
    require(n_dly_kinds[0] > 0 && n_dly_kinds[1] > 0 && n_dly_kinds[2] > 0 && n_dly_kinds[3] > 0,
            "phases with each kind of descriptor delays (0, short, mixed, mostly long)");
    require(env.sb.d2e_n > 0, "descriptor-to-enqueue measurement");
  endfunction
endclass : ita_bmqm_test_random
