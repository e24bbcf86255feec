// ita_tb_em_if: every port of ita_em, driven and sampled by the EM testbench (ita_em_env).
interface ita_tb_em_if (
    input logic clk
);
  import ita_pkg::*;
  import ita_em_pkg::*;

  logic                      rst_n;
  // lookups
  logic                      lkp_vld;
  em_key_t                   lkp_dkey;
  em_key_t                   lkp_skey;
  logic                      lkp_learn;
  logic                      res_vld;
  em_result_t                res_dst;
  em_result_t                res_src;
  // table access
  ta_req_t                   ta_req;
  ta_rsp_t                   ta_rsp;
  logic                      ta_stall;
  // maintenance write
  logic                      mnt_wr_vld;
  logic                      mnt_wr_rdy;
  em_tbl_e                   mnt_wr_tbl;
  logic       [EM_LOC_W-1:0] mnt_wr_idx;
  em_entry_t                 mnt_wr_entry;
  // maintenance read
  logic                      mnt_rd_vld;
  logic                      mnt_rd_rdy;
  em_tbl_e                   mnt_rd_tbl;
  logic       [EM_LOC_W-1:0] mnt_rd_idx;
  logic                      mnt_rd_rsp_vld;
  em_entry_t                 mnt_rd_entry;
  logic                      mnt_rd_hit;
  // maintenance hit-bit write
  logic                      mnt_hit_vld;
  logic                      mnt_hit_rdy;
  em_tbl_e                   mnt_hit_tbl;
  logic       [EM_LOC_W-1:0] mnt_hit_idx;
  logic                      mnt_hit_val;
  logic                      init_done;
endinterface : ita_tb_em_if
