// ita_acl_prio: priority tree of the ternary ACL: the lowest set bit of the hit vector.
//
// Function: the hit vector (NSLOTS bits, padded with zeros to ACL_MAX_SLOTS = 8^3) goes
// through three levels of 8-input priority encoders: level A per group of 8 slots, level B
// per group of 8 level-A groups, level C over the level-B groups. Each level passes on
// whether any input is set and the index of the lowest one, extended by its own 3 bits.
// Latency: hit vector in cycle 3 (i_vld), one register per level, o_index in cycle 6.
// Handshakes: none.
module ita_acl_prio
  import ita_acl_pkg::*;
#(
    parameter int unsigned NSLOTS = 512
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    // Hit vector
    input  logic                 i_vld,
    input  logic [   NSLOTS-1:0] i_hit,
    // Lowest hit, three cycles later
    output logic                 o_vld,
    output logic                 o_hit,
    output logic [ACL_IDX_W-1:0] o_index
);

  localparam int unsigned R = ACL_RADIX;
  localparam int unsigned RW = $clog2(R);
  localparam int unsigned GA = ACL_MAX_SLOTS / R;  // level-A groups
  localparam int unsigned GB = GA / R;  // level-B groups

  if (NSLOTS < 2 || NSLOTS > ACL_MAX_SLOTS || R ** 3 != ACL_MAX_SLOTS) begin : g_param_error
    $error("ita_acl_prio: NSLOTS above ACL_MAX_SLOTS, or ACL_MAX_SLOTS not ACL_RADIX^3");
  end

  // Lowest set bit of eight; 0 when none is set.
  function automatic logic [RW-1:0] lowest(logic [R-1:0] v);
    logic [RW-1:0] idx;
    idx = '0;
    for (int i = R - 1; i >= 0; i--) begin
      if (v[i]) begin
        idx = RW'(i);
      end
    end
    return idx;
  endfunction

  logic [ACL_MAX_SLOTS-1:0] hit_pad;

  assign hit_pad = ACL_MAX_SLOTS'(i_hit);

  // -----------------------------------------------------------------------------------------
  // Valid pipeline
  // -----------------------------------------------------------------------------------------
  logic va_r;
  logic vb_r;
  logic vc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      va_r <= 1'b0;
      vb_r <= 1'b0;
      vc_r <= 1'b0;
    end else begin
      va_r <= i_vld;
      vb_r <= va_r;
      vc_r <= vb_r;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Level A: groups of 8 slots
  // -----------------------------------------------------------------------------------------
  logic [GA-1:0]         a_any_r;
  logic [GA-1:0][RW-1:0] a_idx_r;

  for (genvar g = 0; g < GA; g++) begin : g_lvl_a
    always_ff @(posedge i_clk) begin
      if (i_vld) begin
        a_any_r[g] <= |hit_pad[g*R+:R];
        a_idx_r[g] <= lowest(hit_pad[g*R+:R]);
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // Level B: groups of 8 level-A groups
  // -----------------------------------------------------------------------------------------
  logic [GB-1:0]           b_any_r;
  logic [GB-1:0][2*RW-1:0] b_idx_r;

  for (genvar g = 0; g < GB; g++) begin : g_lvl_b
    logic [RW-1:0] sel;

    assign sel = lowest(a_any_r[g*R+:R]);

    always_ff @(posedge i_clk) begin
      if (va_r) begin
        b_any_r[g] <= |a_any_r[g*R+:R];
        b_idx_r[g] <= {sel, a_idx_r[g*R+32'(sel)]};
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // Level C: over the level-B groups
  // -----------------------------------------------------------------------------------------
  logic [  RW-1:0] c_sel;
  logic            c_any_r;
  logic [3*RW-1:0] c_idx_r;

  assign c_sel = lowest(b_any_r);

  always_ff @(posedge i_clk) begin
    if (vb_r) begin
      c_any_r <= |b_any_r;
      c_idx_r <= {c_sel, b_idx_r[c_sel]};
    end
  end

  assign o_vld   = vc_r;
  assign o_hit   = vc_r && c_any_r;
  assign o_index = (vc_r && c_any_r) ? ACL_IDX_W'(c_idx_r) : '0;

  // -----------------------------------------------------------------------------------------
  // Assertions: flag and index are those of the lowest hit of the vector three cycles before,
  // found by a linear scan (simulation only; its logic drives nothing)
  // -----------------------------------------------------------------------------------------
  logic [ACL_IDX_W-1:0] scan_index;

  always_comb begin
    scan_index = '0;
    for (int i = ACL_MAX_SLOTS - 1; i >= 0; i--) begin
      if (hit_pad[i]) begin
        scan_index = ACL_IDX_W'(i);
      end
    end
  end

  a_hit_is_any :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_vld |-> o_hit == $past(|hit_pad, 3))
  else $error("ita_acl_prio: hit flag does not match the hit vector");

  a_index_lowest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hit |-> o_index == $past(
      scan_index, 3
  ))
  else $error("ita_acl_prio: index is not that of the lowest hit");

  a_index_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hit |-> (32'(o_index) < NSLOTS))
  else $error("ita_acl_prio: index out of range");

endmodule : ita_acl_prio
