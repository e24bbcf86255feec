// Invariant proof of the deliberate test bug m01 (dv/mutants/mutants.tsv). The fault changes
// one comparison of ita_rsv_tables: a table's second bound on the table-access index
// (ta_in_range, idx < D) becomes idx <= D; it only gates the RAM's read and write enables of
// a granted access (ta_rd_go, ta_wr_go), and the two differ only for an index equal to the
// table's size. This checker runs the RTL as written (u_gold) from a reset in the first cycle
// on, every input free, and o_ok is low in a cycle after the first where the access it holds
// (not refused at capture), and so every access it grants, has an index at or above the
// size of its table (the resolver chapter's table sizes for the configuration). With the
// index below the size it is below 2 to the power of the table's index width as well, so the
// comparison as written and the mutated one agree in every cycle that uses them, and the
// mutated copy is equivalent to the RTL as written. The proof (m01.sby, k-induction) asserts
// o_ok.
module ita_mut_m01_inv
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_rsv_pkg::*;
#(
    parameter  bit          EDGE = 1'b0,                       // the Edge-switch, else Lab-min
    localparam cfg_t        CFG  = EDGE ? CFG_EDGE : CFG_LAB,
    localparam int unsigned PAW  = idx_w(all_ports(CFG)),
    localparam int unsigned VAW  = idx_w(CFG.VLANS),
    localparam int unsigned NAW  = idx_w(CFG.NHOPS),
    localparam int unsigned GAW  = idx_w(CFG.NGROUPS)
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_port_re,
    input  logic    [PAW-1:0] i_port_addr,
    input  logic              i_dscp_re,
    input  logic    [    5:0] i_dscp_addr,
    input  logic              i_vlan_re,
    input  logic    [VAW-1:0] i_vlan_addr,
    input  logic              i_pcp_re,
    input  logic    [    2:0] i_pcp_addr,
    input  logic              i_nhop_re,
    input  logic    [NAW-1:0] i_nhop_addr,
    input  logic              i_group_re,
    input  logic    [GAW-1:0] i_group_addr,
    input  ta_req_t           i_ta_req,
    output logic              o_ok
);
  // The proof's only initial value: reset is forced in the first cycle, the check starts in
  // the second. Every other register starts from any value.
  logic        started_r = 1'b0;
  logic        rst_n;
  int unsigned size;  // entries of the table of the access held

  assign rst_n = i_rst_n && started_r;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  ita_rsv_tables #(
      .CFG(CFG)
  ) u_gold (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_port_re   (i_port_re),
      .i_port_addr (i_port_addr),
      .o_port      (),
      .i_dscp_re   (i_dscp_re),
      .i_dscp_addr (i_dscp_addr),
      .o_dscp_tc   (),
      .i_vlan_re   (i_vlan_re),
      .i_vlan_addr (i_vlan_addr),
      .o_vlan      (),
      .i_pcp_re    (i_pcp_re),
      .i_pcp_addr  (i_pcp_addr),
      .o_pcp_tc    (),
      .i_nhop_re   (i_nhop_re),
      .i_nhop_addr (i_nhop_addr),
      .o_nhop      (),
      .i_group_re  (i_group_re),
      .i_group_addr(i_group_addr),
      .o_group     (),
      .o_config    (),
      .o_egr_mirror(),
      .i_ta_req    (i_ta_req),
      .o_ta_rsp    (),
      .o_ta_stall  (),
      .o_init_done ()
  );

  // Table numbers of ita_rsv_tables: port, DSCP map, VLAN, PCP map, next hop, group, config
  always_comb begin
    case (32'(u_gold.ta.sel))
      0: size = all_ports(CFG);
      1: size = 64;
      2: size = CFG.VLANS;
      3: size = 8;
      4: size = CFG.NHOPS;
      5: size = CFG.NGROUPS;
      default: size = 1;
    endcase
  end

  // The access held (captured, not refused at capture) has its index below its table's size:
  // this implies the property for the granted accesses and is inductive.
  assign o_ok = !started_r || !(u_gold.ta_vld && !u_gold.ta.err && (32'(u_gold.ta.idx) >= size));
endmodule
