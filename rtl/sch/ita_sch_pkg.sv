// ita_sch_pkg: internal types, widths and table layouts of the egress scheduler (SCH).
//
// Shaper tokens and rates are fixed point with SCH_FRAC_W fraction bits (rate unit 2^-12 byte
// per core cycle); deficits are whole bytes. Widths of the stored fields follow the
// configuration (functions below); the table layouts keep one bit position for every
// configuration. Table layouts are 128-bit table-access data, LSB first; the specification
// chapter "Egress scheduler", section "Tables", gives the same bit positions.
package ita_sch_pkg;

  import ita_cfg_pkg::*;
  import ita_pkg::*;

  // Occupancy of one queue as the queue manager exports it: 0 to MAX_PDS packets.
  typedef logic [PD_W:0] q_pkts_t;

  // Dequeue credits held for one port (0 to PED_DESC_SLOTS).
  localparam int unsigned SCH_CREDIT_W = $clog2(PED_DESC_SLOTS + 1);

  // Fraction bits of shaper rates and tokens.
  localparam int unsigned SCH_FRAC_W = 12;
  // Table field widths (the stored widths are the configuration's, at most these).
  localparam int unsigned SCH_RATE_FIELD_W = 20;
  localparam int unsigned SCH_BURST_FIELD_W = 20;
  localparam int unsigned SCH_BURST_MAX_W = 18;
  localparam int unsigned SCH_WEIGHT_W = 8;
  localparam int unsigned SCH_QSHIFT_W = 3;
  localparam int unsigned SCH_OVH_W = 6;
  // Quantum = weight << (SCH_QUANTUM_BASE + quantum_shift) bytes: 64 B to 2,088,960 B.
  localparam int unsigned SCH_QUANTUM_BASE = 6;
  // Deficit, signed bytes: holds the largest quantum and the largest frame as debt.
  localparam int unsigned SCH_DEF_W = 22;
  // Negated charged length, signed: -(len + overhead) for the largest len_t and overhead.
  localparam int unsigned SCH_NEG_W = LEN_W + 2;
  // Overhead term of the shaper charge, 1 - overhead, signed.
  localparam int unsigned SCH_OVH1_W = SCH_OVH_W + 1;
  // Reset values of the configuration.
  localparam logic [SCH_WEIGHT_W-1:0] SCH_WEIGHT_RST = 8'd1;
  localparam logic [SCH_QSHIFT_W-1:0] SCH_QSHIFT_RST = 3'd4;
  // TBL_SCH_STATE: index of port 0's state (queues below, from 0).
  localparam int unsigned SCH_STATE_PORT_BASE = 'h80;

  typedef logic [SCH_WEIGHT_W-1:0] sch_weight_t;
  typedef logic [SCH_QSHIFT_W-1:0] sch_qshift_t;
  typedef logic [SCH_OVH_W-1:0] sch_ovh_t;
  typedef logic signed [SCH_DEF_W-1:0] sch_def_t;
  typedef logic signed [SCH_NEG_W-1:0] sch_neg_t;
  typedef logic signed [SCH_OVH1_W-1:0] sch_ovh1_t;

  /* verilator lint_off UNUSEDSIGNAL */
  // The functions take the whole configuration record and read only some of its fields.

  // Stored bits of a shaper rate: 12 fraction bits, integer part up to twice a core word.
  function automatic int unsigned sch_rate_w(cfg_t c);
    return SCH_FRAC_W + $clog2(core_bytes(c)) + 1;
  endfunction

  // Stored bits of a shaper burst: the buffer size, at most SCH_BURST_MAX_W.
  function automatic int unsigned sch_burst_w(cfg_t c);
    int unsigned w;
    w = $clog2(c.NCELLS * CELL_B);
    return (w < SCH_BURST_MAX_W) ? w : SCH_BURST_MAX_W;
  endfunction

  // Token width: sign, integer bits for the burst plus two refills (and a frame's debt),
  // fraction bits.
  function automatic int unsigned sch_tok_w(cfg_t c);
    int unsigned b;
    int unsigned f;
    b = sch_burst_w(c);
    f = $clog2(c.MAX_FRAME_B + 64);
    return 1 + ((b > f) ? b : f) + 1 + SCH_FRAC_W;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // -----------------------------------------------------------------------------------------
  // TBL_SCH_QUEUE (0x70), index = global queue id, read and write.
  //   bit  0      dwrr: 0 = strict-priority group, 1 = DWRR group          (reset 0)
  //   bit  1      shaper_en                                                (reset 0)
  //   bits 15:8   weight, 1..255                                           (reset 1)
  //   bits 51:32  rate, units of 2^-12 byte per core cycle                 (reset 0)
  //   bits 83:64  burst, bytes                                             (reset 0)
  // -----------------------------------------------------------------------------------------
  typedef struct packed {
    logic [TA_DATA_W-85:0]        rsvd3;
    logic [SCH_BURST_FIELD_W-1:0] burst;
    logic [11:0]                  rsvd2;
    logic [SCH_RATE_FIELD_W-1:0]  rate;
    logic [15:0]                  rsvd1;
    sch_weight_t                  weight;
    logic [5:0]                   rsvd0;
    logic                         shaper_en;
    logic                         dwrr;
  } sch_queue_cfg_t;

  // -----------------------------------------------------------------------------------------
  // TBL_SCH_PORT (0x71), index = port (CPU port = NPORTS), read and write.
  //   bit  0      shaper_en                                                (reset 0)
  //   bits 10:8   quantum_shift: quantum unit 2^(6 + quantum_shift) bytes  (reset 4)
  //   bits 21:16  overhead: bytes added to every shaper charge             (reset 0)
  //   bits 51:32  rate                                                     (reset 0)
  //   bits 83:64  burst                                                    (reset 0)
  // -----------------------------------------------------------------------------------------
  typedef struct packed {
    logic [TA_DATA_W-85:0]        rsvd4;
    logic [SCH_BURST_FIELD_W-1:0] burst;
    logic [11:0]                  rsvd3;
    logic [SCH_RATE_FIELD_W-1:0]  rate;
    logic [9:0]                   rsvd2;
    sch_ovh_t                     overhead;
    logic [4:0]                   rsvd1;
    sch_qshift_t                  quantum_shift;
    logic [6:0]                   rsvd0;
    logic                         shaper_en;
  } sch_port_cfg_t;

  // -----------------------------------------------------------------------------------------
  // TBL_SCH_STATE (0x72), read only: queue state at index = global queue id.
  //   bits 31:0   tokens (signed, 12 fraction bits, sign-extended)
  //   bits 63:32  deficit (signed bytes, sign-extended)
  //   bit  64     avail, 65 shaper_open, 66 deficit_pos, 67 selected, 68 owed
  // -----------------------------------------------------------------------------------------
  typedef struct packed {
    logic [TA_DATA_W-70:0] rsvd;
    logic                  owed;
    logic                  selected;
    logic                  deficit_pos;
    logic                  shaper_open;
    logic                  avail;
    logic [31:0]           deficit;
    logic [31:0]           tokens;
  } sch_queue_state_t;

  // TBL_SCH_STATE, port state at index = SCH_STATE_PORT_BASE + port.
  //   bits 31:0   tokens of the port shaper
  //   bits 35:32  credits; 36 pause; 37 has_data; 38 ready; 39 busy; 40 shaper_open
  //   bits 43:41  dwrr_ptr; 46:44 choice_queue (registered choice); 47 from_dwrr; 48 owed
  typedef struct packed {
    logic [TA_DATA_W-50:0] rsvd;
    logic                  owed;
    logic                  from_dwrr;
    logic [2:0]            choice_queue;
    logic [2:0]            dwrr_ptr;
    logic                  shaper_open;
    logic                  busy;
    logic                  ready;
    logic                  has_data;
    logic                  pause;
    logic [3:0]            credits;
    logic [31:0]           tokens;
  } sch_port_state_t;

endpackage : ita_sch_pkg
