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
