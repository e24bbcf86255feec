// ita_lpm_node: one trie node of the route programmer's image (software's copy of what it
// wrote): family, level, the block it covers (the first 8 * level key bits), its node index in
// the level's pool and its 256 entries.
class ita_lpm_node;
  int unsigned fam;
  int unsigned lvl;
  bit [63:0] base;
  int hw = -1;  // node index in the level's pool, -1 before allocation
  bit nh_vld[N_ENTRIES];
  int unsigned nhop[N_ENTRIES];
  int unsigned plen[N_ENTRIES];  // length of the prefix that gave the entry its next hop
  bit cvld[N_ENTRIES];
  int unsigned child[N_ENTRIES];  // node index at the next level when cvld

  function new(int unsigned f, int unsigned l, bit [63:0] b);
    fam  = f;
    lvl  = l;
    base = b;
    foreach (nh_vld[i]) begin
      nh_vld[i] = 0;
      nhop[i]   = 0;
      plen[i]   = 0;
      cvld[i]   = 0;
      child[i]  = 0;
    end
  endfunction

  // Same next hops and the same child links (by existence; the indices are compared by the
  // caller through the children's own status).
  function bit same_logic(ita_lpm_node o);
    foreach (nh_vld[i]) begin
      if (nh_vld[i] != o.nh_vld[i] || cvld[i] != o.cvld[i]) return 0;
      if (nh_vld[i] && nhop[i] != o.nhop[i]) return 0;
    end
    return 1;
  endfunction

  function bit [127:0] word(int unsigned c);
    bit [127:0] w = '0;
    w[E_NHOP_LSB+:12] = nh_vld[c] ? nhop[c][11:0] : 12'd0;
    w[E_NHVLD_BIT] = nh_vld[c];
    w[E_CHILD_LSB+:9] = cvld[c] ? child[c][8:0] : 9'd0;
    w[E_CVLD_BIT] = cvld[c];
    return w;
  endfunction

  function ita_lpm_node clone();
    ita_lpm_node n = new(fam, lvl, base);
    n.nh_vld = nh_vld;
    n.nhop = nhop;
    n.plen = plen;
    n.cvld = cvld;
    n.child = child;
    n.hw = hw;
    return n;
  endfunction
endclass : ita_lpm_node
