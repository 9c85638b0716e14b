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

int amp_cmpl_done(const volatile struct amp_cmpl *c) {
  return (c->done & 0x80u) != 0;
}
