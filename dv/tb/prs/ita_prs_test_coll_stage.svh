// ita_prs_test_coll_stage: a same-type collision constructed at each stage, under output
// back-pressure. For each stage, pairs of frames are built (a tail frame that ends right after
// its headers, at least 60 bytes, and a head frame, both with that stage's header) and placed
// so that the tail's last word also carries the head's start: start lanes are searched with
// the bench's own view of the layout (ita_prs_cov::coll_mask: both frames have bytes that
// the stage reads in that word, and no earlier stage has such bytes of both, else the word
// would be split there) and pinned in the driver. The pairs of all stages are mixed
// in random order, with 50% output ready in bursts, result holds and late credits.
// Edge-switch (header parser chapter, "Same-type collision": possible at Ethernet, the outer
// tag, both MPLS entries, IPv4/IPv6, the first extension header and TCP/UDP): at least
// min_coll collisions with output back-pressure per such stage, counted from the placement,
// and the stage's collision output (probe) high in at least as many cycles as collisions
// were counted there. At the inner tag and the second extension header, and at every stage on
// Lab-min, the chapter excludes a collision: a placement found there, a collision counted or
// a collision output raised fails the run. Words and results are checked as in every run.
class ita_prs_test_coll_stage extends ita_prs_test_base;
  localparam int unsigned NST = ita_prs_cov::NSTAGES;
  int unsigned min_coll = 20;  // collisions with back-pressure required per possible stage
  int unsigned max_tries = 400;  // frame pairs drawn per pair placed (possible stages)
  int unsigned few_tries = 20;  // ... where the chapter excludes a collision
  int unsigned n_placed[NST];  // pairs placed to collide, per stage
  int unsigned n_unplaced[NST];  // pairs for which no colliding placement was found
  ita_frame pair_a[$];  // pairs placed to collide, for the check after the run
  ita_frame pair_b[$];
  int unsigned pair_s[$];

  function new(ita_prs_env env, int unsigned n_frames, int unsigned nports);
    super.new("coll_stage", env, n_frames, nports);
    foreach (n_placed[s]) begin
      n_placed[s]   = 0;
      n_unplaced[s] = 0;
    end
  endfunction

  // Stages at which the chapter says a collision can happen (Edge-switch); none on Lab-min.
  function bit possible(int unsigned s);
    if (!env.is_edge) return 0;
    return !(s == 2 || s == 7);
  endfunction

  // A stack that holds the header of stage s (fields random, shape forced), built without
  // the solver. tail: the smallest size, ending right after its headers (at least 60 bytes).
  function ita_frame stack_for(int unsigned s, bit tail);
    ita_hdr_stack h;
    int unsigned  len;
    h = new();
    h.tag = next_id;
    h.max_len = 300;
    h.fill_urandom();
    h.herr = ita_hdr_stack::HERR_NONE;
    h.inner_s_tag = 1'b0;
    h.frag_later = 1'b0;
    h.tcp_doff = 5;
    h.ext_units0 = $urandom_range(0, 2);
    h.ext_units1 = $urandom_range(0, 2);
    if (h.n_vlan > 2) h.n_vlan = 2;
    if (h.n_mpls > 2) h.n_mpls = 2;
    if (h.n_ext > 2) h.n_ext = 2;
    case (s)
      1: if (h.n_vlan == 0) h.n_vlan = 1;
      2: h.n_vlan = 2;
      3: if (h.n_mpls == 0) h.n_mpls = 1;
      4: h.n_mpls = 2;
      default: ;
    endcase
    if (s >= 5 && h.l3 == ita_hdr_stack::L3_NONE) h.l3 = ita_hdr_stack::L3_IPV4;
    if (s == 6 || s == 7) h.l3 = ita_hdr_stack::L3_IPV6;
    if (h.l3 == ita_hdr_stack::L3_IPV4) begin
      h.n_ext = 0;
      h.ipv4_opt_words = $urandom_range(0, 2);
    end else begin
      h.ipv4_opt_words = 0;
    end
    if (h.l3 == ita_hdr_stack::L3_NONE) h.l4 = ita_hdr_stack::L4_NONE;
    if (s == 6 && h.n_ext == 0) h.n_ext = 1;
    if (s == 7) h.n_ext = 2;
    if (s == 8 && h.l4 == ita_hdr_stack::L4_NONE) begin
      h.l4 = ($urandom_range(0, 1) == 1) ? ita_hdr_stack::L4_TCP : ita_hdr_stack::L4_UDP;
    end
    // an extension-header protocol number after IPv4 would end the chain
    if (h.l4 == ita_hdr_stack::L4_NONE) h.other_proto = 8'd59;
    len = tail ? h.min_size() : $urandom_range(h.min_size(), 300);
    h.build(len);
    if (tail && h.bytes.size() > 60) h.trim((h.hdr_len > 60) ? h.hdr_len : 60);
    return make_frame(h.bytes, h.name());
  endfunction

  // Start lanes (sa for a, sb for b) that make a and b collide at stage s, chosen at random
  // among all that do; 0 when there is none.
  function bit place(ita_frame a, ita_frame b, int unsigned s, output int unsigned sa,
                     output int unsigned sb);
    int unsigned ca[$];
    int unsigned cb[$];
    for (int unsigned la = 0; la < env.lanes; la++) begin
      longint a0;
      longint w;
      int unsigned lend;
      a0 = 8 * la;
      w = (a0 + a.len() - 1) / env.nbytes;
      lend = ((a0 + a.len() - 1) % env.nbytes) / 8;
      for (int unsigned lb = lend + 1; lb < env.lanes; lb++) begin
        bit [NST-1:0] m;
        m = ita_prs_cov::coll_mask(a, a0, b, w * env.nbytes + 8 * lb, env.nbytes);
        if (ita_prs_cov::first_coll(m) == s) begin
          ca.push_back(la);
          cb.push_back(lb);
        end
      end
    end
    if (ca.size() == 0) return 0;
    begin
      int unsigned k;
      k  = $urandom_range(0, ca.size() - 1);
      sa = ca[k];
      sb = cb[k];
    end
    return 1;
  endfunction

  virtual task body();
    ita_frame q [$];
    ita_frame pa[$];
    ita_frame pb[$];
    for (int unsigned s = 0; s < NST; s++) begin
      for (int unsigned i = 0; i < n_frames; i++) begin
        ita_frame a;
        ita_frame b;
        int unsigned sa;
        int unsigned sb;
        bit ok;
        ok = 0;
        // a clock edge between pairs lets the simulator free the frames drawn in vain
        @(posedge env.vin.clk);
        for (int unsigned t = 0; t < (possible(s) ? max_tries : few_tries) && !ok; t++) begin
          a  = stack_for(s, 1);
          b  = stack_for(s, 0);
          ok = place(a, b, s, sa, sb);
        end
        if (!ok) begin
          n_unplaced[s]++;
          // no colliding placement: the pair is sent packed (a from a random lane)
          env.drv.pin_lane[a.id] = $urandom_range(0, env.lanes - 1);
        end else begin
          n_placed[s]++;
          env.drv.pin_lane[a.id] = sa;
          env.drv.pin_lane[b.id] = sb;
          pair_a.push_back(a);
          pair_b.push_back(b);
          pair_s.push_back(s);
        end
        pa.push_back(a);
        pb.push_back(b);
      end
    end
    // the pairs of all stages in random order
    while (pa.size() > 0) begin
      int unsigned k;
      k = $urandom_range(0, pa.size() - 1);
      q.push_back(pa[k]);
      q.push_back(pb[k]);
      pa.delete(k);
      pb.delete(k);
    end
    for (int unsigned s = 0; s < NST; s++) begin
      $display("coll_stage: stage %0d: %0d pairs placed to collide, %0d without such a placement",
               s, n_placed[s], n_unplaced[s]);
    end
    env.drv.place = ita_core_bus_drv::PLACE_PACKED;
    env.drv.idle_pct = 0;
    env.rdy_pct = 50;
    env.stall_max = 8;
    env.credit_dmin = 1;
    env.credit_dmax = 4;
    env.hold_pct = 3;
    env.hold_max = 2;
    env.drv.run(q);
  endtask

  // After the run (coverage sampled): the collisions planned, counted and flagged.
  virtual function void post_check();
    int unsigned missed = 0;
    // every pair placed to collide was placed by the driver as planned
    foreach (pair_a[i]) begin
      bit [NST-1:0] m;
      m = ita_prs_cov::coll_mask(pair_a[i], pair_a[i].abs_start, pair_b[i], pair_b[i].abs_start,
                                 env.nbytes);
      if (ita_prs_cov::first_coll(m) != pair_s[i]) missed++;
    end
    require(missed == 0, $sformatf("%0d pairs not placed as planned", missed));
    for (int unsigned s = 0; s < NST; s++) begin
      $display(
          "coll_stage: stage %0d: %0d collisions counted, %0d with back-pressure, %0d cycles %s",
          s, env.cov.n_coll_stage[s], env.cov.n_coll_bp_stage[s], env.coll_cyc[s],
          "with the stage's collision output high");
      if (possible(s)) begin
        require(env.cov.n_coll_bp_stage[s] >= min_coll, $sformatf(
                "stage %0d: %0d collisions with back-pressure, at least %0d required",
                s,
                env.cov.n_coll_bp_stage[s],
                min_coll
                ));
        require(env.coll_cyc[s] >= env.cov.n_coll_stage[s], $sformatf(
                "stage %0d: collision output high in %0d cycles for %0d collisions",
                s,
                env.coll_cyc[s],
                env.cov.n_coll_stage[s]
                ));
      end else begin
        require(n_placed[s] == 0, $sformatf(
                "stage %0d: a colliding placement exists where the chapter excludes one", s));
        require(env.cov.n_coll_stage[s] == 0, $sformatf(
                "stage %0d: %0d collisions counted where the chapter excludes one",
                s,
                env.cov.n_coll_stage[s]
                ));
        require(env.coll_cyc[s] == 0, $sformatf(
                "stage %0d: collision output high in %0d cycles where none can happen",
                s,
                env.coll_cyc[s]
                ));
      end
    end
  endfunction
endclass : ita_prs_test_coll_stage
