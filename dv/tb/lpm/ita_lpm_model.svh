// ita_lpm_model: the independent longest-prefix model. A route set is a list of prefixes per
// family (associative array keyed by family, length and left-aligned prefix); a lookup tries
// every length from the longest down to /0 and takes the first prefix that contains the key.
// It never builds or reads a trie.
class ita_lpm_model;
  int unsigned routes[bit [72:0]];  // {family[1:0], len[6:0], prefix[63:0]} -> next hop

  static function bit [63:0] mask(int unsigned len);
    return (len == 0) ? 64'd0 : ~((64'd1 << (64 - len)) - 64'd1);
  endfunction

  static function int unsigned width(int unsigned fam);
    case (fam)
      0: return 32;
      1: return 64;
      2: return 20;
      default: return 0;
    endcase
  endfunction

  static function bit [72:0] rkey(int unsigned fam, int unsigned len, bit [63:0] p);
    return {fam[1:0], len[6:0], p & mask(len)};
  endfunction

  function void add(int unsigned fam, int unsigned len, bit [63:0] p, int unsigned nh);
    routes[rkey(fam, len, p)] = nh;
  endfunction

  function void del(int unsigned fam, int unsigned len, bit [63:0] p);
    routes.delete(rkey(fam, len, p));
  endfunction

  function bit has(int unsigned fam, int unsigned len, bit [63:0] p);
    return routes.exists(rkey(fam, len, p));
  endfunction

  function int unsigned count(int unsigned fam);
    int unsigned c = 0;
    foreach (routes[k]) if (k[72:71] == fam[1:0]) c++;
    return c;
  endfunction

  // Longest match of a key (left-aligned as the engine's key).
  function void lookup(int unsigned fam, bit [63:0] key, output bit hit, output int unsigned nh);
    hit = 0;
    nh  = 0;
    if (fam > 2) return;
    for (int len = int'(width(fam)); len >= 0; len--) begin
      bit [72:0] k;
      k = rkey(fam, len, key);
      if (routes.exists(k)) begin
        hit = 1;
        nh  = routes[k];
        return;
      end
    end
  endfunction

  function ita_lpm_model copy();
    ita_lpm_model m = new();
    m.routes = routes;
    return m;
  endfunction
endclass : ita_lpm_model
