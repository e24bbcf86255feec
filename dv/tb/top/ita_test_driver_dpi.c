/*
 * ita_test_driver_dpi.c: the C driver of sw/ in the top-level simulation, through DPI-C.
 *
 * The driver runs in a thread of its own. Its register callbacks hand each 32-bit access to
 * the simulation (ita_dpi_wait returns it to the SystemVerilog test, which performs it on the
 * AXI4-Lite master and answers with ita_dpi_reply) and wait for the answer; the simulation
 * waits in ita_dpi_wait while the driver computes, so the two never run at the same time and
 * the run is deterministic. The test starts one driver call at a time (ita_dpi_cmd); when the
 * call returns, ita_dpi_wait returns 0 and ita_dpi_result gives its return code and values.
 *
 * ita_hdr_value gives the value of a name of the register header (sw/ita_esw_regs.h) for the
 * header check of the test: the name without the ITA_ prefix, as the RTL packages spell it.
 *
 * Compiled by Verilator as C++ into the top-level testbench (dv/tb/top/tb.mk).
 */
#include <pthread.h>
#include <stdint.h>
#include <string.h>

#include "svdpi.h"
#include "ita_esw_drv.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Driver calls the test can make (ita_dpi_cmd op), with their arguments a[0..7]. */
enum {
  CMD_PROBE = 1,        /* a0 polls                                       -> rc */
  CMD_PORT_ENABLE = 2,  /* a0 port, a1 rx, a2 tx                          -> rc */
  CMD_MAC_WRITE = 3,    /* a0 table, a1 index, a2 mac 47:32, a3 mac 31:0,
                           a4 vid, a5 kind, a6 dest index, a7 static      -> rc */
  CMD_PORT_CNT = 4,     /* a0 dir, a1 port, a2 clear                      -> rc, pkts, bytes */
  CMD_Q_CNT = 5,        /* a0 kind, a1 qid, a2 clear                      -> rc, pkts, bytes */
  CMD_DROP_CNT = 6,     /* a0 reason, a1 clear                            -> rc, pkts, bytes */
  CMD_SNAPSHOT = 7,     /*                                                -> rc */
  CMD_SNAP_STATUS = 8,  /*                                                -> rc, busy, count, ts */
  CMD_SNAP_CNT = 9,     /* a0 table, a1 index (driver index macros)       -> rc, pkts, bytes */
  CMD_HIST_EDGE = 10,   /* a0 edge, a1 cycles                             -> rc */
  CMD_HIST_BIN = 11,    /* a0 qid, a1 bin, a2 clear                       -> rc, count */
  CMD_WM = 12,          /* a0 qid (or ITA_WM_BUFFER), a1 clear            -> rc, max, cur */
  CMD_EM_CNT = 13,      /* a0 event, a1 clear                             -> rc, pkts */
  CMD_MC_CNT = 14,      /* a0 kind, a1 qid, a2 clear                      -> rc, pkts, bytes */
  CMD_MC_DROP_CNT = 15, /* a0 reason, a1 clear                            -> rc, pkts, bytes */
  CMD_TRC_CTRL = 16,    /* a0 en, a1 wrap, a2 clear                       -> rc */
  CMD_TRC_STATUS = 17,  /*        -> rc, wptr | wrapped << 16 | full << 17,
                           written | complete << 32, lost_full | lost_busy << 32 */
  CMD_TRC_READ = 18,    /* a0 slot -> rc, data, id | stage << 16 | last << 20 | valid << 21,
                           ts */
  CMD_STOP = 99         /* ends the driver thread */
};

/* Hand-over states between the simulation and the driver thread. */
enum { ST_IDLE, ST_CMD, ST_REQ, ST_RSP, ST_DONE };

static pthread_mutex_t g_mu = PTHREAD_MUTEX_INITIALIZER;
static pthread_cond_t g_cv = PTHREAD_COND_INITIALIZER;
static pthread_t g_thread;
static int g_started = 0;
static int g_state = ST_IDLE;
static int g_op;
static uint32_t g_arg[8];
static int g_rc;
static int64_t g_res[3];
static int g_req_wr;
static uint32_t g_req_addr;
static uint32_t g_req_data;
static int g_rsp_err;
static uint32_t g_rsp_data;

