// ita_lpm: prefix-match engine: pipelined multibit trie for IPv4, IPv6 (upper 64 bits) and
// MPLS labels, longest match to a next-hop index.
//
// Function: per family a root entry in flops (default next hop, level-0 node); eight levels
// of stride 8 (ita_lpm_level), one RAM each, each stage forming the next RAM address by
// concatenation {child, key chunk}; table access to nodes, roots and status (ita_lpm_ta);
// the drain status after node and root writes (commit by pointer swap, specification
// chapter "Prefix-match engine (LPM)"); the init sweep that clears every level RAM.
// Latency: LPM_LATENCY = 9 cycles, fixed: key in cycle 0, level k read in cycle k, result
// registered in cycle 8 and valid in cycle 9. One lookup per cycle, never a stall.
// Handshakes: none on the lookup path. o_ta_stall asks the top for one idle lookup slot;
// o_irq_drained is a one-cycle pulse.
module ita_lpm
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_lpm_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    // Lookup key and result (LPM_LATENCY cycles later)
    input  lpm_key_t    i_key,
    output lpm_result_t o_res,
    // Table-access bus
    input  ta_req_t     i_ta_req,
    output ta_rsp_t     o_ta_rsp,
    output logic        o_ta_stall,
    // Interrupt event: every lookup that could have seen a replaced entry has left (pulse)
    output logic        o_irq_drained,
    // Init sweep finished
    output logic        o_init_done
);

  localparam int unsigned L = LPM_LEVELS;
  localparam int unsigned S = LPM_STRIDE;
  localparam int unsigned AW = LPM_NODE_W + S;
  localparam int unsigned INIT_N = lpm_max_nodes(CFG) * LPM_NODE_ENTRIES;
  localparam int unsigned INIT_W = idx_w(INIT_N);
  localparam int unsigned DRAIN_W = $clog2(LPM_DRAIN + 1);
  localparam int unsigned HW = idx_w(CFG.NHOPS);

  if (!cfg_check(CFG) || !lpm_cfg_check(CFG)) begin : g_cfg_error
    $error("ita_lpm: configuration fails cfg_check or its pools do not fit the index fields");
  end
  if (L + 1 != LPM_LATENCY || S * L != 64) begin : g_lat_error
    $error("ita_lpm: levels and stride do not make a 64-bit key in LPM_LATENCY cycles");
  end

  // -----------------------------------------------------------------------------------------
  // Init sweep: every level clears one word per cycle, all levels in parallel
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
  // Roots (flops): one entry per family
  // -----------------------------------------------------------------------------------------
  lpm_ta_entry_t [LPM_FAMILIES-1:0] root_r;
  logic                             root_we;
  logic          [             1:0] root_idx;
  lpm_ta_entry_t                    root_wdata;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      root_r <= '0;
    end else if (root_we) begin
      for (int unsigned f = 0; f < LPM_FAMILIES; f++) begin
        if (32'(root_idx) == f) begin
          root_r[f] <= root_wdata;
        end
      end
    end
  end

  // Root of the key's family; family 3 (reserved) has none: a miss.
  lpm_ta_entry_t key_root;

  always_comb begin
    key_root = '0;
    for (int unsigned f = 0; f < LPM_FAMILIES; f++) begin
      if (32'(i_key.family) == f) begin
        key_root = root_r[f];
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // Key chunks: chunk k is delayed k cycles to meet its lookup at level k
  // -----------------------------------------------------------------------------------------
  logic  [         L-1:0] lvl_vld;  // a lookup is in the slot of level k
  logic  [         L-1:0] lvl_rd;  // it reads level k
  logic  [LPM_NODE_W-1:0] lvl_node                                       [L];
  logic  [         S-1:0] lvl_chunk                                      [L];
  logic  [         L-1:0] lvl_best_vld;
  nhop_t                  lvl_best                                       [L];
  logic  [         L-1:0] out_vld;
  logic  [         L-1:0] out_rd;
  logic  [LPM_NODE_W-1:0] out_node                                       [L];
  logic  [         L-1:0] out_best_vld;
  nhop_t                  out_best                                       [L];

  assign lvl_chunk[0] = i_key.addr[63-:S];

  for (genvar k = 1; k < L; k++) begin : g_chunk
    logic [S-1:0] dly_r[k];

    always_ff @(posedge i_clk) begin
      if (i_key.vld) begin
        dly_r[0] <= i_key.addr[63-S*k-:S];
      end
    end

    for (genvar d = 1; d < k; d++) begin : g_dly
      always_ff @(posedge i_clk) begin
        if (lvl_vld[d]) begin
          dly_r[d] <= dly_r[d-1];
        end
      end
    end

    assign lvl_chunk[k] = dly_r[k-1];
  end

  // -----------------------------------------------------------------------------------------
  // Levels
  // -----------------------------------------------------------------------------------------
  assign lvl_vld[0]      = i_key.vld;
  assign lvl_rd[0]       = i_key.vld && key_root.child_vld;
  assign lvl_node[0]     = key_root.child;
  assign lvl_best_vld[0] = key_root.nh_vld;
  assign lvl_best[0]     = nhop_t'(key_root.nhop[HW-1:0]);

  for (genvar k = 1; k < L; k++) begin : g_link
    assign lvl_vld[k]      = out_vld[k-1];
    assign lvl_rd[k]       = out_rd[k-1];
    assign lvl_node[k]     = out_node[k-1];
    assign lvl_best_vld[k] = out_best_vld[k-1];
    assign lvl_best[k]     = out_best[k-1];
  end

  logic          [ L-1:0] level_idle;
  logic          [ L-1:0] node_go;
  logic                   node_we;
  logic          [AW-1:0] node_addr;
  lpm_ta_entry_t          node_wdata;
  lpm_ta_entry_t [ L-1:0] node_rdata;

  for (genvar k = 0; k < L; k++) begin : g_level
    localparam int unsigned LAW = idx_w(lpm_nodes(CFG, k)) + S;

    ita_lpm_level #(
        .CFG  (CFG),
        .LEVEL(k)
    ) u_level (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_vld      (lvl_vld[k]),
        .i_rd       (lvl_rd[k]),
        .i_node     (lvl_node[k]),
        .i_chunk    (lvl_chunk[k]),
        .i_best_vld (lvl_best_vld[k]),
        .i_best     (lvl_best[k]),
        .o_vld      (out_vld[k]),
        .o_rd       (out_rd[k]),
        .o_node     (out_node[k]),
        .o_best_vld (out_best_vld[k]),
        .o_best     (out_best[k]),
        .i_init_we  (init_busy_r && (32'(init_cnt_r) < lpm_nodes(CFG, k) * LPM_NODE_ENTRIES)),
        .i_init_addr(LAW'(init_cnt_r)),
        .o_idle     (level_idle[k]),
        .i_ta_go    (node_go[k]),
        .i_ta_we    (node_we),
        .i_ta_addr  ({node_addr[S+:LAW-S], node_addr[S-1:0]}),
        .i_ta_wdata (node_wdata),
        .o_ta_rdata (node_rdata[k])
    );
  end

  // -----------------------------------------------------------------------------------------
  // Result register (cycle 8 -> 9)
  // -----------------------------------------------------------------------------------------
  logic  res_vld_r;
  logic  res_hit_r;
  nhop_t res_nhop_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_vld_r <= 1'b0;
    end else begin
      res_vld_r <= out_vld[L-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_vld[L-1]) begin
      res_hit_r  <= out_best_vld[L-1];
      res_nhop_r <= out_best_vld[L-1] ? out_best[L-1] : '0;
    end
  end

  assign o_res = '{
          vld: res_vld_r,
          hit: res_vld_r && res_hit_r,
          nhop: res_vld_r ? res_nhop_r : '0
      };

  // -----------------------------------------------------------------------------------------
  // Table access
  // -----------------------------------------------------------------------------------------
  logic        drained;
  logic        wr_pending;
  logic [15:0] wr_count_r;

  ita_lpm_ta #(
      .CFG(CFG)
  ) u_ta (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_ta_req    (i_ta_req),
      .o_ta_rsp    (o_ta_rsp),
      .o_ta_stall  (o_ta_stall),
      .i_init_done (init_done_r),
      .i_level_idle(level_idle),
      .o_node_go   (node_go),
      .o_node_we   (node_we),
      .o_node_addr (node_addr),
      .o_node_wdata(node_wdata),
      .i_node_rdata(node_rdata),
      .o_root_we   (root_we),
      .o_root_idx  (root_idx),
      .o_root_wdata(root_wdata),
      .i_root_rdata(root_r),
      .i_drained   (drained),
      .i_wr_count  (wr_count_r),
      .o_wr_pending(wr_pending)
  );

  // -----------------------------------------------------------------------------------------
  // Drain status: LPM_DRAIN cycles after the last executed node or root write
  // -----------------------------------------------------------------------------------------
  logic               wr_exec;
  logic [DRAIN_W-1:0] drain_cnt_r;
  logic               drained_r;

  assign wr_exec = ((|node_go) && node_we) || root_we;
  assign drained = (drain_cnt_r == '0) && !wr_pending && !wr_exec;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_cnt_r <= '0;
      wr_count_r  <= '0;
      drained_r   <= 1'b1;
    end else begin
      if (wr_exec) begin
        drain_cnt_r <= DRAIN_W'(LPM_DRAIN);
        wr_count_r  <= wr_count_r + 16'd1;
      end else if (drain_cnt_r != '0) begin
        drain_cnt_r <= drain_cnt_r - DRAIN_W'(1);
      end
      drained_r <= drained;
    end
  end

  // The pulse is the cycle in which drained returns to 1 after a write: taken from the status
  // itself, so a write requested in the cycle before (pending now) or executed now holds it.
  assign o_irq_drained = drained && !drained_r;

  // Address bits above a level's pool are zero for an access in range (checked by ita_lpm_ta).
  logic unused_bits;
  assign unused_bits = ^{node_addr, key_root.rsvd1, key_root.rsvd0, out_rd[L-1]};

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
  a_fixed_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_key.vld |-> ##(LPM_LATENCY) o_res.vld)
  else $error("ita_lpm: result not LPM_LATENCY cycles after its key");

  a_no_spurious_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_res.vld |-> $past(
      i_key.vld, LPM_LATENCY
  ))
  else $error("ita_lpm: result without a key");

  a_key_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_key.vld |-> init_done_r)
  else $error("ita_lpm: lookup before the init sweep finished");

  a_nhop_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_res.vld && o_res.hit |-> (32'(o_res.nhop) < CFG.NHOPS))
  else $error("ita_lpm: next hop out of range");

endmodule : ita_lpm
