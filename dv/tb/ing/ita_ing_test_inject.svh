// ita_ing_test_inject: CPU inject frames in pipeline and directed mode (trace flag and id),
// frames with an invalid inject header (mode 0 or 3, a pipeline port that is not a MAC port, a
// directed port above the CPU port, a queue at or above the queues per port, a frame that
// ends on the header's first beat), payloads below 60 bytes (runts) and above the largest
// frame (truncated and marked), with tvalid gaps, mixed with MAC traffic on two ports and
// random core-bus back-pressure. Injected frames come out from the CPU port with the header
// removed and its fields in the metadata; each invalid header is one DROP_INJECT_HEADER
// event and each runt one DROP_RUNT event, their bytes without the 16-byte header.
class ita_ing_test_inject extends ita_ing_test_base;
  function new(ita_ing_env env, int unsigned n_frames);
    super.new("inject", env, n_frames);
  endfunction

  task send_injects(int unsigned n);
    for (int unsigned i = 0; i < n; i++) begin
      ita_frame     f;
      ita_frame     e;
      byte unsigned h     [16];
      int unsigned  r;
      int unsigned  mode;
      int unsigned  port;
      int unsigned  queue;
      bit           trace;
      int unsigned  tid;
      bit           bad;
      int unsigned  len;
      r   = $urandom_range(0, 99);
      len = rand_len(1518);
      if (r >= 80 && r < 85) len = $urandom_range(1, 59);
      if (r >= 85 && r < 88) len = env.max_frame + $urandom_range(1, 300);
      f = raw_frame(len, "inj");
      trace = 1'($urandom);
      tid = $urandom_range(0, 65535);
      queue = 0;
      bad = 0;
      if (r < 40 || (r >= 80 && r < 88)) begin
        mode = INJ_PIPELINE;
        port = $urandom_range(0, env.nports - 1);
      end else if (r < 80) begin
        mode  = INJ_DIRECTED;
        port  = $urandom_range(0, env.nports);
        queue = $urandom_range(0, env.nqueues - 1);
      end else begin
        bad = 1;
        case (r % 5)
          0: begin
            mode = (r < 94) ? 0 : 3;
            port = 0;
          end
          1: begin
            mode = INJ_PIPELINE;
            port = env.nports + $urandom_range(0, 15 - env.nports);
          end
          2: begin
            mode = INJ_DIRECTED;
            port = env.nports + 1 + $urandom_range(0, 14 - env.nports);
          end
          3: begin
            mode  = INJ_DIRECTED;
            port  = 0;
            queue = env.nqueues + $urandom_range(0, 255 - env.nqueues);
          end
          default: begin
            // the frame ends on the header's first beat
            mode = INJ_PIPELINE;
            port = 0;
            f.data.delete();
          end
        endcase
      end
      ita_inj_drv::header(h, mode, trace, port, queue, tid);
      if (bad) begin
        env.sb.expect_drop(DROP_INJECT_HEADER, f.len());
      end else if (f.len() < MIN_FRAME) begin
        env.sb.expect_drop(DROP_RUNT, f.len());
      end else begin
        e = new();
        e.stack_name = f.stack_name;
        for (int unsigned k = 0; k < f.len() && k < env.max_frame; k++) e.data.push_back(f.data[k]);
        e.err_trunc = (f.len() > env.max_frame);
        e.meta = '0;
        e.meta.src_port = port_t'(env.nports);
        e.meta.len = len_t'(e.len());
        e.meta.inj_mode = inject_mode_e'(mode);
        e.meta.inj_port = port_t'(port);
        e.meta.inj_queue = queue_t'((mode == INJ_DIRECTED) ? queue : 0);
        e.meta.trace = trace;
        e.meta.trace_id = trace_id_t'(tid);
        env.sb.expect_frame(env.nports, e, 0, f);
      end
      env.inj.send(h, f, (mode == INJ_PIPELINE && port == 0 && bad && f.len() == 0));
    end
  endtask

  virtual task body();
    ita_frame q[MAX_PORTS][$];
    for (int unsigned p = 0; p < 2; p++) begin
      env.mac[p].gap_max = 4;
      for (int unsigned i = 0; i < n_frames; i++) begin
        ita_frame f;
        f = raw_frame(rand_len(1518), $sformatf("p%0d", p));
        q[p].push_back(f);
        expect_mac(p, f);
      end
    end
    env.inj.valid_pct = 70;
    env.rdy_pct = 90;
    env.stall_max = 4;
    fork
      send_all(q);
      send_injects(n_frames);
    join
  endtask
endclass : ita_ing_test_inject
