// ita_lpm_programmer: the testbench's route programmer. It turns the route list of a family
// (the model's ita_mdl_tables::routes, the routes in the set) into trie nodes as the
// prefix-match chapter's node format and construction rules define them ("Trie", "Entry
// format", "Trie construction rules", "Route updates and commit"), and writes them through
// table access.
//
// It keeps an image of every node it wrote (per level: node index -> 256 entries) and of the
// roots. commit_family() builds the family's trie for the current route list by path copying: a
// node whose contents would not change is kept; a node that changes is built in an unused
// node of its level (rule 3; an unused node holds zeros after the init sweep, or the contents
// it was last written with, so only the entries that differ from that are written), deeper new
// nodes first (rule 1), and the commit is one root write (rule 2). Nodes the commit made
// unreachable are freed only by free_stale(), which the caller runs once the engine reports
// drained (rule 4). The longest-prefix match of the model is computed from the route list
// itself (ita_mdl_tables::lpm), not from these nodes.
class ita_lpm_programmer;
  localparam int unsigned LEVELS = 8;
  localparam int unsigned FANOUT = 256;
  typedef struct {
    bit          nh_vld;
    int unsigned nhop;
    bit          child_vld;
    int unsigned child;
  } entry_t;
  typedef entry_t node_t[FANOUT];

  ita_reg_layer regs;
  ita_mdl_tables tbl;
  int unsigned pool[LEVELS];  // nodes per level (the chapter's pools)
  // Image of the nodes as written: img[level][node]; used[level][node]: reachable now
  node_t img[LEVELS][int unsigned];
  bit used[LEVELS][int unsigned];
  bit stale[LEVELS][int unsigned];  // unreachable after a commit, waiting for the drain
  entry_t root[3];
  longint unsigned node_writes;
  longint unsigned root_writes;
  int unsigned errors;

  function new(ita_reg_layer r, ita_mdl_tables t, bit is_edge);
    int unsigned pe[LEVELS] = '{4, 24, 82, 154, 10, 37, 73, 73};
    int unsigned pl[LEVELS] = '{4, 4, 5, 4, 2, 2, 3, 3};
    regs = r;
    tbl  = t;
    foreach (pool[k]) pool[k] = is_edge ? pe[k] : pl[k];
    foreach (root[f]) root[f] = '{nh_vld: 0, nhop: 0, child_vld: 0, child: 0};
    node_writes = 0;
    root_writes = 0;
    errors = 0;
  endfunction

  // Table-access data of an entry: nhop 11:0, nh_vld 12, child 24:16, child_vld 28.
  static function bit [127:0] entry_data(entry_t e);
    bit [127:0] d;
    d = '0;
    d[11:0] = 12'(e.nhop);
    d[12] = e.nh_vld;
    d[24:16] = 9'(e.child);
    d[28] = e.child_vld;
    return d;
  endfunction

  static function bit same_entry(entry_t a, entry_t b);
    return a.nh_vld == b.nh_vld && (!a.nh_vld || a.nhop == b.nhop) &&
        a.child_vld == b.child_vld && (!a.child_vld || a.child == b.child);
  endfunction

  static function int unsigned levels_of(int unsigned family);
    case (family)
      ita_pkg::LPM_IPV4: return 4;
      ita_pkg::LPM_MPLS: return 3;
      default: return 8;
    endcase
  endfunction

  local function int alloc(int unsigned k);
    for (int unsigned n = 0; n < pool[k]; n++)
    if (!(used[k].exists(n) && used[k][n]) && !(stale[k].exists(n) && stale[k][n])) return n;
    return -1;
  endfunction

  // The entries of the node of level k for block blk (the first 8k bits of the key) under
  // the route list r, with the child pointers of the current node cur (-1: none) still to be
  // replaced by the caller.
  local function void entries(const ref ita_mdl_tables::route_t r[$], input int unsigned k,
                              input bit [63:0] blk, ref node_t e, ref bit need_child[FANOUT]);
    int best_len[FANOUT];
    foreach (e[c]) begin
      e[c] = '{nh_vld: 0, nhop: 0, child_vld: 0, child: 0};
      need_child[c] = 1'b0;
      best_len[c] = -1;
    end
    foreach (r[i]) begin
      bit [63:0] m;
      int unsigned len;
      len = r[i].len;
      if (len <= 8 * k) continue;
      // inside this block?
      m = (k == 0) ? 64'd0 : ~64'd0 << (64 - 8 * k);
      if ((r[i].prefix & m) != (blk & m)) continue;
      if (len > 8 * (k + 1)) begin
        need_child[r[i].prefix[63-8*k-:8]] = 1'b1;
      end else begin
        int unsigned rb;
        bit [7:0] top;
        rb  = len - 8 * k;
        top = r[i].prefix[63-8*k-:8];
        for (int unsigned c = 0; c < FANOUT; c++) begin
          if ((8'(c) >> (8 - rb)) != (top >> (8 - rb))) continue;
          if (int'(len) > best_len[c]) begin
            best_len[c] = len;
            e[c].nh_vld = 1'b1;
            e[c].nhop   = r[i].nhop;
          end
        end
      end
    end
  endfunction

  // Builds the subtree of level k for block blk, reusing node cur (-1: none) where nothing
  // changes; returns the node index (or -1 when the pool is exhausted).
  local task build(const ref ita_mdl_tables::route_t r[$], input int unsigned k,
                   input bit [63:0] blk, input int cur, input int unsigned maxk, output int n);
    node_t e;
    bit need[FANOUT];
    bit same;
    entries(r, k, blk, e, need);
    for (int unsigned c = 0; c < FANOUT; c++) begin
      if (need[c] && k + 1 < maxk) begin
        int child_cur;
        int ch;
        child_cur = -1;
        if (cur >= 0 && img[k][cur][c].child_vld) child_cur = img[k][cur][c].child;
        build(r, k + 1, blk | (64'(c) << (56 - 8 * k)), child_cur, maxk, ch);
        if (ch < 0) begin
          n = -1;
          return;
        end
        e[c].child_vld = 1'b1;
        e[c].child = ch;
      end
    end
    same = (cur >= 0);
    if (same) foreach (e[c]) if (!same_entry(e[c], img[k][cur][c])) same = 1'b0;
    if (same) begin
      n = cur;
      return;
    end
    n = alloc(k);
    if (n < 0) begin
      errors++;
      $error("lpm_programmer: no unused node at level %0d (pool %0d)", k, pool[k]);
      return;
    end
    used[k][n] = 1'b1;
    if (!img[k].exists(n)) foreach (img[k][n][c]) img[k][n][c] = '{0, 0, 0, 0};
    for (int unsigned c = 0; c < FANOUT; c++) begin
      if (same_entry(e[c], img[k][n][c])) continue;
      regs.ta_write(ita_pkg::TBL_LPM_NODE, (k << 17) | (n << 8) | c, entry_data(e[c]));
      img[k][n][c] = e[c];
      node_writes++;
    end
  endtask

  // Marks the nodes reachable from the roots; every other used node becomes stale.
  local function void mark(int unsigned k, int unsigned n, ref bit reach[LEVELS][int unsigned]);
    reach[k][n] = 1'b1;
    if (k + 1 >= LEVELS) return;
    foreach (img[k][n][c]) if (img[k][n][c].child_vld) mark(k + 1, img[k][n][c].child, reach);
  endfunction

  local function void sweep();
    bit reach[LEVELS][int unsigned];
    foreach (root[f]) if (root[f].child_vld) mark(0, root[f].child, reach);
    for (int unsigned k = 0; k < LEVELS; k++) begin
      foreach (used[k][n]) begin
        if (used[k][n] && !(reach[k].exists(n))) begin
          used[k][n]  = 1'b0;
          stale[k][n] = 1'b1;
        end
      end
    end
  endfunction

  // Builds and commits the trie of a family for the model's current route list. ok = 0 when
  // a pool ran out (nothing committed). The commit is the last write: the root's.
  task commit_family(int unsigned family, output bit ok);
    ita_mdl_tables::route_t r[$];
    entry_t nr;
    int n;
    bit any;
    tbl.live_routes(family, r);
    nr  = '{nh_vld: 0, nhop: 0, child_vld: 0, child: 0};
    any = 1'b0;
    foreach (r[i]) begin
      if (r[i].len == 0) begin
        nr.nh_vld = 1'b1;
        nr.nhop   = r[i].nhop;
      end else any = 1'b1;
    end
    ok = 1'b1;
    if (any) begin
      build(r, 0, 64'd0, root[family].child_vld ? int'(root[family].child) : -1, levels_of(family),
            n);
      if (n < 0) begin
        ok = 1'b0;
        return;
      end
      nr.child_vld = 1'b1;
      nr.child = n;
    end
    if (!same_entry(nr, root[family]) || root_writes == 0) begin
      regs.ta_write(ita_pkg::TBL_LPM_ROOT, family, entry_data(nr));
      root_writes++;
    end
    root[family] = nr;
    sweep();
  endtask

  // After the engine reports drained: the stale nodes are unused again.
  function void free_stale();
    for (int unsigned k = 0; k < LEVELS; k++) stale[k].delete();
  endfunction

  // Reads TBL_LPM_STATUS until drained (bit 0), at most max_polls reads; returns whether it was.
  task wait_drained(int unsigned max_polls, output bit drained);
    bit [127:0] d;
    drained = 1'b0;
    for (int unsigned i = 0; i < max_polls; i++) begin
      regs.ta_read(ita_pkg::table_id_e'(8'h22), 0, d);
      if (d[0]) begin
        drained = 1'b1;
        free_stale();
        return;
      end
    end
  endtask
endclass : ita_lpm_programmer