/* One register access of the driver: posted to the simulation, answered by it. */
static int reg_access(int wr, uint32_t addr, uint32_t wdata, uint32_t *rdata) {
  int err;
  pthread_mutex_lock(&g_mu);
  g_req_wr = wr;
  g_req_addr = addr;
  g_req_data = wdata;
  g_state = ST_REQ;
  pthread_cond_broadcast(&g_cv);
  while (g_state != ST_RSP) {
    pthread_cond_wait(&g_cv, &g_mu);
  }
  err = g_rsp_err;
  if (rdata != NULL) {
    *rdata = g_rsp_data;
  }
  pthread_mutex_unlock(&g_mu);
  return err;
}

static int cb_read(void *ctx, uint32_t addr, uint32_t *data) {
  (void)ctx;
  return reg_access(0, addr, 0u, data);
}

static int cb_write(void *ctx, uint32_t addr, uint32_t data) {
  (void)ctx;
  return reg_access(1, addr, data, NULL);
}

/* Executes one driver call; fills g_rc and g_res. */
static void run_cmd(const ita_dev_t *dev, int op, const uint32_t *a) {
  ita_cnt_t c = {0u, 0u};
  int busy = 0;
  unsigned count = 0u;
  uint32_t ts = 0u;
  uint32_t mx = 0u;
  uint32_t cur = 0u;
  uint64_t n = 0u;
  ita_mac_entry_t e;
  ita_trace_status_t tst;
  ita_trace_rec_t trec;
  g_res[0] = 0;
  g_res[1] = 0;
  g_res[2] = 0;
  switch (op) {
    case CMD_PROBE:
      g_rc = ita_probe(dev, a[0]);
      break;
    case CMD_PORT_ENABLE:
      g_rc = ita_port_enable(dev, a[0], (int)a[1], (int)a[2]);
      break;
    case CMD_MAC_WRITE:
      e.mac = ((uint64_t)a[2] << 32) | a[3];
      e.vid = a[4];
      e.dest_kind = a[5];
      e.dest_index = a[6];
      e.is_static = (int)a[7];
      e.mirror = 0;
      e.copy_cpu = 0;
      g_rc = ita_mac_write(dev, a[0], a[1], &e);
      break;
    case CMD_PORT_CNT:
      g_rc = ita_port_counter(dev, a[0], a[1], (int)a[2], &c);
      break;
    case CMD_Q_CNT:
      g_rc = ita_queue_counter(dev, a[0], a[1], (int)a[2], &c);
      break;
    case CMD_DROP_CNT:
      g_rc = ita_drop_counter(dev, a[0], (int)a[1], &c);
      break;
    case CMD_SNAPSHOT:
      g_rc = ita_snapshot(dev);
      break;
    case CMD_SNAP_STATUS:
      g_rc = ita_snapshot_status(dev, &busy, &count, &ts);
      g_res[0] = busy;
      g_res[1] = (int64_t)count;
      g_res[2] = (int64_t)ts;
      break;
    case CMD_SNAP_CNT:
      g_rc = ita_counter_snap(dev, a[0], a[1], &c);
      break;
    case CMD_HIST_EDGE:
      g_rc = ita_hist_edge(dev, a[0], a[1]);
      break;
    case CMD_HIST_BIN:
      g_rc = ita_hist_bin(dev, a[0], a[1], (int)a[2], &n);
      g_res[0] = (int64_t)n;
      break;
    case CMD_WM:
      g_rc = ita_watermark(dev, a[0], (int)a[1], &mx, &cur);
      g_res[0] = mx;
      g_res[1] = cur;
      break;
    case CMD_EM_CNT:
      g_rc = ita_em_counter(dev, a[0], (int)a[1], &c);
      break;
    case CMD_MC_CNT:
      g_rc = ita_mc_counter(dev, a[0], a[1], (int)a[2], &c);
      break;
    case CMD_MC_DROP_CNT:
      g_rc = ita_mc_drop_counter(dev, a[0], (int)a[1], &c);
      break;
    case CMD_TRC_CTRL:
      g_rc = ita_trace_ctrl(dev, (int)a[0], (int)a[1], (int)a[2]);
      break;
    case CMD_TRC_STATUS:
      memset(&tst, 0, sizeof(tst));
      g_rc = ita_trace_status(dev, &tst);
      g_res[0] = (int64_t)(tst.wptr | (tst.wrapped ? 1u << 16 : 0u) | (tst.full ? 1u << 17 : 0u));
      g_res[1] = (int64_t)(((uint64_t)tst.complete << 32) | tst.written);
      g_res[2] = (int64_t)(((uint64_t)tst.lost_busy << 32) | tst.lost_full);
      break;
    case CMD_TRC_READ:
      memset(&trec, 0, sizeof(trec));
      g_rc = ita_trace_read(dev, a[0], &trec);
      g_res[0] = (int64_t)trec.data;
      g_res[1] = (int64_t)(trec.id | (trec.stage << 16) | (trec.last ? 1u << 20 : 0u) |
                           (trec.valid ? 1u << 21 : 0u));
      g_res[2] = (int64_t)trec.ts;
      break;
    default:
      g_rc = ITA_ERR_ARG;
      break;
  }
  if (op == CMD_PORT_CNT || op == CMD_Q_CNT || op == CMD_DROP_CNT || op == CMD_SNAP_CNT ||
      op == CMD_EM_CNT || op == CMD_MC_CNT || op == CMD_MC_DROP_CNT) {
    g_res[0] = (int64_t)c.packets;
    g_res[1] = (int64_t)c.bytes;
  }
}

