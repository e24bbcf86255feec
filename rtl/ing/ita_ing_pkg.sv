// ita_ing_pkg: types and sizes internal to the ingress aggregator (ING).
//
// The per-frame status written at the end of a frame in the source clock domain, the drop
// event that crosses into the core clock domain, the frame record that the core-side
// scheduler hands to the row reader, and the data layout of table TBL_ING_PORT.
package ita_ing_pkg;

  import ita_cfg_pkg::*;
  import ita_pkg::*;

  // Drop events: entries of each source's event FIFO, 8 (see the specification, chapter
  // "Ingress aggregator", drop events, for the sizing: at most 7 entries are in use).
  localparam int unsigned EVT_AW = 3;
  // The CPU source's drop event FIFO: 4 entries. The inject stream is back-pressured while
  // the FIFO is full, so no event is lost at any depth; the depth only sets how many dropped
  // inject frames in a row pass before the stream waits for the core side to read.
  localparam int unsigned EVT_CPU_AW = 2;

  // Frame queue between the scheduler and the row reader.
  localparam int unsigned FQ_DEPTH = 4;

  // -----------------------------------------------------------------------------------------
  // Derived sizes
  // -----------------------------------------------------------------------------------------
  // The functions take the whole configuration record and read only some of its fields.
  /* verilator lint_off UNUSEDSIGNAL */
  // Rows of the shortest accepted frame (MIN_FRAME bytes).
  function automatic int unsigned min_frame_rows(cfg_t c);
    return (MIN_FRAME + core_bytes(c) - 1) / core_bytes(c);
  endfunction

  // Address width of a status FIFO beside a packet FIFO of 2**row_aw rows: one entry for
  // every shortest frame the packet FIFO can hold, so that the packet FIFO fills first.
  function automatic int unsigned st_aw(cfg_t c, int unsigned row_aw);
    return row_aw - $clog2(min_frame_rows(c));
  endfunction

  // Sources: the MAC ports and the CPU inject port (index NPORTS).
  function automatic int unsigned num_src(cfg_t c);
    return c.NPORTS + 1;
  endfunction

  // Width of a source index.
  function automatic int unsigned src_w(cfg_t c);
    return $clog2(c.NPORTS + 1);
  endfunction

  // Address width of the MAC ports' and of the CPU port's packet FIFO.
  function automatic int unsigned port_row_aw(cfg_t c);
    return $clog2(c.ING_ROWS);
  endfunction

  function automatic int unsigned cpu_row_aw(cfg_t c);
    return $clog2(c.ING_CPU_ROWS);
  endfunction

  // Width of a packet FIFO level (rows) of any source.
  function automatic int unsigned lvl_w(cfg_t c);
    return ((port_row_aw(c) > cpu_row_aw(c)) ? port_row_aw(c) : cpu_row_aw(c)) + 1;
  endfunction

  // 1 when the configuration fits the aggregator's structure.
  function automatic bit ing_cfg_check(cfg_t c);
    bit ok;
    ok = cfg_check(c);
    // Status FIFO sizing takes a power-of-two row count per shortest frame.
    ok &= is_pow2(min_frame_rows(c));
    ok &= (st_aw(c, port_row_aw(c)) >= 1) && (st_aw(c, cpu_row_aw(c)) >= 1);
    // A frame starts and ends at most once in a word: the shortest frame fills a word.
    ok &= (MIN_FRAME + 7) / 8 >= core_lanes(c);
    return ok;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // -----------------------------------------------------------------------------------------
  // Frame status, written at the end of a frame beside its committed rows
  // -----------------------------------------------------------------------------------------
  typedef struct packed {
    logic trunc;    // truncated at the port maximum (err is set too)
    logic err;      // MAC error (tuser on the last beat) or truncation
    len_t lastpos;  // frame length in bytes minus one
  } ing_st_t;

  // Inject fields of a CPU frame, decoded from its inject header.
  typedef struct packed {
    inject_mode_e mode;
    port_t        port;
    queue_t       tx_queue;  // directed mode: egress queue
    logic         trace;
    trace_id_t    trace_id;
  } ing_inj_t;

  // Status of a CPU frame.
  typedef struct packed {
    ing_inj_t inj;
    ing_st_t  st;
  } ing_cpu_st_t;

  // Drop event as it crosses from a source domain into the core domain.
  typedef struct packed {
    drop_reason_e reason;
    len_t         bytes;   // bytes received (inject header excluded), saturating
  } ing_ev_t;

  // Frame record from the scheduler to the row reader.
  typedef struct packed {
    port_t    src;
    ing_inj_t inj;
    ing_st_t  st;
  } ing_frm_t;

  // -----------------------------------------------------------------------------------------
  // Table TBL_ING_PORT (read only), index = source 0..NPORTS (NPORTS = CPU inject port).
  // Layout in the 128-bit table data, LSB first:
  //   bits 15:0   rows      packet FIFO rows visible to the core side and not yet read
  //   bits 31:16  frames    complete frames waiting (status entries not yet scheduled)
  //   bit  32     rx_enable receive enable of the port as the core side drives it (1 for CPU)
  //   bit  33     evt_lost  a drop event of this source found its event FIFO full (sticky
  //                         until the source's reset)
  //   bits 127:34 zero
  // -----------------------------------------------------------------------------------------
  typedef struct packed {
    logic [93:0] rsvd;
    logic        evt_lost;
    logic        rx_enable;
    logic [15:0] frames;
    logic [15:0] rows;
  } ing_tbl_port_t;

endpackage : ita_ing_pkg
