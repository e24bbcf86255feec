// ita_em_cam: overflow CAM of the exact-match engine (CFG.MAC_CAM entries in flops).
//
// Function: every slot compared in parallel with the destination and the source key; the
// lowest matching slot wins. Holds one hit bit per slot. Gives the lowest invalid slot (learn
// insert) and the state of one slot (aging visit). Table-access slot reads are combinational
// (the engine registers them).
// Latency: keys at stage C (cycle t+2 of a lookup presented at t) -> match vectors
// registered -> o_dres/o_sres at stage S (t+3), muxed from the slots as they stand then.
// Hazards: the compare at stage C uses the slots with this cycle's write already applied,
// and stage S reads the slots after that write, so both stages see the same state: every
// write executed up to and including stage C's cycle, and none later.
// Hit bits: a lookup set (i_hit_set) and a maintenance-slot write (i_hit_mwe) never come in
// one cycle (both are issued at stage S, which holds either a lookup or a slot).
// Handshakes: none; the engine's stage valid (i_c_vld) and write strobes drive it.
module ita_em_cam
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_em_pkg::*;
#(
    parameter  cfg_t        CFG = CFG_EDGE,
    localparam int unsigned N   = CFG.MAC_CAM,
    localparam int unsigned SW  = slot_w(CFG)
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    // Lookup keys at stage C
    input  logic                 i_c_vld,
    input  em_key_t              i_dkey_c,
    input  em_key_t              i_skey_c,
    // Slot write executed this cycle (already selected for the CAM)
    input  logic                 i_wr_vld,
    input  logic        [SW-1:0] i_wr_slot,
    input  em_entry_t            i_wr_entry,
    // Maintenance read of one slot, combinational
    input  logic        [SW-1:0] i_rd_slot,
    output em_entry_t            o_rd_entry,
    output logic                 o_rd_hit,
    // Hit bits: lookup set at stage S, maintenance write
    input  logic                 i_hit_set,
    input  logic                 i_hit_mwe,
    input  logic        [SW-1:0] i_hit_mslot,
    input  logic                 i_hit_mval,
    // Results at stage S
    output em_tbl_res_t          o_dres,
    output em_tbl_res_t          o_sres,
    output logic        [SW-1:0] o_dslot_s,
    output logic        [SW-1:0] o_sslot_s,
    // Lowest invalid slot as of stage C, at stage S (learn insert)
    output logic                 o_free_vld_s,
    output logic        [SW-1:0] o_free_slot_s,
    // State of one slot at stage S (aging visit), combinational
    input  logic        [SW-1:0] i_age_slot,
    output em_age_st_t           o_age_s
);

  localparam int unsigned NLKP = 2;

  if (N < 1 || N > 64) begin : g_chk
    $error("ita_em_cam: MAC_CAM must be 1 to 64 (flops, parallel compare)");
  end

  // -----------------------------------------------------------------------------------------
  // Slots: valid bits are control state (reset); key and destination are datapath
  // -----------------------------------------------------------------------------------------
  // A slot stores SEW bits of its entry (ita_em_pkg::stored_entry_w: the index bits that no
  // destination the resolver can act on uses are left out and read back as zero).
  localparam int unsigned SEW = stored_entry_w(CFG);

  logic      [  N-1:0] valid_r;
  logic      [  N-1:0] valid_nxt;
  logic      [SEW-1:0] word_r    [N];
  em_entry_t           slot_ent  [N];
  logic      [  N-1:0] hit_r;
  logic      [  N-1:0] hit_nxt;

  // wr_sel: this cycle's write goes to the slot; wr_stored: the written entry as a slot
  // stores it (for an assertion).
  logic      [  N-1:0] wr_sel;
  em_entry_t           wr_stored;

  assign wr_stored = entry_unpack(CFG, entry_pack(CFG, i_wr_entry));

  always_comb begin
    valid_nxt = valid_r;
    for (int i = 0; i < N; i++) begin
      wr_sel[i] = i_wr_vld && i_wr_slot == SW'(i);
      if (wr_sel[i]) begin
        valid_nxt[i] = i_wr_entry.valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= valid_nxt;
    end
  end

  for (genvar i = 0; i < N; i++) begin : g_slot
    always_ff @(posedge i_clk) begin
      if (i_wr_vld && i_wr_slot == SW'(i)) begin
        word_r[i] <= SEW'(entry_pack(CFG, i_wr_entry));
      end
    end
    assign slot_ent[i] = entry_unpack(CFG, EM_ENTRY_W'(word_r[i]));
  end

  // -----------------------------------------------------------------------------------------
  // Stage C: parallel compare against the slots with this cycle's write applied
  // -----------------------------------------------------------------------------------------
  logic    [N-1:0] match_nxt[NLKP];
  logic    [N-1:0] match_r  [NLKP];
  em_key_t         key_c    [NLKP];

  assign key_c[0] = i_dkey_c;
  assign key_c[1] = i_skey_c;

  // The written entry's key is compared once per lookup; the slot it goes to takes that
  // match instead of its own (the same state as applying the write first).
  logic wr_match[NLKP];

  always_comb begin
    for (int l = 0; l < NLKP; l++) begin
      wr_match[l] = i_wr_entry.valid && (i_wr_entry.key == key_c[l]);
      for (int i = 0; i < N; i++) begin
        match_nxt[l][i] = wr_sel[i] ? wr_match[l] : (valid_r[i] && (slot_ent[i].key == key_c[l]));
      end
    end
  end

  // Lowest invalid slot with this cycle's write applied (the same state as the compare).
  logic          free_vld_nxt;
  logic [SW-1:0] free_slot_nxt;
  logic          free_vld_r;
  logic [SW-1:0] free_slot_r;

  always_comb begin
    free_vld_nxt  = 1'b0;
    free_slot_nxt = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (!valid_nxt[i]) begin
        free_vld_nxt  = 1'b1;
        free_slot_nxt = SW'(i);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_c_vld) begin
      match_r     <= match_nxt;
      free_vld_r  <= free_vld_nxt;
      free_slot_r <= free_slot_nxt;
    end
  end

  assign o_free_vld_s  = free_vld_r;
  assign o_free_slot_s = free_slot_r;

  // -----------------------------------------------------------------------------------------
  // Stage S: lowest matching slot, one-hot AND-OR mux of its destination
  // -----------------------------------------------------------------------------------------
  logic        [ N-1:0] first[NLKP];
  logic        [SW-1:0] slot [NLKP];
  em_tbl_res_t          res  [NLKP];

  always_comb begin
    for (int l = 0; l < NLKP; l++) begin
      logic seen;
      seen       = 1'b0;
      slot[l]    = '0;
      res[l]     = '0;
      res[l].hit = |match_r[l];
      for (int i = 0; i < N; i++) begin
        first[l][i] = match_r[l][i] && !seen;
        seen = seen || match_r[l][i];
        if (first[l][i]) begin
          slot[l] = slot[l] | SW'(i);
          res[l].dest = res[l].dest | slot_ent[i].dest;
          res[l].is_static = res[l].is_static | slot_ent[i].is_static;
          res[l].mirror = res[l].mirror | slot_ent[i].mirror;
          res[l].copy_cpu = res[l].copy_cpu | slot_ent[i].copy_cpu;
        end
      end
    end
  end

  assign o_dres    = res[0];
  assign o_sres    = res[1];
  assign o_dslot_s = slot[0];
  assign o_sslot_s = slot[1];

  // -----------------------------------------------------------------------------------------
  // Hit bits and maintenance read
  // -----------------------------------------------------------------------------------------
  always_comb begin
    hit_nxt = hit_r;
    if (i_hit_set) begin
      hit_nxt = hit_nxt | first[1];
    end
    if (i_hit_mwe) begin
      hit_nxt[i_hit_mslot] = i_hit_mval;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_r <= '0;
    end else begin
      hit_r <= hit_nxt;
    end
  end

  always_comb begin
    o_rd_entry       = slot_ent[i_rd_slot];
    o_rd_entry.valid = valid_r[i_rd_slot];
    o_rd_hit         = hit_r[i_rd_slot];
  end

  // An aging visit reads its slot at stage S: the slots and hit bits then hold every write
  // up to stage C's cycle (no entry write executes in a slot's stage S cycle, and no lookup
  // sets a hit bit then).
  always_comb begin
    o_age_s.valid     = valid_r[i_age_slot];
    o_age_s.is_static = slot_ent[i_age_slot].is_static;
    o_age_s.hit       = hit_r[i_age_slot];
  end

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
  a_first_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(first[0]) && $onehot0(first[1]))
  else $error("ita_em_cam: lowest-slot select is not one-hot");

  a_hit_set_hits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hit_set |-> (|match_r[1]))
  else $error("ita_em_cam: hit-bit set without a source match");

  a_hit_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_hit_set && i_hit_mwe))
  else $error("ita_em_cam: lookup hit-bit set and maintenance hit-bit write in one cycle");

  a_slot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (!i_wr_vld || 32'(i_wr_slot) < N) && (!i_hit_mwe || 32'(i_hit_mslot) < N))
  else $error("ita_em_cam: slot index out of range");

  // A valid port or group entry is stored with its whole index (every destination the
  // resolver can act on fits the stored bits); only discard, trap and invalid entries can
  // carry index bits that are not stored.
  a_wr_index_stored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_wr_vld && i_wr_entry.valid &&
                   (i_wr_entry.dest.kind == EMD_PORT || i_wr_entry.dest.kind == EMD_GROUP) |->
                   (wr_stored == i_wr_entry))
  else $error("ita_em_cam: a port or group entry written with index bits that are not stored");

endmodule : ita_em_cam
