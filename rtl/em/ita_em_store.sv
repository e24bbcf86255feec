// ita_em_store: entry storage of one exact-match hash table and its bucket reads.
//
// Function: MAC_BUCKETS buckets of EM_WAYS entries of stored_entry_w(CFG) bits; at most one
// entry written per cycle; one bucket read per lane and lookup (lane 0: destination lookup,
// maintenance slot or table-access read; lane 1: source lookup). By table size:
// - flops (Lab-min): one copy, read by both lanes at stage C through one-hot AND-OR
//   multiplexers whose bucket selects are registered at stage R; a write updates the flops
//   at the end of the cycle it executes in.
// - RAM banks (Edge-switch): per lane one copy, the copies written together; per way a key
//   word RAM in banks of key_bank_d(CFG) buckets and a destination word RAM in banks of
//   dest_bank_d(CFG) buckets. Each bank's read enable and address are registered at stage H;
//   write enable, address and data are registered in the cycle the write executes and reach
//   the banks in the next one; each lane's bank is selected at stage C by a one-hot
//   multiplexer whose select is registered at stage R.
// Latency: a lane's bucket at stage H (t; RAM) or R (t+1; flops) -> o_ways at stage C (t+2),
// holding every write up to t+1-store_fwd_regs(CFG) (flops t+1, RAM banks t-1; the table
// forwards the later ones). A table-access read fires in a cycle c with no lookup or slot at
// stage R and no write (ita_em_access); its data are lane 0's o_ways in c+1 (flops: writes
// up to c-1; RAM banks: up to c-2). Handshakes: none; o_ways valid the cycle after a read.
module ita_em_store
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_em_pkg::*;
#(
    parameter  cfg_t        CFG = CFG_EDGE,
    localparam int unsigned BW  = bucket_w(CFG),
    localparam int unsigned SEW = stored_entry_w(CFG)
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    // Stage H: a lookup or slot, the lanes' buckets; else a table-access read that may fire
    // in the next cycle (RAM banks)
    input  logic                i_h_vld,
    input  logic [      BW-1:0] i_h_bkt      [2],
    input  logic                i_mrd_nxt,
    input  logic [      BW-1:0] i_mrd_nxt_bkt,
    // Stage R: a lookup or slot, the lanes' buckets; else a table-access read firing (flops)
    input  logic                i_r_vld,
    input  logic [      BW-1:0] i_r_bkt      [2],
    input  logic [      BW-1:0] i_mrd_bkt,
    // Entry write executed this cycle, as stored
    input  logic                i_wr_vld,
    input  logic [      BW-1:0] i_wr_bucket,
    input  logic [EM_WAY_W-1:0] i_wr_way,
    input  logic [     SEW-1:0] i_wr_word,
    // Stage C: the bucket of each lane, way by way, as stored
    output logic [     SEW-1:0] o_ways       [2][EM_WAYS]
);

  localparam int unsigned NLKP = 2;
  localparam int unsigned NB = CFG.MAC_BUCKETS;

  if (store_in_flops(CFG)) begin : g_flops
    // ---------------------------------------------------------------------------------------
    // Flops: one copy, one-hot bucket selects registered at stage R, read at stage C
    // ---------------------------------------------------------------------------------------
    logic [SEW-1:0] st_r [  NB] [EM_WAYS];
    logic [ NB-1:0] sel_r[NLKP];

    for (genvar b = 0; b < NB; b++) begin : g_bkt
      for (genvar w = 0; w < EM_WAYS; w++) begin : g_way
        always_ff @(posedge i_clk) begin
          if (i_wr_vld && i_wr_bucket == BW'(b) && i_wr_way == EM_WAY_W'(w)) begin
            st_r[b][w] <= i_wr_word;
          end
        end
      end
    end

    // The selects are loaded in every cycle (a lane's data are used only after its read);
    // lane 0 takes the table-access read's bucket in a cycle without a lookup or slot.
    always_ff @(posedge i_clk) begin
      sel_r[0] <= NB'(1) << (i_r_vld ? i_r_bkt[0] : i_mrd_bkt);
      sel_r[1] <= NB'(1) << i_r_bkt[1];
    end

    always_comb begin
      for (int l = 0; l < NLKP; l++) begin
        for (int w = 0; w < EM_WAYS; w++) begin
          o_ways[l][w] = '0;
          for (int b = 0; b < NB; b++) begin
            o_ways[l][w] = o_ways[l][w] | (st_r[b][w] & {SEW{sel_r[l][b]}});
          end
        end
      end
    end

    // Stage H addresses are for the RAM banks only.
    logic unused_h;
    assign unused_h = ^{i_h_vld, i_h_bkt[0], i_h_bkt[1], i_mrd_nxt, i_mrd_nxt_bkt, i_rst_n};

  end else begin : g_banks
    // ---------------------------------------------------------------------------------------
    // RAM banks: key words (KW bits) and destination words (DW bits) of each way
    // ---------------------------------------------------------------------------------------
    localparam int unsigned DW = stored_dest_w(CFG);
    localparam int unsigned KW = stored_key_w(CFG);
    localparam int unsigned KBD = key_bank_d(CFG);
    localparam int unsigned DBD = dest_bank_d(CFG);
    localparam int unsigned NKB = NB / KBD;
    localparam int unsigned NDB = NB / DBD;
    localparam int unsigned KAW = idx_w(KBD);
    localparam int unsigned DAW = idx_w(DBD);

    if (KBD < 2 || DBD < 2 || NKB * KBD != NB || NDB * DBD != NB) begin : g_chk
      $error("ita_em_store: the bucket count must be a multiple of both bank depths");
    end

    // Bank of a bucket (its upper bits) and row in the bank (its lower bits).
    function automatic int unsigned kbank_of(logic [BW-1:0] b);
      return 32'(b) / KBD;
    endfunction

    function automatic int unsigned dbank_of(logic [BW-1:0] b);
      return 32'(b) / DBD;
    endfunction

    // Stage H: each lane's bucket, registered per bank where that bank is read; the read
    // enables of a lane are one-hot over its banks.
    logic           rd_h   [NLKP];
    logic [ BW-1:0] bkt_h  [NLKP];
    logic [NKB-1:0] kre_r  [NLKP];
    logic [KAW-1:0] kaddr_r[NLKP] [NKB];
    logic [NDB-1:0] dre_r  [NLKP];
    logic [DAW-1:0] daddr_r[NLKP] [NDB];

    always_comb begin
      rd_h[0]  = i_h_vld || i_mrd_nxt;
      bkt_h[0] = i_h_vld ? i_h_bkt[0] : i_mrd_nxt_bkt;
      rd_h[1]  = i_h_vld;
      bkt_h[1] = i_h_bkt[1];
    end

    for (genvar l = 0; l < NLKP; l++) begin : g_lane_h
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          kre_r[l] <= '0;
          dre_r[l] <= '0;
        end else begin
          kre_r[l] <= rd_h[l] ? (NKB'(1) << kbank_of(bkt_h[l])) : '0;
          dre_r[l] <= rd_h[l] ? (NDB'(1) << dbank_of(bkt_h[l])) : '0;
        end
      end
      for (genvar k = 0; k < NKB; k++) begin : g_kbank
        always_ff @(posedge i_clk) begin
          if (rd_h[l] && (kbank_of(bkt_h[l]) == k)) begin
            kaddr_r[l][k] <= KAW'(bkt_h[l]);
          end
        end
      end
      for (genvar k = 0; k < NDB; k++) begin : g_dbank
        always_ff @(posedge i_clk) begin
          if (rd_h[l] && (dbank_of(bkt_h[l]) == k)) begin
            daddr_r[l][k] <= DAW'(bkt_h[l]);
          end
        end
      end
    end

    // Write: per bank and way the enable (one-hot), per bank the row, registered in the
    // cycle the write executes; the data in one register per table.
    logic [    EM_WAYS-1:0] wway;
    logic [NKB*EM_WAYS-1:0] kwe_r;
    logic [        KAW-1:0] kwaddr_r[NKB];
    logic [NDB*EM_WAYS-1:0] dwe_r;
    logic [        DAW-1:0] dwaddr_r[NDB];
    logic [        SEW-1:0] wdata_r;

    assign wway = EM_WAYS'(1) << i_wr_way;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        kwe_r <= '0;
        dwe_r <= '0;
      end else begin
        kwe_r <= i_wr_vld ? ((NKB * EM_WAYS)'(wway) << (kbank_of(i_wr_bucket) * EM_WAYS)) : '0;
        dwe_r <= i_wr_vld ? ((NDB * EM_WAYS)'(wway) << (dbank_of(i_wr_bucket) * EM_WAYS)) : '0;
      end
    end

    for (genvar k = 0; k < NKB; k++) begin : g_kw
      always_ff @(posedge i_clk) begin
        if (i_wr_vld && kbank_of(i_wr_bucket) == k) begin
          kwaddr_r[k] <= KAW'(i_wr_bucket);
        end
      end
    end

    for (genvar k = 0; k < NDB; k++) begin : g_dw
      always_ff @(posedge i_clk) begin
        if (i_wr_vld && dbank_of(i_wr_bucket) == k) begin
          dwaddr_r[k] <= DAW'(i_wr_bucket);
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_wr_vld) begin
        wdata_r <= i_wr_word;
      end
    end

    // Stage R: the banks read; the one-hot bank select of each lane registered for stage C.
    logic [ KW-1:0] krd   [NLKP] [NKB][EM_WAYS];
    logic [ DW-1:0] drd   [NLKP] [NDB][EM_WAYS];
    logic [NKB-1:0] ksel_r[NLKP];
    logic [NDB-1:0] dsel_r[NLKP];

    for (genvar l = 0; l < NLKP; l++) begin : g_lane
      for (genvar k = 0; k < NKB; k++) begin : g_kbank
        for (genvar w = 0; w < EM_WAYS; w++) begin : g_way
          ita_ram_1r1w #(
              .W(KW),
              .D(KBD)
          ) u_key_ram (
              .i_clk  (i_clk),
              .i_re   (kre_r[l][k]),
              .i_raddr(kaddr_r[l][k]),
              .o_rdata(krd[l][k][w]),
              .i_we   (kwe_r[k*EM_WAYS+w]),
              .i_waddr(kwaddr_r[k]),
              .i_wdata(wdata_r[SEW-1:DW])
          );
        end
      end
      for (genvar k = 0; k < NDB; k++) begin : g_dbank
        for (genvar w = 0; w < EM_WAYS; w++) begin : g_way
          ita_ram_1r1w #(
              .W(DW),
              .D(DBD)
          ) u_dest_ram (
              .i_clk  (i_clk),
              .i_re   (dre_r[l][k]),
              .i_raddr(daddr_r[l][k]),
              .o_rdata(drd[l][k][w]),
              .i_we   (dwe_r[k*EM_WAYS+w]),
              .i_waddr(dwaddr_r[k]),
              .i_wdata(wdata_r[DW-1:0])
          );
        end
      end
      always_ff @(posedge i_clk) begin
        ksel_r[l] <= kre_r[l];
        dsel_r[l] <= dre_r[l];
      end
    end

    // Stage C: one-hot AND-OR select of the bank read by each lane.
    always_comb begin
      for (int l = 0; l < NLKP; l++) begin
        for (int w = 0; w < EM_WAYS; w++) begin
          logic [KW-1:0] kw;
          logic [DW-1:0] dw;
          kw = '0;
          dw = '0;
          for (int k = 0; k < NKB; k++) begin
            kw = kw | (krd[l][k][w] & {KW{ksel_r[l][k]}});
          end
          for (int k = 0; k < NDB; k++) begin
            dw = dw | (drd[l][k][w] & {DW{dsel_r[l][k]}});
          end
          o_ways[l][w] = {kw, dw};
        end
      end
    end

    // Stage R buckets are for the flops only.
    logic unused_r;
    assign unused_r = ^{i_r_vld, i_r_bkt[0], i_r_bkt[1], i_mrd_bkt};

    // -----------------------------------------------------------------------------------------
    // Assertions
    // -----------------------------------------------------------------------------------------
    a_bank_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        kre_r[0]
    ) && $onehot0(
        kre_r[1]
    ) && $onehot0(
        dre_r[0]
    ) && $onehot0(
        dre_r[1]
    ) && $onehot0(
        kwe_r
    ) && $onehot0(
        dwe_r
    ))
    else $error("ita_em_store: two banks of a lane read, or two ways written, in one cycle");
  end

endmodule : ita_em_store
