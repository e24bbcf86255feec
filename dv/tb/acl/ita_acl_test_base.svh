// ita_acl_test_base: base of the ACL tests: start-up (reset, lookups and a waiting access
// during the init sweep, the sweep's length), stimulus (flows, rules with overlapping masks,
// actions), traffic (one lookup per cycle), read-back of the table and the common end of a run.
virtual class ita_acl_test_base;
  ita_acl_env    env;
  string         name;
  int            rounds;
  int            lookups;
  int            commits;
  parse_result_t flows                                                [$];
  port_t         flow_port                                            [$];
  vid_t          flow_vid                                             [$];
  int            v6_pct;  // percentage of IPv6 flows and pair entries

  function new(string name, ita_acl_env env);
    this.name = name;
    this.env  = env;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 10;
    if (!$value$plusargs("lookups=%d", lookups)) lookups = 1000;
    if (!$value$plusargs("commits=%d", commits)) commits = 500;
    v6_pct = 30;
  endfunction

  pure virtual task body();

  task run();
    env.start();
    start_up();
    body();
    finish();
  endtask

  // Reset, then lookups every cycle through the init sweep (they miss with the reset default
  // action) and a status read that arrives during the sweep and waits for its end.
  task start_up();
    longint rel;
    longint rise;
    env.do_reset(6);
    rel  = env.cyc;
    rise = -1;
    fork
      begin
        bit           err;
        logic [127:0] rd;
        env.wait_cycles(2);
        env.access(1'b0, SPEC_TBL_CFG, 1, '0, 0, err, rd);
        if (err || rd[0] != 1'b1) env.error("status read during the init sweep");
      end
      begin
        while (rise < 0) begin
          if (env.vif.init_done) rise = env.cyc;
          if (env.cyc - rel > 4 * SPEC_NSLOTS + 64) begin
            env.error("o_init_done does not rise");
            rise = env.cyc;
          end
          random_lookup();
          env.wait_cycle();
        end
        env.idle();
      end
    join
    // The chapter: o_init_done rises after NSLOTS cycles.
    if (rise - rel < SPEC_NSLOTS || rise - rel > SPEC_NSLOTS + 3) begin
      env.error($sformatf("o_init_done after %0d cycles, expected %0d", rise - rel, SPEC_NSLOTS));
    end
    $display("ita_tb_acl: o_init_done seen %0d cycles after reset release", rise - rel);
    env.drain();
    env.read_cfg();
  endtask

  task finish();
    env.idle();
    env.drain();
    read_all();
    env.read_cfg();
    env.report();
  endtask

  task read_all();
    for (int unsigned s = 0; s < SPEC_NSLOTS; s++) env.read_slot(s);
  endtask

  // ---------------------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------------------
  static function parse_result_t rand_result(int kind);
    logic          [$bits(parse_result_t)-1:0] raw;
    parse_result_t                             r;
    raw = '0;
    repeat (($bits(raw) + 31) / 32) raw = {raw[$bits(raw)-33:0], 32'($urandom)};
    r = parse_result_t'(raw);
    r.present = '0;
    r.present[HDR_ETH] = 1'b1;
    r.present[HDR_VLAN0] = $urandom_range(0, 1);
    r.present[HDR_VLAN1] = r.present[HDR_VLAN0] && ($urandom_range(0, 2) == 0);
    r.present[HDR_MPLS0] = (kind == 0) && ($urandom_range(0, 3) == 0);
    r.fragmented = (kind != 0) && ($urandom_range(0, 7) == 0);
    if (kind == 1) begin
      r.present[HDR_IPV4] = 1'b1;
      r.ip_src[127:32] = '0;
      r.ip_dst[127:32] = '0;
    end
    if (kind == 2) r.present[HDR_IPV6] = 1'b1;
    if (kind != 0) begin
      case ($urandom_range(
          0, 2
      ))
        0: r.present[HDR_TCP] = 1'b1;
        1: r.present[HDR_UDP] = 1'b1;
        default: ;
      endcase
    end
    r.meta.len = len_t'($urandom_range(60, 9216));
    return r;
  endfunction

  function int rand_kind();
    if ($urandom_range(0, 99) < v6_pct) return 2;
    return $urandom_range(0, 1);
  endfunction

  task make_flows(int n);
    flows.delete();
    flow_port.delete();
    flow_vid.delete();
    for (int i = 0; i < n; i++) begin
      flows.push_back(rand_result(rand_kind()));
      flow_port.push_back(port_t'($urandom_range(0, SPEC_CPU_PORT)));
      flow_vid.push_back(vid_t'($urandom_range(0, 15)));
    end
  endtask

  // Fields of the key (msb, lsb), table "Key K".
  static function void field(int f, output int hi, output int lo);
    int his[13] = '{255, 251, 239, 223, 175, 127, 95, 63, 55, 47, 31, 15, 7};
    int los[13] = '{252, 240, 224, 176, 128, 96, 64, 56, 48, 32, 16, 8, 0};
    hi = his[f];
    lo = los[f];
  endfunction

  static function key_t rand_key();
    key_t k;
    for (int i = 0; i < 8; i++) k[i*32+:32] = $urandom;
    return k;
  endfunction

  // A sparse mask: each field compared whole, in random bits, or not at all.
  static function key_t rand_mask(int pct_field);
    key_t m;
    int   hi;
    int   lo;
    m = '0;
    for (int f = 0; f < 13; f++) begin
      field(f, hi, lo);
      if ($urandom_range(0, 99) < pct_field) begin
        for (int b = lo; b <= hi; b++) m[b] = 1'b1;
      end else if ($urandom_range(0, 9) == 0) begin
        for (int b = lo; b <= hi; b++) m[b] = ($urandom_range(0, 1) == 1);
      end
    end
    return m;
  endfunction

  // Upper-half mask: the upper 96 bits of both addresses in 32-bit words, bits 63:0 random
  // (not compared, whatever the mask).
  static function key_t rand_umask(int pct_word);
    key_t m;
    m = rand_key();
    for (int w = 2; w < 8; w++) begin
      if ($urandom_range(0, 99) < pct_word) m[w*32+:32] = '1;
      else if ($urandom_range(0, 9) == 0) m[w*32+:32] = $urandom;
      else m[w*32+:32] = '0;
    end
    return m;
  endfunction

  // Value: the flow's key where compared, random elsewhere; sometimes one compared bit flipped.
  static function key_t rule_value(key_t k, key_t m);
    key_t v;
    int   b;
    v = (k & m) | (rand_key() & ~m);
    if (m != '0 && $urandom_range(0, 6) == 0) begin
      do b = $urandom_range(0, 255); while (!m[b]);
      v[b] = ~v[b];
    end
    return v;
  endfunction

  // A random action; valid = 0 gives one that a write must refuse.
  static function act_t rand_action(bit valid);
    act_t a;
    a = $urandom;
    if (valid) begin
      if (a[1:0] == 2'd3) begin
        a[3:2]  = 2'($urandom_range(0, 2));
        a[7:4]  = 4'($urandom_range(0, SPEC_CPU_PORT));
        a[10:8] = 3'($urandom_range(0, SPEC_NQ - 1));
      end
    end else begin
      a[1:0] = 2'd3;
      case ($urandom_range(
          0, 2
      ))
        0: a[3:2] = 2'd3;
        1: begin
          a[3:2] = 2'($urandom_range(0, 1));
          a[7:4] = 4'($urandom_range(SPEC_CPU_PORT + 1, 15));
        end
        default: begin
          if (SPEC_NQ < 8) begin
            a[3:2]  = 2'd1;
            a[10:8] = 3'($urandom_range(SPEC_NQ, 7));
          end else begin
            a[3:2] = 2'd3;
          end
        end
      endcase
    end
    return a;
  endfunction

  static function logic [127:0] ctl(bit valid, bit ipv6, act_t a);
    logic [127:0] c;
    c = 128'($urandom) << 40;  // ignored on a write
    c[7:3] = 5'($urandom);
    c[2] = $urandom_range(0, 1);  // upper: ignored on a write
    c[1] = ipv6;
    c[0] = valid;
    c[39:8] = a;
    return c;
  endfunction

  // A one-slot entry from flow f at slot s (or an IPv6 pair when pair = 1 and s is even).
  task write_entry(int unsigned s, bit pair, int pct_field, bit valid = 1'b1);
    int   f;
    key_t k;
    key_t ku;
    key_t m;
    act_t a;
    f = $urandom_range(0, flows.size() - 1);
    k = ita_acl_model::form_key(flows[f], flow_port[f], flow_vid[f]);
    m = rand_mask(pct_field);
    env.stage_a(rule_value(k, m), m);
    if (pair) begin
      ku = ita_acl_model::form_ukey(flows[f]);
      m  = rand_umask(50);
      env.stage_b(rule_value(ku, m), m);
    end
    a = rand_action($urandom_range(0, 15) != 0);
    env.commit(s, ctl(valid, pair, a));
  endtask

  // A lookup of a flow, perturbed at times, or of a random frame.
  function void random_lookup();
    parse_result_t r;
    port_t         p;
    vid_t          v;
    int            f;
    int            b;
    if (flows.size() == 0 || $urandom_range(0, 9) == 0) begin
      r = rand_result(rand_kind());
      p = port_t'($urandom_range(0, SPEC_CPU_PORT));
      v = vid_t'($urandom_range(0, 15));
    end else begin
      f = $urandom_range(0, flows.size() - 1);
      r = flows[f];
      p = flow_port[f];
      v = flow_vid[f];
      r.meta.len = len_t'($urandom_range(60, 9216));
      if ($urandom_range(0, 3) == 0) begin
        b = $urandom_range(0, 127);
        case ($urandom_range(
            0, 7
        ))
          0: r.mac_da[b%48] = ~r.mac_da[b%48];
          1: r.ip_src[b] = ~r.ip_src[b];
          2: r.ip_dst[b] = ~r.ip_dst[b];
          3: r.l4_dport[b%16] = ~r.l4_dport[b%16];
          4: r.tcp_flags[b%8] = ~r.tcp_flags[b%8];
          5: v = vid_t'($urandom_range(0, 15));
          6: p = port_t'($urandom_range(0, SPEC_CPU_PORT));
          default: r.dscp = 6'($urandom);
        endcase
        if (r.present[HDR_IPV4]) begin
          r.ip_src[127:32] = '0;
          r.ip_dst[127:32] = '0;
        end
      end
    end
    env.lookup(r, p, v);
  endfunction

  // n cycles of traffic, a lookup in every cycle.
  task traffic(int n);
    repeat (n) begin
      env.wait_cycle();
      random_lookup();
    end
    env.wait_cycle();
    env.idle();
  endtask
endclass : ita_acl_test_base
