/*
 * ita_esw_drv.c: small driver of the Itasca-ESW control slave (see ita_esw_drv.h).
 *
 * Table access: the write of TA_CTRL completes on the bus only when the access has finished,
 * so a table read is INDEX, CTRL, then RDATA; the response of the CTRL write says whether
 * the access succeeded, and TA_STATUS tells a timeout from a unit's error.
 */
#include "ita_esw_drv.h"

#include <stddef.h>

void ita_dev_init(ita_dev_t *dev, ita_reg_read_fn rd, ita_reg_write_fn wr, void *ctx) {
  dev->rd = rd;
  dev->wr = wr;
  dev->ctx = ctx;
}

int ita_reg_read(const ita_dev_t *dev, uint32_t addr, uint32_t *data) {
  return dev->rd(dev->ctx, addr, data) == 0 ? ITA_OK : ITA_ERR_BUS;
}

int ita_reg_write(const ita_dev_t *dev, uint32_t addr, uint32_t data) {
  return dev->wr(dev->ctx, addr, data) == 0 ? ITA_OK : ITA_ERR_BUS;
}

int ita_probe(const ita_dev_t *dev, unsigned max_polls) {
  uint32_t v;
  unsigned i;
  int rc = ita_reg_read(dev, ITA_REG_ID, &v);
  if (rc != ITA_OK) {
    return rc;
  }
  if (v != ITA_ID_VALUE) {
    return ITA_ERR_ID;
  }
  for (i = 0; i < max_polls; i++) {
    rc = ita_reg_read(dev, ITA_REG_STATUS, &v);
    if (rc != ITA_OK) {
      return rc;
    }
    if ((v & ITA_STATUS_INIT_DONE) != 0u) {
      return ITA_OK;
    }
  }
  return ITA_ERR_POLL;
}

int ita_timestamp(const ita_dev_t *dev, uint64_t *ts) {
  uint32_t lo;
  uint32_t hi;
  int rc = ita_reg_read(dev, ITA_REG_TS_LO, &lo);
  if (rc == ITA_OK) {
    rc = ita_reg_read(dev, ITA_REG_TS_HI, &hi);
  }
  if (rc == ITA_OK) {
    *ts = ((uint64_t)hi << 32) | lo;
  }
  return rc;
}

int ita_table_timeout(const ita_dev_t *dev, uint32_t cycles) {
  if ((cycles & ~ITA_TA_TIMEOUT_MASK) != 0u) {
    return ITA_ERR_ARG;
  }
  return ita_reg_write(dev, ITA_REG_TA_TIMEOUT, cycles);
}

/* Starts the access by the TA_CTRL write and classifies a failed one from TA_STATUS. */
static int ita_table_start(const ita_dev_t *dev, uint32_t ctrl) {
  uint32_t st;
  int rc = ita_reg_write(dev, ITA_REG_TA_CTRL, ctrl);
  if (rc == ITA_OK) {
    return ITA_OK;
  }
  if (ita_reg_read(dev, ITA_REG_TA_STATUS, &st) != ITA_OK) {
    return ITA_ERR_BUS;
  }
  if ((st & ITA_TA_STATUS_TIMEOUT) != 0u) {
    return ITA_ERR_TIMEOUT;
  }
  if ((st & ITA_TA_STATUS_ERR) != 0u) {
    return ITA_ERR_TABLE;
  }
  return ITA_ERR_BUS;
}

int ita_table_read(const ita_dev_t *dev, uint32_t table, uint32_t index, int clear,
                   uint32_t data[ITA_TA_DATA_WORDS]) {
  uint32_t ctrl;
  unsigned i;
  int rc;
  if ((table & ~ITA_TA_CTRL_TABLE_MASK) != 0u || (index & ~ITA_TA_INDEX_MASK) != 0u) {
    return ITA_ERR_ARG;
  }
  rc = ita_reg_write(dev, ITA_REG_TA_INDEX, index);
  if (rc != ITA_OK) {
    return rc;
  }
  ctrl = (table << ITA_TA_CTRL_TABLE_SHIFT) | (clear ? ITA_TA_CTRL_CLR : 0u);
  rc = ita_table_start(dev, ctrl);
  if (rc != ITA_OK) {
    return rc;
  }
  for (i = 0; i < ITA_TA_DATA_WORDS; i++) {
    rc = ita_reg_read(dev, ITA_REG_TA_RDATA(i), &data[i]);
    if (rc != ITA_OK) {
      return rc;
    }
  }
  return ITA_OK;
}

