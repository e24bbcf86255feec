/*
 * ita_esw_regs.h: register map of the Itasca-ESW AXI4-Lite control slave.
 *
 * Byte addresses in a 16-bit address space, 32-bit registers, word aligned. An address not
 * listed here is unmapped: a read returns 0 with SLVERR, a write is ignored with SLVERR.
 * Hand-written and kept in step with the register package of the RTL (ita_regs_pkg) and the
 * table ids, drop and trap reasons and interrupt bits of the interface package (ita_pkg); the
 * top-level test "driver" compares every register address, table id, drop and trap reason
 * and interrupt bit of those packages with the values here and fails on a difference. The
 * specification chapter "Registers" describes every register and field.
 */
#ifndef ITA_ESW_REGS_H
#define ITA_ESW_REGS_H

/* ---------------------------------------------------------------------------------------- */
/* Global block                                                                             */
/* ---------------------------------------------------------------------------------------- */
#define ITA_REG_ID                 0x0000u /* RO  identification */
#define ITA_REG_VERSION            0x0004u /* RO  {major, minor} */
#define ITA_REG_CONFIG0            0x0008u /* RO  ports, lanes, queues, CPU port */
#define ITA_REG_CONFIG1            0x000Cu /* RO  cells, largest frame */
#define ITA_REG_CONFIG2            0x0010u /* RO  packet descriptors, total queues */
#define ITA_REG_STATUS             0x0014u /* RO  init done */
#define ITA_REG_SCRATCH            0x0018u /* RW  no function */
#define ITA_REG_TS_LO              0x0020u /* RO  timestamp bits 31:0 (captures TS_HI) */
#define ITA_REG_TS_HI              0x0024u /* RO  timestamp bits 63:32 as captured */
#define ITA_REG_ROUTER_MAC_LO      0x0030u /* RW  router MAC bits 31:0 */
#define ITA_REG_ROUTER_MAC_HI      0x0034u /* RW  router MAC bits 47:32, commits */

#define ITA_ID_VALUE               0x49544553u /* ASCII "ITES" */
#define ITA_VERSION_MAJOR          1u
#define ITA_VERSION_MINOR          0u
#define ITA_VERSION_MINOR_SHIFT    0u
#define ITA_VERSION_MINOR_MASK     0xFFFFu
#define ITA_VERSION_MAJOR_SHIFT    16u
#define ITA_VERSION_MAJOR_MASK     0xFFFFu

#define ITA_CONFIG0_PORTS_SHIFT    0u
#define ITA_CONFIG0_PORTS_MASK     0xFFu
#define ITA_CONFIG0_LANES_SHIFT    8u
#define ITA_CONFIG0_LANES_MASK     0xFFu
#define ITA_CONFIG0_QUEUES_SHIFT   16u
#define ITA_CONFIG0_QUEUES_MASK    0xFFu
#define ITA_CONFIG0_CPU_PORT_SHIFT 24u
#define ITA_CONFIG0_CPU_PORT_MASK  0xFFu

#define ITA_CONFIG1_CELLS_SHIFT     0u
#define ITA_CONFIG1_CELLS_MASK      0xFFFFu
#define ITA_CONFIG1_MAX_FRAME_SHIFT 16u
#define ITA_CONFIG1_MAX_FRAME_MASK  0xFFFFu

#define ITA_CONFIG2_PDS_SHIFT          0u
#define ITA_CONFIG2_PDS_MASK           0xFFFFu
#define ITA_CONFIG2_TOTAL_QUEUES_SHIFT 16u
#define ITA_CONFIG2_TOTAL_QUEUES_MASK  0xFFFFu

#define ITA_STATUS_INIT_DONE       (1u << 0)

#define ITA_ROUTER_MAC_HI_MASK     0xFFFFu

/* ---------------------------------------------------------------------------------------- */
/* Table-access window                                                                      */
/* ---------------------------------------------------------------------------------------- */
#define ITA_REG_TA_CTRL            0x0100u /* RW  a write starts an access */
#define ITA_REG_TA_INDEX           0x0104u /* RW  entry index */
#define ITA_REG_TA_TIMEOUT         0x0108u /* RW  timeout in core cycles */
#define ITA_REG_TA_STATUS          0x010Cu /* RO  outcome of the last access */
#define ITA_REG_TA_WDATA(i)        (0x0110u + 4u * (unsigned)(i)) /* RW  i = 0..3, LSW first */
#define ITA_REG_TA_RDATA(i)        (0x0120u + 4u * (unsigned)(i)) /* RO  i = 0..3, LSW first */
#define ITA_TA_DATA_WORDS          4u

