// ita_acl_match: slot array of the ternary ACL: stored slots, compare and pair rule.
//
// Function: NSLOTS slots of ACL_KEY_W bits in flops (clock-gated per slot), each key bit kept
// as "key bit 0 matches" (z) and "key bit 1 matches" (o), converted at the commit. A
// commit writes slot i_cm_slot from staging A (and, for an IPv6 entry, the odd slot above it
// from staging B as its upper half) at one clock edge; a single-slot commit into a pair that
// held an IPv6 entry invalidates the partner slot at the same edge. Lookup: every slot
// compares the key (an upper half: the upper key in bits 255:ACL_UKEY_LSB) in ACL_CHUNKS
// chunks; slot match and the pair rule give the hit vector (specification chapter "Ternary
// ACL", sections "Slots and entries" and "Commit and atomicity").
// Latency: key in cycle 1 (i_vld), chunk results registered, hit vector o_hit valid in
// cycle 3 (two registers). All slot state of a lookup is sampled in its cycle 1.
// Handshakes: none; i_cm_we is a one-cycle pulse.
module ita_acl_match
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_acl_pkg::*;
#(
    parameter cfg_t        CFG    = CFG_EDGE,
    parameter int unsigned NSLOTS = acl_slots(CFG)
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // Lookup: key and upper key in cycle 1, hit vector in cycle 3
    input  logic                    i_vld,
    input  logic    [ACL_KEY_W-1:0] i_key,
    input  logic    [ACL_KEY_W-1:0] i_ukey,
    output logic    [   NSLOTS-1:0] o_hit,
    // Commit (one-cycle pulse) from table access
    input  logic                    i_cm_we,
    input  logic    [ACL_IDX_W-1:0] i_cm_slot,
    input  logic                    i_cm_ipv6,
    input  logic                    i_cm_valid,
    input  acl_vm_t                 i_stg_a,
    input  acl_vm_t                 i_stg_b,
    // Upper-half bit of every slot, as it is now
    output logic    [   NSLOTS-1:0] o_upper
);

  localparam int unsigned K = ACL_KEY_W;
  localparam int unsigned C = ACL_CHUNKS;
  localparam int unsigned CW = ACL_CHUNK_W;

  if (NSLOTS < 2 || NSLOTS % 2 != 0 || NSLOTS > ACL_MAX_SLOTS) begin : g_param_error
    $error("ita_acl_match: NSLOTS must be even, 2 to ACL_MAX_SLOTS");
  end
  if (ACL_UKEY_LSB != CW) begin : g_chunk_error
    $error("ita_acl_match: the bits an upper half does not compare must be chunk 0");
  end

  // -----------------------------------------------------------------------------------------
  // Commit: staging converted to match bits, slot decode
  // -----------------------------------------------------------------------------------------
  // Even slots load from staging A; odd slots from one shared bus: staging B for the upper
  // half of an IPv6 commit, else staging A (so no slot needs a multiplexer of its own).
  acl_vm_t         odd_src;
  logic    [K-1:0] z_even;  // key bit 0 matches
  logic    [K-1:0] o_even;  // key bit 1 matches
  logic    [K-1:0] z_odd;
  logic    [K-1:0] o_odd;

  assign odd_src = i_cm_ipv6 ? i_stg_b : i_stg_a;
  assign z_even  = ~i_stg_a.mask | ~i_stg_a.value;
  assign o_even  = ~i_stg_a.mask | i_stg_a.value;
  assign z_odd   = ~odd_src.mask | ~odd_src.value;
  assign o_odd   = ~odd_src.mask | odd_src.value;

  logic [NSLOTS-1:0] dec;  // slot e is the commit's slot

  always_comb begin
    dec = '0;
    for (int unsigned e = 0; e < NSLOTS; e++) begin
      dec[e] = i_cm_we && (32'(i_cm_slot) == e);
    end
  end

  logic [NSLOTS-1:0] valid_r;
  logic [NSLOTS-1:0] upper_r;  // only odd slots are ever set

  assign o_upper = upper_r;

  // -----------------------------------------------------------------------------------------
  // Slots
  // -----------------------------------------------------------------------------------------
  logic [NSLOTS-1:0][C-1:0] part_r;  // chunk results of cycle 1 (chunk 0 with the valid bit)
  logic [NSLOTS-1:0]        up_r;  // upper-half bit sampled in cycle 1

  for (genvar e = 0; e < NSLOTS; e++) begin : g_slot
    localparam bit ODD = (e % 2) == 1;
    logic         sel_a;  // written from staging A
    logic         sel_b;  // written from staging B (upper half of an IPv6 entry)
    logic         kill;  // invalidated: its partner takes a single entry
    logic [K-1:0] z_r;
    logic [K-1:0] o_r;
    logic [K-1:0] key;
    logic [K-1:0] m;
    logic [C-1:0] chunk;

    assign sel_a = dec[e];
    assign sel_b = ODD && dec[e^1] && i_cm_ipv6;
    assign kill  = dec[e^1] && !i_cm_ipv6 && upper_r[e|1];

    // The stored bits change only at a commit of this slot: a clock gate per slot instead
    // of a write-enable multiplexer per flop.
    logic gclk;

    ita_acl_clk_gate u_cg (
        .i_clk (i_clk),
        .i_en  (sel_a || sel_b),
        .o_gclk(gclk)
    );

    always_ff @(posedge gclk) begin
      z_r <= ODD ? z_odd : z_even;
      o_r <= ODD ? o_odd : o_even;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r[e] <= 1'b0;
        upper_r[e] <= 1'b0;
      end else if (sel_a || sel_b || kill) begin
        valid_r[e] <= (sel_a || sel_b) && i_cm_valid;
        upper_r[e] <= sel_b && i_cm_valid;
      end
    end

    // An upper half compares the upper key above chunk 0 and does not compare chunk 0.
    if (ODD) begin : g_odd
      assign key = upper_r[e] ? {i_ukey[K-1:CW], i_key[CW-1:0]} : i_key;
    end else begin : g_even
      assign key = i_key;
    end

    assign m = (key & o_r) | (~key & z_r);

    for (genvar c = 0; c < C; c++) begin : g_chunk
      if (c == 0) begin : g_first
        assign chunk[c] = ((&m[c*CW+:CW]) || upper_r[e]) && valid_r[e];
      end else begin : g_other
        assign chunk[c] = &m[c*CW+:CW];
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_vld) begin
        part_r[e] <= chunk;
        up_r[e]   <= upper_r[e];
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // Cycle 2: slot match and pair rule
  // -----------------------------------------------------------------------------------------
  logic              vld2_r;
  logic [NSLOTS-1:0] hit;
  logic [NSLOTS-1:0] hit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vld2_r <= 1'b0;
    end else begin
      vld2_r <= i_vld;
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NSLOTS / 2; p++) begin
      hit[2*p]   = (&part_r[2*p]) && (!up_r[2*p+1] || (&part_r[2*p+1]));
      hit[2*p+1] = (&part_r[2*p+1]) && !up_r[2*p+1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (vld2_r) begin
      hit_r <= hit;
    end
  end

  assign o_hit = hit_r;

  // An upper half does not compare chunk 0: the upper key's low bits are not used.
  logic unused_ukey_bits;
  assign unused_ukey_bits = ^i_ukey[CW-1:0];

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
  for (genvar e = 0; e < NSLOTS; e += 2) begin : g_chk
    a_upper_odd_only :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !upper_r[e])
    else $error("ita_acl_match: upper-half bit set in even slot %0d", e);

    a_upper_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) upper_r[e+1] |-> valid_r[e+1])
    else $error("ita_acl_match: upper half of slot %0d not valid", e + 1);
  end

  a_ipv6_even :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cm_we && i_cm_ipv6 |-> !i_cm_slot[0])
  else $error("ita_acl_match: IPv6 commit at an odd slot");

  a_slot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cm_we |-> (32'(i_cm_slot) < NSLOTS))
  else $error("ita_acl_match: commit slot out of range");

endmodule : ita_acl_match
