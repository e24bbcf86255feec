// ita_regs_pkg: register map of the Itasca-ESW AXI4-Lite control slave.
//
// Byte addresses in a 16-bit address space, 32-bit registers, word aligned (address bits
// 1:0 are ignored). Every address not listed here is unmapped: a read returns 0 with SLVERR,
// a write is ignored with SLVERR. The per-port block is mapped only for ports below
// CFG.NPORTS. Fields are given as LSB position and width; reset values that depend on the
// configuration are given by functions of CFG. The C header of the software (register
// header in sw/) carries the same names and values and is kept in step by hand; the
// specification chapter "Registers" describes every register and field.
package ita_regs_pkg;

  import ita_cfg_pkg::*;

  // The map lists every register and field; a design elaborates only the part it decodes,
  // and the functions of the configuration read only some fields of the record.
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int unsigned REG_ADDR_W = 16;
  localparam int unsigned REG_DATA_W = 32;
  localparam int unsigned REG_WORD_W = REG_ADDR_W - 2;  // word address width
  typedef logic [REG_ADDR_W-1:0] reg_addr_t;
  typedef logic [REG_DATA_W-1:0] reg_data_t;

  // -----------------------------------------------------------------------------------------
  // Global block
  // -----------------------------------------------------------------------------------------
  localparam reg_addr_t REG_ID = 16'h0000;  // RO  identification
  localparam reg_addr_t REG_VERSION = 16'h0004;  // RO  {major, minor}
  localparam reg_addr_t REG_CONFIG0 = 16'h0008;  // RO  ports, lanes, queues, CPU port
  localparam reg_addr_t REG_CONFIG1 = 16'h000C;  // RO  cells, largest frame
  localparam reg_addr_t REG_CONFIG2 = 16'h0010;  // RO  packet descriptors, total queues
  localparam reg_addr_t REG_STATUS = 16'h0014;  // RO  init done
  localparam reg_addr_t REG_SCRATCH = 16'h0018;  // RW  no function
  localparam reg_addr_t REG_TS_LO = 16'h0020;  // RO  timestamp bits 31:0 (captures TS_HI)
  localparam reg_addr_t REG_TS_HI = 16'h0024;  // RO  timestamp bits 63:32 as captured
  localparam reg_addr_t REG_ROUTER_MAC_LO = 16'h0030;  // RW  router MAC bits 31:0
  localparam reg_addr_t REG_ROUTER_MAC_HI = 16'h0034;  // RW  router MAC bits 47:32, commits

  localparam logic [31:0] ID_VALUE = 32'h4954_4553;  // ASCII "ITES"
  localparam logic [15:0] VERSION_MAJOR = 16'd1;
  localparam logic [15:0] VERSION_MINOR = 16'd0;
  localparam int unsigned VERSION_MINOR_LSB = 0;
  localparam int unsigned VERSION_MAJOR_LSB = 16;

  // CONFIG0
  localparam int unsigned CONFIG0_PORTS_LSB = 0;  // MAC ports (CFG.NPORTS)
  localparam int unsigned CONFIG0_PORTS_W = 8;
  localparam int unsigned CONFIG0_LANES_LSB = 8;  // 8-byte lanes of the core word
  localparam int unsigned CONFIG0_LANES_W = 8;
  localparam int unsigned CONFIG0_QUEUES_LSB = 16;  // queues per port (CFG.NQUEUES)
  localparam int unsigned CONFIG0_QUEUES_W = 8;
  localparam int unsigned CONFIG0_CPU_PORT_LSB = 24;  // port id of the CPU port
  localparam int unsigned CONFIG0_CPU_PORT_W = 8;
  // CONFIG1
  localparam int unsigned CONFIG1_CELLS_LSB = 0;  // 64-byte buffer cells (CFG.NCELLS)
  localparam int unsigned CONFIG1_CELLS_W = 16;
  localparam int unsigned CONFIG1_MAX_FRAME_LSB = 16;  // largest frame, bytes
  localparam int unsigned CONFIG1_MAX_FRAME_W = 16;
  // CONFIG2
  localparam int unsigned CONFIG2_PDS_LSB = 0;  // packet descriptors (CFG.NPDS)
  localparam int unsigned CONFIG2_PDS_W = 16;
  localparam int unsigned CONFIG2_TOTAL_QUEUES_LSB = 16;  // queues over all ports
  localparam int unsigned CONFIG2_TOTAL_QUEUES_W = 16;
  // STATUS
  localparam int unsigned STATUS_INIT_DONE_BIT = 0;  // every unit finished its init sweep
  // ROUTER_MAC_HI
  localparam int unsigned ROUTER_MAC_HI_W = 16;

  // -----------------------------------------------------------------------------------------
  // Table-access window
  // -----------------------------------------------------------------------------------------
  localparam reg_addr_t REG_TA_CTRL = 16'h0100;  // RW  a write starts an access
  localparam reg_addr_t REG_TA_INDEX = 16'h0104;  // RW  entry index
  localparam reg_addr_t REG_TA_TIMEOUT = 16'h0108;  // RW  timeout in core cycles
  localparam reg_addr_t REG_TA_STATUS = 16'h010C;  // RO  outcome of the last access
  localparam reg_addr_t REG_TA_WDATA0 = 16'h0110;  // RW  write data bits 31:0
  localparam reg_addr_t REG_TA_WDATA1 = 16'h0114;  // RW  write data bits 63:32
  localparam reg_addr_t REG_TA_WDATA2 = 16'h0118;  // RW  write data bits 95:64
  localparam reg_addr_t REG_TA_WDATA3 = 16'h011C;  // RW  write data bits 127:96
  localparam reg_addr_t REG_TA_RDATA0 = 16'h0120;  // RO  read data bits 31:0
  localparam reg_addr_t REG_TA_RDATA1 = 16'h0124;  // RO  read data bits 63:32
  localparam reg_addr_t REG_TA_RDATA2 = 16'h0128;  // RO  read data bits 95:64
  localparam reg_addr_t REG_TA_RDATA3 = 16'h012C;  // RO  read data bits 127:96
  localparam int unsigned TA_DATA_WORDS = 4;

  // TA_CTRL
  localparam int unsigned TA_CTRL_TABLE_LSB = 0;  // table id (ita_pkg::table_id_e)
  localparam int unsigned TA_CTRL_TABLE_W = 8;
  localparam int unsigned TA_CTRL_WR_BIT = 8;  // 1 = write, 0 = read
  localparam int unsigned TA_CTRL_CLR_BIT = 9;  // read and clear (counter tables)
  localparam int unsigned TA_CTRL_W = 10;  // implemented bits 9:0
  // TA_INDEX
  localparam int unsigned TA_INDEX_FIELD_W = 20;
  // TA_TIMEOUT
  localparam int unsigned TA_TIMEOUT_W = 24;
  localparam logic [TA_TIMEOUT_W-1:0] TA_TIMEOUT_RESET = 24'd4096;
  // TA_STATUS
  localparam int unsigned TA_STATUS_DONE_BIT = 0;  // last access got its response
  localparam int unsigned TA_STATUS_ERR_BIT = 1;  // ... and the unit flagged an error
  localparam int unsigned TA_STATUS_TIMEOUT_BIT = 2;  // last access timed out
  localparam int unsigned TA_STATUS_TAG_LSB = 8;  // tag of the last access
  localparam int unsigned TA_STATUS_TAG_W = ita_pkg::TA_TAG_W;

  // -----------------------------------------------------------------------------------------
  // Interrupts: bits are the ita_pkg::irq_bit_e positions in every register below
  // -----------------------------------------------------------------------------------------
  localparam reg_addr_t REG_IRQ_SUMMARY = 16'h0200;  // RO  one bit per unit, bit 31 any
  localparam reg_addr_t REG_IRQ_STATUS = 16'h0204;  // W1C sticky event bits
  localparam reg_addr_t REG_IRQ_MASK = 16'h0208;  // RW  1 = masked
  localparam reg_addr_t REG_IRQ_PENDING = 16'h020C;  // RO  STATUS and not MASK
  localparam reg_addr_t REG_IRQ_SET = 16'h0210;  // WO  1 sets the status bit (test)
  localparam reg_addr_t REG_IRQ_UNIT_BASE = 16'h0280;  // per unit: STATUS (W1C), MASK (RW)
  localparam int unsigned REG_IRQ_UNIT_STRIDE = 8;
  localparam int unsigned REG_IRQ_UNIT_MASK_OFF = 4;

  localparam logic [31:0] IRQ_MASK_RESET = 32'hFFFF_FFFF;
  localparam int unsigned IRQ_SUMMARY_ANY_BIT = 31;

  // Units with interrupt events, as they index the per-unit registers and the summary.
  typedef enum int unsigned {
    IRQ_UNIT_CTL = 0,
    IRQ_UNIT_ING = 1,
    IRQ_UNIT_PRS = 2,
    IRQ_UNIT_RSV = 3,
    IRQ_UNIT_BM  = 4,
    IRQ_UNIT_PED = 5,
    IRQ_UNIT_EM  = 6,
    IRQ_UNIT_LPM = 7,
    IRQ_UNIT_OBS = 8,
    IRQ_UNIT_MCR = 9
  } irq_unit_e;
  localparam int unsigned NUM_IRQ_UNITS = 10;

  // Event bits owned by each unit (ita_pkg::irq_bit_e positions).
  localparam logic [31:0] IRQ_BITS_CTL = 32'h0000_0030;  // TA timeout, init done
  localparam logic [31:0] IRQ_BITS_ING = 32'h0000_0001;  // ingress drop
  localparam logic [31:0] IRQ_BITS_PRS = 32'h0000_0002;  // malformed frame
  localparam logic [31:0] IRQ_BITS_RSV = 32'h0000_0080;  // trap
  localparam logic [31:0] IRQ_BITS_BM = 32'h0000_000C;  // buffer exhausted, no descriptor
  localparam logic [31:0] IRQ_BITS_PED = 32'h0000_0040;  // transmit underrun
  localparam logic [31:0] IRQ_BITS_EM = 32'h0000_0700;  // learn failure, learn notify, age-out
  localparam logic [31:0] IRQ_BITS_LPM = 32'h0000_0800;  // drained
  localparam logic [31:0] IRQ_BITS_OBS = 32'h0000_3000;  // capture, trace complete
  localparam logic [31:0] IRQ_BITS_MCR = 32'h0000_4000;  // copy dropped

  function automatic logic [31:0] irq_unit_bits(int unsigned u);
    case (u)
      IRQ_UNIT_CTL: return IRQ_BITS_CTL;
      IRQ_UNIT_ING: return IRQ_BITS_ING;
      IRQ_UNIT_PRS: return IRQ_BITS_PRS;
      IRQ_UNIT_RSV: return IRQ_BITS_RSV;
      IRQ_UNIT_BM:  return IRQ_BITS_BM;
      IRQ_UNIT_PED: return IRQ_BITS_PED;
      IRQ_UNIT_EM:  return IRQ_BITS_EM;
      IRQ_UNIT_LPM: return IRQ_BITS_LPM;
      IRQ_UNIT_OBS: return IRQ_BITS_OBS;
      IRQ_UNIT_MCR: return IRQ_BITS_MCR;
      default:      return 32'h0;
    endcase
  endfunction

  function automatic reg_addr_t reg_irq_unit_status(int unsigned u);
    return REG_IRQ_UNIT_BASE + reg_addr_t'(u * REG_IRQ_UNIT_STRIDE);
  endfunction

  function automatic reg_addr_t reg_irq_unit_mask(int unsigned u);
    return reg_irq_unit_status(u) + reg_addr_t'(REG_IRQ_UNIT_MASK_OFF);
  endfunction

  // -----------------------------------------------------------------------------------------
  // Per-port block, MAC ports 0 to CFG.NPORTS-1
  // -----------------------------------------------------------------------------------------
  localparam reg_addr_t REG_PORT_BASE = 16'h1000;
  localparam int unsigned REG_PORT_STRIDE = 16;
  localparam int unsigned REG_PORT_CTRL_OFF = 0;  // RW  receive and transmit enable
  localparam int unsigned REG_PORT_MAX_LEN_OFF = 4;  // RW  largest accepted frame, bytes

  localparam int unsigned PORT_CTRL_RX_EN_BIT = 0;
  localparam int unsigned PORT_CTRL_TX_EN_BIT = 1;
  localparam logic [31:0] PORT_CTRL_RESET = 32'h0000_0003;  // both enabled
  localparam int unsigned PORT_MAX_LEN_W = LEN_W;

  function automatic reg_addr_t reg_port_ctrl(int unsigned p);
    return REG_PORT_BASE + reg_addr_t'(p * REG_PORT_STRIDE + REG_PORT_CTRL_OFF);
  endfunction

  function automatic reg_addr_t reg_port_max_len(int unsigned p);
    return REG_PORT_BASE + reg_addr_t'(p * REG_PORT_STRIDE + REG_PORT_MAX_LEN_OFF);
  endfunction

  // Reset value of PORT_MAX_LEN, and the largest value it stores (a larger write saturates).
  function automatic logic [31:0] port_max_len_reset(cfg_t c);
    return 32'(c.MAX_FRAME_B);
  endfunction

  // -----------------------------------------------------------------------------------------
  // Reset or constant values that depend on the configuration
  // -----------------------------------------------------------------------------------------
  function automatic logic [31:0] config0_value(cfg_t c);
    logic [31:0] v;
    v = '0;
    v[CONFIG0_PORTS_LSB+:CONFIG0_PORTS_W] = CONFIG0_PORTS_W'(c.NPORTS);
    v[CONFIG0_LANES_LSB+:CONFIG0_LANES_W] = CONFIG0_LANES_W'(core_lanes(c));
    v[CONFIG0_QUEUES_LSB+:CONFIG0_QUEUES_W] = CONFIG0_QUEUES_W'(c.NQUEUES);
    v[CONFIG0_CPU_PORT_LSB+:CONFIG0_CPU_PORT_W] = CONFIG0_CPU_PORT_W'(cpu_port(c));
    return v;
  endfunction

  function automatic logic [31:0] config1_value(cfg_t c);
    logic [31:0] v;
    v = '0;
    v[CONFIG1_CELLS_LSB+:CONFIG1_CELLS_W] = CONFIG1_CELLS_W'(c.NCELLS);
    v[CONFIG1_MAX_FRAME_LSB+:CONFIG1_MAX_FRAME_W] = CONFIG1_MAX_FRAME_W'(c.MAX_FRAME_B);
    return v;
  endfunction

  function automatic logic [31:0] config2_value(cfg_t c);
    logic [31:0] v;
    v = '0;
    v[CONFIG2_PDS_LSB+:CONFIG2_PDS_W] = CONFIG2_PDS_W'(c.NPDS);
    v[CONFIG2_TOTAL_QUEUES_LSB+:CONFIG2_TOTAL_QUEUES_W] = CONFIG2_TOTAL_QUEUES_W'(total_queues(c));
    return v;
  endfunction

  // AXI4-Lite response codes
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

endpackage : ita_regs_pkg
