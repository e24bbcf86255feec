/*
 * ita_esw_drv.h: small driver of the Itasca-ESW control slave.
 *
 * The driver reaches the block only through two callbacks given by the platform: a 32-bit
 * register read and a 32-bit register write at a byte address of the AXI4-Lite slave. Each
 * returns 0 for an OKAY response and non-zero for SLVERR (or a bus failure). No function
 * here allocates memory or keeps state beyond the handle.
 */
#ifndef ITA_ESW_DRV_H
#define ITA_ESW_DRV_H

#include <stdint.h>

#include "ita_esw_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

typedef int (*ita_reg_read_fn)(void *ctx, uint32_t addr, uint32_t *data);
typedef int (*ita_reg_write_fn)(void *ctx, uint32_t addr, uint32_t data);

typedef struct {
  ita_reg_read_fn rd;
  ita_reg_write_fn wr;
  void *ctx;
} ita_dev_t;

/* Return codes */
#define ITA_OK          0  /* done */
#define ITA_ERR_BUS     -1 /* a register access answered SLVERR */
#define ITA_ERR_TIMEOUT -2 /* the table access timed out (TA_STATUS.TIMEOUT) */
#define ITA_ERR_TABLE   -3 /* the unit rejected the access (TA_STATUS.ERR) */
#define ITA_ERR_ID      -4 /* the ID register does not hold ITA_ID_VALUE */
#define ITA_ERR_POLL    -5 /* a polled condition did not come within the given polls */
#define ITA_ERR_ARG     -6 /* an argument is out of range */

/* A 64-bit packet and byte counter pair as read from a counter table. */
typedef struct {
  uint64_t packets;
  uint64_t bytes;
} ita_cnt_t;

void ita_dev_init(ita_dev_t *dev, ita_reg_read_fn rd, ita_reg_write_fn wr, void *ctx);
int ita_reg_read(const ita_dev_t *dev, uint32_t addr, uint32_t *data);
int ita_reg_write(const ita_dev_t *dev, uint32_t addr, uint32_t data);

/* Checks ITA_REG_ID, then polls STATUS.INIT_DONE at most max_polls times. */
int ita_probe(const ita_dev_t *dev, unsigned max_polls);

/* Reads the 64-bit timestamp (TS_LO first, which captures TS_HI). */
int ita_timestamp(const ita_dev_t *dev, uint64_t *ts);

/* Sets the table-access timeout in core cycles. */
int ita_table_timeout(const ita_dev_t *dev, uint32_t cycles);

/* Indirect table access through the window; data holds 4 words, least significant first. */
int ita_table_read(const ita_dev_t *dev, uint32_t table, uint32_t index, int clear,
                   uint32_t data[ITA_TA_DATA_WORDS]);
int ita_table_write(const ita_dev_t *dev, uint32_t table, uint32_t index,
                    const uint32_t data[ITA_TA_DATA_WORDS]);

/* Counter reads; clear != 0 reads and clears the counter atomically. */
int ita_counter_read(const ita_dev_t *dev, uint32_t table, uint32_t index, int clear,
                     ita_cnt_t *cnt);
int ita_port_counter(const ita_dev_t *dev, unsigned dir, unsigned port, int clear,
                     ita_cnt_t *cnt);
int ita_queue_counter(const ita_dev_t *dev, unsigned kind, unsigned qid, int clear,
                      ita_cnt_t *cnt);
int ita_drop_counter(const ita_dev_t *dev, unsigned reason, int clear, ita_cnt_t *cnt);

/* Replicator, copy drop and exact-match maintenance counters (chapter "Observability unit") */
int ita_mc_counter(const ita_dev_t *dev, unsigned kind, unsigned qid, int clear, ita_cnt_t *cnt);
int ita_mc_drop_counter(const ita_dev_t *dev, unsigned reason, int clear, ita_cnt_t *cnt);
int ita_em_counter(const ita_dev_t *dev, unsigned event, int clear, ita_cnt_t *cnt);