static void *driver_thread(void *arg) {
  ita_dev_t dev;
  int op;
  uint32_t a[8];
  (void)arg;
  ita_dev_init(&dev, cb_read, cb_write, NULL);
  for (;;) {
    pthread_mutex_lock(&g_mu);
    while (g_state != ST_CMD) {
      pthread_cond_wait(&g_cv, &g_mu);
    }
    op = g_op;
    memcpy(a, g_arg, sizeof(a));
    pthread_mutex_unlock(&g_mu);
    if (op == CMD_STOP) {
      pthread_mutex_lock(&g_mu);
      g_state = ST_DONE;
      pthread_cond_broadcast(&g_cv);
      pthread_mutex_unlock(&g_mu);
      return NULL;
    }
    run_cmd(&dev, op, a);
    pthread_mutex_lock(&g_mu);
    g_state = ST_DONE;
    pthread_cond_broadcast(&g_cv);
    pthread_mutex_unlock(&g_mu);
  }
}

/* Starts a driver call; the thread is created with the first one. Returns 0, or -1 when a
 * call is still in progress or the thread cannot be created. */
int ita_dpi_cmd(int op, int a0, int a1, int a2, int a3, int a4, int a5, int a6, int a7) {
  int rc = 0;
  pthread_mutex_lock(&g_mu);
  if (g_state != ST_IDLE) {
    rc = -1;
  } else {
    if (!g_started) {
      if (pthread_create(&g_thread, NULL, driver_thread, NULL) != 0) {
        pthread_mutex_unlock(&g_mu);
        return -1;
      }
      g_started = 1;
    }
    g_op = op;
    g_arg[0] = (uint32_t)a0;
    g_arg[1] = (uint32_t)a1;
    g_arg[2] = (uint32_t)a2;
    g_arg[3] = (uint32_t)a3;
    g_arg[4] = (uint32_t)a4;
    g_arg[5] = (uint32_t)a5;
    g_arg[6] = (uint32_t)a6;
    g_arg[7] = (uint32_t)a7;
    g_state = ST_CMD;
    pthread_cond_broadcast(&g_cv);
  }
  pthread_mutex_unlock(&g_mu);
  return rc;
}

