// ita_em_table: one hash table of the exact-match engine (4-way buckets).
//
// Function: hashes the destination and the source key with hash TBL, reads both buckets from
// its entry storage (ita_em_store: lane 0 for the destination lookup or a maintenance slot,
// lane 1 for the source lookup), forwards the writes that the storage does not hold yet,
// compares the four ways and returns one registered per-lookup result, and for lane 0 the
// first invalid way and, for an aging visit, the visited entry's state with its forwarded hit
// bit. Holds the hit bits of its entries packed into words (bit writes by read-modify-write of
// the word that each slot reads at stage R); serves table-access reads on lane 0 in idle slots.
// An entry is stored in stored_entry_w(CFG) bits (index bits no resolvable destination uses
// left out).
// Latency: key at stage H (cycle t) -> bucket read (stage R, t+1) -> compare at stage C (t+2)
// -> o_dres/o_sres, o_free, o_age valid at stage S (t+3).
// Hazards: at stage C the storage holds the writes up to cycle t+1-store_fwd_regs(CFG); the
// later writes up to stage C's own cycle (registered here, and the write port) are
// substituted way by way (their match and attributes), the latest last; hit bits of an aging
// visit likewise. Writes from stage S on are not seen.
// Handshakes: none; the engine's stage valids (i_h_vld, i_r_vld, i_c_vld: lookup or
// maintenance slot) drive it. Table-access reads (i_mrd_re) come only in free slots.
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
    // Lane 0 reads bucket i_h_bkt instead of the hash (aging visit)
    input  logic                       i_h_bkt_sel,
    input  logic        [      BW-1:0] i_h_bkt,
    // Maintenance slot at stage R (lane 0 hit word); aging visit at stage C and its way
    input  logic                       i_op_r,
    input  logic                       i_age_c,
    input  logic        [EM_WAY_W-1:0] i_age_way_c,
    input  logic                       i_r_vld,
    input  logic                       i_c_vld,
    input  em_key_t                    i_dkey_c,
    input  em_key_t                    i_skey_c,
    // Entry write executed this cycle (already selected for this table)
    input  logic                       i_wr_vld,
    input  logic        [      BW-1:0] i_wr_bucket,
    input  logic        [EM_WAY_W-1:0] i_wr_way,
    input  em_entry_t                  i_wr_entry,
    // Table-access read: one that may fire in the next cycle (stage H, RAM banks), one
    // firing now (free slots, no write executing); lane 0 and the hit bits, data next cycle
    input  logic                       i_mrd_nxt,
    input  logic        [      BW-1:0] i_mrd_nxt_bucket,
    input  logic                       i_mrd_re,
    input  logic        [      BW-1:0] i_mrd_bucket,
    input  logic        [      IW-1:0] i_mrd_hit_addr,
    output em_entry_t                  o_mrd_ways      [EM_WAYS],
    output logic                       o_mrd_hit,
    // Hit-bit write at stage S (entry of the stage-S slot), or init clear of its word
    input  logic                       i_hit_we,
    input  logic                       i_hit_init,
    input  logic        [      IW-1:0] i_hit_waddr,
    input  logic                       i_hit_wdata,
    // Results at stage S
    output em_tbl_res_t                o_dres,
    output em_tbl_res_t                o_sres,
    output logic        [      BW-1:0] o_dbucket_s,
    output logic        [      BW-1:0] o_sbucket_s,
    // Lane 0 at stage S: first invalid way of the bucket, state of the visited entry
    output em_free_t                   o_free_s,
    output em_age_st_t                 o_age_s
);

  localparam int unsigned NLKP = 2;  // lane 0: destination, 1: source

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
    h_nxt[0] = i_h_bkt_sel ? i_h_bkt : BW'(em_hash(TBL, i_dkey, BW));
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
  // Stage R: entry storage (ita_em_store), lane 0 also serving table-access reads
  // -----------------------------------------------------------------------------------------
  // An entry is stored in SEW bits: the index bits that no destination the resolver can act
  // on uses are left out (ita_em_pkg::stored_entry_w) and read back as zero.
  localparam int unsigned SEW = stored_entry_w(CFG);

  em_entry_t           rdata    [NLKP][EM_WAYS];
  logic      [SEW-1:0] sways    [NLKP][EM_WAYS];
  // wword: the write as the storage holds it; wr_entry: the same as an entry, for forwarding.
  logic      [SEW-1:0] wword;
  em_entry_t           wr_entry;

  assign wword    = SEW'(entry_pack(CFG, i_wr_entry));
  assign wr_entry = entry_unpack(CFG, EM_ENTRY_W'(wword));

  ita_em_store #(
      .CFG(CFG)
  ) u_store (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_h_vld      (i_h_vld),
      .i_h_bkt      (h_nxt),
      .i_mrd_nxt    (i_mrd_nxt),
      .i_mrd_nxt_bkt(i_mrd_nxt_bucket),
      .i_r_vld      (i_r_vld),
      .i_r_bkt      (h_r),
      .i_mrd_bkt    (i_mrd_bucket),
      .i_wr_vld     (i_wr_vld),
      .i_wr_bucket  (i_wr_bucket),
      .i_wr_way     (i_wr_way),
      .i_wr_word    (wword),
      .o_ways       (sways)
  );

  always_comb begin
    for (int l = 0; l < NLKP; l++) begin
      for (int w = 0; w < EM_WAYS; w++) begin
        rdata[l][w] = entry_unpack(CFG, EM_ENTRY_W'(sways[l][w]));
      end
    end
  end

  // Hit bits, packed HWW entries (HWW / 4 buckets) to a word. A bit write is a read-modify-
  // write: every lookup or slot reads the word of its bucket at stage R (the source lane's
  // for a lookup, lane 0's for a maintenance slot), stage C forwards the word writes of stage
  // R's and stage C's cycles, and stage S writes the word back with the one bit changed. Only
  // the slot at stage S writes in its cycle, so no write is lost. Table-access reads use the
  // read port in free slots (no lookup or slot at stage R).
  localparam int unsigned NENT = EM_WAYS * CFG.MAC_BUCKETS;
  localparam int unsigned HWW = (NENT >= 64) ? 32 : NENT / 2;  // entries per hit word
  localparam int unsigned HD = NENT / HWW;  // hit words
  localparam int unsigned HBW = $clog2(HWW);  // bit index in a hit word
  localparam int unsigned HAW = IW - HBW;  // hit word address

  if (HWW < EM_WAYS || HD < 2 || !is_pow2(HWW)) begin : g_hit_chk
    $error("ita_em_table: hit words must hold whole buckets and be at least two");
  end

  logic           hit_re;
  logic [HAW-1:0] hit_raddr;
  logic [HWW-1:0] hit_rdata;
  logic           hw_we;
  logic [HAW-1:0] hw_addr;
  logic [HWW-1:0] hw_word;
  logic [HAW-1:0] hra_c_r;  // word read by the slot now at stage C
  logic [HBW-1:0] mrd_bit_r;  // bit of the table-access read in its data cycle

  // Word address of an entry index {bucket, way}: its bits above the bit index.
  function automatic logic [HAW-1:0] hword_of(logic [IW-1:0] idx);
    return HAW'(idx >> HBW);
  endfunction

  always_comb begin
    hit_re = i_r_vld || i_mrd_re;
    if (i_op_r) begin
      hit_raddr = hword_of({h_r[0], EM_WAY_W'(0)});
    end else if (i_r_vld) begin
      hit_raddr = hword_of({h_r[1], EM_WAY_W'(0)});
    end else begin
      hit_raddr = hword_of(i_mrd_hit_addr);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_r_vld) begin
      hra_c_r <= hit_raddr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_mrd_re) begin
      mrd_bit_r <= i_mrd_hit_addr[HBW-1:0];
    end
  end

  assign o_mrd_hit = hit_rdata[mrd_bit_r];

  ita_ram_1r1w #(
      .W(HWW),
      .D(HD)
  ) u_hit_ram (
      .i_clk  (i_clk),
      .i_re   (hit_re),
      .i_raddr(hit_raddr),
      .o_rdata(hit_rdata),
      .i_we   (hw_we),
      .i_waddr(hw_addr),
      .i_wdata(hw_word)
  );

  // The hit word written in stage R's cycle, for forwarding at stage C.
  logic           hw1_vld_r;
  logic [HAW-1:0] hw1_addr_r;
  logic [HWW-1:0] hw1_word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hw1_vld_r <= 1'b0;
    end else begin
      hw1_vld_r <= hw_we;
    end
  end

  always_ff @(posedge i_clk) begin
    if (hw_we) begin
      hw1_addr_r <= hw_addr;
      hw1_word_r <= hw_word;
    end
  end

  // Stage C: the slot's hit word after every write before stage S; registered for stage S.
  logic [HWW-1:0] hword_c;
  logic [HWW-1:0] hword_s_r;
  logic [HAW-1:0] hra_s_r;

  always_comb begin
    hword_c = hit_rdata;
    if (hw1_vld_r && hw1_addr_r == hra_c_r) begin
      hword_c = hw1_word_r;
    end
    if (hw_we && hw_addr == hra_c_r) begin
      hword_c = hw_word;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_c_vld) begin
      hword_s_r <= hword_c;
      hra_s_r   <= hra_c_r;
    end
  end

  // Stage S: the word of the slot at stage S with the one bit changed; the init sweep clears.
  always_comb begin
    hw_we = i_hit_we;
    hw_addr = hword_of(i_hit_waddr);
    hw_word = hword_s_r;
    hw_word[i_hit_waddr[HBW-1:0]] = i_hit_wdata;
    if (i_hit_init) begin
      hw_word = '0;
    end
  end

  // Writes for forwarding at stage C: source 0 is the write executing this cycle, source k
  // (1 to NFWD) the write executed k cycles ago, kept in registers; the storage holds, at
  // stage C, every write older than source NFWD (ita_em_pkg::store_fwd_regs).
  localparam int unsigned NFWD = store_fwd_regs(CFG);
  localparam int unsigned NFS = NFWD + 1;

  logic                     fs_vld   [NFS];
  logic      [      BW-1:0] fs_bucket[NFS];
  logic      [EM_WAY_W-1:0] fs_way   [NFS];
  logic      [     SEW-1:0] fs_word  [NFS];
  em_entry_t                fs_entry [NFS];

  assign fs_vld[0]    = i_wr_vld;
  assign fs_bucket[0] = i_wr_bucket;
  assign fs_way[0]    = i_wr_way;
  assign fs_word[0]   = wword;

  for (genvar k = 1; k < NFS; k++) begin : g_fwd_reg
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        fs_vld[k] <= 1'b0;
      end else begin
        fs_vld[k] <= fs_vld[k-1];
      end
    end

    always_ff @(posedge i_clk) begin
      if (fs_vld[k-1]) begin
        fs_bucket[k] <= fs_bucket[k-1];
        fs_way[k]    <= fs_way[k-1];
        fs_word[k]   <= fs_word[k-1];
      end
    end
  end

  for (genvar k = 0; k < NFS; k++) begin : g_fwd_entry
    assign fs_entry[k] = entry_unpack(CFG, EM_ENTRY_W'(fs_word[k]));
  end

  // Table-access read data (lane 0 in the cycle after the read fired in cycle c): the storage
  // holds every write up to c-1-NFWD; sources 2 to NFWD (the writes of c-1 back to
  // c+1-NFWD) are applied, oldest first. No write executes in cycle c itself (the read fires
  // only in a cycle without one), so source 1 is never needed.
  if (NFWD >= 2) begin : g_mrd_fwd
    logic [BW-1:0] mrd_bucket_r;

    always_ff @(posedge i_clk) begin
      if (i_mrd_re) begin
        mrd_bucket_r <= i_mrd_bucket;
      end
    end

    always_comb begin
      o_mrd_ways = rdata[0];
      for (int k = NFS - 1; k >= 2; k--) begin
        if (fs_vld[k] && fs_bucket[k] == mrd_bucket_r) begin
          o_mrd_ways[fs_way[k]] = fs_entry[k];
        end
      end
    end
  end else begin : g_mrd
    assign o_mrd_ways = rdata[0];
  end

  // -----------------------------------------------------------------------------------------
  // Stage C: forwarding, 4-way compare, lowest matching way
  // -----------------------------------------------------------------------------------------
  // Forwarding is applied to the compare results and to the entry attributes, not to whole
  // entries: the key of a forwarded entry is compared once per lookup (one comparator per
  // write register and lookup instead of a 76-bit multiplexer per way), and a way whose
  // bucket and way a write hits takes that write's match and attributes. The write of stage
  // C's cycle wins over the one registered in stage R's cycle; both win over the RAM word.
  typedef struct packed {
    logic     valid;
    logic     is_static;
    logic     mirror;
    logic     copy_cpu;
    em_dest_t dest;
  } way_attr_t;

  // The key bits of the entry are compared, not carried.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic way_attr_t attr_of(em_entry_t e);
    way_attr_t a;
    a.valid     = e.valid;
    a.is_static = e.is_static;
    a.mirror    = e.mirror;
    a.copy_cpu  = e.copy_cpu;
    a.dest      = e.dest;
    return a;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  way_attr_t attr[NLKP][EM_WAYS];
  logic match[NLKP][EM_WAYS];
  logic fmatch[NLKP][NFS];  // the lane's key matches the entry of forwarding source k
  em_tbl_res_t res_nxt[NLKP];
  em_tbl_res_t res_r[NLKP];
  em_key_t key_c[NLKP];

  assign key_c[0] = i_dkey_c;
  assign key_c[1] = i_skey_c;

  // Sources from the oldest to the newest: a later write to the same way replaces an earlier.
  always_comb begin
    for (int l = 0; l < NLKP; l++) begin
      for (int k = 0; k < NFS; k++) begin
        fmatch[l][k] = fs_entry[k].valid && (fs_entry[k].key == key_c[l]);
      end
      for (int w = 0; w < EM_WAYS; w++) begin
        attr[l][w]  = attr_of(rdata[l][w]);
        match[l][w] = rdata[l][w].valid && (rdata[l][w].key == key_c[l]);
        for (int k = NFS - 1; k >= 0; k--) begin
          if (fs_vld[k] && fs_bucket[k] == h_c_r[l] && fs_way[k] == EM_WAY_W'(w)) begin
            attr[l][w]  = attr_of(fs_entry[k]);
            match[l][w] = fmatch[l][k];
          end
        end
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
          res_nxt[l].dest      = attr[l][w].dest;
          res_nxt[l].is_static = attr[l][w].is_static;
          res_nxt[l].mirror    = attr[l][w].mirror;
          res_nxt[l].copy_cpu  = attr[l][w].copy_cpu;
        end
      end
    end
  end

  // Lane 0: first invalid way (learn insert), and the visited entry with its hit bit as it
  // stands after the hit-bit writes of stage R's and stage C's cycles (aging visit).
  em_free_t             free_nxt;
  em_free_t             free_r;
  em_age_st_t           age_nxt;
  em_age_st_t           age_r;
  logic       [HBW-1:0] age_bit_c;  // bit of the visited entry in its hit word

  always_comb begin
    free_nxt = '0;
    for (int w = EM_WAYS - 1; w >= 0; w--) begin
      if (!attr[0][w].valid) begin
        free_nxt.vld = 1'b1;
        free_nxt.way = EM_WAY_W'(w);
      end
    end
  end

  assign age_bit_c = HBW'({h_c_r[0], i_age_way_c});

  always_comb begin
    age_nxt.valid     = attr[0][i_age_way_c].valid;
    age_nxt.is_static = attr[0][i_age_way_c].is_static;
    age_nxt.hit       = hword_c[age_bit_c];
  end

  always_ff @(posedge i_clk) begin
    if (i_c_vld) begin
      res_r  <= res_nxt;
      free_r <= free_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_age_c) begin
      age_r <= age_nxt;
    end
  end

  assign o_dres   = res_r[0];
  assign o_sres   = res_r[1];
  assign o_free_s = free_r;
  assign o_age_s  = age_r;

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
  a_mrd_idle_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mrd_re |-> !i_r_vld)
  else $error("ita_em_table: table-access read in a cycle with a lookup or slot at stage R");

  a_mrd_no_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mrd_re |-> !i_wr_vld)
  else $error("ita_em_table: table-access read in a cycle with an entry write");

  a_age_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (!i_op_r || i_r_vld) && (!i_age_c || i_c_vld))
  else $error("ita_em_table: maintenance slot outside a pipeline slot");

  a_hit_rmw_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_hit_we && !i_hit_init |-> (hw_addr == hra_s_r))
  else $error("ita_em_table: hit-bit write outside the word of the slot at stage S");

  a_mrd_hit_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_mrd_re |-> (i_mrd_hit_addr[IW-1:EM_WAY_W] == i_mrd_bucket))
  else $error("ita_em_table: hit-bit read address and bucket read address differ");

  // A valid port or group entry is stored with its whole index (every destination the
  // resolver can act on fits the stored bits); only discard, trap and invalid entries can
  // carry index bits that are not stored.
  a_wr_index_stored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_wr_vld && i_wr_entry.valid &&
                   (i_wr_entry.dest.kind == EMD_PORT || i_wr_entry.dest.kind == EMD_GROUP) |->
                   (wr_entry == i_wr_entry))
  else $error("ita_em_table: a port or group entry written with index bits that are not stored");

endmodule : ita_em_table
