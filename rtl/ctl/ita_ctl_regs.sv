// ita_ctl_regs: register file of the control unit, in core_clk.
//
// Function: takes one register request at a time from the request synchronizer, decodes its
// word address (ita_regs_pkg), performs the read or the write (byte strobes on read-write
// registers, write-one-to-clear and write-one-to-set on the interrupt registers, saturation
// of PORT_MAX_LEN) and returns the answer through the answer synchronizer. A write of TA_CTRL
// starts a table access and is answered only when the access ends (SLVERR on a timeout or a
// unit's error). An unmapped address is answered with SLVERR (read data 0); a write of a
// read-only register is ignored and answered OKAY.
// Pipeline: request register, decode register, execute (read mux or write), answer register;
// an answer is held until the synchronizer takes it.
// Handshakes: i_req_vld is a pulse and arrives only while idle (the front end waits for each
// answer; asserted); o_rsp_vld/i_rsp_rdy towards the answer synchronizer.
// Control reset: i_ctrl_up low (the control reset in core_clk) returns the request state to
// idle, so no answer of a request from before it is ever sent; the registers keep their
// values. A table access it interrupts runs to its end in the engine; a TA_CTRL write that
// arrives before that end waits for it (bounded by TA_TIMEOUT) and then starts.
// Latency: o_rsp_vld 3 cycles after i_req_vld; for a TA_CTRL write, 1 cycle after i_ta_done.
module ita_ctl_regs
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_regs_pkg::*;
  import ita_ctl_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // Control domain out of reset, a core_clk register (synchronized level): resets the
    // request state only
    input  logic                         i_ctrl_up,
    // Register request (pulse) and answer (held until taken)
    input  logic                         i_req_vld,
    input  ctl_req_t                     i_req,
    output logic                         o_rsp_vld,
    input  logic                         i_rsp_rdy,
    output ctl_rsp_t                     o_rsp,
    // Status inputs
    input  logic                         i_init_done,
    input  logic      [            63:0] i_ts64,
    // Table-access engine: start with the window, end, status and read data
    output logic                         o_ta_start,
    output table_id_e                    o_ta_table,
    output logic                         o_ta_wr,
    output logic                         o_ta_clr,
    output logic      [  TA_INDEX_W-1:0] o_ta_index,
    output logic      [   TA_DATA_W-1:0] o_ta_wdata,
    output logic      [TA_TIMEOUT_W-1:0] o_ta_timeout,
    input  logic                         i_ta_busy,
    input  logic                         i_ta_done,
    input  logic                         i_ta_err,
    input  logic      [            31:0] i_ta_status,
    input  logic      [   TA_DATA_W-1:0] i_ta_rdata,
    // Interrupt aggregation: register writes and views
    output logic      [            31:0] o_irq_clr,
    output logic      [            31:0] o_irq_set,
    output logic      [            31:0] o_irq_mask_we,
    output logic      [            31:0] o_irq_mask_wd,
    input  logic      [            31:0] i_irq_status,
    input  logic      [            31:0] i_irq_mask,
    input  logic      [            31:0] i_irq_pending,
    input  logic      [            31:0] i_irq_summary,
    // Configuration outputs
    output logic      [  CFG.NPORTS-1:0] o_rx_enable,
    output len_t      [  CFG.NPORTS-1:0] o_max_len,
    output logic      [  CFG.NPORTS-1:0] o_tx_enable,
    output mac_t                         o_router_mac
);

  localparam int unsigned PIDX_W = idx_w(CFG.NPORTS);  // port index width
  localparam int unsigned UIDX_W = idx_w(NUM_IRQ_UNITS);  // interrupt unit index width
  localparam len_t MAX_LEN_SAT = len_t'(CFG.MAX_FRAME_B);

  typedef enum logic [2:0] {
    ST_IDLE,     // waiting for a request
    ST_DECODE,   // request registered, address decode
    ST_EXEC,     // decoded: read mux or write
    ST_TA_HOLD,  // TA_CTRL write: waits for the end of an access left by a control reset
    ST_TA_WAIT,  // TA_CTRL write: table access in flight
    ST_RESP      // answer held until the synchronizer takes it
  } state_e;

  state_e                       state_r;
  state_e                       state_nxt;
  ctl_req_t                     req_r;
  reg_sel_e                     sel;
  reg_sub_t                     sub;
  reg_sel_e                     sel_r;
  reg_sub_t                     sub_r;
  ctl_rsp_t                     rsp_r;
  ctl_rsp_t                     rsp_nxt;
  logic                         exec_wr;  // write executes this cycle
  logic                         exec_rd;  // read executes this cycle
  reg_data_t                    wmask;  // byte strobes as a bit mask
  reg_data_t                    rd_val;  // read value of the selected register
  logic      [      PIDX_W-1:0] pidx;
  logic      [      UIDX_W-1:0] uidx;
  logic      [            31:0] ubits;  // event bits of the selected interrupt unit
  logic                         req_rst_n;  // request state reset: core or control
  logic                         ta_orphan_r;  // access left by a control reset
  logic                         ta_orphan_nxt;

  // Registers
  logic                         init_done_r;
  reg_data_t                    scratch_r;
  reg_data_t                    ts_hi_cap_r;
  reg_data_t                    rmac_lo_r;
  logic      [            15:0] rmac_hi_r;
  mac_t                         router_mac_r;
  logic      [   TA_CTRL_W-1:0] ta_ctrl_r;
  logic      [  TA_INDEX_W-1:0] ta_index_r;
  logic      [TA_TIMEOUT_W-1:0] ta_timeout_r;
  reg_data_t                    ta_wdata_r                                          [TA_DATA_WORDS];
  logic      [  CFG.NPORTS-1:0] rx_en_r;
  logic      [  CFG.NPORTS-1:0] tx_en_r;
  len_t                         max_len_r                                           [   CFG.NPORTS];

  // Write value of a register: the old value with the strobed bytes replaced.
  function automatic reg_data_t merge(reg_data_t old, reg_data_t wd, reg_data_t m);
    return (old & ~m) | (wd & m);
  endfunction

  // -----------------------------------------------------------------------------------------
  // Address decode (from the registered request)
  // -----------------------------------------------------------------------------------------
  always_comb begin : p_decode
    reg_addr_t a;
    a   = {req_r.addr, 2'b00};
    sel = RS_NONE;
    sub = '0;
    case (a)
      REG_ID:            sel = RS_ID;
      REG_VERSION:       sel = RS_VERSION;
      REG_CONFIG0:       sel = RS_CONFIG0;
      REG_CONFIG1:       sel = RS_CONFIG1;
      REG_CONFIG2:       sel = RS_CONFIG2;
      REG_STATUS:        sel = RS_STATUS;
      REG_SCRATCH:       sel = RS_SCRATCH;
      REG_TS_LO:         sel = RS_TS_LO;
      REG_TS_HI:         sel = RS_TS_HI;
      REG_ROUTER_MAC_LO: sel = RS_RMAC_LO;
      REG_ROUTER_MAC_HI: sel = RS_RMAC_HI;
      REG_TA_CTRL:       sel = RS_TA_CTRL;
      REG_TA_INDEX:      sel = RS_TA_INDEX;
      REG_TA_TIMEOUT:    sel = RS_TA_TIMEOUT;
      REG_TA_STATUS:     sel = RS_TA_STATUS;
      REG_IRQ_SUMMARY:   sel = RS_IRQ_SUMMARY;
      REG_IRQ_STATUS:    sel = RS_IRQ_STATUS;
      REG_IRQ_MASK:      sel = RS_IRQ_MASK;
      REG_IRQ_PENDING:   sel = RS_IRQ_PENDING;
      REG_IRQ_SET:       sel = RS_IRQ_SET;
      default:           sel = RS_NONE;
    endcase
    // TA_WDATA0..3 and TA_RDATA0..3: four words from a 16-byte aligned base
    if (a[REG_ADDR_W-1:4] == REG_TA_WDATA0[REG_ADDR_W-1:4]) begin
      sel = RS_TA_WDATA;
      sub = reg_sub_t'(a[3:2]);
    end
    if (a[REG_ADDR_W-1:4] == REG_TA_RDATA0[REG_ADDR_W-1:4]) begin
      sel = RS_TA_RDATA;
      sub = reg_sub_t'(a[3:2]);
    end
    // Per-unit interrupt registers: 8 bytes per unit from a 128-byte aligned base
    if ((a[REG_ADDR_W-1:7] == REG_IRQ_UNIT_BASE[REG_ADDR_W-1:7]) &&
        (32'(a[6:3]) < NUM_IRQ_UNITS)) begin
      sel = a[2] ? RS_IRQ_UNIT_MASK : RS_IRQ_UNIT_STATUS;
      sub = reg_sub_t'(a[6:3]);
    end
    // Per-port registers: 16 bytes per port from a 256-byte aligned base
    if ((a[REG_ADDR_W-1:8] == REG_PORT_BASE[REG_ADDR_W-1:8]) && (32'(a[7:4]) < CFG.NPORTS)) begin
      case (a[3:2])
        2'(REG_PORT_CTRL_OFF / 4):    sel = RS_PORT_CTRL;
        2'(REG_PORT_MAX_LEN_OFF / 4): sel = RS_PORT_MAX_LEN;
        default:                      sel = RS_NONE;
      endcase
      sub = reg_sub_t'(a[7:4]);
    end
  end

  // -----------------------------------------------------------------------------------------
  // Sequencing
  // -----------------------------------------------------------------------------------------
  assign exec_wr   = (state_r == ST_EXEC) && req_r.wr;
  assign exec_rd   = (state_r == ST_EXEC) && !req_r.wr;
  assign req_rst_n = i_rst_n && i_ctrl_up;

  // The request state is reset by either domain's reset: after a control reset the front end
  // and both synchronizers start empty, and so does this side. The engine is not reset by it.
  always_comb begin : p_state
    state_nxt = state_r;
    case (state_r)
      ST_IDLE:    if (i_req_vld) state_nxt = ST_DECODE;
      ST_DECODE:  state_nxt = ST_EXEC;
      ST_EXEC: begin
        if (exec_wr && (sel_r == RS_TA_CTRL)) state_nxt = i_ta_busy ? ST_TA_HOLD : ST_TA_WAIT;
        else state_nxt = ST_RESP;
      end
      ST_TA_HOLD: if (!i_ta_busy) state_nxt = ST_TA_WAIT;
      ST_TA_WAIT: if (i_ta_done) state_nxt = ST_RESP;
      ST_RESP:    if (i_rsp_rdy) state_nxt = ST_IDLE;
      default:    state_nxt = ST_IDLE;
    endcase
  end

  // An access started before a control reset ends in the engine with nobody waiting for it;
  // its end pulse is then expected outside ST_TA_WAIT. The engine ends every access within
  // TA_TIMEOUT, so ST_TA_HOLD is left within that time too.
  always_comb begin : p_orphan
    ta_orphan_nxt = ta_orphan_r;
    if (!i_ctrl_up && (i_ta_busy || o_ta_start)) ta_orphan_nxt = 1'b1;
    if (i_ta_done) ta_orphan_nxt = 1'b0;
  end

  always_comb begin : p_rsp
    rsp_nxt = rsp_r;
    if (state_r == ST_EXEC) begin
      rsp_nxt.err   = (sel_r == RS_NONE);
      rsp_nxt.rdata = (exec_rd && (sel_r != RS_NONE)) ? rd_val : '0;
    end
    if ((state_r == ST_TA_WAIT) && i_ta_done) begin
      rsp_nxt.err   = i_ta_err;
      rsp_nxt.rdata = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!req_rst_n) begin
      state_r <= ST_IDLE;
      rsp_r   <= '0;
    end else begin
      state_r <= state_nxt;
      rsp_r   <= rsp_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ta_orphan_r <= 1'b0;
    end else begin
      ta_orphan_r <= ta_orphan_nxt;
    end
  end

  // Request and decode registers (datapath, loaded once per request)
  always_ff @(posedge i_clk) begin
    if ((state_r == ST_IDLE) && i_req_vld) req_r <= i_req;
    if (state_r == ST_DECODE) begin
      sel_r <= sel;
      sub_r <= sub;
    end
  end

  assign o_rsp_vld = (state_r == ST_RESP);
  assign o_rsp = rsp_r;

  // -----------------------------------------------------------------------------------------
  // Read mux
  // -----------------------------------------------------------------------------------------
  assign wmask = {
    {8{req_r.wstrb[3]}}, {8{req_r.wstrb[2]}}, {8{req_r.wstrb[1]}}, {8{req_r.wstrb[0]}}
  };
  assign pidx = sub_r[PIDX_W-1:0];
  assign uidx = sub_r[UIDX_W-1:0];
  assign ubits = irq_unit_bits(32'(uidx));

  always_comb begin : p_read_mux
    rd_val = '0;
    case (sel_r)
      RS_ID:              rd_val = ID_VALUE;
      RS_VERSION:         rd_val = {VERSION_MAJOR, VERSION_MINOR};
      RS_CONFIG0:         rd_val = config0_value(CFG);
      RS_CONFIG1:         rd_val = config1_value(CFG);
      RS_CONFIG2:         rd_val = config2_value(CFG);
      RS_STATUS:          rd_val[STATUS_INIT_DONE_BIT] = init_done_r;
      RS_SCRATCH:         rd_val = scratch_r;
      RS_TS_LO:           rd_val = i_ts64[31:0];
      RS_TS_HI:           rd_val = ts_hi_cap_r;
      RS_RMAC_LO:         rd_val = rmac_lo_r;
      RS_RMAC_HI:         rd_val[15:0] = rmac_hi_r;
      RS_TA_CTRL:         rd_val[TA_CTRL_W-1:0] = ta_ctrl_r;
      RS_TA_INDEX:        rd_val[TA_INDEX_FIELD_W-1:0] = ta_index_r;
      RS_TA_TIMEOUT:      rd_val[TA_TIMEOUT_W-1:0] = ta_timeout_r;
      RS_TA_STATUS:       rd_val = i_ta_status;
      RS_TA_WDATA:        rd_val = ta_wdata_r[sub_r[1:0]];
      RS_TA_RDATA:        rd_val = i_ta_rdata[32*sub_r[1:0]+:32];
      RS_IRQ_SUMMARY:     rd_val = i_irq_summary;
      RS_IRQ_STATUS:      rd_val = i_irq_status;
      RS_IRQ_MASK:        rd_val = i_irq_mask;
      RS_IRQ_PENDING:     rd_val = i_irq_pending;
      RS_IRQ_SET:         rd_val = '0;
      RS_IRQ_UNIT_STATUS: rd_val = i_irq_status & ubits;
      RS_IRQ_UNIT_MASK:   rd_val = i_irq_mask & ubits;
      RS_PORT_CTRL: begin
        rd_val[PORT_CTRL_RX_EN_BIT] = rx_en_r[pidx];
        rd_val[PORT_CTRL_TX_EN_BIT] = tx_en_r[pidx];
      end
      RS_PORT_MAX_LEN:    rd_val[PORT_MAX_LEN_W-1:0] = max_len_r[pidx];
      default:            rd_val = '0;
    endcase
  end

  // -----------------------------------------------------------------------------------------
  // Writes
  // -----------------------------------------------------------------------------------------
  logic             wr_ta_ctrl;
  reg_data_t        ta_ctrl_wv;  // TA_CTRL as written (strobes applied)
  reg_data_t        port_wv;  // per-port register as written
  len_t             max_len_wv;  // PORT_MAX_LEN field as written, saturated
  logic      [15:0] rmac_hi_wv;

  assign wr_ta_ctrl = exec_wr && (sel_r == RS_TA_CTRL);
  assign ta_ctrl_wv = merge(32'(ta_ctrl_r), req_r.wdata, wmask);
  assign rmac_hi_wv = 16'(merge(32'(rmac_hi_r), req_r.wdata, wmask));

  always_comb begin : p_port_wv
    reg_data_t old;
    old = '0;
    if (sel_r == RS_PORT_CTRL) begin
      old[PORT_CTRL_RX_EN_BIT] = rx_en_r[pidx];
      old[PORT_CTRL_TX_EN_BIT] = tx_en_r[pidx];
    end else begin
      old[PORT_MAX_LEN_W-1:0] = max_len_r[pidx];
    end
    port_wv = merge(old, req_r.wdata, wmask);
    max_len_wv = (port_wv[PORT_MAX_LEN_W-1:0] > MAX_LEN_SAT) ? MAX_LEN_SAT :
        port_wv[PORT_MAX_LEN_W-1:0];
  end

  // Interrupt register writes: one-cycle strobes into the aggregation
  always_comb begin : p_irq_wr
    o_irq_clr     = '0;
    o_irq_set     = '0;
    o_irq_mask_we = '0;
    o_irq_mask_wd = req_r.wdata;
    if (exec_wr) begin
      case (sel_r)
        RS_IRQ_STATUS:      o_irq_clr = req_r.wdata & wmask;
        RS_IRQ_SET:         o_irq_set = req_r.wdata & wmask;
        RS_IRQ_MASK:        o_irq_mask_we = wmask;
        RS_IRQ_UNIT_STATUS: o_irq_clr = req_r.wdata & wmask & ubits;
        RS_IRQ_UNIT_MASK:   o_irq_mask_we = wmask & ubits;
        default:            ;
      endcase
    end
  end

  // Control registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r  <= 1'b0;
      scratch_r    <= '0;
      ts_hi_cap_r  <= '0;
      rmac_lo_r    <= '0;
      rmac_hi_r    <= '0;
      router_mac_r <= '0;
      ta_ctrl_r    <= '0;
      ta_index_r   <= '0;
      ta_timeout_r <= TA_TIMEOUT_RESET;
      for (int unsigned i = 0; i < TA_DATA_WORDS; i++) ta_wdata_r[i] <= '0;
      rx_en_r <= {CFG.NPORTS{PORT_CTRL_RESET[PORT_CTRL_RX_EN_BIT]}};
      tx_en_r <= {CFG.NPORTS{PORT_CTRL_RESET[PORT_CTRL_TX_EN_BIT]}};
      for (int unsigned p = 0; p < CFG.NPORTS; p++) max_len_r[p] <= MAX_LEN_SAT;
    end else begin
      init_done_r <= i_init_done;
      // Reading TS_LO captures the upper half of the same 64-bit value for TS_HI.
      if (exec_rd && (sel_r == RS_TS_LO)) ts_hi_cap_r <= i_ts64[63:32];
      if (exec_wr) begin
        case (sel_r)
          RS_SCRATCH: scratch_r <= merge(scratch_r, req_r.wdata, wmask);
          RS_RMAC_LO: rmac_lo_r <= merge(rmac_lo_r, req_r.wdata, wmask);
          RS_RMAC_HI: begin
            // The pipeline takes the address as a whole when the upper half is written.
            rmac_hi_r    <= rmac_hi_wv;
            router_mac_r <= {rmac_hi_wv, rmac_lo_r};
          end
          RS_TA_CTRL: ta_ctrl_r <= ta_ctrl_wv[TA_CTRL_W-1:0];
          RS_TA_INDEX: ta_index_r <= TA_INDEX_W'(merge(32'(ta_index_r), req_r.wdata, wmask));
          RS_TA_TIMEOUT:
          ta_timeout_r <= TA_TIMEOUT_W'(merge(32'(ta_timeout_r), req_r.wdata, wmask));
          RS_TA_WDATA: ta_wdata_r[sub_r[1:0]] <= merge(ta_wdata_r[sub_r[1:0]], req_r.wdata, wmask);
          RS_PORT_CTRL: begin
            rx_en_r[pidx] <= port_wv[PORT_CTRL_RX_EN_BIT];
            tx_en_r[pidx] <= port_wv[PORT_CTRL_TX_EN_BIT];
          end
          RS_PORT_MAX_LEN: max_len_r[pidx] <= max_len_wv;
          default: ;
        endcase
      end
    end
  end

  // Table-access start with the window as it stands after this write. From ST_TA_HOLD the
  // window is the same: TA_CTRL already holds the merged value, and merging the same request
  // into it again gives that value.
  assign o_ta_start   = (wr_ta_ctrl || (state_r == ST_TA_HOLD)) && !i_ta_busy;
  assign o_ta_table   = table_id_e'(ta_ctrl_wv[TA_CTRL_TABLE_LSB+:TA_CTRL_TABLE_W]);
  assign o_ta_wr      = ta_ctrl_wv[TA_CTRL_WR_BIT];
  assign o_ta_clr     = ta_ctrl_wv[TA_CTRL_CLR_BIT];
  assign o_ta_index   = ta_index_r;
  assign o_ta_timeout = ta_timeout_r;
  always_comb begin : p_ta_wdata
    for (int unsigned i = 0; i < TA_DATA_WORDS; i++) o_ta_wdata[32*i+:32] = ta_wdata_r[i];
  end

  // Configuration outputs
  assign o_rx_enable  = rx_en_r;
  assign o_tx_enable  = tx_en_r;
  assign o_router_mac = router_mac_r;
  always_comb begin : p_max_len
    for (int unsigned p = 0; p < CFG.NPORTS; p++) o_max_len[p] = max_len_r[p];
  end

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  if (CFG.NPORTS > (1 << REG_SUB_W) || NUM_IRQ_UNITS > 16) begin : g_param_error
    $error("ita_ctl_regs: register sub-index too narrow for the configuration");
  end

  // A request crosses only while the control domain is seen up (see ita_ctl, u_ctrl_up_sync).
  a_req_ctrl_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_vld |-> i_ctrl_up)
  else $error("ita_ctl_regs: request while the control reset is seen");
  a_req_idle :
  assert property (@(posedge i_clk) disable iff (!req_rst_n) i_req_vld |-> (state_r == ST_IDLE))
  else $error("ita_ctl_regs: request while one is in progress");
  a_ta_done_expected :
  assert property (@(posedge i_clk) disable iff (!req_rst_n)
      i_ta_done |-> (state_r == ST_TA_WAIT) || ta_orphan_r)
  else $error("ita_ctl_regs: table access ended outside a TA_CTRL write");
  // Only an access left by a control reset makes a TA_CTRL write wait, and the engine is
  // never started while busy.
  a_hold_orphan :
  assert property (@(posedge i_clk) disable iff (!req_rst_n)
      (state_r == ST_TA_HOLD) |-> ta_orphan_r)
  else $error("ita_ctl_regs: TA_CTRL write held without an access left by a reset");
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ta_start |-> !i_ta_busy)
  else $error("ita_ctl_regs: table access started while the engine is busy");
  a_max_len_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) exec_wr &&
      (sel_r == RS_PORT_MAX_LEN) |=> (max_len_r[$past(
      pidx
  )] <= MAX_LEN_SAT))
  else $error("ita_ctl_regs: PORT_MAX_LEN above the largest frame");
  a_port_sub_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_EXEC) && ((sel_r == RS_PORT_CTRL) || (sel_r == RS_PORT_MAX_LEN)) |->
      (32'(sub_r) < CFG.NPORTS))
  else $error("ita_ctl_regs: port index out of range");

endmodule : ita_ctl_regs
