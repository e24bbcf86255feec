// ita_tb_vifs: the virtual interfaces of the testbench top, set by the top's generate blocks
// at time zero and read by the environment when a test builds it.
class ita_tb_vifs;
  static virtual ita_mac_rx_if     rx    [ita_cfg_pkg::MAX_PORTS];
  static virtual ita_mac_tx_if     tx    [ita_cfg_pkg::MAX_PORTS];
  static virtual ita_axis_if       inj;
  static virtual ita_axis_if       trap;
  static virtual ita_axil_if       axil;
  static virtual ita_clk_rst_if    crif;
  static virtual ita_core_probe_if probe;
endclass : ita_tb_vifs
