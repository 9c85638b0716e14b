/* Amphora-CDE register map, descriptor and completion record (see doc/registers.rst and
 * doc/formats.rst). All registers are 32 bits; structures are little-endian. */
#ifndef AMP_REGS_H
#define AMP_REGS_H

#include <stdint.h>

/* Global registers */
#define AMP_REG_ID          0x0000u
#define AMP_REG_VERSION     0x0004u
#define AMP_REG_CONFIG0     0x0008u
#define AMP_REG_CONFIG1     0x000Cu
#define AMP_REG_CONFIG2     0x0010u
#define AMP_REG_CONTROL     0x0014u
#define AMP_REG_STATUS      0x0018u
#define AMP_REG_SCRATCH     0x001Cu
#define AMP_REG_IRQ_STATUS  0x0020u
#define AMP_REG_IRQ_ENABLE  0x0024u
#define AMP_REG_QERR_LO     0x0028u
#define AMP_REG_QERR_HI     0x002Cu
#define AMP_REG_CYCLE_LO    0x0030u
#define AMP_REG_CYCLE_HI    0x0034u

#define AMP_ID_VALUE        0x414D5043u
#define AMP_CONTROL_ENABLE  (1u << 0)
#define AMP_STATUS_IDLE     (1u << 0)
#define AMP_IRQ_QUEUE_ERROR (1u << 0)
#define AMP_IRQ_COUNTER_OVF (1u << 1)

/* Queue blocks */
#define AMP_QREG_BASE       0x1000u
#define AMP_QREG_STRIDE     0x0040u
#define AMP_QREG(q, off)    (AMP_QREG_BASE + (uint32_t)(q) * AMP_QREG_STRIDE + (off))
#define AMP_Q_RING_BASE_LO  0x00u
#define AMP_Q_RING_BASE_HI  0x04u
#define AMP_Q_RING_SIZE     0x08u
#define AMP_Q_TAIL          0x0Cu
#define AMP_Q_HEAD          0x10u
#define AMP_Q_CTRL          0x14u
#define AMP_Q_STATUS        0x18u
#define AMP_Q_MSI_ADDR_LO   0x1Cu
#define AMP_Q_MSI_ADDR_HI   0x20u
#define AMP_Q_MSI_DATA      0x24u

#define AMP_QCTRL_ENABLE     (1u << 0)
#define AMP_QCTRL_MSI_ENABLE (1u << 1)
#define AMP_QSTATUS_ERROR    (1u << 0)
#define AMP_QSTATUS_CAUSE(v) (((v) >> 1) & 0x7u)
#define AMP_QSTATUS_BUSY     (1u << 8)
#define AMP_QSTATUS_EMPTY    (1u << 9)

/* Descriptor control word */
#define AMP_OP_NOP          0u
#define AMP_OP_COMPRESS     1u
#define AMP_OP_DECOMPRESS   2u
#define AMP_FMT_RAW         0u
#define AMP_FMT_ZLIB        1u
#define AMP_FMT_GZIP        2u
#define AMP_LEVEL_FAST      0u
#define AMP_LEVEL_DEFAULT   1u
#define AMP_HUFF_FIXED      0u
#define AMP_HUFF_DYNAMIC    1u
#define AMP_HUFF_AUTO       2u
#define AMP_CTRL(op, fmt, level, huff, lanes)                                        \
  ((uint32_t)(op) | ((uint32_t)(fmt) << 4) | ((uint32_t)(level) << 6) |              \
   ((uint32_t)(huff) << 8) | ((uint32_t)(lanes) << 10))
#define AMP_FLAG_FIRST      (1u << 16)
#define AMP_FLAG_LAST       (1u << 17)
#define AMP_FLAG_IRQ        (1u << 18)
#define AMP_FLAG_GATHER     (1u << 19)

struct amp_desc {
  uint32_t ctrl;
  uint32_t job_id;
  uint64_t src_addr;
  uint64_t dst_addr;
  uint32_t src_len;
  uint32_t dst_cap;
  uint64_t cmpl_addr;
  uint64_t ctx_addr;
  uint32_t prime;
  uint16_t gather_cnt;
  uint8_t rsvd[10];
};

struct amp_gather_entry {
  uint64_t addr;
  uint32_t len;
  uint32_t rsvd;
};

struct amp_cmpl {
  uint8_t status;
  uint8_t err;
  uint8_t qid;
  uint8_t done; /* bit 7 */
  uint32_t job_id;
  uint32_t bytes_consumed;
  uint32_t bytes_produced;
  uint32_t checksum;
  uint16_t desc_index;
  uint16_t rsvd0;
  uint64_t err_bit_offset;
  uint64_t start_cycle;
  uint64_t end_cycle;
  uint8_t rsvd1[16];
};

/* Status codes */
#define AMP_ST_OK              0x00u
#define AMP_ST_INVALID_DESC    0x01u
#define AMP_ST_UNSUPPORTED     0x02u
#define AMP_ST_AXI_RD_ERR      0x03u
#define AMP_ST_AXI_WR_ERR      0x04u
#define AMP_ST_OUTPUT_OVERFLOW 0x05u
#define AMP_ST_ABORTED         0x06u
#define AMP_ST_DATA_ERR        0x07u

_Static_assert(sizeof(struct amp_desc) == 64, "descriptor is 64 bytes");
_Static_assert(sizeof(struct amp_cmpl) == 64, "completion record is 64 bytes");
_Static_assert(sizeof(struct amp_gather_entry) == 16, "gather entry is 16 bytes");

#endif /* AMP_REGS_H */