/* Waits until the driver asks for a register access (returns 1 with it) or has finished its
 * call (returns 0). */
int ita_dpi_wait(int *is_wr, int *addr, int *wdata) {
  int r;
  pthread_mutex_lock(&g_mu);
  while (g_state != ST_REQ && g_state != ST_DONE) {
    pthread_cond_wait(&g_cv, &g_mu);
  }
  if (g_state == ST_REQ) {
    *is_wr = g_req_wr;
    *addr = (int)g_req_addr;
    *wdata = (int)g_req_data;
    r = 1;
  } else {
    r = 0;
  }
  pthread_mutex_unlock(&g_mu);
  return r;
}

/* The answer of the register access: err = 1 for SLVERR; rdata for a read. */
void ita_dpi_reply(int err, int rdata) {
  pthread_mutex_lock(&g_mu);
  g_rsp_err = err;
  g_rsp_data = (uint32_t)rdata;
  g_state = ST_RSP;
  pthread_cond_broadcast(&g_cv);
  pthread_mutex_unlock(&g_mu);
}

/* Return code and values of the finished call; the hand-over is idle again. */
int ita_dpi_result(long long *r0, long long *r1, long long *r2) {
  int rc;
  pthread_mutex_lock(&g_mu);
  rc = g_rc;
  *r0 = (long long)g_res[0];
  *r1 = (long long)g_res[1];
  *r2 = (long long)g_res[2];
  g_state = ST_IDLE;
  pthread_mutex_unlock(&g_mu);
  return rc;
}

/* Ends the driver thread (after the last call). */
void ita_dpi_stop(void) {
  if (!g_started) {
    return;
  }
  if (ita_dpi_cmd(CMD_STOP, 0, 0, 0, 0, 0, 0, 0, 0) == 0) {
    pthread_join(g_thread, NULL);
    g_started = 0;
    g_state = ST_IDLE;
  }
}

/* ------------------------------------------------------------------------------------------ */
/* Header values by name                                                                      */
/* ------------------------------------------------------------------------------------------ */
typedef struct {
  const char *name;
  uint32_t value;
} hdr_entry_t;

#define E(n) {#n, (uint32_t)(ITA_##n)}
#define EV(n, v) {n, (uint32_t)(v)}

