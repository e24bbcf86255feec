// ita_acl: ternary ACL: ingress access-control lookup of L2 to L4 fields against value/mask
// entries, the lowest matching index giving the action.
//
// Function: forms the key and the upper key from the parse result, the ingress port and the
// ingress VID (absent fields zero); the slot array (ita_acl_match) compares every slot and
// applies the IPv6 pair rule; the priority tree (ita_acl_prio) picks the lowest hit; the
// action RAM (one read for lookups, one write for commits) gives its action, the default
// action register answers a miss. Table access, staging, commit and the shadow RAMs are in
// ita_acl_ta (specification chapter "Ternary ACL").
// Latency: ACL_LATENCY = 8 cycles, fixed: lookup in cycle 0, key registered, compare in
// cycle 1, hit vector in cycle 2, priority levels in cycles 3 to 5, action RAM read in cycle
// 6, result registered in cycle 7, o_res and o_hit_evt valid in cycle 8. One lookup per cycle,
// never a stall.
// Handshakes: none on the lookup path; table access never takes a lookup slot.
module ita_acl
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_acl_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE
) (
    input  logic          i_clk,
    input  logic          i_rst_n,
    // Lookup (resolver stage 1) and result (ACL_LATENCY cycles later)
    input  logic          i_lkp_vld,
    input  parse_result_t i_lkp_res,
    input  port_t         i_lkp_port,
    input  vid_t          i_lkp_vid,
    output acl_result_t   o_res,
    // Hit event for the per-entry counters
    output acl_hit_evt_t  o_hit_evt,
    // Table-access bus
    input  ta_req_t       i_ta_req,
    output ta_rsp_t       o_ta_rsp,
    // Init sweep finished
    output logic          o_init_done
);

  localparam int unsigned NSLOTS = acl_slots(CFG);
  localparam int unsigned AW = $clog2(NSLOTS);

  if (!cfg_check(CFG) || !acl_cfg_check(CFG)) begin : g_cfg_error
    $error("ita_acl: configuration fails cfg_check or its slot count is not supported");
  end
  if (ACL_LATENCY != 8 || ACL_ACT_DELAY != 5) begin : g_lat_error
    $error("ita_acl: pipeline stages do not add up to ACL_LATENCY and ACL_ACT_DELAY");
  end

  // -----------------------------------------------------------------------------------------
  // Valid and frame length along the pipeline (index = cycle)
  // -----------------------------------------------------------------------------------------
  logic [ACL_LATENCY-1:1] vld_r;
  len_t                   len_r [1:ACL_LATENCY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vld_r <= '0;
    end else begin
      vld_r <= {vld_r[ACL_LATENCY-2:1], i_lkp_vld};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_lkp_vld) begin
      len_r[1] <= i_lkp_res.meta.len;
    end
  end

  for (genvar k = 2; k <= ACL_LATENCY; k++) begin : g_len
    always_ff @(posedge i_clk) begin
      if (vld_r[k-1]) begin
        len_r[k] <= len_r[k-1];
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // Cycle 0: key
  // -----------------------------------------------------------------------------------------
  acl_key_t                 key_r;
  logic     [ACL_KEY_W-1:0] ukey_r;

  always_ff @(posedge i_clk) begin
    if (i_lkp_vld) begin
      key_r  <= acl_key(i_lkp_res, i_lkp_port, i_lkp_vid);
      ukey_r <= acl_ukey(i_lkp_res);
    end
  end

  // -----------------------------------------------------------------------------------------
  // Cycles 1, 2: slot array; cycles 3 to 5: priority tree
  // -----------------------------------------------------------------------------------------
  logic                    cm_we;
  logic    [ACL_IDX_W-1:0] cm_slot;
  logic                    cm_ipv6;
  logic                    cm_valid;
  acl_vm_t                 stg_a;
  acl_vm_t                 stg_b;
  logic    [   NSLOTS-1:0] upper;
  logic    [   NSLOTS-1:0] hit_vec;

  ita_acl_match #(
      .CFG   (CFG),
      .NSLOTS(NSLOTS)
  ) u_match (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_vld     (vld_r[1]),
      .i_key     (key_r),
      .i_ukey    (ukey_r),
      .o_hit     (hit_vec),
      .i_cm_we   (cm_we),
      .i_cm_slot (cm_slot),
      .i_cm_ipv6 (cm_ipv6),
      .i_cm_valid(cm_valid),
      .i_stg_a   (stg_a),
      .i_stg_b   (stg_b),
      .o_upper   (upper)
  );

  logic                 pr_vld;
  logic                 pr_hit;
  logic [ACL_IDX_W-1:0] pr_index;

  ita_acl_prio #(
      .NSLOTS(NSLOTS)
  ) u_prio (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_vld  (vld_r[3]),
      .i_hit  (hit_vec),
      .o_vld  (pr_vld),
      .o_hit  (pr_hit),
      .o_index(pr_index)
  );

  // -----------------------------------------------------------------------------------------
  // Cycle 6: action RAM read; cycle 7: result
  // -----------------------------------------------------------------------------------------
  logic                        act_we;
  logic        [       AW-1:0] act_waddr;
  acl_action_t                 act_wdata;
  acl_action_t                 act_rdata;
  acl_action_t                 dflt;
  logic                        hit7_r;
  logic        [ACL_IDX_W-1:0] index7_r;

  ita_ram_1r1w #(
      .W(ACL_ACT_W),
      .D(NSLOTS)
  ) u_action (
      .i_clk  (i_clk),
      .i_re   (pr_vld && pr_hit),
      .i_raddr(pr_index[AW-1:0]),
      .o_rdata(act_rdata),
      .i_we   (act_we),
      .i_waddr(act_waddr),
      .i_wdata(act_wdata)
  );

  always_ff @(posedge i_clk) begin
    if (pr_vld) begin
      hit7_r   <= pr_hit;
      index7_r <= pr_index;
    end
  end

  acl_result_t res_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_r.vld <= 1'b0;
    end else begin
      res_r.vld <= vld_r[7];
    end
  end

  always_ff @(posedge i_clk) begin
    if (vld_r[7]) begin
      res_r.hit    <= hit7_r;
      res_r.index  <= hit7_r ? index7_r : '0;
      res_r.action <= hit7_r ? act_rdata : dflt;
    end
  end

  assign o_res = res_r.vld ? res_r : '0;

  assign o_hit_evt = '{
          vld: res_r.vld && res_r.hit,
          idx: (res_r.vld && res_r.hit) ? res_r.index : '0,
          bytes: (res_r.vld && res_r.hit) ? len_r[ACL_LATENCY] : '0
      };

  // -----------------------------------------------------------------------------------------
  // Table access
  // -----------------------------------------------------------------------------------------
  ita_acl_ta #(
      .CFG   (CFG),
      .NSLOTS(NSLOTS)
  ) u_ta (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_ta_req   (i_ta_req),
      .o_ta_rsp   (o_ta_rsp),
      .o_init_done(o_init_done),
      .o_cm_we    (cm_we),
      .o_cm_slot  (cm_slot),
      .o_cm_ipv6  (cm_ipv6),
      .o_cm_valid (cm_valid),
      .o_stg_a    (stg_a),
      .o_stg_b    (stg_b),
      .i_upper    (upper),
      .o_act_we   (act_we),
      .o_act_addr (act_waddr),
      .o_act_wdata(act_wdata),
      .o_dflt     (dflt)
  );

  // The parse result carries more than the key uses (offsets, TTL, labels, inject fields).
  logic unused_res_bits;
  assign unused_res_bits = ^{i_lkp_res, pr_index};

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
  a_fixed_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lkp_vld |-> ##(ACL_LATENCY) o_res.vld)
  else $error("ita_acl: result not ACL_LATENCY cycles after its lookup");

  a_no_spurious_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_res.vld |-> $past(
      i_lkp_vld, ACL_LATENCY
  ))
  else $error("ita_acl: result without a lookup");

  a_index_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_res.vld && o_res.hit |-> (32'(o_res.index) < NSLOTS))
  else $error("ita_acl: hit index out of range");

  a_event_with_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_hit_evt.vld == (o_res.vld && o_res.hit))
  else $error("ita_acl: hit event without a hit result, or a hit without its event");

endmodule : ita_acl
