// ita_ctl_reg_model: register map of the control unit as the chapter "Registers" specifies
// it, written for the test from that chapter (addresses, reset values, access types, masks,
// strobes, per-unit views, saturation), independently of the RTL's register package.
// predict_read() gives the expected RDATA and RRESP of a read, apply_write() the effect and
// BRESP of a write. The timestamp registers and the table-access outcome are handled by the
// tests (their values depend on timing and on the responder).
class ita_ctl_reg_model;
  typedef enum {
    K_NONE,
    K_ID,
    K_VERSION,
    K_CONFIG0,
    K_CONFIG1,
    K_CONFIG2,
    K_STATUS,
    K_SCRATCH,
    K_TS_LO,
    K_TS_HI,
    K_RMAC_LO,
    K_RMAC_HI,
    K_TA_CTRL,
    K_TA_INDEX,
    K_TA_TIMEOUT,
    K_TA_STATUS,
    K_TA_WDATA,
    K_TA_RDATA,
    K_IRQ_SUMMARY,
    K_IRQ_STATUS,
    K_IRQ_MASK,
    K_IRQ_PENDING,
    K_IRQ_SET,
    K_IRQ_USTATUS,
    K_IRQ_UMASK,
    K_PORT_CTRL,
    K_PORT_MAX_LEN
  } kind_e;

  // Configuration as the chapter lists it
  int unsigned        nports;
  int unsigned        lanes;
  int unsigned        nqueues;
  int unsigned        ncells;
  int unsigned        max_frame;
  int unsigned        npds;

  // Register state
  logic        [31:0] scratch;
  logic        [31:0] rmac_lo;
  logic        [15:0] rmac_hi;
  logic        [47:0] router_mac;
  logic        [ 9:0] ta_ctrl;
  logic        [19:0] ta_index;
  logic        [23:0] ta_timeout;
  logic        [31:0] ta_wdata   [4];
  logic        [31:0] ta_rdata   [4];
  logic        [31:0] ta_status;
  logic        [31:0] irq_status;
  logic        [31:0] irq_mask;
  bit                 init_done;
  bit                 rx_en      [8];
  bit                 tx_en      [8];
  logic        [13:0] max_len    [8];

  // Event bits of the interrupt units 0..9 (table "Interrupt units")
  localparam int unsigned IRQ_UNITS = 10;
  localparam logic [31:0] UNIT_BITS[IRQ_UNITS] = '{
      32'h30,
      32'h01,
      32'h02,
      32'h80,
      32'h0C,
      32'h40,
      32'h700,
      32'h800,
      32'h3000,
      32'h4000
  };

  function new(int unsigned nports, int unsigned lanes, int unsigned nqueues, int unsigned ncells,
               int unsigned max_frame, int unsigned npds);
    this.nports    = nports;
    this.lanes     = lanes;
    this.nqueues   = nqueues;
    this.ncells    = ncells;
    this.max_frame = max_frame;
    this.npds      = npds;
    reset();
  endfunction

  function void reset();
    scratch    = '0;
    rmac_lo    = '0;
    rmac_hi    = '0;
    router_mac = '0;
    ta_ctrl    = '0;
    ta_index   = '0;
    ta_timeout = 24'd4096;
    foreach (ta_wdata[i]) ta_wdata[i] = '0;
    foreach (ta_rdata[i]) ta_rdata[i] = '0;
    ta_status  = '0;
    irq_status = '0;
    irq_mask   = 32'hFFFF_FFFF;
    init_done  = 1'b0;
    for (int p = 0; p < 8; p++) begin
      rx_en[p]   = 1'b1;
      tx_en[p]   = 1'b1;
      max_len[p] = 14'(max_frame);
    end
  endfunction

  // Address decode; idx is the data word, interrupt unit or port.
  function kind_e decode(logic [15:0] addr, output int idx);
    logic [15:0] a;
    a   = {addr[15:2], 2'b00};
    idx = 0;
    case (a)
      16'h0000: return K_ID;
      16'h0004: return K_VERSION;
      16'h0008: return K_CONFIG0;
      16'h000C: return K_CONFIG1;
      16'h0010: return K_CONFIG2;
      16'h0014: return K_STATUS;
      16'h0018: return K_SCRATCH;
      16'h0020: return K_TS_LO;
      16'h0024: return K_TS_HI;
      16'h0030: return K_RMAC_LO;
      16'h0034: return K_RMAC_HI;
      16'h0100: return K_TA_CTRL;
      16'h0104: return K_TA_INDEX;
      16'h0108: return K_TA_TIMEOUT;
      16'h010C: return K_TA_STATUS;
      16'h0200: return K_IRQ_SUMMARY;
      16'h0204: return K_IRQ_STATUS;
      16'h0208: return K_IRQ_MASK;
      16'h020C: return K_IRQ_PENDING;
      16'h0210: return K_IRQ_SET;
      default:  ;
    endcase
    if (a >= 16'h0110 && a <= 16'h011C) begin
      idx = (a - 16'h0110) / 4;
      return K_TA_WDATA;
    end
    if (a >= 16'h0120 && a <= 16'h012C) begin
      idx = (a - 16'h0120) / 4;
      return K_TA_RDATA;
    end
    if (a >= 16'h0280 && a < 16'h0280 + 16'(8 * IRQ_UNITS)) begin
      idx = (a - 16'h0280) / 8;
      return ((a - 16'h0280) % 8 == 0) ? K_IRQ_USTATUS : K_IRQ_UMASK;
    end
    if (a >= 16'h1000 && a < 16'h1000 + 16'(16 * nports)) begin
      idx = (a - 16'h1000) / 16;
      case ((a - 16'h1000) % 16)
        0: return K_PORT_CTRL;
        4: return K_PORT_MAX_LEN;
        default: return K_NONE;
      endcase
    end
    return K_NONE;
  endfunction

  function logic [31:0] pending();
    return irq_status & ~irq_mask;
  endfunction

  function logic [31:0] summary();
    logic [31:0] s;
    s = '0;
    for (int u = 0; u < IRQ_UNITS; u++) s[u] = |(pending() & UNIT_BITS[u]);
    s[31] = |pending();
    return s;
  endfunction

  function logic [31:0] config0();
    return {8'(nports), 8'(nqueues), 8'(lanes), 8'(nports)};
  endfunction

  // Expected read; returns 0 for an unmapped address (SLVERR). TS_LO / TS_HI: data not
  // predicted here (the caller checks them).
  function bit predict_read(logic [15:0] addr, output logic [31:0] data);
    int idx;
    kind_e k;
    k = decode(addr, idx);
    data = '0;
    case (k)
      K_NONE: return 1'b0;
      K_ID: data = 32'h4954_4553;
      K_VERSION: data = 32'h0001_0000;
      K_CONFIG0: data = config0();
      K_CONFIG1: data = {16'(max_frame), 16'(ncells)};
      K_CONFIG2: data = {16'((nports + 1) * nqueues), 16'(npds)};
      K_STATUS: data = {31'b0, init_done};
      K_SCRATCH: data = scratch;
      K_RMAC_LO: data = rmac_lo;
      K_RMAC_HI: data = {16'b0, rmac_hi};
      K_TA_CTRL: data = {22'b0, ta_ctrl};
      K_TA_INDEX: data = {12'b0, ta_index};
      K_TA_TIMEOUT: data = {8'b0, ta_timeout};
      K_TA_STATUS: data = ta_status;
      K_TA_WDATA: data = ta_wdata[idx];
      K_TA_RDATA: data = ta_rdata[idx];
      K_IRQ_SUMMARY: data = summary();
      K_IRQ_STATUS: data = irq_status;
      K_IRQ_MASK: data = irq_mask;
      K_IRQ_PENDING: data = pending();
      K_IRQ_SET: data = '0;
      K_IRQ_USTATUS: data = irq_status & UNIT_BITS[idx];
      K_IRQ_UMASK: data = irq_mask & UNIT_BITS[idx];
      K_PORT_CTRL: data = {30'b0, tx_en[idx], rx_en[idx]};
      K_PORT_MAX_LEN: data = {18'b0, max_len[idx]};
      default: data = '0;
    endcase
    return 1'b1;
  endfunction

  static function logic [31:0] strb_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  static function logic [31:0] merge(logic [31:0] old, logic [31:0] wd, logic [3:0] strb);
    logic [31:0] m;
    m = strb_mask(strb);
    return (old & ~m) | (wd & m);
  endfunction

  // Effect of a write; returns 0 for an unmapped address (SLVERR). ta_start is set for a
  // write of TA_CTRL (the test then predicts the access outcome and its response).
  function bit apply_write(logic [15:0] addr, logic [31:0] wd, logic [3:0] strb,
                           output bit ta_start);
    int idx;
    kind_e k;
    logic [31:0] m;
    logic [31:0] v;
    k        = decode(addr, idx);
    m        = strb_mask(strb);
    ta_start = 1'b0;
    case (k)
      K_NONE: return 1'b0;
      K_SCRATCH: scratch = merge(scratch, wd, strb);
      K_RMAC_LO: rmac_lo = merge(rmac_lo, wd, strb);
      K_RMAC_HI: begin
        rmac_hi    = 16'(merge({16'b0, rmac_hi}, wd, strb));
        router_mac = {rmac_hi, rmac_lo};
      end
      K_TA_CTRL: begin
        ta_ctrl  = 10'(merge({22'b0, ta_ctrl}, wd, strb));
        ta_start = 1'b1;
      end
      K_TA_INDEX: ta_index = 20'(merge({12'b0, ta_index}, wd, strb));
      K_TA_TIMEOUT: ta_timeout = 24'(merge({8'b0, ta_timeout}, wd, strb));
      K_TA_WDATA: ta_wdata[idx] = merge(ta_wdata[idx], wd, strb);
      K_IRQ_STATUS: irq_status &= ~(wd & m);
      K_IRQ_MASK: irq_mask = merge(irq_mask, wd, strb);
      K_IRQ_SET: irq_status |= (wd & m);
      K_IRQ_USTATUS: irq_status &= ~(wd & m & UNIT_BITS[idx]);
      K_IRQ_UMASK: begin
        v = merge(irq_mask, wd, strb);
        irq_mask = (irq_mask & ~UNIT_BITS[idx]) | (v & UNIT_BITS[idx]);
      end
      K_PORT_CTRL: begin
        v = merge({30'b0, tx_en[idx], rx_en[idx]}, wd, strb);
        rx_en[idx] = v[0];
        tx_en[idx] = v[1];
      end
      K_PORT_MAX_LEN: begin
        v = merge({18'b0, max_len[idx]}, wd, strb);
        max_len[idx] = (v[13:0] > 14'(max_frame)) ? 14'(max_frame) : v[13:0];
      end
      default: ;  // read-only: no change, OKAY
    endcase
    return 1'b1;
  endfunction
endclass : ita_ctl_reg_model
