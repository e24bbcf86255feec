// ita_tb_cc_ram_if: signals between the RAM and synchronizer test and the RAM wrappers
// (one-port and one-read one-write in clk, dual-clock from wclk to rclk), the reset
// synchronizer and the two-flop synchronizer (both in rclk).
interface ita_tb_cc_ram_if #(
    parameter int unsigned W  = 8,
    parameter int unsigned AW = 4
) (
    input logic clk,
    input logic wclk,
    input logic rclk
);
  // ita_ram_1p
  logic          p_ce;
  logic          p_we;
  logic [AW-1:0] p_addr;
  logic [ W-1:0] p_wdata;
  logic [ W-1:0] p_rdata;
  // ita_ram_1r1w
  logic          d_re;
  logic [AW-1:0] d_raddr;
  logic [ W-1:0] d_rdata;
  logic          d_we;
  logic [AW-1:0] d_waddr;
  logic [ W-1:0] d_wdata;
  // ita_ram_2c
  logic          c_we;
  logic [AW-1:0] c_waddr;
  logic [ W-1:0] c_wdata;
  logic          c_re;
  logic [AW-1:0] c_raddr;
  logic [ W-1:0] c_rdata;
  // ita_reset_sync and ita_sync_2ff (rclk)
  logic          rs_in_n;
  logic          rs_out_n;
  logic          s2_rst_n;
  logic [   3:0] s2_d;
  logic [   3:0] s2_q;
  logic          rclk_run;  // the bench stops rclk while low
endinterface : ita_tb_cc_ram_if