#define ITA_TA_CTRL_TABLE_SHIFT    0u
#define ITA_TA_CTRL_TABLE_MASK     0xFFu
#define ITA_TA_CTRL_WR             (1u << 8)
#define ITA_TA_CTRL_CLR            (1u << 9)
#define ITA_TA_CTRL_IMPL_MASK      0x3FFu
#define ITA_TA_INDEX_MASK          0xFFFFFu
#define ITA_TA_TIMEOUT_MASK        0xFFFFFFu
#define ITA_TA_TIMEOUT_RESET       4096u
#define ITA_TA_STATUS_DONE         (1u << 0)
#define ITA_TA_STATUS_ERR          (1u << 1)
#define ITA_TA_STATUS_TIMEOUT      (1u << 2)
#define ITA_TA_STATUS_TAG_SHIFT    8u
#define ITA_TA_STATUS_TAG_MASK     0xFFFFu

/* Table ids (TA_CTRL.TABLE), as ita_pkg::table_id_e */
#define ITA_TBL_NONE               0x00u
#define ITA_TBL_ING_PORT           0x01u
#define ITA_TBL_EM_BUCKET0         0x10u
#define ITA_TBL_EM_BUCKET1         0x11u
#define ITA_TBL_EM_CAM             0x12u
#define ITA_TBL_EM_LEARNQ          0x13u
#define ITA_TBL_EM_CFG             0x14u
#define ITA_TBL_LPM_NODE           0x20u
#define ITA_TBL_LPM_ROOT           0x21u
#define ITA_TBL_LPM_STATUS         0x22u
#define ITA_TBL_RSV_VLAN           0x30u
#define ITA_TBL_RSV_PORT           0x31u
#define ITA_TBL_RSV_PCP_MAP        0x32u
#define ITA_TBL_RSV_DSCP_MAP       0x33u
#define ITA_TBL_RSV_NHOP           0x34u
#define ITA_TBL_RSV_GROUP          0x35u
#define ITA_TBL_RSV_CONFIG         0x36u
#define ITA_TBL_MCR_LIST           0x40u
#define ITA_TBL_MCR_STATUS         0x41u
#define ITA_TBL_BM_CELL            0x50u
#define ITA_TBL_BM_LINK            0x51u
#define ITA_TBL_BM_STATUS          0x52u
#define ITA_TBL_BM_QADM            0x53u
#define ITA_TBL_BM_PADM            0x54u
#define ITA_TBL_BM_ADM             0x55u
#define ITA_TBL_QM_QUEUE           0x60u
#define ITA_TBL_QM_PD              0x61u
#define ITA_TBL_SCH_QUEUE          0x70u
#define ITA_TBL_SCH_PORT           0x71u
#define ITA_TBL_SCH_STATE          0x72u
#define ITA_TBL_PED_NHOP           0x80u
#define ITA_TBL_OBS_PORT_CNT       0x90u
#define ITA_TBL_OBS_Q_CNT          0x91u
#define ITA_TBL_OBS_DROP_CNT       0x92u
#define ITA_TBL_OBS_MC_CNT         0x93u
#define ITA_TBL_OBS_MC_DROP        0x94u
#define ITA_TBL_OBS_EM_CNT         0x95u
#define ITA_TBL_OBS_HIST           0x96u
#define ITA_TBL_OBS_WM             0x97u
#define ITA_TBL_OBS_CTRL           0x98u
#define ITA_TBL_OBS_CAP_CFG        0x99u
#define ITA_TBL_OBS_CAP_META       0x9Au
#define ITA_TBL_OBS_CAP_BYTES      0x9Bu
#define ITA_TBL_OBS_TRC_CTRL       0x9Cu
#define ITA_TBL_OBS_TRC_REC        0x9Du

/* Counter tables (0x90 to 0x96): index layout; data = {bytes[63:0], packets[63:0]}, packets
 * in words 0-1. ITA_OBS_SNAP in the index reads the snapshot copy of the entry. */
