// ita_test_inject_runt: inject frames that end inside their 16-byte inject header (ingress
// chapter, "CPU inject header": a frame that ends on the header's first beat has an invalid
// header, DROP_INJECT_HEADER; one that ends on the header's second beat has no payload and is
// a runt, DROP_RUNT; frame checks: the bytes of a dropped inject frame exclude the header;
// architecture: every discarded frame carries one reason and is counted once; register
// chapter: every ingress drop sets IRQ_STATUS.ING_DROP).
//
// After the init sweep, with IRQ_STATUS cleared:
// * phase A: eight frames of 9 to 16 bytes on the inject stream (each length once, in random
//   order): beat 1 a valid header (pipeline mode with port 0, or directed mode with a random
//   port up to the CPU port and a queue below the configuration's queues), beat 2 the last,
//   with 1 to 8 bytes of tkeep: TBL_OBS_DROP_CNT[DROP_RUNT] 8 packets and 0 bytes;
// * phase B, the controls: eight frames of 1 to 8 bytes (the header's first beat only),
//   DROP_INJECT_HEADER with 0 bytes, and eight frames with a valid header and a payload of 1
//   to 59 bytes, DROP_RUNT with the payload's bytes.
// After each phase (the inject stream idle, then 500 core cycles): every counter table
// (ports, queues, drop reasons, replicator and exact-match tables) equal to the model's
// counts (strict: no other counter moves), IRQ_STATUS equal to the model's (ING_DROP set,
// nothing else), then IRQ_STATUS cleared again.
class ita_test_inject_runt extends ita_test_base;
  ita_mdl_irq irq;
  ita_mdl_expect sent[$];

  function new(ita_cfg_pkg::cfg_t cfg);
    super.new("inject_runt", cfg);
    irq = new();
  endfunction

  // An inject frame with a valid header, pay bytes of payload, cut to cut bytes of stream
  // (0: not cut).
  local function ita_frame inj_frame(int unsigned pay, int unsigned cut);
    ita_frame f;
    f = new();
    f.id = env.new_id();
    f.src_port = env.cfg.cpu_port;
    repeat (pay) f.data.push_back(8'($urandom));
    f.set_tag(f.id);
    if ($urandom_range(1)) begin
      f.inj_mode  = ita_pkg::INJ_PIPELINE;
      f.inj_port  = 0;
      f.inj_queue = 0;
    end else begin
      f.inj_mode  = ita_pkg::INJ_DIRECTED;
      f.inj_port  = $urandom_range(env.cfg.cpu_port);
      f.inj_queue = $urandom_range(env.cfg.nqueues - 1);
    end
    f.trace      = 1'b0;
    f.inj_cut    = cut;
    f.stack_name = $sformatf("inject %0d bytes", f.inj_stream_len());
    return f;
  endfunction

  local function void send(ita_frame f);
    sent.push_back(env.send(f));
  endfunction

  local task clear_irq();
    env.regs.write_reg(ita_regs_pkg::REG_IRQ_STATUS, '1);
    irq.write_status('1);
  endtask

  // The checks after a phase (see the header).
  local task end_phase(string ph, int unsigned first);
    bit [31:0] st;
    while (!env.drivers_idle()) @(posedge env.crif.core_clk);
    repeat (500) @(posedge env.crif.core_clk);
    env.sb.finish();
    check_counters(1'b1);
    for (int unsigned r = 0; r < ita_pkg::NUM_DROP_REASONS; r++) begin
      if (dut_cnt.drop[r].pkts != 0 || env.mdl.cnt.drop[r].pkts != 0)
        $display(
            "%s: %s: %s switch %0d/%0d, model %0d/%0d",
            name,
            ph,
            ita_pkg::drop_reason_e'(r),
            dut_cnt.drop[r].pkts,
            dut_cnt.drop[r].bytes,
            env.mdl.cnt.drop[r].pkts,
            env.mdl.cnt.drop[r].bytes
        );
    end
    for (int unsigned i = first; i < sent.size(); i++)
      irq.events(ita_mdl_irq::frame_events(sent[i], env.cfg.cpu_port));
    env.regs.read_reg(ita_regs_pkg::REG_IRQ_STATUS, st);
    $display("%s: %s: IRQ_STATUS %08x, model %08x", name, ph, st, irq.status);
    if (st != irq.status) fail($sformatf("%s: IRQ_STATUS %08x, model %08x", ph, st, irq.status));
    clear_irq();
  endtask

  virtual task body();
    int unsigned cuts  [$];
    int unsigned first;
    env.read_mc   = 1'b1;
    env.mdl.lossy = 1'b0;
    reset_all(40, 20);
    init();
    irq.reset();
    irq.events(32'h1 << ita_mdl_irq::EV_INIT_DONE);
    clear_irq();
    // Phase A: the header's second beat is the last
    for (int unsigned n = 9; n <= 16; n++) cuts.push_back(n);
    cuts.shuffle();
    foreach (cuts[i]) send(inj_frame(0, cuts[i]));
    end_phase("phase A", 0);
    if (env.mdl.cnt.drop[ita_pkg::DROP_RUNT].pkts != 8 ||
        env.mdl.cnt.drop[ita_pkg::DROP_RUNT].bytes != 0)
      fail("phase A: the model does not count the eight frames as runts of 0 bytes");
    // Phase B: the header's first beat is the last; short payloads
    first = sent.size();
    cuts.delete();
    for (int unsigned n = 1; n <= 8; n++) cuts.push_back(n);
    cuts.shuffle();
    foreach (cuts[i]) begin
      send(inj_frame(0, cuts[i]));
      send(inj_frame($urandom_range(59, 1), 0));
    end
    end_phase("phase B", first);
  endtask
endclass : ita_test_inject_runt