int ita_table_write(const ita_dev_t *dev, uint32_t table, uint32_t index,
                    const uint32_t data[ITA_TA_DATA_WORDS]) {
  unsigned i;
  int rc;
  if ((table & ~ITA_TA_CTRL_TABLE_MASK) != 0u || (index & ~ITA_TA_INDEX_MASK) != 0u) {
    return ITA_ERR_ARG;
  }
  for (i = 0; i < ITA_TA_DATA_WORDS; i++) {
    rc = ita_reg_write(dev, ITA_REG_TA_WDATA(i), data[i]);
    if (rc != ITA_OK) {
      return rc;
    }
  }
  rc = ita_reg_write(dev, ITA_REG_TA_INDEX, index);
  if (rc != ITA_OK) {
    return rc;
  }
  return ita_table_start(dev, (table << ITA_TA_CTRL_TABLE_SHIFT) | ITA_TA_CTRL_WR);
}

int ita_counter_read(const ita_dev_t *dev, uint32_t table, uint32_t index, int clear,
                     ita_cnt_t *cnt) {
  uint32_t d[ITA_TA_DATA_WORDS];
  int rc = ita_table_read(dev, table, index, clear, d);
  if (rc == ITA_OK) {
    cnt->packets = ((uint64_t)d[1] << 32) | d[0];
    cnt->bytes = ((uint64_t)d[3] << 32) | d[2];
  }
  return rc;
}

int ita_port_counter(const ita_dev_t *dev, unsigned dir, unsigned port, int clear,
                     ita_cnt_t *cnt) {
  if (dir > ITA_PCNT_TX || port > 0xFu) {
    return ITA_ERR_ARG;
  }
  return ita_counter_read(dev, ITA_TBL_OBS_PORT_CNT, ITA_OBS_PORT_IDX(dir, port), clear, cnt);
}

int ita_queue_counter(const ita_dev_t *dev, unsigned kind, unsigned qid, int clear,
                      ita_cnt_t *cnt) {
  if (kind > ITA_QCNT_DROP || qid > 0x7Fu) {
    return ITA_ERR_ARG;
  }
  return ita_counter_read(dev, ITA_TBL_OBS_Q_CNT, ITA_OBS_Q_IDX(kind, qid), clear, cnt);
}

int ita_drop_counter(const ita_dev_t *dev, unsigned reason, int clear, ita_cnt_t *cnt) {
  if (reason >= ITA_NUM_DROP_REASONS) {
    return ITA_ERR_ARG;
  }
  return ita_counter_read(dev, ITA_TBL_OBS_DROP_CNT, ITA_OBS_DROP_IDX(reason), clear, cnt);
}

int ita_mc_counter(const ita_dev_t *dev, unsigned kind, unsigned qid, int clear, ita_cnt_t *cnt) {
  if (kind > ITA_MCNT_QDROP || qid > 0x7Fu) {
    return ITA_ERR_ARG;
  }
  return ita_counter_read(dev, ITA_TBL_OBS_MC_CNT, ITA_OBS_MC_IDX(kind, qid), clear, cnt);
}

int ita_mc_drop_counter(const ita_dev_t *dev, unsigned reason, int clear, ita_cnt_t *cnt) {
  if (reason >= ITA_NUM_DROP_REASONS) {
    return ITA_ERR_ARG;
  }
  return ita_counter_read(dev, ITA_TBL_OBS_MC_DROP, ITA_OBS_DROP_IDX(reason), clear, cnt);
}

int ita_em_counter(const ita_dev_t *dev, unsigned event, int clear, ita_cnt_t *cnt) {
  if (event > 7u) {
    return ITA_ERR_ARG;
  }
  return ita_counter_read(dev, ITA_TBL_OBS_EM_CNT, ITA_OBS_EM_IDX(event), clear, cnt);
}

int ita_snapshot(const ita_dev_t *dev) {
  static const uint32_t zero[ITA_TA_DATA_WORDS] = {0u, 0u, 0u, 0u};
  return ita_table_write(dev, ITA_TBL_OBS_CTRL, ITA_OBS_CTRL_SNAP, zero);
}

int ita_snapshot_status(const ita_dev_t *dev, int *busy, unsigned *count, uint32_t *ts) {
  uint32_t d[ITA_TA_DATA_WORDS];
  int rc = ita_table_read(dev, ITA_TBL_OBS_CTRL, ITA_OBS_CTRL_SNAP, 0, d);
  if (rc == ITA_OK) {
    *busy = (d[0] & ITA_OBS_SNAP_BUSY) != 0u;
    *count = (d[0] >> ITA_OBS_SNAP_COUNT_SHIFT) & ITA_OBS_SNAP_COUNT_MASK;
    *ts = d[1];
  }
  return rc;
}