/* Snapshot: one request captures every counter at one cycle; ita_counter_snap() reads the
 * snapshot copy of a counter entry (index as for ita_counter_read). */
int ita_snapshot(const ita_dev_t *dev);
int ita_snapshot_status(const ita_dev_t *dev, int *busy, unsigned *count, uint32_t *ts);
int ita_counter_snap(const ita_dev_t *dev, uint32_t table, uint32_t index, ita_cnt_t *cnt);

/* Latency histogram: bin edges E0..E6 in core cycles, and one bin of one queue. */
int ita_hist_edge(const ita_dev_t *dev, unsigned edge, uint32_t cycles);
int ita_hist_bin(const ita_dev_t *dev, unsigned qid, unsigned bin, int clear, uint64_t *count);

/* Occupancy watermark of a queue (qid) or of the whole buffer (qid = ITA_WM_BUFFER), cells;
 * clear != 0 restarts the maximum from the occupancy now. */
#define ITA_WM_BUFFER 0xFFFFu
int ita_watermark(const ita_dev_t *dev, unsigned qid, int clear, uint32_t *max, uint32_t *cur);

/* Packet tracer (chapter "Packet tracer"): control, status and the records. */
typedef struct {
  unsigned wptr;      /* slot of the next record */
  int wrapped;        /* wrap mode has returned to slot 0 */
  int full;           /* stop mode with every slot written */
  uint32_t written;   /* records written since the last clear */
  uint32_t lost_full; /* records lost with every slot written (stop mode) */
  uint32_t lost_busy; /* records lost to a full stage FIFO */
  uint32_t complete;  /* records with LAST taken since the last clear */
} ita_trace_status_t;

typedef struct {
  uint64_t data;  /* the stage's record, ita_pkg trc_*_t, zero-extended */
  unsigned id;    /* trace id of the frame */
  unsigned stage; /* ITA_TRC_ING .. ITA_TRC_TX */
  int last;       /* the trace of the frame or copy ends with this record */
  int valid;      /* the slot was written since the last clear */
  uint32_t ts;    /* core cycle the record reached the tracer */
} ita_trace_rec_t;

/* Sets EN and WRAP; clear != 0 also clears the tracer (pointer, counts, every slot). */
int ita_trace_ctrl(const ita_dev_t *dev, int en, int wrap, int clear);
int ita_trace_status(const ita_dev_t *dev, ita_trace_status_t *st);
int ita_trace_read(const ita_dev_t *dev, unsigned slot, ita_trace_rec_t *rec);

/* MAC table entry (exact-match engine) at a place of TBL_EM_BUCKET0/1 or TBL_EM_CAM. */
typedef struct {
  uint64_t mac;        /* 48-bit address, first byte on the wire in bits 47:40 */
  unsigned vid;        /* VLAN id */
  unsigned dest_kind;  /* 0 port, 1 group, 2 discard, 3 trap */
  unsigned dest_index; /* port id or group index */
  int is_static;
  int mirror;
  int copy_cpu;
} ita_mac_entry_t;
int ita_mac_write(const ita_dev_t *dev, uint32_t table, uint32_t index,
                  const ita_mac_entry_t *e);
int ita_mac_clear(const ita_dev_t *dev, uint32_t table, uint32_t index);

/* Port configuration */
int ita_port_enable(const ita_dev_t *dev, unsigned port, int rx_en, int tx_en);
int ita_port_max_len(const ita_dev_t *dev, unsigned port, uint32_t bytes);
int ita_router_mac(const ita_dev_t *dev, uint64_t mac);

/* Interrupts: read and clear the sticky status, set the mask (1 = masked). */
int ita_irq_status(const ita_dev_t *dev, uint32_t *status);
int ita_irq_clear(const ita_dev_t *dev, uint32_t bits);
int ita_irq_mask(const ita_dev_t *dev, uint32_t mask);

#ifdef __cplusplus
}
#endif

#endif /* ITA_ESW_DRV_H */
