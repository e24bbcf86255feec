// ita_mcr_pkg: constants and types internal to the multicast replicator, and the layouts of its
// tables on the table-access bus (specification, chapter "Multicast replicator").
package ita_mcr_pkg;

  import ita_cfg_pkg::*;
  import ita_pkg::*;

  // Frames waiting in the replicator's frame FIFO.
  localparam int unsigned MCR_FRM_D = 4;

  // Replication-list entry as stored in the list RAM and shown by TBL_MCR_LIST.
  //   bits 3:0    egress port
  //   bit  4      untagged: the copy leaves without the outer tag
  //   bits 16:5   egress VID
  //   bit  17     routed: the editor applies the next hop's rewrite half
  //   bits 29:18  next hop
  typedef struct packed {
    nhop_t nhop;
    logic  routed;
    vid_t  vid;
    logic  untagged;
    port_t port;
  } mcr_entry_t;
  localparam int unsigned MCR_ENTRY_W = $bits(mcr_entry_t);

  // Table TBL_MCR_LIST (index = entry), read and write.
  //   bits 29:0   mcr_entry_t
  //   bits 127:30 reserved, zero
  typedef struct packed {
    logic [TA_DATA_W-MCR_ENTRY_W-1:0] rsvd;
    mcr_entry_t                       entry;
  } mcr_ta_entry_t;

  // Table TBL_MCR_STATUS (index 0), read only.
  //   bits 7:0    frames in the frame FIFO
  //   bit  8      a frame in the pipeline
  //   bit  9      init sweep done
  //   bits 15:10  reserved, zero
  //   bits 47:16  frames taken (wraps)
  //   bits 79:48  copy requests sent, none requests not counted (wraps)
  //   bits 111:80 frames whose every candidate was excluded (wraps)
  //   bits 127:112 reserved, zero
  typedef struct packed {
    logic [TA_DATA_W-112-1:0] rsvd1;
    logic [31:0]              empty_frames;
    logic [31:0]              copy_reqs;
    logic [31:0]              frames;
    logic [5:0]               rsvd0;
    logic                     init_done;
    logic                     busy;
    logic [7:0]               frames_waiting;
  } mcr_ta_status_t;

  // Kind of a candidate copy, in the order they are issued for a frame.
  typedef enum logic [2:0] {
    CK_LIST = 3'd0,  // replication-list entry (ACT_GROUP)
    CK_UNI  = 3'd1,  // the unicast copy (ACT_FORWARD)
    CK_MIR  = 3'd2,  // the mirror copy
    CK_CPU  = 3'd3,  // the copy to the CPU port
    CK_DONE = 3'd4   // no candidate left
  } mcr_kind_e;

endpackage : ita_mcr_pkg
