// ita_em_table: one hash table of the exact-match engine (4-way buckets, two RAM copies).
//
// Function: hashes the destination and the source key with hash TBL, reads both buckets
// (copy 0 for the destination lookup, copy 1 for the source lookup; the copies are written
// together), forwards writes that the RAM read could not see, compares the four ways and
// returns one registered per-lookup result. Holds the hit bits of its entries (one bit per
// entry, address {bucket, way}) and serves maintenance reads on copy 0 in idle slots.
// Latency: key at stage H (cycle t) -> hash register -> RAM read at stage R (t+1) -> compare
// at stage C (t+2) -> o_dres/o_sres valid at stage S (t+3).
// Hazards: a RAM read returns the old word when the same cycle writes it, and the compare at
// stage C sees the RAM as of stage R, so the write executed in stage R's cycle (registered
// here) and the write executed in stage C's cycle are substituted way by way, the later one
// last. Writes from stage S on are not seen by this lookup (its result is fixed at stage C).
// Maintenance reads (i_mrd_re) are given only in cycles with no lookup at stage R.
// Handshakes: none; the engine's stage valids (i_h_vld, i_r_vld, i_c_vld) drive it.
module ita_em_table
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_em_pkg::*;
#(
    parameter  cfg_t        CFG = CFG_EDGE,
    parameter  int unsigned TBL = 0,
    localparam int unsigned BW  = bucket_w(CFG),
    localparam int unsigned IW  = entry_idx_w(CFG)
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // Lookup keys at stage H and stage valids from the engine's pipeline
    input  logic                       i_h_vld,
    input  em_key_t                    i_dkey,
    input  em_key_t                    i_skey,
    input  logic                       i_r_vld,
    input  logic                       i_c_vld,
    input  em_key_t                    i_dkey_c,
    input  em_key_t                    i_skey_c,
    // Entry write executed this cycle (already selected for this table)
    input  logic                       i_wr_vld,
    input  logic        [      BW-1:0] i_wr_bucket,
    input  logic        [EM_WAY_W-1:0] i_wr_way,
    input  em_entry_t                  i_wr_entry,
    // Maintenance read of copy 0 and of the hit bits; data the next cycle
    input  logic                       i_mrd_re,
    input  logic        [      BW-1:0] i_mrd_bucket,
    input  logic        [      IW-1:0] i_mrd_hit_addr,
    output em_entry_t                  o_mrd_ways    [EM_WAYS],
    output logic                       o_mrd_hit,
    // Hit-bit write (one per cycle, arbitrated by the engine)
    input  logic                       i_hit_we,
    input  logic        [      IW-1:0] i_hit_waddr,
    input  logic                       i_hit_wdata,
    // Results at stage S
    output em_tbl_res_t                o_dres,
    output em_tbl_res_t                o_sres,
    output logic        [      BW-1:0] o_dbucket_s,
    output logic        [      BW-1:0] o_sbucket_s
);

  localparam int unsigned NLKP = 2;  // lookup 0: destination (copy 0), 1: source (copy 1)

  if (TBL > 1 || BW > 14 || !is_pow2(CFG.MAC_BUCKETS) || CFG.MAC_BUCKETS < 2) begin : g_chk
    $error("ita_em_table: TBL must be 0 or 1 and MAC_BUCKETS a power of two, 2 to 16384");
  end

  // -----------------------------------------------------------------------------------------
  // Stage H: hash (XOR trees), registered; bucket index carried to stage S
  // -----------------------------------------------------------------------------------------
  logic [BW-1:0] h_nxt[NLKP];
  logic [BW-1:0] h_r  [NLKP];
  logic [BW-1:0] h_c_r[NLKP];
  logic [BW-1:0] h_s_r[NLKP];

  // The fold leaves the remainder bits above BW zero; the cast keeps the index bits.
  always_comb begin
    h_nxt[0] = BW'(em_hash(TBL, i_dkey, BW));
    h_nxt[1] = BW'(em_hash(TBL, i_skey, BW));
  end

  always_ff @(posedge i_clk) begin
    if (i_h_vld) begin
      h_r <= h_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_r_vld) begin
      h_c_r <= h_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_c_vld) begin
      h_s_r <= h_c_r;
    end
  end

  assign o_dbucket_s = h_s_r[0];
  assign o_sbucket_s = h_s_r[1];

  // -----------------------------------------------------------------------------------------
  // Stage R: way RAMs, two copies, written together; copy 0 also serves maintenance reads
  // -----------------------------------------------------------------------------------------
  em_entry_t          rdata[NLKP] [EM_WAYS];
  logic               re   [NLKP];
  logic      [BW-1:0] raddr[NLKP];

  always_comb begin
    re[0]    = i_r_vld || i_mrd_re;
    raddr[0] = i_r_vld ? h_r[0] : i_mrd_bucket;
    re[1]    = i_r_vld;
    raddr[1] = h_r[1];
  end

  for (genvar c = 0; c < NLKP; c++) begin : g_copy
    for (genvar w = 0; w < EM_WAYS; w++) begin : g_way
      logic we;
      assign we = i_wr_vld && (i_wr_way == EM_WAY_W'(w));
      ita_ram_1r1w #(
          .W(EM_ENTRY_W),
          .D(CFG.MAC_BUCKETS)
      ) u_ram (
          .i_clk  (i_clk),
          .i_re   (re[c]),
          .i_raddr(raddr[c]),
          .o_rdata(rdata[c][w]),
          .i_we   (we),
          .i_waddr(i_wr_bucket),
          .i_wdata(i_wr_entry)
      );
    end
  end

  assign o_mrd_ways = rdata[0];

  // Hit bits: read only by maintenance, written by the engine's arbiter.
  ita_ram_1r1w #(
      .W(1),
      .D(EM_WAYS * CFG.MAC_BUCKETS)
  ) u_hit_ram (
      .i_clk  (i_clk),
      .i_re   (i_mrd_re),
      .i_raddr(i_mrd_hit_addr),
      .o_rdata(o_mrd_hit),
      .i_we   (i_hit_we),
      .i_waddr(i_hit_waddr),
      .i_wdata(i_hit_wdata)
  );

  // The write executed in stage R's cycle, for forwarding at stage C.
  logic                     wd1_vld_r;
  logic      [      BW-1:0] wd1_bucket_r;
  logic      [EM_WAY_W-1:0] wd1_way_r;
  em_entry_t                wd1_entry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wd1_vld_r <= 1'b0;
    end else begin
      wd1_vld_r <= i_wr_vld;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wr_vld) begin
      wd1_bucket_r <= i_wr_bucket;
      wd1_way_r    <= i_wr_way;
      wd1_entry_r  <= i_wr_entry;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Stage C: forwarding, 4-way compare, lowest matching way
  // -----------------------------------------------------------------------------------------
  em_entry_t   ways   [NLKP] [EM_WAYS];
  logic        match  [NLKP] [EM_WAYS];
  em_tbl_res_t res_nxt[NLKP];
  em_tbl_res_t res_r  [NLKP];
  em_key_t     key_c  [NLKP];

  assign key_c[0] = i_dkey_c;
  assign key_c[1] = i_skey_c;

  always_comb begin
    for (int l = 0; l < NLKP; l++) begin
      for (int w = 0; w < EM_WAYS; w++) begin
        ways[l][w] = rdata[l][w];
        if (wd1_vld_r && wd1_bucket_r == h_c_r[l] && wd1_way_r == EM_WAY_W'(w)) begin
          ways[l][w] = wd1_entry_r;
        end
        if (i_wr_vld && i_wr_bucket == h_c_r[l] && i_wr_way == EM_WAY_W'(w)) begin
          ways[l][w] = i_wr_entry;
        end
        match[l][w] = ways[l][w].valid && (ways[l][w].key == key_c[l]);
      end
    end
  end

  always_comb begin
    for (int l = 0; l < NLKP; l++) begin
      res_nxt[l] = '0;
      for (int w = EM_WAYS - 1; w >= 0; w--) begin
        if (match[l][w]) begin
          res_nxt[l].hit       = 1'b1;
          res_nxt[l].way       = EM_WAY_W'(w);
          res_nxt[l].dest      = ways[l][w].dest;
          res_nxt[l].is_static = ways[l][w].is_static;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_c_vld) begin
      res_r <= res_nxt;
    end
  end

  assign o_dres = res_r[0];
  assign o_sres = res_r[1];

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
  a_mrd_idle_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mrd_re |-> !i_r_vld)
  else $error("ita_em_table: maintenance read in a cycle with a lookup at stage R");

  a_mrd_hit_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_mrd_re |-> (i_mrd_hit_addr[IW-1:EM_WAY_W] == i_mrd_bucket))
  else $error("ita_em_table: hit-bit read address and bucket read address differ");

endmodule : ita_em_table
