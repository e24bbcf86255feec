// ita_prs_cov: functional coverage of the parser tests (test plan of the front end): header
// stack crossed with the start lane, shared words, and same-type header collisions by stage
// crossed with output back-pressure. The covergroups are collected by Verilator
// (--coverage-user) into the run's coverage data file; the counters beside them are printed
// at the end of a run, and some tests require them.
//
// A collision is counted from the placement, as the specification defines it: two frames in
// one word (the tail of one, the head of the next) both have bytes that one stage reads
// (Ethernet 0..13, a tag 0..3, a label entry 0..4, IPv4 its whole header, IPv6 0..39, an
// extension header 0..3, TCP 0..13, UDP 0..3) in that word; a word has at most one collision,
// at the first such stage (the stages after it see the word once per frame).
class ita_prs_cov;
  localparam int unsigned NSTAGES = 9;  // Ethernet, tag, tag, label, label, L3, ext, ext, L4

  int unsigned nbytes;
  int unsigned vlans;
  int unsigned labels;
  int unsigned l3;  // 0 none, 1 IPv4, 2 IPv6
  int unsigned exts;
  int unsigned l4;  // 0 none, 1 TCP, 2 UDP
  int unsigned lane;
  bit shared;
  int unsigned coll_stage;
  bit coll_bp;  // output back-pressure around the collision
  int unsigned n_frames = 0;
  int unsigned n_shared = 0;
  int unsigned n_coll = 0;
  int unsigned n_coll_bp = 0;
  int unsigned n_coll_stage[NSTAGES];
  int unsigned n_coll_bp_stage[NSTAGES];  // ... with output back-pressure
  int unsigned n_stack_lane[3][3][3][3][3][MAX_LANES];

  covergroup cg_stack;
    cp_vlans: coverpoint vlans {bins b[] = {[0 : 2]};}
    cp_labels: coverpoint labels {bins b[] = {[0 : 2]};}
    cp_l3: coverpoint l3 {bins b[] = {[0 : 2]};}
    cp_exts: coverpoint exts {bins b[] = {[0 : 2]};}
    cp_l4: coverpoint l4 {bins b[] = {[0 : 2]};}
    cp_lane: coverpoint lane {bins b[] = {[0 : MAX_LANES - 1]};}
    cp_shared: coverpoint shared;
    x_l2_lane: cross cp_vlans, cp_labels, cp_lane;
    x_l3_lane: cross cp_l3, cp_exts, cp_l4, cp_lane;
  endgroup

  covergroup cg_coll;
    cp_stage: coverpoint coll_stage {bins b[] = {[0 : NSTAGES - 1]};}
    cp_bp: coverpoint coll_bp;
    x_stage_bp: cross cp_stage, cp_bp;
  endgroup

  function new(int unsigned nbytes);
    this.nbytes = nbytes;
    cg_stack = new();
    cg_coll = new();
    foreach (n_coll_stage[i]) begin
      n_coll_stage[i] = 0;
      n_coll_bp_stage[i] = 0;
    end
  endfunction

  // Stage of a presence bit, and the bytes of a header (of len bytes) that the stage reads.
  static function int unsigned stage_of(int unsigned b);
    case (b)
      HDR_ETH: return 0;
      HDR_VLAN0: return 1;
      HDR_VLAN1: return 2;
      HDR_MPLS0: return 3;
      HDR_MPLS1: return 4;
      HDR_IPV4, HDR_IPV6: return 5;
      HDR_EXT0: return 6;
      HDR_EXT1: return 7;
      default: return 8;
    endcase
  endfunction

  static function int unsigned read_len(int unsigned b, int unsigned len);
    case (b)
      HDR_ETH: return 14;
      HDR_VLAN0, HDR_VLAN1: return 4;
      HDR_MPLS0, HDR_MPLS1: return 5;
      HDR_IPV4: return len;
      HDR_IPV6: return 40;
      HDR_TCP: return 14;
      default: return 4;
    endcase
  endfunction

  function void sample_frame(ita_frame f, bit is_shared);
    hdr_vec_t p;
    p = f.exp.r.present;
    vlans = int'(p[HDR_VLAN0]) + int'(p[HDR_VLAN1]);
    labels = int'(p[HDR_MPLS0]) + int'(p[HDR_MPLS1]);
    l3 = p[HDR_IPV4] ? 1 : p[HDR_IPV6] ? 2 : 0;
    exts = int'(p[HDR_EXT0]) + int'(p[HDR_EXT1]);
    l4 = p[HDR_TCP] ? 1 : p[HDR_UDP] ? 2 : 0;
    lane = f.start_lane;
    shared = is_shared;
    n_frames++;
    if (is_shared) n_shared++;
    n_stack_lane[vlans][labels][l3][exts][l4][lane]++;
    cg_stack.sample();
  endfunction

  // Stages at which frames a (tail) and b (head) collide when a starts at bus byte a0 and b
  // at bus byte b0: bit s is set when b starts in the word that holds a's last byte and both
  // have bytes that stage s reads in that word (the bench's own view of the placement, from
  // the headers the reference model found).
  static function bit [NSTAGES-1:0] coll_mask(ita_frame a, longint a0, ita_frame b, longint b0,
                                              int unsigned nbytes);
    longint w;
    bit [NSTAGES-1:0] hit;
    hit = '0;
    if (a.exp == null || b.exp == null) return hit;
    w = (a0 + a.len() - 1) / nbytes;
    if (b0 / nbytes != w || b0 < a0 + a.len()) return hit;
    foreach (a.exp.hdr_bit[i]) begin
      longint lo;
      longint hi;
      if (a.exp.hdr_bit[i] == HDR_PAYLOAD) continue;
      lo = a0 + a.exp.hdr_off[i];
      hi = lo + read_len(a.exp.hdr_bit[i], a.exp.hdr_len[i]) - 1;
      if (hi / nbytes < w || lo / nbytes > w) continue;
      foreach (b.exp.hdr_bit[j]) begin
        longint blo;
        if (b.exp.hdr_bit[j] == HDR_PAYLOAD) continue;
        if (stage_of(b.exp.hdr_bit[j]) != stage_of(a.exp.hdr_bit[i])) continue;
        blo = b0 + b.exp.hdr_off[j];
        if (blo / nbytes == w) hit[stage_of(a.exp.hdr_bit[i])] = 1'b1;
      end
    end
    return hit;
  endfunction

  // The stage at which a word with the overlaps m has its collision: the first one in chain
  // order. The head frame is held there and every later stage sees the word once per frame
  // (header parser chapter, "Same-type collision": further down the word passes twice), so
  // a later overlap in the same word is no collision. NSTAGES when m is empty.
  static function int unsigned first_coll(bit [NSTAGES-1:0] m);
    for (int unsigned s = 0; s < NSTAGES; s++) if (m[s]) return s;
    return NSTAGES;
  endfunction

  // Same-type collision between consecutive frames a (tail) and b (head) in the word they
  // share; bp: the output was back-pressured around b's first word.
  function void sample_pair(ita_frame a, ita_frame b, bit bp);
    int unsigned s;
    s = first_coll(coll_mask(a, a.abs_start, b, b.abs_start, nbytes));
    if (s == NSTAGES) return;
    coll_stage = s;
    coll_bp = bp;
    n_coll++;
    if (bp) n_coll_bp++;
    n_coll_stage[s]++;
    if (bp) n_coll_bp_stage[s]++;
    cg_coll.sample();
  endfunction

  // Header stacks seen at every start lane of the word.
  function int unsigned stacks_all_lanes(int unsigned lanes);
    int unsigned all_lanes = 0;
    foreach (n_stack_lane[a, b, c, d, e]) begin
      int unsigned seen = 0;
      for (int unsigned l = 0; l < lanes; l++) if (n_stack_lane[a][b][c][d][e][l] != 0) seen++;
      if (seen == lanes) all_lanes++;
    end
    return all_lanes;
  endfunction

  function void report(int unsigned lanes);
    int unsigned stacks = 0;
    foreach (n_stack_lane[a, b, c, d, e]) begin
      int unsigned seen = 0;
      for (int unsigned l = 0; l < lanes; l++) if (n_stack_lane[a][b][c][d][e][l] != 0) seen++;
      if (seen != 0) stacks++;
    end
    $display("coverage: %0d frames, %0d header stacks seen, %0d of them at all %0d start lanes",
             n_frames, stacks, stacks_all_lanes(lanes), lanes);
    $display("coverage: %0d frames started in a shared word", n_shared);
    $display("coverage: %0d same-type collisions, %0d with output back-pressure", n_coll,
             n_coll_bp);
    $display("coverage: same-type collisions by stage: %s", by_stage(n_coll_stage));
    $display("coverage: ... with output back-pressure: %s", by_stage(n_coll_bp_stage));
  endfunction

  // Per-stage counts as text, stage names first.
  static function string by_stage(int unsigned n[NSTAGES]);
    string nm[NSTAGES] = '{"eth", "tag0", "tag1", "label0", "label1", "l3", "ext0", "ext1", "l4"};
    string s = "";
    for (int unsigned k = 0; k < NSTAGES; k++) begin
      if (k != 0) s = {s, ", "};
      s = {s, $sformatf("%s %0d", nm[k], n[k])};
    end
    return s;
  endfunction
endclass : ita_prs_cov
