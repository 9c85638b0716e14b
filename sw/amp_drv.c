/* Amphora-CDE minimal driver (see amp_drv.h and doc/integration.rst). */
#include "amp_drv.h"

#include <string.h>

int amp_queue_init(struct amp_queue *q, struct amp_dev *dev, unsigned qid, struct amp_desc *ring,
                   uint64_t ring_iova, unsigned log2_size, uint64_t msi_addr, uint32_t msi_data) {
  if ((ring_iova & 0x3Fu) != 0 || log2_size < 1 || log2_size > 15 || (msi_addr & 0x3u) != 0) {
    return -1;
  }
  q->dev = dev;
  q->qid = qid;
  q->ring = ring;
  q->ring_iova = ring_iova;
  q->log2_size = log2_size;
  q->tail = 0;
  dev->wr32(dev->ctx, AMP_QREG(qid, AMP_Q_CTRL), 0);
  dev->wr32(dev->ctx, AMP_QREG(qid, AMP_Q_RING_BASE_LO), (uint32_t)ring_iova);
  dev->wr32(dev->ctx, AMP_QREG(qid, AMP_Q_RING_BASE_HI), (uint32_t)(ring_iova >> 32));
  /* Writing RING_SIZE also zeroes QHEAD and QTAIL. */
  dev->wr32(dev->ctx, AMP_QREG(qid, AMP_Q_RING_SIZE), log2_size);
  dev->wr32(dev->ctx, AMP_QREG(qid, AMP_Q_MSI_ADDR_LO), (uint32_t)msi_addr);
  dev->wr32(dev->ctx, AMP_QREG(qid, AMP_Q_MSI_ADDR_HI), (uint32_t)(msi_addr >> 32));
  dev->wr32(dev->ctx, AMP_QREG(qid, AMP_Q_MSI_DATA), msi_data);
  dev->wr32(dev->ctx, AMP_QREG(qid, AMP_Q_CTRL), AMP_QCTRL_ENABLE | AMP_QCTRL_MSI_ENABLE);
  dev->wr32(dev->ctx, AMP_REG_CONTROL, AMP_CONTROL_ENABLE);
  return 0;
}

int amp_desc_dict(struct amp_desc *d, uint64_t dict_iova, uint32_t dict_len) {
  uint32_t op = d->ctrl & 0xFu;
  uint32_t fmt = AMP_CTRL_FMT(d->ctrl);
  /* gzip has no field for a dictionary; LZ4 and Zstandard jobs take none. */
  if ((op != AMP_OP_COMPRESS && op != AMP_OP_DECOMPRESS) || fmt >= AMP_FMT_GZIP ||
      dict_len == 0 || dict_len > AMP_DICT_MAX || (dict_iova >> 48) != 0 ||
      (op == AMP_OP_DECOMPRESS && (d->ctrl & AMP_FLAG_FIRST) == 0)) {
    return -1;
  }
  d->ctrl |= AMP_FLAG_DICT;
  d->dict_len = (uint16_t)dict_len;
  d->dict_addr = dict_iova;
  return 0;
}

uint32_t amp_head(const struct amp_queue *q) {
  return q->dev->rd32(q->dev->ctx, AMP_QREG(q->qid, AMP_Q_HEAD));
}

/* Copies the descriptors into the ring and rings the doorbell once. Fails when the ring would
 * hold more than 2^log2_size - 1 outstanding descriptors. */
int amp_post(struct amp_queue *q, const struct amp_desc *descs, size_t count) {
  uint32_t mask = (1u << q->log2_size) - 1u;
  uint32_t used = (q->tail - amp_head(q)) & mask;
  if (used + count > mask) {
    return -1;
  }
  for (size_t i = 0; i < count; i++) {
    memcpy(&q->ring[(q->tail + i) & mask], &descs[i], sizeof(struct amp_desc));
  }
  q->tail = (q->tail + (uint32_t)count) & mask;
  /* The descriptors must be visible to the device before the doorbell. */
  __atomic_thread_fence(__ATOMIC_RELEASE);
  q->dev->wr32(q->dev->ctx, AMP_QREG(q->qid, AMP_Q_TAIL), q->tail);
  return 0;
}

