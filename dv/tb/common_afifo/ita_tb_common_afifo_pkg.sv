// ita_tb_common_afifo_pkg: scoreboard of the dual-clock FIFO unit test.
package ita_tb_common_afifo_pkg;
  `include "ita_afifo_sb.svh"
endpackage : ita_tb_common_afifo_pkg
