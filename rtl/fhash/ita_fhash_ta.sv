// ita_fhash_ta: configuration registers of the flow hash and their table access
// (TBL_FHASH_CFG).
//
// Function: one configuration per use (seed, field select, symmetric, polynomial) in reset
// flops; captures the one outstanding access, refuses an index at or above FH_USES, writes
// or reads the use's configuration in the cycle after the request (the layout of
// ita_fhash_pkg, other bits 0 on a read and ignored on a write).
// Latency: the response 2 cycles after the request.
// Handshakes: request and response are one-cycle pulses.
module ita_fhash_ta
  import ita_pkg::*;
  import ita_fhash_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // Table-access bus
    input  ta_req_t               i_ta_req,
    output ta_rsp_t               o_ta_rsp,
    // Configuration of every use
    output fh_cfg_t [FH_USES-1:0] o_cfg
);

  // -----------------------------------------------------------------------------------------
  // Capture
  // -----------------------------------------------------------------------------------------
  logic       own;
  logic [7:0] req_tid;

  assign req_tid = i_ta_req.table_id;
  assign own     = i_ta_req.vld && (req_tid == TBL_FHASH_CFG);

  logic                 ta_vld_r;
  logic [ TA_TAG_W-1:0] ta_tag_r;
  logic                 ta_wr_r;
  logic                 ta_err_r;
  logic [          1:0] ta_use_r;
  logic [TA_DATA_W-1:0] ta_wdata_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ta_vld_r <= 1'b0;
    end else begin
      ta_vld_r <= own;
    end
  end

  always_ff @(posedge i_clk) begin
    if (own) begin
      ta_tag_r   <= i_ta_req.tag;
      ta_wr_r    <= i_ta_req.wr;
      ta_err_r   <= 32'(i_ta_req.index) >= FH_USES;
      ta_use_r   <= i_ta_req.index[1:0];
      ta_wdata_r <= i_ta_req.wdata;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Configuration registers
  // -----------------------------------------------------------------------------------------
  fh_cfg_t [FH_USES-1:0] cfg_r;
  fh_cfg_t               wcfg;

  assign wcfg = '{
          poly: ta_wdata_r[FHC_POLY_BIT],
          sym: ta_wdata_r[FHC_SYM_BIT],
          sel: ta_wdata_r[FHC_SEL_LSB+:FH_FIELDS],
          seed: ta_wdata_r[FHC_SEED_LSB+:32]
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= '0;
    end else if (ta_vld_r && ta_wr_r && !ta_err_r) begin
      for (int unsigned u = 0; u < FH_USES; u++) begin
        if (32'(ta_use_r) == u) begin
          cfg_r[u] <= wcfg;
        end
      end
    end
  end

  assign o_cfg = cfg_r;

  // -----------------------------------------------------------------------------------------
  // Response
  // -----------------------------------------------------------------------------------------
  fh_cfg_t                 rcfg;
  logic    [TA_DATA_W-1:0] rdata;
  ta_rsp_t                 rsp_r;

  always_comb begin
    rcfg = '0;
    for (int unsigned u = 0; u < FH_USES; u++) begin
      if (32'(ta_use_r) == u) begin
        rcfg = cfg_r[u];
      end
    end
    rdata = '0;
    rdata[FHC_SEED_LSB+:32] = rcfg.seed;
    rdata[FHC_SEL_LSB+:FH_FIELDS] = rcfg.sel;
    rdata[FHC_SYM_BIT] = rcfg.sym;
    rdata[FHC_POLY_BIT] = rcfg.poly;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_r.vld <= 1'b0;
    end else begin
      rsp_r.vld <= ta_vld_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ta_vld_r) begin
      rsp_r.tag   <= ta_tag_r;
      rsp_r.err   <= ta_err_r;
      rsp_r.rdata <= (ta_wr_r || ta_err_r) ? '0 : rdata;
    end
  end

  assign o_ta_rsp = rsp_r.vld ? rsp_r : '0;

  // Read-and-clear has no effect; the index above the use field is checked by range.
  logic unused_ta_bits;
  assign unused_ta_bits = ^{i_ta_req.clr, ta_wdata_r};

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
  a_one_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) own |-> !ta_vld_r)
  else $error("ita_fhash_ta: request while another access is in service");

  a_rsp_after_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ta_rsp.vld |-> $past(own, 2))
  else $error("ita_fhash_ta: response without its request");

endmodule : ita_fhash_ta