#define ITA_OBS_SNAP               (1u << 16)
#define ITA_OBS_PORT_IDX(dir, port) ((((unsigned)(dir) & 1u) << 4) | ((unsigned)(port) & 0xFu))
#define ITA_OBS_Q_IDX(kind, qid)    ((((unsigned)(kind) & 3u) << 7) | ((unsigned)(qid) & 0x7Fu))
#define ITA_OBS_DROP_IDX(reason)    ((unsigned)(reason) & 0x1Fu)
#define ITA_OBS_MC_IDX(kind, qid)   ((((unsigned)(kind) & 3u) << 7) | ((unsigned)(qid) & 0x7Fu))
#define ITA_OBS_EM_IDX(event)       ((unsigned)(event) & 0x7u)
#define ITA_OBS_HIST_IDX(qid, bin)  ((((unsigned)(qid) & 0x7Fu) << 3) | ((unsigned)(bin) & 0x7u))
#define ITA_OBS_WM_IDX(qid)         ((unsigned)(qid) & 0x7Fu)
#define ITA_OBS_WM_BUF_IDX          (1u << 7)
#define ITA_PCNT_RX                0u
#define ITA_PCNT_TX                1u
#define ITA_QCNT_ENQ               0u
#define ITA_QCNT_DEQ               1u
#define ITA_QCNT_DROP              2u
#define ITA_MCNT_COPY              0u
#define ITA_MCNT_QDROP             1u
#define ITA_NUM_DROP_REASONS       32u
#define ITA_HIST_BINS              8u
#define ITA_HIST_EDGES             7u

/* TBL_OBS_WM data word 0: highest occupancy since the last clear, occupancy now (cells) */
#define ITA_OBS_WM_MAX_SHIFT       0u
#define ITA_OBS_WM_CUR_SHIFT       16u
#define ITA_OBS_WM_MASK            0xFFFFu

/* TBL_OBS_CTRL entries: 0 snapshot (a write requests one), 1 + e histogram bin edge e */
#define ITA_OBS_CTRL_SNAP          0u
#define ITA_OBS_CTRL_EDGE(e)       (1u + ((unsigned)(e) & 0x7u))
#define ITA_OBS_SNAP_BUSY          (1u << 0)     /* data word 0 */
#define ITA_OBS_SNAP_COUNT_SHIFT   8u            /* data word 0 */
#define ITA_OBS_SNAP_COUNT_MASK    0xFFu
/* data word 1 holds the timestamp of the snapshot cycle */

/* Packet tracer (chapter "Packet tracer"). TBL_OBS_TRC_CTRL entries: 0 CTRL, 1 STATUS,
 * 2 COUNT. CTRL word 0: EN bit 0, WRAP bit 1, CLR bit 8 (write only). STATUS: word 0 WPTR
 * 15:0, WRAPPED 16, FULL 17; word 1 WRITTEN; word 2 LOST_FULL; word 3 LOST_BUSY. COUNT word 0:
 * COMPLETE. TBL_OBS_TRC_REC, index slot: words 0-1 the stage's record, word 2 ID 15:0,
 * STAGE 19:16, LAST 20, VALID 21; word 3 TS. */
#define ITA_OBS_TRC_E_CTRL         0u
#define ITA_OBS_TRC_E_STATUS       1u
#define ITA_OBS_TRC_E_COUNT        2u
#define ITA_OBS_TRC_EN             (1u << 0)
#define ITA_OBS_TRC_WRAP           (1u << 1)
#define ITA_OBS_TRC_CLR            (1u << 8)
#define ITA_OBS_TRC_WPTR_MASK      0xFFFFu
#define ITA_OBS_TRC_WRAPPED        (1u << 16)
#define ITA_OBS_TRC_FULL           (1u << 17)
#define ITA_OBS_TRC_ID_MASK        0xFFFFu      /* record word 2 */
#define ITA_OBS_TRC_STAGE_SHIFT    16u          /* record word 2 */
#define ITA_OBS_TRC_STAGE_MASK     0xFu
#define ITA_OBS_TRC_LAST           (1u << 20)   /* record word 2 */
#define ITA_OBS_TRC_VALID          (1u << 21)   /* record word 2 */
#define ITA_TRC_ING                0u           /* record stages, as ita_pkg::trc_stage_e */
#define ITA_TRC_PRS                1u
#define ITA_TRC_EM                 2u
#define ITA_TRC_LPM                3u
#define ITA_TRC_RSV                4u
#define ITA_TRC_BM                 5u
#define ITA_TRC_MCR                6u
#define ITA_TRC_ENQ                7u
#define ITA_TRC_DEQ                8u
#define ITA_TRC_EDIT               9u
#define ITA_TRC_TX                 10u
#define ITA_NUM_TRC_STAGES         11u