/* A record with done set is final while the queue has no error. After a record or MSI write
 * error (amp_queue_error returns RECORD_WR or MSI_WR) several later records may already be in
 * memory with done set: only the records before QHEAD (amp_head) are valid completions. */
int amp_cmpl_done(const volatile struct amp_cmpl *c) {
  return (c->done & 0x80u) != 0;
}

/* QSTATUS.CAUSE (qerr_e) while QSTATUS.ERROR is set, else 0. */
unsigned amp_queue_error(const struct amp_queue *q) {
  uint32_t st = q->dev->rd32(q->dev->ctx, AMP_QREG(q->qid, AMP_Q_STATUS));
  return (st & AMP_QSTATUS_ERROR) ? AMP_QSTATUS_CAUSE(st) : 0u;
}

/* The high-priority class and the weighted round robin weight (WEIGHT + 1 grants per round)
 * take effect at the queue's next credit reload. */
void amp_queue_qos(struct amp_queue *q, unsigned high_class, unsigned weight) {
  uint32_t ctrl = q->dev->rd32(q->dev->ctx, AMP_QREG(q->qid, AMP_Q_CTRL));
  ctrl &= ~(AMP_QCTRL_CLASS | AMP_QCTRL_WEIGHT(0xFu) | AMP_QCTRL_ABORT);
  ctrl |= (high_class ? AMP_QCTRL_CLASS : 0u) | AMP_QCTRL_WEIGHT(weight);
  q->dev->wr32(q->dev->ctx, AMP_QREG(q->qid, AMP_Q_CTRL), ctrl);
}

int amp_queue_drained(const struct amp_queue *q) {
  return (q->dev->rd32(q->dev->ctx, AMP_QREG(q->qid, AMP_Q_STATUS)) & AMP_QSTATUS_DRAINED) != 0;
}

/* Starts an abort: every job of the queue in the device gets an ABORTED record (or its own
 * record if it completed first); hardware then clears ABORT and ENABLE. */
void amp_queue_abort(struct amp_queue *q) {
  uint32_t ctrl = q->dev->rd32(q->dev->ctx, AMP_QREG(q->qid, AMP_Q_CTRL));
  q->dev->wr32(q->dev->ctx, AMP_QREG(q->qid, AMP_Q_CTRL), ctrl | AMP_QCTRL_ABORT);
}

int amp_queue_abort_done(const struct amp_queue *q) {
  return (q->dev->rd32(q->dev->ctx, AMP_QREG(q->qid, AMP_Q_CTRL)) & AMP_QCTRL_ABORT) == 0;
}

/* Level best's chain stop (nice) and lazy skip (good-enough) lengths; every lane reads them
 * when it takes a segment, so they are written only while no compress job at level best runs. */
void amp_best_lengths(struct amp_dev *dev, unsigned nice, unsigned good) {
  dev->wr32(dev->ctx, AMP_REG_BEST_NICE, (uint32_t)nice & AMP_BEST_LEN_MASK);
  dev->wr32(dev->ctx, AMP_REG_BEST_GOOD, (uint32_t)good & AMP_BEST_LEN_MASK);
}

void amp_perf_select(struct amp_dev *dev, unsigned n, uint32_t event) {
  dev->wr32(dev->ctx, AMP_DREG_PERF_SEL(n), event);
}

/* Copies every counter to its shadow in one cycle; amp_perf_read then reads the shadows. */
void amp_perf_snapshot(struct amp_dev *dev) {
  uint32_t ctrl = dev->rd32(dev->ctx, AMP_DREG_PERF_CTRL) & AMP_PERF_FREEZE;
  dev->wr32(dev->ctx, AMP_DREG_PERF_CTRL, ctrl | AMP_PERF_SNAPSHOT);
}

uint64_t amp_perf_read(struct amp_dev *dev, unsigned n) {
  uint64_t lo = dev->rd32(dev->ctx, AMP_DREG_PERF_CNT_LO(n));
  uint64_t hi = dev->rd32(dev->ctx, AMP_DREG_PERF_CNT_HI(n));
  return (hi << 32) | lo;
}

