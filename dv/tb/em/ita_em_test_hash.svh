// ita_em_test_hash: the two bucket hashes.
//
// Distribution (testbench hash, written from the specification chapter "Exact-match engine";
// the agreement phase below shows that the design computes the same buckets): for the key
// sets chosen by +sets (bit s selects set s: 0 random {VID, MAC} pairs, 1 sequential MACs
// from a random base under one VID, 2 one OUI with sequential NIC parts, 3 sequential OUIs
// with one NIC part, 4 sequential VIDs 0..4095 with one MAC, 5 sequential VIDs over 24 MACs),
// the bucket load of each hash against the uniform expectation e = N / buckets:
//   chi-square over the buckets <= dof + 6 * sqrt(2 * dof)   (dof = buckets - 1),
//   largest bucket               <= e + 6 * sqrt(e) + 1.
// Justification: a hash fit for the table spreads every key set that occurs in practice at
// least as evenly as a uniform random assignment of the keys to buckets would. For such an
// assignment the chi-square statistic has mean dof and standard deviation sqrt(2 * dof), and
// a bucket's load is binomial with mean e and standard deviation below sqrt(e); the bounds
// sit six standard deviations above the mean, which a random assignment exceeds with a
// probability below about 1e-4 for the chi-square of Lab-min's 7 degrees of freedom and far
// below for the Edge-switch's 2,047 (and for the largest bucket below 1e-6 per set). A pure
// XOR hash over a structured set that is a linear space of keys does better than random
// (every reachable bucket gets the same load, chi-square near 0) unless the hash restricted
// to the varying key bits loses rank: then half or fewer of the buckets take all the keys,
// and the chi-square is at least N, which the bound catches.
// The two hashes must not be one function: pairs of keys that collide in both tables, P01,
// against pairs colliding in each, P0 and P1, out of all pairs M: independent hashes give
// P01 = P0 * P1 / M (ratio 1), one function twice gives P01 = P0 (ratio = buckets). Neither
// generator polynomial of the specification has the factor x + 1, so the two folded hashes
// share no index parity; the count of keys whose two bucket parities both equal the key's
// parity is printed as a diagnostic. The bound is ratio <= 1.5 (P01 <= 1.5 * P0 * P1 / M +
// 10): for independent hashes P01 is close to a Poisson count around P0 * P1 / M, so the
// bound lies many standard deviations above it; two hashes sharing one index bit give ratio
// 2 and fail, one function used twice (ratio 8 or more) fails.
// Agreement with the design: keys of every selected set are written to the bucket of their
// hash in table 0 or table 1 (and one in ten to the bucket of the other table's hash, where a
// lookup must miss unless both hashes agree) and looked up every cycle; the model decides
// each result.
class ita_em_test_hash extends ita_em_test_base;
  int unsigned nkeys = 100000;
  int unsigned sets  = 6'h3f;  // bit s: key set s is used
  localparam int unsigned NSETS = 6;
  mac_t        base_mac;
  vid_t        base_vid;
  logic [23:0] oui;
  logic [23:0] nic;
  mac_t        macs     [24];

  function new(ita_em_env env);
    super.new("hash", env);
    void'($value$plusargs("keys=%d", nkeys));
    void'($value$plusargs("sets=%d", sets));
    base_mac = {16'($urandom), 32'($urandom)};
    base_vid = vid_t'($urandom);
    oui = 24'($urandom);
    nic = 24'($urandom);
    foreach (macs[i]) macs[i] = {16'($urandom), 32'($urandom)};
  endfunction

  function string set_name(int unsigned s);
    case (s)
      0: return "random MAC/VID";
      1: return "sequential MACs";
      2: return "one OUI, sequential NIC";
      3: return "sequential OUI, one NIC";
      4: return "sequential VIDs, one MAC";
      default: return "sequential VIDs, 24 MACs";
    endcase
  endfunction

  function int unsigned set_size(int unsigned s);
    case (s)
      4: return 4096;
      5: return 24 * 4096;
      default: return nkeys;
    endcase
  endfunction

  function em_key_t set_key(int unsigned s, int unsigned i);
    em_key_t k;
    case (s)
      0: k = env.rand_key();
      1: begin
        k.vid = base_vid;
        k.mac = base_mac + mac_t'(i);
      end
      2: begin
        k.vid = base_vid;
        k.mac = {oui, 24'(i)};
      end
      3: begin
        k.vid = base_vid;
        k.mac = {24'(i), nic};
      end
      4: begin
        k.vid = vid_t'(i);
        k.mac = base_mac;
      end
      default: begin
        k.vid = vid_t'(i % 4096);
        k.mac = macs[i/4096];
      end
    endcase
    return k;
  endfunction

  function real pairs(int unsigned c);
    return real'(c) * (real'(c) - 1.0) / 2.0;
  endfunction

  function void distribution(int unsigned s);
    int unsigned cnt0[];
    int unsigned cnt1[];
    int unsigned joint[];
    int unsigned b0;
    int unsigned b1;
    int unsigned nk;
    int unsigned npar;
    real e;
    real p0;
    real p1;
    real p01;
    real m;
    real p01_bound;
    em_key_t k;
    nk = set_size(s);
    cnt0 = new[nb];
    cnt1 = new[nb];
    joint = new[nb * nb];
    foreach (cnt0[i]) cnt0[i] = 0;
    foreach (cnt1[i]) cnt1[i] = 0;
    foreach (joint[i]) joint[i] = 0;
    npar = 0;
    for (int unsigned i = 0; i < nk; i++) begin
      k  = set_key(s, i);
      b0 = env.model.bucket(0, k);
      b1 = env.model.bucket(1, k);
      if (^(16'(b0)) == ^(16'(b1)) && ^(16'(b0)) == ^k) npar++;
      cnt0[b0]++;
      cnt1[b1]++;
      joint[b0*nb+b1]++;
    end
    e = real'(nk) / real'(nb);
    for (int t = 0; t < 2; t++) begin
      real chi;
      real chi_bound;
      real max_bound;
      int unsigned mx;
      int unsigned mn;
      chi = 0.0;
      mx  = 0;
      mn  = nk;
      for (int unsigned b = 0; b < nb; b++) begin
        int unsigned c;
        c = (t == 0) ? cnt0[b] : cnt1[b];
        chi += (real'(c) - e) * (real'(c) - e) / e;
        if (c > mx) mx = c;
        if (c < mn) mn = c;
      end
      chi_bound = real'(nb - 1) + 6.0 * $sqrt(2.0 * real'(nb - 1));
      max_bound = e + 6.0 * $sqrt(e) + 1.0;
      $display("hash: %-26s N %6d h%0d: chi-square %9.1f (bound %7.1f), bucket min/max %0d/%0d %s",
               set_name(s), nk, t, chi, chi_bound, mn, mx,
               $sformatf("(mean %0.1f, max bound %0.1f)", e, max_bound));
      require(chi <= chi_bound, $sformatf(
              "%s: h%0d chi-square %0.1f above %0.1f", set_name(s), t, chi, chi_bound));
      require(real'(mx) <= max_bound, $sformatf(
              "%s: h%0d largest bucket %0d above %0.1f", set_name(s), t, mx, max_bound));
    end
    p0  = 0.0;
    p1  = 0.0;
    p01 = 0.0;
    foreach (cnt0[i]) p0 += pairs(cnt0[i]);
    foreach (cnt1[i]) p1 += pairs(cnt1[i]);
    foreach (joint[i]) p01 += pairs(joint[i]);
    m = pairs(nk);
    p01_bound = 1.5 * p0 * p1 / m + 10.0;
    $display("hash: %-26s pairs colliding in h0 %0.0f, in h1 %0.0f, in both %0.0f %s", set_name(s),
             p0, p1, p01, $sformatf("(independent hashes: %0.1f, ratio %0.3f, bound %0.1f)",
                                    p0 * p1 / m, p01 * m / (p0 * p1 + 1.0), p01_bound));
    $display(
        "hash: %-26s keys whose h0 and h1 index parities both equal the key parity: %0d of %0d",
        set_name(s), npar, nk);
    require(p01 <= p01_bound, $sformatf(
            "%s: %0.0f pairs collide in both hashes, bound %0.1f", set_name(s), p01, p01_bound));
  endfunction

  task agreement(int unsigned s, int unsigned nk);
    em_key_t k;
    int unsigned t;
    int unsigned hb;
    env.focus.delete();
    env.focus_pct = 90;
    env.focus_near_pct = 10;
    for (int unsigned i = 0; i < nk; i++) begin
      k  = set_key(s, $urandom_range(0, set_size(s) - 1));
      t  = i % 2;
      hb = env.model.bucket(($urandom_range(0, 9) == 0) ? 1 - t : t, k);
      write_wait(t, 4 * hb + $urandom_range(0, 3), mk_entry(k));
      env.focus.push_back(k);
      if (env.focus.size() > 4) void'(env.focus.pop_front());
      env.ticks($urandom_range(0, 3));
    end
  endtask

  task body();
    int unsigned nsel;
    nsel = 0;
    for (int unsigned s = 0; s < NSETS; s++) begin
      if (sets[s]) begin
        distribution(s);
        nsel++;
      end
    end
    require(nsel > 0, "no key set selected (+sets)");
    env.lkp_enable = 1'b1;
    env.lkp_pct = 100;
    for (int unsigned s = 0; s < NSETS; s++) begin
      if (sets[s]) agreement(s, ((nb > 64) ? 9000 : 2400) / nsel);
    end
    env.focus.delete();
    env.focus_pct = 0;
    require(env.n_hit_where[0][0] > 1000 && env.n_hit_where[0][1] > 1000,
            "fewer than 1000 destination hits in table 0 or table 1");
    require(env.n_hit_where[1][0] > 1000 && env.n_hit_where[1][1] > 1000,
            "fewer than 1000 source hits in table 0 or table 1");
  endtask
endclass : ita_em_test_hash