int ita_counter_snap(const ita_dev_t *dev, uint32_t table, uint32_t index, ita_cnt_t *cnt) {
  if ((index & ITA_OBS_SNAP) != 0u) {
    return ITA_ERR_ARG;
  }
  return ita_counter_read(dev, table, index | ITA_OBS_SNAP, 0, cnt);
}

int ita_hist_edge(const ita_dev_t *dev, unsigned edge, uint32_t cycles) {
  uint32_t d[ITA_TA_DATA_WORDS] = {0u, 0u, 0u, 0u};
  if (edge >= ITA_HIST_EDGES) {
    return ITA_ERR_ARG;
  }
  d[0] = cycles;
  return ita_table_write(dev, ITA_TBL_OBS_CTRL, ITA_OBS_CTRL_EDGE(edge), d);
}

int ita_hist_bin(const ita_dev_t *dev, unsigned qid, unsigned bin, int clear, uint64_t *count) {
  ita_cnt_t c;
  int rc;
  if (qid > 0x7Fu || bin >= ITA_HIST_BINS) {
    return ITA_ERR_ARG;
  }
  rc = ita_counter_read(dev, ITA_TBL_OBS_HIST, ITA_OBS_HIST_IDX(qid, bin), clear, &c);
  if (rc == ITA_OK) {
    *count = c.packets;
  }
  return rc;
}

int ita_watermark(const ita_dev_t *dev, unsigned qid, int clear, uint32_t *max, uint32_t *cur) {
  uint32_t d[ITA_TA_DATA_WORDS];
  uint32_t index;
  int rc;
  if (qid != ITA_WM_BUFFER && qid > 0x7Fu) {
    return ITA_ERR_ARG;
  }
  index = (qid == ITA_WM_BUFFER) ? ITA_OBS_WM_BUF_IDX : ITA_OBS_WM_IDX(qid);
  rc = ita_table_read(dev, ITA_TBL_OBS_WM, index, clear, d);
  if (rc == ITA_OK) {
    *max = (d[0] >> ITA_OBS_WM_MAX_SHIFT) & ITA_OBS_WM_MASK;
    *cur = (d[0] >> ITA_OBS_WM_CUR_SHIFT) & ITA_OBS_WM_MASK;
  }
  return rc;
}

int ita_trace_ctrl(const ita_dev_t *dev, int en, int wrap, int clear) {
  uint32_t d[ITA_TA_DATA_WORDS] = {0u, 0u, 0u, 0u};
  d[0] = (en ? ITA_OBS_TRC_EN : 0u) | (wrap ? ITA_OBS_TRC_WRAP : 0u) |
         (clear ? ITA_OBS_TRC_CLR : 0u);
  return ita_table_write(dev, ITA_TBL_OBS_TRC_CTRL, ITA_OBS_TRC_E_CTRL, d);
}

int ita_trace_status(const ita_dev_t *dev, ita_trace_status_t *st) {
  uint32_t d[ITA_TA_DATA_WORDS];
  int rc = ita_table_read(dev, ITA_TBL_OBS_TRC_CTRL, ITA_OBS_TRC_E_STATUS, 0, d);
  if (rc != ITA_OK) {
    return rc;
  }
  st->wptr = d[0] & ITA_OBS_TRC_WPTR_MASK;
  st->wrapped = (d[0] & ITA_OBS_TRC_WRAPPED) != 0u;
  st->full = (d[0] & ITA_OBS_TRC_FULL) != 0u;
  st->written = d[1];
  st->lost_full = d[2];
  st->lost_busy = d[3];
  rc = ita_table_read(dev, ITA_TBL_OBS_TRC_CTRL, ITA_OBS_TRC_E_COUNT, 0, d);
  if (rc == ITA_OK) {
    st->complete = d[0];
  }
  return rc;
}