int amp_jtrace_init(struct amp_dev *dev, uint64_t ring_iova, unsigned log2_records) {
  if ((ring_iova & 0x3Fu) != 0 || log2_records < 1 || log2_records > 15) {
    return -1;
  }
  dev->wr32(dev->ctx, AMP_DREG_JTRACE_CTRL, 0);
  dev->wr32(dev->ctx, AMP_DREG_JTRACE_BASE_LO, (uint32_t)ring_iova);
  dev->wr32(dev->ctx, AMP_DREG_JTRACE_BASE_HI, (uint32_t)(ring_iova >> 32));
  /* Writing JTRACE_SIZE also zeroes JTRACE_HEAD and JTRACE_DROPS. */
  dev->wr32(dev->ctx, AMP_DREG_JTRACE_SIZE, log2_records);
  dev->wr32(dev->ctx, AMP_DREG_JTRACE_CTRL, AMP_JTRACE_ENABLE);
  return 0;
}

/* Job trace records dropped (trace queue full) since amp_jtrace_init, saturating at 0xFFFF. */
uint32_t amp_jtrace_drops(struct amp_dev *dev) {
  return dev->rd32(dev->ctx, AMP_DREG_JTRACE_DROPS) & 0xFFFFu;
}

/* trig: AMP_TRACE_TRIG(kind, qid). Clears the trace and captures until the trigger and post
 * more entries (or until ENABLE is cleared with AMP_TRIG_NONE). */
void amp_trace_arm(struct amp_dev *dev, uint32_t trig, uint32_t trig_id, uint32_t post) {
  dev->wr32(dev->ctx, AMP_DREG_TRACE_CTRL, 0);
  dev->wr32(dev->ctx, AMP_DREG_TRACE_TRIG, trig);
  dev->wr32(dev->ctx, AMP_DREG_TRACE_TRIG_ID, trig_id);
  dev->wr32(dev->ctx, AMP_DREG_TRACE_POST, post);
  dev->wr32(dev->ctx, AMP_DREG_TRACE_CTRL, AMP_TRACE_ENABLE | AMP_TRACE_ARM);
}

uint64_t amp_trace_read(struct amp_dev *dev, unsigned index) {
  dev->wr32(dev->ctx, AMP_DREG_TRACE_RD_IDX, index);
  uint64_t lo = dev->rd32(dev->ctx, AMP_DREG_TRACE_RD_LO); /* also captures the high half */
  uint64_t hi = dev->rd32(dev->ctx, AMP_DREG_TRACE_RD_HI);
  return (hi << 32) | lo;
}

void amp_halt(struct amp_dev *dev, unsigned mode) {
  dev->wr32(dev->ctx, AMP_DREG_DBG_HALT, mode);
}

int amp_halted(struct amp_dev *dev) {
  return (dev->rd32(dev->ctx, AMP_DREG_DBG_STATUS) & AMP_DBG_HALTED) != 0;
}

void amp_step(struct amp_dev *dev) {
  dev->wr32(dev->ctx, AMP_DREG_DBG_STEP, 1u);
}

/* Reads one entry of a lane RAM while halted. Returns 0 with the data, -1 when refused. */
int amp_dbg_read(struct amp_dev *dev, unsigned target, unsigned lane, uint32_t index,
                 uint64_t *data) {
  uint32_t st;
  dev->wr32(dev->ctx, AMP_DREG_DBG_RD_SEL, AMP_DBG_RD_SEL(target, lane));
  dev->wr32(dev->ctx, AMP_DREG_DBG_RD_ADDR, index);
  dev->wr32(dev->ctx, AMP_DREG_DBG_RD_CTRL, 1u);
  do {
    st = dev->rd32(dev->ctx, AMP_DREG_DBG_STATUS);
  } while (st & AMP_DBG_RD_BUSY);
  if (st & AMP_DBG_RD_ERR) {
    return -1;
  }
  *data = ((uint64_t)dev->rd32(dev->ctx, AMP_DREG_DBG_RD_DATA_HI) << 32) |
          dev->rd32(dev->ctx, AMP_DREG_DBG_RD_DATA_LO);
  return 0;
}