/* Capture buffer (chapter "Observability unit", capture buffer). TBL_OBS_CAP_CFG entries:
 * 0 CTRL, 1 STATUS, 2 CAPS, 16 + 8 * word + part the trigger words. TBL_OBS_CAP_META, index
 * entry; TBL_OBS_CAP_BYTES, index entry * 8 + 16-byte chunk. */
#define ITA_OBS_CAP_E_CTRL         0u
#define ITA_OBS_CAP_E_STATUS       1u
#define ITA_OBS_CAP_E_CAPS         2u
#define ITA_OBS_CAP_E_TRIG(w, p)   (16u + 8u * (unsigned)(w) + ((unsigned)(p) & 7u))
#define ITA_OBS_CAP_EN             (1u << 0)
#define ITA_OBS_CAP_WRAP           (1u << 1)
#define ITA_OBS_CAP_FREEZE         (1u << 2)
#define ITA_OBS_CAP_WEN_SHIFT      4u
#define ITA_OBS_CAP_CLEAR          (1u << 8)
#define ITA_OBS_CAP_BYTES_IDX(e, c) (((unsigned)(e) << 3) | ((unsigned)(c) & 7u))

/* Exact-match maintenance events, as ita_pkg::em_evt_e (TBL_OBS_EM_CNT index) */
#define ITA_EMEV_LEARN_INSERT      0u
#define ITA_EMEV_LEARN_MOVE        1u
#define ITA_EMEV_LEARN_FAIL        2u
#define ITA_EMEV_LEARN_QFULL       3u
#define ITA_EMEV_LEARN_DUP         4u
#define ITA_EMEV_AGE_OUT           5u

/* Drop reasons, as ita_pkg::drop_reason_e */
#define ITA_DROP_NONE              0u
#define ITA_DROP_ING_OVERFLOW      1u
#define ITA_DROP_RUNT              2u
#define ITA_DROP_OVERSIZE          3u
#define ITA_DROP_MAC_ERROR         4u
#define ITA_DROP_RX_DISABLED       5u
#define ITA_DROP_MALFORMED         6u
#define ITA_DROP_UNKNOWN_VLAN      7u
#define ITA_DROP_VLAN_FILTER       8u
#define ITA_DROP_SAME_PORT         9u
#define ITA_DROP_DISCARD_ENTRY     10u
#define ITA_DROP_NO_ROUTE          11u
#define ITA_DROP_TTL_EXPIRED       12u
#define ITA_DROP_ADMISSION         13u
#define ITA_DROP_BUF_EXHAUSTED     14u
#define ITA_DROP_NO_DESCRIPTOR     15u
#define ITA_DROP_EMPTY_GROUP       16u
#define ITA_DROP_NEXT_HOP          17u
#define ITA_DROP_IP_EXCEPTION      18u
#define ITA_DROP_TX_DISABLED       19u
#define ITA_DROP_INJECT_HEADER     20u
#define ITA_DROP_SRC_DISCARD       21u
#define ITA_DROP_TX_ABORT_RESET    22u
#define ITA_DROP_TX_ABORT_BAD      23u

/* Trap and copy reasons, as ita_pkg::trap_reason_e (trap header byte 0) */
#define ITA_TRAP_NONE              0u
#define ITA_TRAP_RESERVED_MC       1u
#define ITA_TRAP_EM_ENTRY          2u
#define ITA_TRAP_TTL_EXPIRED       3u
#define ITA_TRAP_ROUTE             4u
#define ITA_TRAP_ROUTER_MAC        5u
#define ITA_TRAP_COPY              6u
#define ITA_TRAP_INJECT_DIRECTED   7u
#define ITA_TRAP_NO_ROUTE          8u
#define ITA_TRAP_IP_EXCEPTION      9u

/* ---------------------------------------------------------------------------------------- */
/* Interrupts: event bits, the same positions in every interrupt register                   */
/* ---------------------------------------------------------------------------------------- */
#define ITA_REG_IRQ_SUMMARY        0x0200u /* RO  one bit per unit, bit 31 any */
#define ITA_REG_IRQ_STATUS         0x0204u /* W1C sticky event bits */
#define ITA_REG_IRQ_MASK           0x0208u /* RW  1 = masked */
#define ITA_REG_IRQ_PENDING        0x020Cu /* RO  STATUS and not MASK */
#define ITA_REG_IRQ_SET            0x0210u /* WO  1 sets the status bit (test) */
#define ITA_REG_IRQ_UNIT_STATUS(u) (0x0280u + 8u * (unsigned)(u)) /* W1C unit's bits only */
#define ITA_REG_IRQ_UNIT_MASK(u)   (0x0284u + 8u * (unsigned)(u)) /* RW  unit's bits only */