int ita_trace_read(const ita_dev_t *dev, unsigned slot, ita_trace_rec_t *rec) {
  uint32_t d[ITA_TA_DATA_WORDS];
  int rc;
  if ((slot & ~ITA_TA_INDEX_MASK) != 0u) {
    return ITA_ERR_ARG;
  }
  rc = ita_table_read(dev, ITA_TBL_OBS_TRC_REC, slot, 0, d);
  if (rc == ITA_OK) {
    rec->data = ((uint64_t)d[1] << 32) | d[0];
    rec->id = d[2] & ITA_OBS_TRC_ID_MASK;
    rec->stage = (d[2] >> ITA_OBS_TRC_STAGE_SHIFT) & ITA_OBS_TRC_STAGE_MASK;
    rec->last = (d[2] & ITA_OBS_TRC_LAST) != 0u;
    rec->valid = (d[2] & ITA_OBS_TRC_VALID) != 0u;
    rec->ts = d[3];
  }
  return rc;
}

/* Entry data (chapter "Exact-match engine", table access), LSB first: dest.index 9:0,
 * dest.kind 11:10, key.mac 59:12, key.vid 71:60, copy_cpu 72, mirror 73, is_static 74,
 * valid 75. */
int ita_mac_write(const ita_dev_t *dev, uint32_t table, uint32_t index,
                  const ita_mac_entry_t *e) {
  uint32_t d[ITA_TA_DATA_WORDS] = {0u, 0u, 0u, 0u};
  uint64_t lo;
  uint32_t hi;
  if (table != ITA_TBL_EM_BUCKET0 && table != ITA_TBL_EM_BUCKET1 && table != ITA_TBL_EM_CAM) {
    return ITA_ERR_ARG;
  }
  if (e->dest_kind > 3u || e->dest_index > 0x3FFu || e->vid > 0xFFFu ||
      (e->mac >> 48) != 0u) {
    return ITA_ERR_ARG;
  }
  /* bits 63:0 and bits 75:64 */
  lo = (uint64_t)e->dest_index | ((uint64_t)e->dest_kind << 10) | (e->mac << 12) |
       ((uint64_t)e->vid << 60);
  hi = ((uint32_t)e->vid >> 4) | ((e->copy_cpu ? 1u : 0u) << 8) | ((e->mirror ? 1u : 0u) << 9) |
       ((e->is_static ? 1u : 0u) << 10) | (1u << 11);
  d[0] = (uint32_t)(lo & 0xFFFFFFFFu);
  d[1] = (uint32_t)(lo >> 32);
  d[2] = hi;
  return ita_table_write(dev, table, index, d);
}

int ita_mac_clear(const ita_dev_t *dev, uint32_t table, uint32_t index) {
  static const uint32_t zero[ITA_TA_DATA_WORDS] = {0u, 0u, 0u, 0u};
  if (table != ITA_TBL_EM_BUCKET0 && table != ITA_TBL_EM_BUCKET1 && table != ITA_TBL_EM_CAM) {
    return ITA_ERR_ARG;
  }
  return ita_table_write(dev, table, index, zero);
}

int ita_port_enable(const ita_dev_t *dev, unsigned port, int rx_en, int tx_en) {
  uint32_t v = (rx_en ? ITA_PORT_CTRL_RX_EN : 0u) | (tx_en ? ITA_PORT_CTRL_TX_EN : 0u);
  return ita_reg_write(dev, ITA_REG_PORT_CTRL(port), v);
}

int ita_port_max_len(const ita_dev_t *dev, unsigned port, uint32_t bytes) {
  if ((bytes & ~ITA_PORT_MAX_LEN_MASK) != 0u) {
    return ITA_ERR_ARG;
  }
  return ita_reg_write(dev, ITA_REG_PORT_MAX_LEN(port), bytes);
}

int ita_router_mac(const ita_dev_t *dev, uint64_t mac) {
  /* The pipeline takes the new address when the upper half is written. */
  int rc = ita_reg_write(dev, ITA_REG_ROUTER_MAC_LO, (uint32_t)(mac & 0xFFFFFFFFu));
  if (rc != ITA_OK) {
    return rc;
  }
  return ita_reg_write(dev, ITA_REG_ROUTER_MAC_HI,
                       (uint32_t)((mac >> 32) & ITA_ROUTER_MAC_HI_MASK));
}

int ita_irq_status(const ita_dev_t *dev, uint32_t *status) {
  return ita_reg_read(dev, ITA_REG_IRQ_STATUS, status);
}

int ita_irq_clear(const ita_dev_t *dev, uint32_t bits) {
  return ita_reg_write(dev, ITA_REG_IRQ_STATUS, bits);
}

int ita_irq_mask(const ita_dev_t *dev, uint32_t mask) {
  return ita_reg_write(dev, ITA_REG_IRQ_MASK, mask);
}
