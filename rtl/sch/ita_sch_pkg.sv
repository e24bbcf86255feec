// ita_sch_pkg: internal types and table layouts of the egress scheduler (SCH).
//
// The scheduler reads the queue manager's per-queue occupancy (packets enqueued and not yet
// dequeue-requested) and keeps one dequeue credit per free descriptor slot of the dispatcher
// (ita_pkg::PED_DESC_SLOTS per port). Table layouts are 128-bit table-access data, LSB first;
// the specification chapter "Egress scheduler" gives the same bit positions.
package ita_sch_pkg;

  import ita_cfg_pkg::*;
  import ita_pkg::*;

  // Occupancy of one queue as the queue manager exports it: 0 to MAX_PDS packets.
  typedef logic [PD_W:0] q_pkts_t;

  // Dequeue credits held for one port (0 to PED_DESC_SLOTS).
  localparam int unsigned SCH_CREDIT_W = $clog2(PED_DESC_SLOTS + 1);

  // TBL_SCH_PORT, index = port (CPU port = NPORTS), read only:
  //   bits 3:0  credits: free descriptor slots at the dispatcher
  //   bit  4    pause: the port's synchronized pause level
  //   bit  5    has_data: a queue of the port holds a packet not yet requested
  //   bit  6    eligible: has data, holds a credit, not paused
  //   others    zero
  typedef struct packed {
    logic [TA_DATA_W-8:0] rsvd;
    logic                 eligible;
    logic                 has_data;
    logic                 pause;
    logic [3:0]           credits;
  } sch_port_status_t;

  // TBL_SCH_QUEUE, index = global queue id (port * NQUEUES + queue), read only:
  //   bit  0    has_pkt: the queue holds a packet not yet requested (after the correction for
  //             the request in flight)
  //   bit  1    sp_member: the queue belongs to the strict-priority group
  //   bit  2    selected: the queue is its port's current choice
  //   others    zero
  typedef struct packed {
    logic [TA_DATA_W-4:0] rsvd;
    logic                 selected;
    logic                 sp_member;
    logic                 has_pkt;
  } sch_queue_status_t;

endpackage : ita_sch_pkg
