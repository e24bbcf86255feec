// ita_rsv_tables: configuration tables of the action resolver and their table access.
//
// Function: the port table (TBL_RSV_PORT) and the DSCP map (TBL_RSV_DSCP_MAP), read by a
// packet at resolver stage 0; the VLAN table (TBL_RSV_VLAN) and the PCP map
// (TBL_RSV_PCP_MAP), read at stage 1; the next-hop table's forwarding half (TBL_RSV_NHOP) and
// the group table (TBL_RSV_GROUP), read at stage 9; each in a one-read one-write RAM. The
// configuration entry (TBL_RSV_CONFIG) and the egress mirror bits are also registers. A
// table-access write is served the cycle after the request and reaches its RAM one cycle
// later through a write register of its table (no shared register drives the write address
// and mask pins of every tile); packets never write. A read takes the table's read port in a
// cycle without a packet read of it, and after TA_CLAIM_WAIT cycles of waiting raises
// o_ta_stall (one cycle, again every TA_CLAIM_WAIT cycles) so that the input leaves a slot
// idle (ita_ta_front). An init sweep clears every table.
// Latency: packet read data the cycle after its read enable; table-access response two
// cycles after the access is served.
// Hazard: a packet reading an entry in the cycle its write is served or the cycle after gets
// the old entry (configuration, written with no ordering against traffic); an access after
// a write's response finds the write done.
// Handshakes: packet reads without ready; table access request and response one-cycle pulses.
module ita_rsv_tables
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_rsv_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE,
    localparam int unsigned PAW = idx_w(all_ports(CFG)),
    localparam int unsigned VAW = idx_w(CFG.VLANS),
    localparam int unsigned NAW = idx_w(CFG.NHOPS),
    localparam int unsigned GAW = idx_w(CFG.NGROUPS)
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // Stage 0 reads: port table and DSCP map
    input  logic                      i_port_re,
    input  logic        [    PAW-1:0] i_port_addr,
    output rsv_port_t                 o_port,
    input  logic                      i_dscp_re,
    input  logic        [        5:0] i_dscp_addr,
    output rsv_tc_t                   o_dscp_tc,
    // Stage 1 reads: VLAN table and PCP map
    input  logic                      i_vlan_re,
    input  logic        [    VAW-1:0] i_vlan_addr,
    output rsv_vlan_t                 o_vlan,
    input  logic                      i_pcp_re,
    input  logic        [        2:0] i_pcp_addr,
    output rsv_tc_t                   o_pcp_tc,
    // Stage 9 reads: next-hop forwarding half and group table
    input  logic                      i_nhop_re,
    input  logic        [    NAW-1:0] i_nhop_addr,
    output rsv_nhop_t                 o_nhop,
    input  logic                      i_group_re,
    input  logic        [    GAW-1:0] i_group_addr,
    output rsv_group_t                o_group,
    // Registers: configuration entry, egress mirror bit per port
    output rsv_config_t               o_config,
    output logic        [MAX_PORTS:0] o_egr_mirror,
    // Table-access bus
    input  ta_req_t                   i_ta_req,
    output ta_rsp_t                   o_ta_rsp,
    output logic                      o_ta_stall,
    // Init sweep finished
    output logic                      o_init_done
);

  // Table numbers inside this module; T_CFG is the register, the others are RAMs.
  localparam int unsigned NT = 6;
  localparam int unsigned T_PORT = 0;
  localparam int unsigned T_DSCP = 1;
  localparam int unsigned T_VLAN = 2;
  localparam int unsigned T_PCP = 3;
  localparam int unsigned T_NHOP = 4;
  localparam int unsigned T_GROUP = 5;
  localparam int unsigned T_CFG = 6;
  localparam int unsigned SEL_W = 3;
  localparam int unsigned AMAX = 12;  // widest table index (4,096 VLANs or next hops)
  localparam int unsigned WMAX = $bits(rsv_vlan_t);  // widest entry
  localparam int unsigned WAIT_CLAIM = TA_CLAIM_WAIT;
  localparam int unsigned NPA = all_ports(CFG);

  function automatic int unsigned tbl_d(int unsigned t);
    case (t)
      T_PORT:  return NPA;
      T_DSCP:  return DSCP_ENTRIES;
      T_VLAN:  return CFG.VLANS;
      T_NHOP:  return CFG.NHOPS;
      T_GROUP: return CFG.NGROUPS;
      T_CFG:   return 1;
      default: return PCP_ENTRIES;
    endcase
  endfunction

  function automatic int unsigned tbl_w(int unsigned t);
    case (t)
      T_PORT:  return $bits(rsv_port_t);
      T_VLAN:  return $bits(rsv_vlan_t);
      T_NHOP:  return $bits(rsv_nhop_t);
      T_GROUP: return $bits(rsv_group_t);
      default: return $bits(rsv_tc_t);
    endcase
  endfunction

  function automatic int unsigned max3(int unsigned a, int unsigned b, int unsigned c);
    int unsigned m;
    m = (a > b) ? a : b;
    return (m > c) ? m : c;
  endfunction

  localparam int unsigned INIT_N = max3(max3(CFG.VLANS, CFG.NHOPS, CFG.NGROUPS), DSCP_ENTRIES, NPA);
  localparam int unsigned INIT_W = idx_w(INIT_N);

  if (!cfg_check(
          CFG
      ) || VAW > AMAX || NAW > AMAX || $bits(
          rsv_nhop_t
      ) > WMAX || $bits(
          rsv_group_t
      ) > WMAX || $bits(
          rsv_port_t
      ) > WMAX) begin : g_cfg_error
    $error("ita_rsv_tables: configuration fails cfg_check or a table exceeds the index width");
  end

  // -----------------------------------------------------------------------------------------
  // Init sweep
  // -----------------------------------------------------------------------------------------
  logic              init_busy_r;
  logic              init_issued_r;  // the sweep's last write has been issued
  logic              init_done_r;  // ... and has left the write register
  logic [INIT_W-1:0] init_cnt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_busy_r   <= 1'b1;
      init_issued_r <= 1'b0;
      init_done_r   <= 1'b0;
      init_cnt_r    <= '0;
    end else begin
      if (init_busy_r) begin
        init_busy_r   <= (init_cnt_r != INIT_W'(INIT_N - 1));
        init_issued_r <= (init_cnt_r == INIT_W'(INIT_N - 1));
        init_cnt_r    <= init_cnt_r + INIT_W'(1);
      end
      init_done_r <= init_issued_r;
    end
  end

  assign o_init_done = init_done_r;

  // -----------------------------------------------------------------------------------------
  // Table-access capture and checks
  // -----------------------------------------------------------------------------------------
  logic                    own;
  logic        [SEL_W-1:0] req_sel;
  logic                    req_err;
  rsv_vlan_t               req_vlan;
  rsv_nhop_t               req_nhop;
  rsv_group_t              req_group;
  rsv_config_t             req_cfg;
  logic        [ WMAX-1:0] req_wdata;
  logic        [REP_W+1:0] req_rep_end;  // rep_base + rep_len, one bit wider

  always_comb begin
    own = i_ta_req.vld && (i_ta_req.table_id inside {TBL_RSV_VLAN, TBL_RSV_PORT,
                                                      TBL_RSV_PCP_MAP, TBL_RSV_DSCP_MAP,
                                                      TBL_RSV_NHOP, TBL_RSV_GROUP,
                                                      TBL_RSV_CONFIG});
    case (i_ta_req.table_id)
      TBL_RSV_PORT:     req_sel = SEL_W'(T_PORT);
      TBL_RSV_DSCP_MAP: req_sel = SEL_W'(T_DSCP);
      TBL_RSV_VLAN:     req_sel = SEL_W'(T_VLAN);
      TBL_RSV_NHOP:     req_sel = SEL_W'(T_NHOP);
      TBL_RSV_GROUP:    req_sel = SEL_W'(T_GROUP);
      TBL_RSV_CONFIG:   req_sel = SEL_W'(T_CFG);
      default:          req_sel = SEL_W'(T_PCP);
    endcase
    req_err = 32'(i_ta_req.index) >= tbl_d(32'(req_sel));
    req_wdata = i_ta_req.wdata[WMAX-1:0];
    req_vlan = i_ta_req.wdata[$bits(rsv_vlan_t)-1:0];
    req_nhop = i_ta_req.wdata[$bits(rsv_nhop_t)-1:0];
    req_group = i_ta_req.wdata[$bits(rsv_group_t)-1:0];
    req_cfg = i_ta_req.wdata[$bits(rsv_config_t)-1:0];
    req_cfg.rsvd = 1'b0;
    req_rep_end = (REP_W + 2)'(req_group.rep_base) + (REP_W + 2)'(req_group.rep_len);
    if (i_ta_req.wr) begin
      case (32'(req_sel))
        T_VLAN: begin
          req_vlan.member   = req_vlan.member & (MAX_PORTS + 1)'((1 << NPA) - 1);
          req_vlan.untagged = req_vlan.untagged & (MAX_PORTS + 1)'((1 << NPA) - 1);
          req_wdata         = WMAX'(req_vlan);
          if (32'(req_vlan.flood_group) >= CFG.NGROUPS) begin
            req_err = 1'b1;
          end
        end
        T_NHOP: begin
          // The queue check is constant where a port has eight queues.
          /* verilator lint_off CMPCONST */
          if (32'(req_nhop.egr_port) > cpu_port(
                  CFG
              ) || 32'(req_nhop.egr_queue) >= CFG.NQUEUES ||
                  req_nhop.action == nh_action_e'(2'd3)) begin
            req_err = 1'b1;
          end
          /* verilator lint_on CMPCONST */
        end
        T_GROUP: begin
          if (32'(req_group.rep_base) >= CFG.REP_ENTRIES ||
              32'(req_rep_end) > CFG.REP_ENTRIES) begin
            req_err = 1'b1;
          end
        end
        T_CFG: begin
          /* verilator lint_off CMPCONST */
          if (32'(req_cfg.mir_port) > cpu_port(CFG) || 32'(req_cfg.mir_queue) >= CFG.NQUEUES) begin
            req_err = 1'b1;
          end
          /* verilator lint_on CMPCONST */
          req_wdata = WMAX'(req_cfg);
        end
        default: ;
      endcase
    end
  end

  // -----------------------------------------------------------------------------------------
  // Front end (ita_ta_front): capture, pending access, slot claim after WAIT_CLAIM cycles of
  // waiting (one cycle, again every WAIT_CLAIM cycles), response two cycles after the access
  // is served
  // -----------------------------------------------------------------------------------------
  typedef struct packed {
    logic [SEL_W-1:0] sel;
    logic             err;
    logic [AMAX-1:0]  idx;
    logic [WMAX-1:0]  wdata;
  } cap_t;

  cap_t                req_cap;
  cap_t                ta;
  logic                ta_vld;
  logic                ta_wr;
  logic [   SEL_W-1:0] p1_sel;
  logic [    WMAX-1:0] p1_rdata;
  logic                rsp_vld;
  logic [TA_TAG_W-1:0] rsp_tag;
  logic                rsp_err;
  logic [    WMAX-1:0] rsp_rdata;
  logic [      NT-1:0] pkt_re;
  logic                ta_wr_go;
  logic                ta_rd_go;
  logic                ta_serve;
  logic                sel_busy;  // the addressed table's read port is used by a packet

  assign req_cap = '{
          sel: req_sel,
          err: req_err,
          idx: i_ta_req.index[AMAX-1:0],
          wdata: req_wdata
      };

  ita_ta_front #(
      .TGW  (TA_TAG_W),
      .FW   ($bits(cap_t)),
      .SW   (SEL_W),
      .RW   (WMAX),
      .CLAIM(ita_common_pkg::CLAIM_PULSE),
      .WAIT (WAIT_CLAIM)
  ) u_front (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_own         (own),
      .i_tag         (i_ta_req.tag),
      .i_wr          (i_ta_req.wr),
      .i_fields      (req_cap),
      .i_direct      (1'b0),
      .i_direct_err  (1'b0),
      .i_direct_rdata('0),
      .o_pend        (ta_vld),
      .o_wr          (ta_wr),
      .o_fields      (ta),
      .i_active      (init_done_r),
      .i_serve       (ta_serve),
      .i_err         (ta.err),
      .i_s1_fields   (ta.sel),
      .o_s1_fields   (p1_sel),
      .i_rdata       (p1_rdata),
      .o_claim       (o_ta_stall),
      /* verilator lint_off PINCONNECTEMPTY */
      // The wait count is the front end's own (no bound checked here).
      .o_wait        (),
      /* verilator lint_on PINCONNECTEMPTY */
      .o_rsp_vld     (rsp_vld),
      .o_rsp_tag     (rsp_tag),
      .o_rsp_err     (rsp_err),
      .o_rsp_rdata   (rsp_rdata)
  );

  assign o_ta_rsp = '{vld: rsp_vld, tag: rsp_tag, err: rsp_err, rdata: TA_DATA_W'(rsp_rdata)};

  // -----------------------------------------------------------------------------------------
  // Service
  // -----------------------------------------------------------------------------------------
  assign pkt_re   = {i_group_re, i_nhop_re, i_pcp_re, i_vlan_re, i_dscp_re, i_port_re};

  always_comb begin
    sel_busy = 1'b0;
    for (int unsigned t = 0; t < NT; t++) begin
      if (32'(ta.sel) == t) begin
        sel_busy = pkt_re[t];
      end
    end
    ta_wr_go = ta_vld && init_done_r && ta_wr && !ta.err;
    ta_rd_go = ta_vld && init_done_r && !ta_wr && !ta.err && !sel_busy;
    ta_serve = ta_vld && init_done_r && (ta.err || ta_wr || ta_rd_go);
  end

  // -----------------------------------------------------------------------------------------
  // Registers: configuration entry, egress mirror bits (a copy of the port table's)
  // -----------------------------------------------------------------------------------------
  rsv_config_t               config_r;
  logic        [MAX_PORTS:0] egr_mirror_r;
  rsv_port_t                 ta_port_wdata;

  assign ta_port_wdata = ta.wdata[$bits(rsv_port_t)-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      config_r     <= '0;
      egr_mirror_r <= '0;
    end else begin
      if (ta_wr_go && 32'(ta.sel) == T_CFG) begin
        config_r <= ta.wdata[$bits(rsv_config_t)-1:0];
      end
      if (ta_wr_go && 32'(ta.sel) == T_PORT) begin
        for (int unsigned p = 0; p < NPA; p++) begin
          if (32'(ta.idx) == p) begin
            egr_mirror_r[p] <= ta_port_wdata.egr_mirror;
          end
        end
      end
    end
  end

  assign o_config     = config_r;
  assign o_egr_mirror = egr_mirror_r;

  // -----------------------------------------------------------------------------------------
  // RAMs
  // -----------------------------------------------------------------------------------------
  logic [AMAX-1:0] pkt_addr [NT];
  logic [WMAX-1:0] rdata_ext[NT];

  assign pkt_addr[T_PORT]  = AMAX'(i_port_addr);
  assign pkt_addr[T_DSCP]  = AMAX'(i_dscp_addr);
  assign pkt_addr[T_VLAN]  = AMAX'(i_vlan_addr);
  assign pkt_addr[T_PCP]   = AMAX'(i_pcp_addr);
  assign pkt_addr[T_NHOP]  = AMAX'(i_nhop_addr);
  assign pkt_addr[T_GROUP] = AMAX'(i_group_addr);

  for (genvar t = 0; t < NT; t++) begin : g_tbl
    localparam int unsigned D = tbl_d(t);
    localparam int unsigned W = tbl_w(t);
    localparam int unsigned AW = idx_w(D);
    logic          re;
    logic [AW-1:0] raddr;
    logic          we;
    logic [AW-1:0] waddr;
    logic [ W-1:0] wdata;
    logic [ W-1:0] rdata;

    // A table-access index is checked at capture; the bound here also covers the cycles
    // before reset, when the capture registers are random (constant for a power of two).
    logic          ta_in_range;

    assign ta_in_range = is_pow2(D) || (32'(ta.idx[AW-1:0]) < D);

    always_comb begin
      re    = pkt_re[t] || (ta_rd_go && 32'(ta.sel) == t && ta_in_range);
      raddr = pkt_re[t] ? pkt_addr[t][AW-1:0] : ta.idx[AW-1:0];
      if (init_busy_r) begin
        we    = 32'(init_cnt_r) < D;
        waddr = AW'(init_cnt_r);
        wdata = '0;
      end else begin
        we    = ta_wr_go && 32'(ta.sel) == t && ta_in_range;
        waddr = ta.idx[AW-1:0];
        wdata = ta.wdata[W-1:0];
      end
    end

    // Write register: the RAM's write enable, address and data, registered here so that the
    // write-mask decode and the fan-out to the tiles start at a register of this table.
    logic          we_r;
    logic [AW-1:0] waddr_r;
    logic [ W-1:0] wdata_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        we_r <= 1'b0;
      end else begin
        we_r <= we;
      end
    end

    always_ff @(posedge i_clk) begin
      if (we) begin
        waddr_r <= waddr;
        wdata_r <= wdata;
      end
    end

    // The bound also covers the cycles before reset, when the write register is random
    // (constant for a power of two).
    logic wr_in_range;

    assign wr_in_range = is_pow2(D) || (32'(waddr_r) < D);

    ita_ram_1r1w #(
        .W(W),
        .D(D)
    ) u_ram (
        .i_clk  (i_clk),
        .i_re   (re),
        .i_raddr(raddr),
        .o_rdata(rdata),
        .i_we   (we_r && wr_in_range),
        .i_waddr(waddr_r),
        .i_wdata(wdata_r)
    );

    assign rdata_ext[t] = WMAX'(rdata);
  end

  assign o_port    = rdata_ext[T_PORT][$bits(rsv_port_t)-1:0];
  assign o_dscp_tc = rdata_ext[T_DSCP][$bits(rsv_tc_t)-1:0];
  assign o_vlan    = rdata_ext[T_VLAN][$bits(rsv_vlan_t)-1:0];
  assign o_pcp_tc  = rdata_ext[T_PCP][$bits(rsv_tc_t)-1:0];
  assign o_nhop    = rdata_ext[T_NHOP][$bits(rsv_nhop_t)-1:0];
  assign o_group   = rdata_ext[T_GROUP][$bits(rsv_group_t)-1:0];

  // -----------------------------------------------------------------------------------------
  // Read data in the cycle after the access is served
  // -----------------------------------------------------------------------------------------
  always_comb begin
    p1_rdata = WMAX'(config_r);
    for (int unsigned t = 0; t < NT; t++) begin
      if (32'(p1_sel) == t) begin
        p1_rdata = rdata_ext[t];
      end
    end
  end

  // Read-and-clear applies to counters only.
  logic unused_ta_bits;
  // Index bits above the configured table sizes are zero for every access in range.
  assign unused_ta_bits = ^{i_ta_req.clr, i_ta_req.index[TA_INDEX_W-1:AMAX], ta.idx,
                            i_ta_req.wdata, ta_port_wdata, req_nhop, req_group};

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
  a_pkt_read_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_port_re || (32'(i_port_addr) < NPA))
  else $error("ita_rsv_tables: port table read out of range");

  a_nhop_read_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !i_nhop_re || (32'(i_nhop_addr) < CFG.NHOPS))
  else $error("ita_rsv_tables: next-hop read out of range");

  a_group_read_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !i_group_re || (32'(i_group_addr) < CFG.NGROUPS))
  else $error("ita_rsv_tables: group read out of range");

  a_no_read_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !init_done_r |-> (pkt_re == '0))
  else $error("ita_rsv_tables: packet read before the init sweep finished");

  a_ta_read_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ta_rd_go |-> !sel_busy)
  else $error("ita_rsv_tables: table-access read took a read port in use");

endmodule : ita_rsv_tables
