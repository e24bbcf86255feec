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
  logic      [N-1:0] valid_r;
  logic      [N-1:0] valid_nxt;
  em_entry_t         ent_r     [N];
  em_entry_t         ent_nxt   [N];
  logic      [N-1:0] hit_r;
  logic      [N-1:0] hit_nxt;

  always_comb begin
    valid_nxt = valid_r;
    for (int i = 0; i < N; i++) begin
      ent_nxt[i] = ent_r[i];
      ent_nxt[i].valid = valid_r[i];
      if (i_wr_vld && i_wr_slot == SW'(i)) begin
        ent_nxt[i]   = i_wr_entry;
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
        ent_r[i] <= i_wr_entry;
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // Stage C: parallel compare against the slots with this cycle's write applied
  // -----------------------------------------------------------------------------------------
  logic    [N-1:0] match_nxt[NLKP];
  logic    [N-1:0] match_r  [NLKP];
  em_key_t         key_c    [NLKP];

  assign key_c[0] = i_dkey_c;
  assign key_c[1] = i_skey_c;

  always_comb begin
    for (int l = 0; l < NLKP; l++) begin
      for (int i = 0; i < N; i++) begin
        match_nxt[l][i] = valid_nxt[i] && (ent_nxt[i].key == key_c[l]);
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
          res[l].dest = res[l].dest | ent_r[i].dest;
          res[l].is_static = res[l].is_static | ent_r[i].is_static;
          res[l].mirror = res[l].mirror | ent_r[i].mirror;
          res[l].copy_cpu = res[l].copy_cpu | ent_r[i].copy_cpu;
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
    o_rd_entry       = ent_r[i_rd_slot];
    o_rd_entry.valid = valid_r[i_rd_slot];
    o_rd_hit         = hit_r[i_rd_slot];
  end

  // An aging visit reads its slot at stage S: the slots and hit bits then hold every write
  // up to stage C's cycle (no entry write executes in a slot's stage S cycle, and no lookup
  // sets a hit bit then).
  always_comb begin
    o_age_s.valid     = valid_r[i_age_slot];
    o_age_s.is_static = ent_r[i_age_slot].is_static;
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

endmodule : ita_em_cam