#define ITA_IRQ_MASK_RESET         0xFFFFFFFFu
#define ITA_IRQ_SUMMARY_ANY        (1u << 31)

#define ITA_IRQ_ING_DROP           (1u << 0)
#define ITA_IRQ_PRS_MALFORMED      (1u << 1)
#define ITA_IRQ_BM_EXHAUSTED       (1u << 2)
#define ITA_IRQ_BM_NO_PD           (1u << 3)
#define ITA_IRQ_TA_TIMEOUT         (1u << 4)
#define ITA_IRQ_INIT_DONE          (1u << 5)
#define ITA_IRQ_PED_UNDERRUN       (1u << 6)
#define ITA_IRQ_RSV_TRAP           (1u << 7)
#define ITA_IRQ_EM_LEARN_FAIL      (1u << 8)
#define ITA_IRQ_EM_LEARN_NTF       (1u << 9)
#define ITA_IRQ_EM_AGE_OUT         (1u << 10)
#define ITA_IRQ_LPM_DRAINED        (1u << 11)
#define ITA_IRQ_OBS_CAPTURE        (1u << 12)
#define ITA_IRQ_OBS_TRACE          (1u << 13)
#define ITA_IRQ_MCR_DROP           (1u << 14)

/* Units, as they index the per-unit registers and the summary bits */
#define ITA_IRQ_UNIT_CTL           0u
#define ITA_IRQ_UNIT_ING           1u
#define ITA_IRQ_UNIT_PRS           2u
#define ITA_IRQ_UNIT_RSV           3u
#define ITA_IRQ_UNIT_BM            4u
#define ITA_IRQ_UNIT_PED           5u
#define ITA_IRQ_UNIT_EM            6u
#define ITA_IRQ_UNIT_LPM           7u
#define ITA_IRQ_UNIT_OBS           8u
#define ITA_IRQ_UNIT_MCR           9u
#define ITA_NUM_IRQ_UNITS          10u

#define ITA_IRQ_BITS_CTL           (ITA_IRQ_TA_TIMEOUT | ITA_IRQ_INIT_DONE)
#define ITA_IRQ_BITS_ING           (ITA_IRQ_ING_DROP)
#define ITA_IRQ_BITS_PRS           (ITA_IRQ_PRS_MALFORMED)
#define ITA_IRQ_BITS_RSV           (ITA_IRQ_RSV_TRAP)
#define ITA_IRQ_BITS_BM            (ITA_IRQ_BM_EXHAUSTED | ITA_IRQ_BM_NO_PD)
#define ITA_IRQ_BITS_PED           (ITA_IRQ_PED_UNDERRUN)
#define ITA_IRQ_BITS_EM \
  (ITA_IRQ_EM_LEARN_FAIL | ITA_IRQ_EM_LEARN_NTF | ITA_IRQ_EM_AGE_OUT)
#define ITA_IRQ_BITS_LPM           (ITA_IRQ_LPM_DRAINED)
#define ITA_IRQ_BITS_OBS           (ITA_IRQ_OBS_CAPTURE | ITA_IRQ_OBS_TRACE)
#define ITA_IRQ_BITS_MCR           (ITA_IRQ_MCR_DROP)

/* ---------------------------------------------------------------------------------------- */
/* Per-port block, MAC ports 0 to PORTS-1 (CONFIG0.PORTS)                                   */
/* ---------------------------------------------------------------------------------------- */
#define ITA_REG_PORT_BASE          0x1000u
#define ITA_REG_PORT_STRIDE        0x0010u
#define ITA_REG_PORT_CTRL(p)       (0x1000u + 0x10u * (unsigned)(p)) /* RW */
#define ITA_REG_PORT_MAX_LEN(p)    (0x1004u + 0x10u * (unsigned)(p)) /* RW */

#define ITA_PORT_CTRL_RX_EN        (1u << 0)
#define ITA_PORT_CTRL_TX_EN        (1u << 1)
#define ITA_PORT_CTRL_RESET        0x3u
#define ITA_PORT_MAX_LEN_MASK      0x3FFFu /* reset CONFIG1.MAX_FRAME, writes saturate there */

#endif /* ITA_ESW_REGS_H */