static const hdr_entry_t hdr_table[] = {
    /* Registers */
    E(REG_ID), E(REG_VERSION), E(REG_CONFIG0), E(REG_CONFIG1), E(REG_CONFIG2), E(REG_STATUS),
    E(REG_SCRATCH), E(REG_TS_LO), E(REG_TS_HI), E(REG_ROUTER_MAC_LO), E(REG_ROUTER_MAC_HI),
    E(REG_TA_CTRL), E(REG_TA_INDEX), E(REG_TA_TIMEOUT), E(REG_TA_STATUS),
    EV("REG_TA_WDATA0", ITA_REG_TA_WDATA(0)), EV("REG_TA_WDATA1", ITA_REG_TA_WDATA(1)),
    EV("REG_TA_WDATA2", ITA_REG_TA_WDATA(2)), EV("REG_TA_WDATA3", ITA_REG_TA_WDATA(3)),
    EV("REG_TA_RDATA0", ITA_REG_TA_RDATA(0)), EV("REG_TA_RDATA1", ITA_REG_TA_RDATA(1)),
    EV("REG_TA_RDATA2", ITA_REG_TA_RDATA(2)), EV("REG_TA_RDATA3", ITA_REG_TA_RDATA(3)),
    E(REG_IRQ_SUMMARY), E(REG_IRQ_STATUS), E(REG_IRQ_MASK), E(REG_IRQ_PENDING), E(REG_IRQ_SET),
    EV("REG_IRQ_UNIT_BASE", ITA_REG_IRQ_UNIT_STATUS(0)),
    EV("REG_IRQ_UNIT_STRIDE", ITA_REG_IRQ_UNIT_STATUS(1) - ITA_REG_IRQ_UNIT_STATUS(0)),
    EV("REG_IRQ_UNIT_MASK_OFF", ITA_REG_IRQ_UNIT_MASK(0) - ITA_REG_IRQ_UNIT_STATUS(0)),
    E(REG_PORT_BASE), E(REG_PORT_STRIDE),
    EV("REG_PORT_CTRL_OFF", ITA_REG_PORT_CTRL(0) - ITA_REG_PORT_BASE),
    EV("REG_PORT_MAX_LEN_OFF", ITA_REG_PORT_MAX_LEN(0) - ITA_REG_PORT_BASE),
    /* Constants and fields */
    E(ID_VALUE), E(VERSION_MAJOR), E(VERSION_MINOR), E(TA_DATA_WORDS), E(TA_TIMEOUT_RESET),
    E(IRQ_MASK_RESET), E(PORT_CTRL_RESET), E(NUM_IRQ_UNITS), E(NUM_DROP_REASONS),
    EV("TA_STATUS_TAG_LSB", ITA_TA_STATUS_TAG_SHIFT),
    EV("TA_STATUS_TAG_MASK", ITA_TA_STATUS_TAG_MASK),
    EV("TA_CTRL_WR_BIT", ITA_TA_CTRL_WR), EV("TA_CTRL_CLR_BIT", ITA_TA_CTRL_CLR),
    EV("TA_INDEX_MASK", ITA_TA_INDEX_MASK), EV("TA_TIMEOUT_MASK", ITA_TA_TIMEOUT_MASK),
    EV("STATUS_INIT_DONE_BIT", ITA_STATUS_INIT_DONE),
    EV("PORT_CTRL_RX_EN_BIT", ITA_PORT_CTRL_RX_EN), EV("PORT_CTRL_TX_EN_BIT", ITA_PORT_CTRL_TX_EN),
    EV("IRQ_SUMMARY_ANY_BIT", ITA_IRQ_SUMMARY_ANY),
    EV("IRQ_BITS_CTL", ITA_IRQ_BITS_CTL), EV("IRQ_BITS_ING", ITA_IRQ_BITS_ING),
    EV("IRQ_BITS_PRS", ITA_IRQ_BITS_PRS), EV("IRQ_BITS_RSV", ITA_IRQ_BITS_RSV),
    EV("IRQ_BITS_BM", ITA_IRQ_BITS_BM), EV("IRQ_BITS_PED", ITA_IRQ_BITS_PED),
    EV("IRQ_BITS_EM", ITA_IRQ_BITS_EM), EV("IRQ_BITS_LPM", ITA_IRQ_BITS_LPM),
    EV("IRQ_BITS_OBS", ITA_IRQ_BITS_OBS), EV("IRQ_BITS_MCR", ITA_IRQ_BITS_MCR),
    E(OBS_SNAP), E(HIST_BINS), E(HIST_EDGES),
    /* Table ids */
    E(TBL_NONE), E(TBL_ING_PORT), E(TBL_EM_BUCKET0), E(TBL_EM_BUCKET1), E(TBL_EM_CAM),
    E(TBL_EM_LEARNQ), E(TBL_EM_CFG), E(TBL_LPM_NODE), E(TBL_LPM_ROOT), E(TBL_LPM_STATUS),
    E(TBL_RSV_VLAN), E(TBL_RSV_PORT), E(TBL_RSV_PCP_MAP), E(TBL_RSV_DSCP_MAP), E(TBL_RSV_NHOP),
    E(TBL_RSV_GROUP), E(TBL_RSV_CONFIG), E(TBL_MCR_LIST), E(TBL_MCR_STATUS), E(TBL_BM_CELL),
    E(TBL_BM_LINK), E(TBL_BM_STATUS), E(TBL_BM_QADM), E(TBL_BM_PADM), E(TBL_BM_ADM),
    E(TBL_QM_QUEUE), E(TBL_QM_PD), E(TBL_SCH_QUEUE), E(TBL_SCH_PORT), E(TBL_SCH_STATE),
    E(TBL_PED_NHOP), E(TBL_OBS_PORT_CNT), E(TBL_OBS_Q_CNT), E(TBL_OBS_DROP_CNT),
    E(TBL_OBS_MC_CNT), E(TBL_OBS_MC_DROP), E(TBL_OBS_EM_CNT), E(TBL_OBS_HIST), E(TBL_OBS_WM),
    E(TBL_OBS_CTRL), E(TBL_OBS_CAP_CFG), E(TBL_OBS_CAP_META), E(TBL_OBS_CAP_BYTES),
    E(TBL_OBS_TRC_CTRL), E(TBL_OBS_TRC_REC),
    /* Drop reasons */
    E(DROP_NONE), E(DROP_ING_OVERFLOW), E(DROP_RUNT), E(DROP_OVERSIZE), E(DROP_MAC_ERROR),
    E(DROP_RX_DISABLED), E(DROP_MALFORMED), E(DROP_UNKNOWN_VLAN), E(DROP_VLAN_FILTER),
    E(DROP_SAME_PORT), E(DROP_DISCARD_ENTRY), E(DROP_NO_ROUTE), E(DROP_TTL_EXPIRED),
    E(DROP_ADMISSION), E(DROP_BUF_EXHAUSTED), E(DROP_NO_DESCRIPTOR), E(DROP_EMPTY_GROUP),
    E(DROP_NEXT_HOP), E(DROP_IP_EXCEPTION), E(DROP_TX_DISABLED), E(DROP_INJECT_HEADER),
    E(DROP_SRC_DISCARD), E(DROP_TX_ABORT_RESET), E(DROP_TX_ABORT_BAD),
    /* Trap and copy reasons */
    E(TRAP_NONE), E(TRAP_RESERVED_MC), E(TRAP_EM_ENTRY), E(TRAP_TTL_EXPIRED), E(TRAP_ROUTE),
    E(TRAP_ROUTER_MAC), E(TRAP_COPY), E(TRAP_INJECT_DIRECTED), E(TRAP_NO_ROUTE),
    E(TRAP_IP_EXCEPTION),
    /* Interrupt event bits (masks) */
    E(IRQ_ING_DROP), E(IRQ_PRS_MALFORMED), E(IRQ_BM_EXHAUSTED), E(IRQ_BM_NO_PD),
    E(IRQ_TA_TIMEOUT), E(IRQ_INIT_DONE), E(IRQ_PED_UNDERRUN), E(IRQ_RSV_TRAP),
    E(IRQ_EM_LEARN_FAIL), E(IRQ_EM_LEARN_NTF), E(IRQ_EM_AGE_OUT), E(IRQ_LPM_DRAINED),
    E(IRQ_OBS_CAPTURE), E(IRQ_OBS_TRACE), E(IRQ_MCR_DROP),
    /* Exact-match maintenance events */
    E(EMEV_LEARN_INSERT), E(EMEV_LEARN_MOVE), E(EMEV_LEARN_FAIL), E(EMEV_LEARN_QFULL),
    E(EMEV_LEARN_DUP), E(EMEV_AGE_OUT),
    /* Packet-trace stages */
    E(TRC_ING), E(TRC_PRS), E(TRC_EM), E(TRC_LPM), E(TRC_RSV), E(TRC_BM), E(TRC_MCR),
    E(TRC_ENQ), E(TRC_DEQ), E(TRC_EDIT), E(TRC_TX), E(NUM_TRC_STAGES)};

#undef E
#undef EV

/* Returns 1 and the value when the header has the name, else 0. */
int ita_hdr_value(const char *name, int *value) {
  size_t i;
  for (i = 0; i < sizeof(hdr_table) / sizeof(hdr_table[0]); i++) {
    if (strcmp(hdr_table[i].name, name) == 0) {
      *value = (int)hdr_table[i].value;
      return 1;
    }
  }
  return 0;
}

#ifdef __cplusplus
}
#endif
