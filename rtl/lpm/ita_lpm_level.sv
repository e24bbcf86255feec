// ita_lpm_level: one level of the prefix-match trie: its node RAM, the decode of the entry a
// lookup read, and the next level's read request.
//
// Function: in cycle c a lookup in slot i_vld with i_rd set reads entry {i_node, i_chunk}
// of this level's RAM. In cycle c + 1 the entry arrives: the best next hop so far is
// replaced by the entry's when nh_vld is set, and o_rd / o_node ask the next level to read
// the entry's child when child_vld is set (combinational from the RAM word: a RAM read and a
// small multiplexer per stage, no adder in front of the next RAM). A lookup without i_rd
// (its path ended above) passes its best next hop on unchanged and leaves the RAM idle; so
// does a pointer outside the pool (never written by table access).
// The RAM port is shared, in this order, by the init sweep (i_init_we, no lookups before
// init), table access (i_ta_go, only in a cycle without a lookup read: o_idle) and lookups.
// Latency: one cycle from i_vld to o_vld. Table-access read data (o_ta_rdata) the cycle
// after i_ta_go.
// Handshakes: none; the caller grants table access only when o_idle is set (asserted).
module ita_lpm_level
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_lpm_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE,
    parameter int unsigned LEVEL = 0,
    localparam int unsigned N = lpm_nodes(CFG, LEVEL),  // nodes of this level
    localparam int unsigned NW = idx_w(N),  // node index width
    localparam int unsigned AW = NW + LPM_STRIDE  // RAM address {node, entry}
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // Lookup into this level (cycle c)
    input  logic                           i_vld,        // a lookup is in this slot
    input  logic                           i_rd,         // it reads this level
    input  logic          [LPM_NODE_W-1:0] i_node,       // node to read (valid with i_rd)
    input  logic          [LPM_STRIDE-1:0] i_chunk,      // key chunk of this level
    input  logic                           i_best_vld,   // best next hop of the levels above
    input  nhop_t                          i_best,
    // Lookup out of this level (cycle c + 1)
    output logic                           o_vld,
    output logic                           o_rd,         // it reads the next level
    output logic          [LPM_NODE_W-1:0] o_node,
    output logic                           o_best_vld,
    output nhop_t                          o_best,
    // Init sweep: clear one word per cycle
    input  logic                           i_init_we,
    input  logic          [        AW-1:0] i_init_addr,
    // Table access: one access in a cycle with o_idle; read data the next cycle
    output logic                           o_idle,
    input  logic                           i_ta_go,
    input  logic                           i_ta_we,
    input  logic          [        AW-1:0] i_ta_addr,
    input  lpm_ta_entry_t                  i_ta_wdata,
    output lpm_ta_entry_t                  o_ta_rdata
);

  localparam bit LAST = (LEVEL == LPM_LEVELS - 1);
  localparam int unsigned NN = LAST ? 1 : lpm_nodes(CFG, LEVEL + 1);  // next level's nodes
  localparam int unsigned CW = LAST ? 0 : idx_w(NN);  // child pointer bits stored
  localparam int unsigned HW = idx_w(CFG.NHOPS);  // next-hop bits stored
  localparam int unsigned W = (LAST ? 0 : CW + 1) + 1 + HW;  // RAM word
  localparam int unsigned D = N * LPM_NODE_ENTRIES;

  if (LEVEL >= LPM_LEVELS || !lpm_cfg_check(
          CFG
      ) || NW > LPM_NODE_W || CW > LPM_NODE_W || HW > NHOP_W) begin : g_param_error
    $error("ita_lpm_level: level out of range or a pool does not fit the index fields");
  end

  // -----------------------------------------------------------------------------------------
  // RAM word <-> table-access layout. Word, MSB first: child_vld, child, nh_vld, nhop (the
  // last level stores no child).
  // -----------------------------------------------------------------------------------------
  function automatic logic [W-1:0] pack(lpm_ta_entry_t e);
    logic [W-1:0] w;
    logic         unused_rsvd;
    unused_rsvd = ^{e.rsvd1, e.rsvd0};
    w = '0;
    w[HW-1:0] = e.nhop[HW-1:0];
    w[HW] = e.nh_vld;
    if (!LAST) begin
      w[W-1] = e.child_vld;
      w[W-2-:(CW>0?CW : 1)] = e.child[(CW>0?CW : 1)-1:0];
    end
    return w;
  endfunction

  function automatic lpm_ta_entry_t unpack(logic [W-1:0] w);
    lpm_ta_entry_t e;
    e = '0;
    e.nhop[HW-1:0] = w[HW-1:0];
    e.nh_vld = w[HW];
    if (!LAST) begin
      e.child_vld = w[W-1];
      e.child[(CW>0?CW : 1)-1:0] = w[W-2-:(CW>0?CW : 1)];
    end
    return e;
  endfunction

  // -----------------------------------------------------------------------------------------
  // RAM port
  // -----------------------------------------------------------------------------------------
  logic          ram_ce;
  logic          ram_we;
  logic [AW-1:0] ram_addr;
  logic [ W-1:0] ram_wdata;
  logic [ W-1:0] ram_rdata;

  // A lookup reads only a node inside the pool. Table access refuses a child pointer outside
  // it, so after the init sweep this never masks a read; before reset has cleared the stage
  // registers it keeps a random pointer from addressing beyond the RAM. Constant where the
  // pool is a power of two.
  logic          node_ok;
  logic          lkp_rd;

  assign node_ok = is_pow2(N) || (32'(i_node[NW-1:0]) < N);
  assign lkp_rd  = i_rd && node_ok;
  assign o_idle  = !lkp_rd;

  // The same bound on a table access (checked by ita_lpm_ta; this covers the cycles before
  // reset, when its registers are random).
  logic ta_go;

  assign ta_go = i_ta_go && (is_pow2(N) || (32'(i_ta_addr[AW-1:LPM_STRIDE]) < N));

  always_comb begin
    if (i_init_we) begin
      ram_ce    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = i_init_addr;
      ram_wdata = '0;
    end else if (ta_go) begin
      ram_ce    = 1'b1;
      ram_we    = i_ta_we;
      ram_addr  = i_ta_addr;
      ram_wdata = pack(i_ta_wdata);
    end else begin
      ram_ce    = lkp_rd;
      ram_we    = 1'b0;
      ram_addr  = {i_node[NW-1:0], i_chunk};
      ram_wdata = '0;
    end
  end

  ita_ram_1p #(
      .W(W),
      .D(D)
  ) u_ram (
      .i_clk  (i_clk),
      .i_ce   (ram_ce),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  assign o_ta_rdata = unpack(ram_rdata);

  // -----------------------------------------------------------------------------------------
  // Stage register: the lookup's slot, whether it read, its best next hop so far
  // -----------------------------------------------------------------------------------------
  logic  vld_r;
  logic  rd_r;
  logic  best_vld_r;
  nhop_t best_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vld_r <= 1'b0;
      rd_r  <= 1'b0;
    end else begin
      vld_r <= i_vld;
      rd_r  <= i_vld && lkp_rd;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_vld) begin
      best_vld_r <= i_best_vld;
      best_r     <= i_best;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Entry decode (cycle c + 1)
  // -----------------------------------------------------------------------------------------
  lpm_ta_entry_t ent;

  assign ent = unpack(ram_rdata);

  always_comb begin
    o_vld      = vld_r;
    o_best_vld = best_vld_r;
    o_best     = best_r;
    if (rd_r && ent.nh_vld) begin
      o_best_vld = 1'b1;
      o_best     = nhop_t'(ent.nhop[HW-1:0]);
    end
    o_rd   = vld_r && rd_r && ent.child_vld;
    o_node = ent.child;
  end

  // Index bits above this level's pool are zero for a lookup in range (asserted below).
  logic unused_bits;
  assign unused_bits = ^{i_node, ent};

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
  a_ta_in_idle_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ta_go |-> !(i_vld && lkp_rd))
  else $error("ita_lpm_level %0d: table access in a slot of a lookup read", LEVEL);

  a_no_lookup_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_init_we |-> !i_vld)
  else $error("ita_lpm_level %0d: lookup during the init sweep", LEVEL);

  a_node_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_vld && i_rd |-> (32'(i_node) < N))
  else $error("ita_lpm_level %0d: node pointer %0d beyond the pool of %0d", LEVEL, i_node, N);

  if (LAST) begin : g_last_check
    a_no_child_at_last :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_rd)
    else $error("ita_lpm_level %0d: child pointer at the last level", LEVEL);
  end

endmodule : ita_lpm_level
