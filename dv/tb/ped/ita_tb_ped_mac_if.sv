// ita_tb_ped_mac_if: one egress AXI4-Stream port of ita_ped (a MAC port in its tx_clk, or the
// CPU trap stream in ctrl_clk), with that domain's reset and the pause level.
//
// Function: the MAC model drives tready, pause and the domain's reset on the falling edge of
// clk and samples the stream there; a beat moves at a rising edge with tvalid and tready.
interface ita_tb_ped_mac_if (
    input logic clk
);
  logic        rst_n;
  logic        tvalid;
  logic        tready;
  logic [63:0] tdata;
  logic [ 7:0] tkeep;
  logic        tlast;
  logic        tuser;
  logic        pause;
endinterface : ita_tb_ped_mac_if
