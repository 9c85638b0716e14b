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
/* Names a preset dictionary in a COMPRESS or DECOMPRESS descriptor (ctrl already set): fails for
 * gzip, LZ4 or Zstandard, a length outside 1 .. AMP_DICT_MAX, an address past 48 bits, or a
 * DECOMPRESS without AMP_FLAG_FIRST (the checks the device makes, formats page "Descriptor
 * validation"). */
int amp_desc_dict(struct amp_desc *d, uint64_t dict_iova, uint32_t dict_len);
uint32_t amp_head(const struct amp_queue *q);
int amp_cmpl_done(const volatile struct amp_cmpl *c);
unsigned amp_queue_error(const struct amp_queue *q);

/* Queue QoS, drain and abort */
void amp_queue_qos(struct amp_queue *q, unsigned high_class, unsigned weight);
int amp_queue_drained(const struct amp_queue *q);
void amp_queue_abort(struct amp_queue *q);
int amp_queue_abort_done(const struct amp_queue *q);

/* Level best: nice and good-enough lengths (3 .. 258; set while no level-best job runs) */
void amp_best_lengths(struct amp_dev *dev, unsigned nice, unsigned good);

/* Performance counters */
void amp_perf_select(struct amp_dev *dev, unsigned n, uint32_t event);
void amp_perf_snapshot(struct amp_dev *dev);
uint64_t amp_perf_read(struct amp_dev *dev, unsigned n); /* shadow of counter n */

/* Job trace ring and on-chip event trace */
int amp_jtrace_init(struct amp_dev *dev, uint64_t ring_iova, unsigned log2_records);
uint32_t amp_jtrace_drops(struct amp_dev *dev);
void amp_trace_arm(struct amp_dev *dev, uint32_t trig, uint32_t trig_id, uint32_t post);
uint64_t amp_trace_read(struct amp_dev *dev, unsigned index);

/* Halt, step and debug reads */
void amp_halt(struct amp_dev *dev, unsigned mode);
int amp_halted(struct amp_dev *dev);
void amp_step(struct amp_dev *dev);
int amp_dbg_read(struct amp_dev *dev, unsigned target, unsigned lane, uint32_t index,
                 uint64_t *data);

#endif /* AMP_DRV_H */
