/* Amphora-CDE minimal driver: queue set-up, descriptor posting and completion polling.
 * The platform supplies register access and the ring memory (physical = virtual here is not
 * assumed: the caller passes both views). */
#ifndef AMP_DRV_H
#define AMP_DRV_H

#include <stddef.h>
#include <stdint.h>

#include "amp_regs.h"

struct amp_dev {
  uint32_t (*rd32)(void *ctx, uint32_t off);
  void (*wr32)(void *ctx, uint32_t off, uint32_t val);
  void *ctx;
};

struct amp_queue {
  struct amp_dev *dev;
  unsigned qid;
  struct amp_desc *ring;  /* CPU view of the ring */
  uint64_t ring_iova;     /* device address of the ring, 64-byte aligned */
  unsigned log2_size;     /* ring of 2^log2_size descriptors */
  uint32_t tail;          /* next free slot */
};

int amp_queue_init(struct amp_queue *q, struct amp_dev *dev, unsigned qid, struct amp_desc *ring,
                   uint64_t ring_iova, unsigned log2_size, uint64_t msi_addr, uint32_t msi_data);
int amp_post(struct amp_queue *q, const struct amp_desc *descs, size_t count);
uint32_t amp_head(const struct amp_queue *q);
int amp_cmpl_done(const volatile struct amp_cmpl *c);

#endif /* AMP_DRV_H */
