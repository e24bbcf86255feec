// ita_unit_em: synthesis and timing top of the exact-match engine alone, in the Edge-switch
// configuration (make synth-unit UNIT=em) or in Lab-min (make pnr).
//
// Function: instantiates ita_em with CFG = CFG_EDGE; every port of the unit, the maintenance
// ports included, is a port of this module, unchanged, so that the unit SDC puts its input
// and output delays on the unit's own ports. No logic of its own.
// Latency and handshakes: those of ita_em.
module ita_unit_em
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_em_pkg::*;
#(
    // LAB = 1: CFG = CFG_LAB instead (make pnr); set by the flow settings
    parameter  bit   LAB = 1'b0,
    localparam cfg_t CFG = LAB ? CFG_LAB : CFG_EDGE
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // Lookups from the resolver
    input  logic                      i_lkp_vld,
    input  em_key_t                   i_lkp_dkey,
    input  em_key_t                   i_lkp_skey,
    input  logic                      i_lkp_learn,
    // Results
    output logic                      o_res_vld,
    output em_result_t                o_res_dst,
    output em_result_t                o_res_src,
    // Table-access bus
    input  ta_req_t                   i_ta_req,
    output ta_rsp_t                   o_ta_rsp,
    output logic                      o_ta_stall,
    // Maintenance write
    input  logic                      i_mnt_wr_vld,
    output logic                      o_mnt_wr_rdy,
    input  em_tbl_e                   i_mnt_wr_tbl,
    input  logic       [EM_LOC_W-1:0] i_mnt_wr_idx,
    input  em_entry_t                 i_mnt_wr_entry,
    // Maintenance read
    input  logic                      i_mnt_rd_vld,
    output logic                      o_mnt_rd_rdy,
    input  em_tbl_e                   i_mnt_rd_tbl,
    input  logic       [EM_LOC_W-1:0] i_mnt_rd_idx,
    output logic                      o_mnt_rd_vld,
    output em_entry_t                 o_mnt_rd_entry,
    output logic                      o_mnt_rd_hit,
    // Maintenance hit-bit write
    input  logic                      i_mnt_hit_vld,
    output logic                      o_mnt_hit_rdy,
    input  em_tbl_e                   i_mnt_hit_tbl,
    input  logic       [EM_LOC_W-1:0] i_mnt_hit_idx,
    input  logic                      i_mnt_hit_val,
    // Init sweep finished
    output logic                      o_init_done
);

  ita_em #(
      .CFG(CFG)
  ) u_em (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_lkp_vld     (i_lkp_vld),
      .i_lkp_dkey    (i_lkp_dkey),
      .i_lkp_skey    (i_lkp_skey),
      .i_lkp_learn   (i_lkp_learn),
      .o_res_vld     (o_res_vld),
      .o_res_dst     (o_res_dst),
      .o_res_src     (o_res_src),
      .i_ta_req      (i_ta_req),
      .o_ta_rsp      (o_ta_rsp),
      .o_ta_stall    (o_ta_stall),
      .i_mnt_wr_vld  (i_mnt_wr_vld),
      .o_mnt_wr_rdy  (o_mnt_wr_rdy),
      .i_mnt_wr_tbl  (i_mnt_wr_tbl),
      .i_mnt_wr_idx  (i_mnt_wr_idx),
      .i_mnt_wr_entry(i_mnt_wr_entry),
      .i_mnt_rd_vld  (i_mnt_rd_vld),
      .o_mnt_rd_rdy  (o_mnt_rd_rdy),
      .i_mnt_rd_tbl  (i_mnt_rd_tbl),
      .i_mnt_rd_idx  (i_mnt_rd_idx),
      .o_mnt_rd_vld  (o_mnt_rd_vld),
      .o_mnt_rd_entry(o_mnt_rd_entry),
      .o_mnt_rd_hit  (o_mnt_rd_hit),
      .i_mnt_hit_vld (i_mnt_hit_vld),
      .o_mnt_hit_rdy (o_mnt_hit_rdy),
      .i_mnt_hit_tbl (i_mnt_hit_tbl),
      .i_mnt_hit_idx (i_mnt_hit_idx),
      .i_mnt_hit_val (i_mnt_hit_val),
      .o_init_done   (o_init_done)
  );

endmodule : ita_unit_em
