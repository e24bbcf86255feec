// ita_rsv_tables: configuration tables of the action resolver and their table access.
//
// Function: the port table (TBL_RSV_PORT), the DSCP map (TBL_RSV_DSCP_MAP), both read by a
// packet at resolver stage 0, and the VLAN table (TBL_RSV_VLAN) and the PCP map
// (TBL_RSV_PCP_MAP), both read at stage 1, each in a one-read one-write RAM. Table-access
// writes execute the cycle after the request (write ports are never used by packets); a read
// takes the table's read port in a cycle without a packet read of that table, and after
// WAIT_CLAIM cycles of waiting raises o_ta_stall (one cycle, again every WAIT_CLAIM cycles) so
// that the input leaves a slot idle. TBL_RSV_NHOP and TBL_RSV_GROUP belong to the resolver but
// are not in this release: an access to them is answered with err. An init sweep clears every
// table.
// Latency: packet read data the cycle after its read enable; table-access response two
// cycles after the access is served.
// Hazard: a packet reading an entry in the cycle it is written gets the old entry; tables
// are configuration, written by software with no ordering against traffic.
// Handshakes: packet reads without ready; table-access request and response are one-cycle
// pulses.
module ita_rsv_tables
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_rsv_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE,
    localparam int unsigned PAW = idx_w(all_ports(CFG)),
    localparam int unsigned VAW = idx_w(CFG.VLANS)
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    // Stage 0 reads: port table and DSCP map
    input  logic                i_port_re,
    input  logic      [PAW-1:0] i_port_addr,
    output rsv_port_t           o_port,
    input  logic                i_dscp_re,
    input  logic      [    5:0] i_dscp_addr,
    output rsv_tc_t             o_dscp_tc,
    // Stage 1 reads: VLAN table and PCP map
    input  logic                i_vlan_re,
    input  logic      [VAW-1:0] i_vlan_addr,
    output rsv_vlan_t           o_vlan,
    input  logic                i_pcp_re,
    input  logic      [    2:0] i_pcp_addr,
    output rsv_tc_t             o_pcp_tc,
    // Table-access bus
    input  ta_req_t             i_ta_req,
    output ta_rsp_t             o_ta_rsp,
    output logic                o_ta_stall,
    // Init sweep finished
    output logic                o_init_done
);

  // Table numbers inside this module.
  localparam int unsigned NT = 4;
  localparam int unsigned T_PORT = 0;
  localparam int unsigned T_DSCP = 1;
  localparam int unsigned T_VLAN = 2;
  localparam int unsigned T_PCP = 3;
  localparam int unsigned AMAX = 12;  // widest table index (4,096 VLANs)
  localparam int unsigned WMAX = $bits(rsv_vlan_t);  // widest entry
  localparam int unsigned WAIT_CLAIM = TA_CLAIM_WAIT;
  localparam int unsigned CNT_W = $clog2(WAIT_CLAIM);

  function automatic int unsigned tbl_d(int unsigned t);
    case (t)
      T_PORT:  return all_ports(CFG);
      T_DSCP:  return DSCP_ENTRIES;
      T_VLAN:  return CFG.VLANS;
      default: return PCP_ENTRIES;
    endcase
  endfunction

  function automatic int unsigned tbl_w(int unsigned t);
    case (t)
      T_PORT:  return $bits(rsv_port_t);
      T_VLAN:  return $bits(rsv_vlan_t);
      default: return $bits(rsv_tc_t);
    endcase
  endfunction

  localparam int unsigned INIT_N = (CFG.VLANS > DSCP_ENTRIES) ? CFG.VLANS : DSCP_ENTRIES;
  localparam int unsigned INIT_W = idx_w(INIT_N);

  if (!cfg_check(CFG) || VAW > AMAX || all_ports(CFG) > INIT_N) begin : g_cfg_error
    $error("ita_rsv_tables: configuration fails cfg_check or has more than 4,096 VLANs");
  end

  // -----------------------------------------------------------------------------------------
  // Init sweep
  // -----------------------------------------------------------------------------------------
  logic              init_busy_r;
  logic              init_done_r;
  logic [INIT_W-1:0] init_cnt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_busy_r <= 1'b1;
      init_done_r <= 1'b0;
      init_cnt_r  <= '0;
    end else if (init_busy_r) begin
      init_busy_r <= (init_cnt_r != INIT_W'(INIT_N - 1));
      init_done_r <= (init_cnt_r == INIT_W'(INIT_N - 1));
      init_cnt_r  <= init_cnt_r + INIT_W'(1);
    end
  end

  assign o_init_done = init_done_r;

  // -----------------------------------------------------------------------------------------
  // Table-access capture
  // -----------------------------------------------------------------------------------------
  logic                 own;
  logic      [     1:0] req_sel;
  logic                 req_err;
  rsv_vlan_t            req_vlan;
  logic      [WMAX-1:0] req_wdata;

  always_comb begin
    own = i_ta_req.vld && (i_ta_req.table_id inside {TBL_RSV_VLAN, TBL_RSV_PORT,
                                                      TBL_RSV_PCP_MAP, TBL_RSV_DSCP_MAP,
                                                      TBL_RSV_NHOP, TBL_RSV_GROUP});
    case (i_ta_req.table_id)
      TBL_RSV_PORT:     req_sel = 2'(T_PORT);
      TBL_RSV_DSCP_MAP: req_sel = 2'(T_DSCP);
      TBL_RSV_VLAN:     req_sel = 2'(T_VLAN);
      default:          req_sel = 2'(T_PCP);
    endcase
    req_err = 32'(i_ta_req.index) >= tbl_d(32'(req_sel));
    if (i_ta_req.table_id inside {TBL_RSV_NHOP, TBL_RSV_GROUP}) begin
      req_err = 1'b1;
    end
    req_wdata = i_ta_req.wdata[WMAX-1:0];
    req_vlan  = i_ta_req.wdata[WMAX-1:0];
    if (req_sel == 2'(T_VLAN)) begin
      req_vlan.member   = req_vlan.member & (MAX_PORTS + 1)'((1 << all_ports(CFG)) - 1);
      req_vlan.untagged = req_vlan.untagged & (MAX_PORTS + 1)'((1 << all_ports(CFG)) - 1);
      req_wdata         = req_vlan;
      if (i_ta_req.wr && 32'(req_vlan.flood_group) >= CFG.NGROUPS) begin
        req_err = 1'b1;
      end
    end
  end

  logic                ta_vld_r;
  logic [TA_TAG_W-1:0] ta_tag_r;
  logic                ta_wr_r;
  logic                ta_err_r;
  logic [         1:0] ta_sel_r;
  logic [    AMAX-1:0] ta_idx_r;
  logic [    WMAX-1:0] ta_wdata_r;

  always_ff @(posedge i_clk) begin
    if (own) begin
      ta_tag_r   <= i_ta_req.tag;
      ta_wr_r    <= i_ta_req.wr;
      ta_err_r   <= req_err;
      ta_sel_r   <= req_sel;
      ta_idx_r   <= i_ta_req.index[AMAX-1:0];
      ta_wdata_r <= req_wdata;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Service
  // -----------------------------------------------------------------------------------------
  logic [NT-1:0] pkt_re;
  logic          ta_wr_go;
  logic          ta_rd_go;
  logic          ta_serve;

  assign pkt_re = {i_pcp_re, i_vlan_re, i_dscp_re, i_port_re};

  always_comb begin
    ta_wr_go = ta_vld_r && init_done_r && ta_wr_r && !ta_err_r;
    ta_rd_go = ta_vld_r && init_done_r && !ta_wr_r && !ta_err_r && !pkt_re[ta_sel_r];
    ta_serve = ta_vld_r && init_done_r && (ta_err_r || ta_wr_r || ta_rd_go);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ta_vld_r <= 1'b0;
    end else begin
      ta_vld_r <= own || (ta_vld_r && !ta_serve);
    end
  end

  // Slot claim after WAIT_CLAIM cycles of waiting.
  logic             waiting;
  logic [CNT_W-1:0] wait_cnt_r;
  logic             stall_r;

  assign waiting = ta_vld_r && init_done_r && !ta_serve;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_cnt_r <= '0;
      stall_r    <= 1'b0;
    end else begin
      wait_cnt_r <= waiting ? wait_cnt_r + CNT_W'(1) : '0;
      stall_r    <= waiting && (wait_cnt_r == CNT_W'(WAIT_CLAIM - 1));
    end
  end

  assign o_ta_stall = stall_r;

  // -----------------------------------------------------------------------------------------
  // RAMs
  // -----------------------------------------------------------------------------------------
  logic [AMAX-1:0] pkt_addr [NT];
  logic [WMAX-1:0] rdata_ext[NT];

  assign pkt_addr[T_PORT] = AMAX'(i_port_addr);
  assign pkt_addr[T_DSCP] = AMAX'(i_dscp_addr);
  assign pkt_addr[T_VLAN] = AMAX'(i_vlan_addr);
  assign pkt_addr[T_PCP]  = AMAX'(i_pcp_addr);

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

    always_comb begin
      re    = pkt_re[t] || (ta_rd_go && ta_sel_r == 2'(t));
      raddr = pkt_re[t] ? pkt_addr[t][AW-1:0] : ta_idx_r[AW-1:0];
      if (init_busy_r) begin
        we    = 32'(init_cnt_r) < D;
        waddr = AW'(init_cnt_r);
        wdata = '0;
      end else begin
        we    = ta_wr_go && ta_sel_r == 2'(t);
        waddr = ta_idx_r[AW-1:0];
        wdata = ta_wdata_r[W-1:0];
      end
    end

    ita_ram_1r1w #(
        .W(W),
        .D(D)
    ) u_ram (
        .i_clk  (i_clk),
        .i_re   (re),
        .i_raddr(raddr),
        .o_rdata(rdata),
        .i_we   (we),
        .i_waddr(waddr),
        .i_wdata(wdata)
    );

    assign rdata_ext[t] = WMAX'(rdata);
  end

  assign o_port    = rdata_ext[T_PORT][$bits(rsv_port_t)-1:0];
  assign o_dscp_tc = rdata_ext[T_DSCP][$bits(rsv_tc_t)-1:0];
  assign o_vlan    = rdata_ext[T_VLAN][$bits(rsv_vlan_t)-1:0];
  assign o_pcp_tc  = rdata_ext[T_PCP][$bits(rsv_tc_t)-1:0];

  // -----------------------------------------------------------------------------------------
  // Response pipeline: stage 1 (read data cycle), stage 2 (registered response)
  // -----------------------------------------------------------------------------------------
  logic                   p1_vld_r;
  logic                   p1_err_r;
  logic                   p1_rd_r;
  logic    [TA_TAG_W-1:0] p1_tag_r;
  logic    [         1:0] p1_sel_r;
  ta_rsp_t                rsp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_vld_r  <= 1'b0;
      rsp_r.vld <= 1'b0;
    end else begin
      p1_vld_r  <= ta_serve;
      rsp_r.vld <= p1_vld_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ta_serve) begin
      p1_err_r <= ta_err_r;
      p1_rd_r  <= !ta_wr_r && !ta_err_r;
      p1_tag_r <= ta_tag_r;
      p1_sel_r <= ta_sel_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p1_vld_r) begin
      rsp_r.tag   <= p1_tag_r;
      rsp_r.err   <= p1_err_r;
      rsp_r.rdata <= p1_rd_r ? TA_DATA_W'(rdata_ext[p1_sel_r]) : '0;
    end
  end

  assign o_ta_rsp = rsp_r.vld ? rsp_r : '0;

  // Read-and-clear applies to counters only.
  logic unused_ta_bits;
  // Index bits above the configured table sizes are zero for every access in range.
  assign unused_ta_bits = ^{i_ta_req.clr, i_ta_req.index[TA_INDEX_W-1:AMAX], ta_idx_r};

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
  a_pkt_read_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !i_port_re || (32'(i_port_addr) < all_ports(
      CFG
  )))
  else $error("ita_rsv_tables: port table read out of range");

  a_no_read_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !init_done_r |-> (pkt_re == '0))
  else $error("ita_rsv_tables: packet read before the init sweep finished");

  a_ta_read_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ta_rd_go |-> !pkt_re[ta_sel_r])
  else $error("ita_rsv_tables: table-access read took a read port in use");

endmodule : ita_rsv_tables
