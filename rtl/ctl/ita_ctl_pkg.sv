// ita_ctl_pkg: types internal to the control unit (CTL).
//
// A register request crosses from the AXI4-Lite front end (ctrl_clk) into the register file
// (core_clk) as one ctl_req_t through a handshake synchronizer; its answer crosses back as
// one ctl_rsp_t. One request is in flight at a time.
package ita_ctl_pkg;

  import ita_regs_pkg::*;

  typedef logic [REG_WORD_W-1:0] reg_word_addr_t;  // byte address bits 15:2

  typedef struct packed {
    logic           wr;     // 1 = write, 0 = read
    reg_word_addr_t addr;   // word address
    reg_data_t      wdata;  // write data
    logic [3:0]     wstrb;  // write byte strobes
  } ctl_req_t;

  typedef struct packed {
    logic      err;    // SLVERR: unmapped address or failed table access
    reg_data_t rdata;  // read data (0 for a write or an error)
  } ctl_rsp_t;

  // Register selected by a word address (the register file's decode).
  typedef enum logic [4:0] {
    RS_NONE,             // unmapped
    RS_ID,
    RS_VERSION,
    RS_CONFIG0,
    RS_CONFIG1,
    RS_CONFIG2,
    RS_STATUS,
    RS_SCRATCH,
    RS_TS_LO,
    RS_TS_HI,
    RS_RMAC_LO,
    RS_RMAC_HI,
    RS_TA_CTRL,
    RS_TA_INDEX,
    RS_TA_TIMEOUT,
    RS_TA_STATUS,
    RS_TA_WDATA,         // word in sub-index
    RS_TA_RDATA,         // word in sub-index
    RS_IRQ_SUMMARY,
    RS_IRQ_STATUS,
    RS_IRQ_MASK,
    RS_IRQ_PENDING,
    RS_IRQ_SET,
    RS_IRQ_UNIT_STATUS,  // unit in sub-index
    RS_IRQ_UNIT_MASK,    // unit in sub-index
    RS_PORT_CTRL,        // port in sub-index
    RS_PORT_MAX_LEN      // port in sub-index
  } reg_sel_e;

  localparam int unsigned REG_SUB_W = 4;  // sub-index: data word, unit or port
  typedef logic [REG_SUB_W-1:0] reg_sub_t;

endpackage : ita_ctl_pkg
