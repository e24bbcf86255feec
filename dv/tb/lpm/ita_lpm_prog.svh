// ita_lpm_prog: the route programmer. It turns a family's prefix set into trie nodes exactly
// as the chapter "Prefix-match engine (LPM)" says (trie construction rules: path nodes,
// controlled prefix expansion with the longest prefix of a level winning, child links
// independent of next hops) and plans the table-access writes of a change by its route-update
// rules: nodes no root reaches are built first (rule 1), the change is then committed by one
// write (rule 2: in place, when one reachable entry or the root changes), or the changed node
// is copied into an unused node and its parent entry or the root is written once (rule 3);
// nodes the commit made unreachable are held until the engine reports drained (rule 4).
// Pools are computed here from the chapter's route-mix table, not taken from the engine.
class ita_lpm_prog;
  int unsigned p4;
  int unsigned p6;
  int unsigned n_nodes[N_LEVELS];
  // Image of what is in the engine: nodes by {family, level, block}, roots.
  ita_lpm_node cur[bit [73:0]];
  bit root_nv[3];
  int unsigned root_nh[3];
  // Pool state per node index key lvl * 1024 + index.
  bit used[int];
  bit held[int];  // unreachable since a commit, reused after drained
  bit dirty[int];  // written since the init sweep
  // The plan of the last change: writes in order, the commit write last.
  bit [7:0] w_tbl[$];
  bit [19:0] w_idx[$];
  bit [127:0] w_data[$];
  bit has_commit;
  string mode;
  int to_free[$];
  int unsigned nodes_written;
  // Next image built by build().
  ita_lpm_node nxt[bit [73:0]];
  bit nxt_nv;
  int unsigned nxt_nh;

  static function int unsigned mx(int unsigned a, int unsigned b);
    return (a > b) ? a : b;
  endfunction

  // Blocks per level, the chapter's table "blocks per level (the route mix's clustering)".
  function int unsigned blocks(int unsigned k);
    case (k)
      1: return mx(1, p4 / 256) + mx(1, p6 / 256) + 1;
      2: return mx(2, p4 / 64) + mx(1, p6 / 256) + mx(1, p6 / 256);
      3: return mx(2, p4 / 32) + mx(1, p6 / 128);
      4: return mx(1, p6 / 128);
      5: return mx(1, p6 / 32);
      6, 7: return mx(2, p6 / 16);
      default: return 0;
    endcase
  endfunction

  function new(int unsigned a4, int unsigned a6);
    p4 = a4;
    p6 = a6;
    n_nodes[0] = 4;
    for (int k = 1; k < N_LEVELS; k++) n_nodes[k] = blocks(k) + 1 + blocks(k) / 8;
    reset_all();
  endfunction

  // After a reset: roots invalid, every RAM word zero (init sweep), nothing in use.
  function void reset_all();
    cur.delete();
    used.delete();
    held.delete();
    dirty.delete();
    foreach (root_nv[f]) begin
      root_nv[f] = 0;
      root_nh[f] = 0;
    end
    nodes_written = 0;
  endfunction

  static function bit [73:0] nkey(int unsigned f, int unsigned l, bit [63:0] b);
    return {f[1:0], l[7:0], b};
  endfunction

  static function int unsigned chunk(bit [63:0] p, int unsigned k);
    return int'((p >> (56 - 8 * k)) & 64'hff);
  endfunction

  static function bit [19:0] node_idx(int unsigned l, int unsigned hw, int unsigned c);
    return {l[2:0], hw[8:0], c[7:0]};
  endfunction

  // Logical trie of family f for the routes of model m (rules 1 to 3 of the construction).
  function void build(ita_lpm_model m, int unsigned f);
    nxt.delete();
    nxt_nv = 0;
    nxt_nh = 0;
    foreach (m.routes[rk]) begin
      int unsigned len;
      bit [63:0] p;
      int unsigned k;
      if (rk[72:71] != f[1:0]) continue;
      len = int'(rk[70:64]);
      p   = rk[63:0];
      if (len == 0) begin
        nxt_nv = 1;
        nxt_nh = m.routes[rk];
        continue;
      end
      k = (len - 1) / 8;
      for (int unsigned j = 0; j <= k; j++) begin
        bit [73:0] key;
        key = nkey(f, j, p & ita_lpm_model::mask(8 * j));
        if (!nxt.exists(key)) nxt[key] = new(f, j, p & ita_lpm_model::mask(8 * j));
      end
    end
    foreach (m.routes[rk]) begin
      int unsigned len;
      bit [63:0] p;
      int unsigned k;
      int unsigned r;
      int unsigned top;
      ita_lpm_node nd;
      if (rk[72:71] != f[1:0]) continue;
      len = int'(rk[70:64]);
      if (len == 0) continue;
      p   = rk[63:0];
      k   = (len - 1) / 8;
      r   = len - 8 * k;
      nd  = nxt[nkey(f, k, p&ita_lpm_model::mask(8*k))];
      top = chunk(p, k) >> (8 - r);
      for (int unsigned c = top << (8 - r); c < ((top + 1) << (8 - r)); c++) begin
        if (!nd.nh_vld[c] || nd.plen[c] < len) begin
          nd.nh_vld[c] = 1;
          nd.nhop[c]   = m.routes[rk];
          nd.plen[c]   = len;
        end
      end
    end
    foreach (nxt[key]) begin
      ita_lpm_node nd;
      nd = nxt[key];
      if (nd.lvl == 0) continue;
      nxt[nkey(f, nd.lvl-1, nd.base&ita_lpm_model::mask(8*(nd.lvl-1)))].cvld[
          chunk(nd.base, nd.lvl-1)] = 1;
    end
  endfunction

  function int alloc(int unsigned l);
    for (int i = 0; i < int'(n_nodes[l]); i++) begin
      int key = int'(l) * 1024 + i;
      if (!used.exists(key) && !held.exists(key)) begin
        used[key] = 1;
        return i;
      end
    end
    return -1;
  endfunction

  function bit [127:0] root_word(int unsigned f, bit nv, int unsigned nh, bit cv, int unsigned ch);
    bit [127:0] w = '0;
    w[E_NHOP_LSB+:12] = nv ? nh[11:0] : 12'd0;
    w[E_NHVLD_BIT] = nv;
    w[E_CHILD_LSB+:9] = cv ? ch[8:0] : 9'd0;
    w[E_CVLD_BIT] = cv;
    return w;
  endfunction

  function void push_w(bit [7:0] t, bit [19:0] i, bit [127:0] d);
    w_tbl.push_back(t);
    w_idx.push_back(i);
    w_data.push_back(d);
  endfunction

  // Writes of one node built in an unused node (rule 1): every entry, except that a node not
  // written since the init sweep is all zero already and only its non-zero entries are written.
  function void push_node(ita_lpm_node nd);
    int key = int'(nd.lvl) * 1024 + nd.hw;
    for (int unsigned c = 0; c < N_ENTRIES; c++) begin
      if (dirty.exists(key) || nd.nh_vld[c] || nd.cvld[c])
        push_w(8'h20, node_idx(nd.lvl, nd.hw, c), nd.word(c));
    end
    dirty[key] = 1;
    nodes_written++;
  endfunction

  // Plans the change of family f to the routes of m (prefer_copy: rule 3 even where rule 2
  // would do). Returns 0 (and changes nothing) when the pools have no unused node for it.
  function bit plan(ita_lpm_model m, int unsigned f, bit prefer_copy);
    // status: 0 same, 1 changed, 2 new; copy marks nodes to copy
    int status[bit [73:0]];
    bit copy[bit [73:0]];
    bit [73:0] t_key;
    int t_lvl;
    bit root_chg;
    bit cur_cv;
    bit nxt_cv;
    int n_chg_entries;
    int allocated[$];
    w_tbl.delete();
    w_idx.delete();
    w_data.delete();
    to_free.delete();
    has_commit = 0;
    mode = "none";
    build(m, f);
    cur_cv = cur.exists(nkey(f, 0, 0));
    nxt_cv = nxt.exists(nkey(f, 0, 0));
    root_chg = (cur_cv != nxt_cv) || (root_nv[f] != nxt_nv) || (nxt_nv && root_nh[f] != nxt_nh);
    t_lvl = 99;
    foreach (nxt[key]) begin
      if (!cur.exists(key)) status[key] = 2;
      else if (!nxt[key].same_logic(cur[key])) status[key] = 1;
      else status[key] = 0;
      if (status[key] == 1 && int'(nxt[key].lvl) < t_lvl) begin
        t_lvl = int'(nxt[key].lvl);
        t_key = key;
      end
    end
    if (root_chg) t_lvl = -1;
    if (t_lvl == 99) begin
      // nothing reachable changes (the new prefixes change no entry): no write
      foreach (nxt[key]) nxt[key].hw = cur[key].hw;
      return 1;
    end
    // Every changed node other than the commit point, and the path from it up to the commit
    // point, is copied; the commit point itself is written in place only when that one write
    // is the whole change.
    foreach (status[key]) begin
      if (status[key] == 1 && !(t_lvl >= 0 && key == t_key)) begin
        bit [73:0] a = key;
        while (1) begin
          ita_lpm_node nd = nxt[a];
          copy[a] = 1;
          if (nd.lvl == 0) break;
          a = nkey(f, nd.lvl - 1, nd.base & ita_lpm_model::mask(8 * (nd.lvl - 1)));
          if (t_lvl >= 0 && a == t_key) break;
        end
      end
    end
    n_chg_entries = 0;
    if (t_lvl >= 0) begin
      for (int c = 0; c < N_ENTRIES; c++) begin
        ita_lpm_node o = cur[t_key];
        ita_lpm_node nn = nxt[t_key];
        if (o.nh_vld[c] != nn.nh_vld[c] || o.cvld[c] != nn.cvld[c] ||
            (nn.nh_vld[c] && o.nhop[c] != nn.nhop[c]))
          n_chg_entries++;
        else if (nn.cvld[c]) begin
          // the same link, but to a child that is new or copied: the entry changes too
          bit [73:0] ck = nkey(f, t_lvl + 1, nn.base | (64'(c) << (56 - 8 * t_lvl)));
          if (status[ck] == 2 || copy.exists(ck)) n_chg_entries++;
        end
      end
      if (prefer_copy || n_chg_entries > 1 || copy.size() > 0) copy[t_key] = 1;
    end
    // Node indices: same nodes keep theirs, new and copied nodes get an unused node.
    foreach (nxt[key]) begin
      if (status[key] == 2 || copy.exists(key)) begin
        int hw = alloc(nxt[key].lvl);
        if (hw < 0) begin
          foreach (allocated[i]) used.delete(allocated[i]);
          return 0;
        end
        allocated.push_back(int'(nxt[key].lvl) * 1024 + hw);
        nxt[key].hw = hw;
      end else begin
        nxt[key].hw = cur[key].hw;
      end
    end
    foreach (nxt[key]) begin
      ita_lpm_node nd = nxt[key];
      if (nd.lvl == 0) continue;
      nxt[nkey(f, nd.lvl-1, nd.base&ita_lpm_model::mask(8*(nd.lvl-1)))].child[
          chunk(nd.base, nd.lvl-1)] = nd.hw;
    end
    // Rule 1: new and copied nodes, deepest level first, so that every node is complete
    // before an entry links it.
    for (int l = N_LEVELS - 1; l >= 0; l--) begin
      foreach (nxt[key]) begin
        if (int'(nxt[key].lvl) == l && (status[key] == 2 || copy.exists(key))) push_node(nxt[key]);
      end
    end
    // The commit: one write.
    has_commit = 1;
    if (t_lvl < 0 || (copy.exists(t_key) && t_lvl == 0)) begin
      mode = (t_lvl < 0) ? "root" : "root-copy";
      push_w(8'h21, 20'(f), root_word(f, nxt_nv, nxt_nh, nxt_cv, nxt_cv ? nxt[nkey(f, 0, 0)].hw : 0
             ));
    end else if (copy.exists(t_key)) begin
      ita_lpm_node t = nxt[t_key];
      bit [73:0] pk = nkey(f, t.lvl - 1, t.base & ita_lpm_model::mask(8 * (t.lvl - 1)));
      int unsigned c = chunk(t.base, t.lvl - 1);
      mode = "child-copy";
      push_w(8'h20, node_idx(nxt[pk].lvl, nxt[pk].hw, c), nxt[pk].word(c));
    end else begin
      ita_lpm_node t = nxt[t_key];
      mode = "in-place";
      for (int c = 0; c < N_ENTRIES; c++) begin
        if (t.word(c) != cur[t_key].word(c)) push_w(8'h20, node_idx(t.lvl, t.hw, c), t.word(c));
      end
      if (n_chg_entries != 1) begin
        $display("ERROR: route programmer: in-place commit of %0d entries", n_chg_entries);
      end
    end
    // Unreachable after the commit: removed nodes and the originals of the copies.
    foreach (cur[key]) begin
      if (cur[key].fam != f) continue;
      if (!nxt.exists(key) || copy.exists(key)) begin
        int k2 = int'(cur[key].lvl) * 1024 + cur[key].hw;
        used.delete(k2);
        held[k2] = 1;
        to_free.push_back(k2);
      end
    end
    // Adopt the new image.
    foreach (cur[key]) if (cur[key].fam == f) cur.delete(key);
    foreach (nxt[key]) cur[key] = nxt[key];
    root_nv[f] = nxt_nv;
    root_nh[f] = nxt_nh;
    return 1;
  endfunction

  // Rule 4: after drained the held nodes are unused again.
  function void release_held();
    foreach (to_free[i]) held.delete(to_free[i]);
    to_free.delete();
  endfunction

  // Expected table-access read of a node entry (what software wrote; zero if never written).
  function bit [127:0] expect_entry(int unsigned l, int unsigned hw, int unsigned c);
    foreach (cur[key]) begin
      if (cur[key].lvl == l && cur[key].hw == int'(hw)) return cur[key].word(c);
    end
    return '0;
  endfunction

  function int unsigned nodes_in_use(int unsigned l);
    int unsigned n = 0;
    foreach (cur[key]) if (cur[key].lvl == l) n++;
    return n;
  endfunction
endclass : ita_lpm_prog
