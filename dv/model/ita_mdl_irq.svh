// ita_mdl_irq: reference model of the interrupt registers (the register map chapter,
// "Interrupts"): 32 sticky status bits set by events and by IRQ_SET, write-one-to-clear,
// a mask (1 = masked; every bit masked after reset), pending = status and not mask, the
// per-unit views restricted to a unit's event bits, the summary register (bit u: a pending
// bit of unit u; bit 31: any pending bit) and the level of the interrupt output (pending not
// zero). The event bits and the units are the chapter's tables, typed in here.
//
// frame_events() gives the events one frame causes as the units' chapters define them:
// ingress drop (every drop of the aggregator), malformed (every parse result with the
// malformed mark), trap (every descriptor that delivers a frame to the CPU port with a trap
// reason), trace complete (every traced inject frame).
class ita_mdl_irq;
  localparam int unsigned EV_ING_DROP = 0;
  localparam int unsigned EV_PRS_MALFORMED = 1;
  localparam int unsigned EV_BM_EXHAUSTED = 2;
  localparam int unsigned EV_BM_NO_PD = 3;
  localparam int unsigned EV_TA_TIMEOUT = 4;
  localparam int unsigned EV_INIT_DONE = 5;
  localparam int unsigned EV_PED_UNDERRUN = 6;
  localparam int unsigned EV_RSV_TRAP = 7;
  localparam int unsigned EV_EM_LEARN_FAIL = 8;
  localparam int unsigned EV_EM_LEARN_NTF = 9;
  localparam int unsigned EV_EM_AGE_OUT = 10;
  localparam int unsigned EV_LPM_DRAINED = 11;
  localparam int unsigned EV_OBS_CAPTURE = 12;
  localparam int unsigned EV_OBS_TRACE = 13;
  localparam int unsigned EV_MCR_DROP = 14;
  localparam int unsigned UNITS = 10;  // CTL, ING, PRS, RSV, BM, PED, EM, LPM, OBS, MCR
  localparam int unsigned SUMMARY_ANY = 31;

  bit [31:0] status;
  bit [31:0] mask;

  function new();
    reset();
  endfunction

  // Register values after a reset of the core domain (before the init sweep ends).
  function void reset();
    status = '0;
    mask   = '1;
  endfunction

  // Event bits of interrupt unit u ("Interrupt units").
  static function bit [31:0] unit_bits(int unsigned u);
    case (u)
      0: return (32'd1 << EV_TA_TIMEOUT) | (32'd1 << EV_INIT_DONE);
      1: return 32'd1 << EV_ING_DROP;
      2: return 32'd1 << EV_PRS_MALFORMED;
      3: return 32'd1 << EV_RSV_TRAP;
      4: return (32'd1 << EV_BM_EXHAUSTED) | (32'd1 << EV_BM_NO_PD);
      5: return 32'd1 << EV_PED_UNDERRUN;
      6: return (32'd1 << EV_EM_LEARN_FAIL) | (32'd1 << EV_EM_LEARN_NTF) | (32'd1 << EV_EM_AGE_OUT);
      7: return 32'd1 << EV_LPM_DRAINED;
      8: return (32'd1 << EV_OBS_CAPTURE) | (32'd1 << EV_OBS_TRACE);
      9: return 32'd1 << EV_MCR_DROP;
      default: return '0;
    endcase
  endfunction

  function void events(bit [31:0] ev);
    status |= ev;
  endfunction

  function void write_status(bit [31:0] v);  // IRQ_STATUS, W1C
    status &= ~v;
  endfunction

  function void write_set(bit [31:0] v);  // IRQ_SET
    status |= v;
  endfunction

  function void write_mask(bit [31:0] v);  // IRQ_MASK
    mask = v;
  endfunction

  function void write_unit_status(int unsigned u, bit [31:0] v);  // IRQ_UNIT_STATUS(u), W1C
    status &= ~(v & unit_bits(u));
  endfunction

  function void write_unit_mask(int unsigned u, bit [31:0] v);  // IRQ_UNIT_MASK(u)
    mask = (mask & ~unit_bits(u)) | (v & unit_bits(u));
  endfunction

  function bit [31:0] pending();
    return status & ~mask;
  endfunction

  function bit [31:0] summary();
    bit [31:0] s;
    s = '0;
    for (int unsigned u = 0; u < UNITS; u++) s[u] = |(pending() & unit_bits(u));
    s[SUMMARY_ANY] = |pending();
    return s;
  endfunction

  function bit [31:0] unit_status(int unsigned u);
    return status & unit_bits(u);
  endfunction

  function bit [31:0] unit_mask(int unsigned u);
    return mask & unit_bits(u);
  endfunction

  function bit level();
    return |pending();
  endfunction

  // Events of one frame whose fate is known (received or dropped as predicted).
  static function bit [31:0] frame_events(ita_mdl_expect x, int unsigned cpu_port);
    bit [31:0] ev;
    ev = '0;
    if (x.drop_class == ita_mdl_expect::DCLS_ING) ev[EV_ING_DROP] = 1'b1;
    if (x.parsed && x.pr.malformed) ev[EV_PRS_MALFORMED] = 1'b1;
    if (x.parsed && x.desc.action == ita_pkg::ACT_FORWARD && int'(x.desc.dst_port) == cpu_port &&
        x.desc.trap_reason != ita_pkg::TRAP_NONE)
      ev[EV_RSV_TRAP] = 1'b1;
    // A traced inject frame ends its trace with a LAST record (its drop, or the transmit of
    // each copy), and the tracer is enabled after reset (chapter "Packet tracer").
    if (x.frm != null && x.frm.trace && int'(x.frm.src_port) == cpu_port) ev[EV_OBS_TRACE] = 1'b1;
    return ev;
  endfunction
endclass : ita_mdl_irq
