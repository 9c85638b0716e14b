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
#define AMP_REG_BEST_NICE   0x0038u /* [8:0] NICE_LEN, reset 258 */
#define AMP_REG_BEST_GOOD   0x003Cu /* [8:0] GOOD_LEN, reset 258 */
#define AMP_BEST_LEN_MASK   0x1FFu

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
#define AMP_QCTRL_CLASS      (1u << 4)  /* high-priority class */
#define AMP_QCTRL_WEIGHT(w)  (((uint32_t)(w) & 0xFu) << 8)  /* WEIGHT + 1 grants per round */
#define AMP_QCTRL_DRAIN      (1u << 16)
#define AMP_QCTRL_ABORT      (1u << 17)  /* write 1: abort; reads 1 until the abort is done */
#define AMP_QSTATUS_ERROR    (1u << 0)
#define AMP_QSTATUS_CAUSE(v) (((v) >> 1) & 0x7u)
#define AMP_QSTATUS_BUSY     (1u << 8)
#define AMP_QSTATUS_EMPTY    (1u << 9)
#define AMP_QSTATUS_DRAINED  (1u << 10)

/* Debug and performance block (base 0x2000) */
#define AMP_DBG_BASE             0x2000u
#define AMP_DREG(off)            (AMP_DBG_BASE + (off))
#define AMP_DREG_PERF_CTRL       AMP_DREG(0x000u)
#define AMP_DREG_PERF_INFO       AMP_DREG(0x004u)
#define AMP_DREG_PERF_OVF_LO     AMP_DREG(0x008u)
#define AMP_DREG_PERF_OVF_HI     AMP_DREG(0x00Cu)
#define AMP_DREG_JTRACE_BASE_LO  AMP_DREG(0x020u)
#define AMP_DREG_JTRACE_BASE_HI  AMP_DREG(0x024u)
#define AMP_DREG_JTRACE_SIZE     AMP_DREG(0x028u)
#define AMP_DREG_JTRACE_HEAD     AMP_DREG(0x02Cu)
#define AMP_DREG_JTRACE_CTRL     AMP_DREG(0x030u)
#define AMP_DREG_JTRACE_DROPS    AMP_DREG(0x034u)
#define AMP_DREG_TRACE_CTRL      AMP_DREG(0x040u)
#define AMP_DREG_TRACE_TRIG      AMP_DREG(0x044u)
#define AMP_DREG_TRACE_TRIG_ID   AMP_DREG(0x048u)
#define AMP_DREG_TRACE_POST      AMP_DREG(0x04Cu)
#define AMP_DREG_TRACE_STATUS    AMP_DREG(0x050u)
#define AMP_DREG_TRACE_RD_IDX    AMP_DREG(0x054u)
#define AMP_DREG_TRACE_RD_LO     AMP_DREG(0x058u)
#define AMP_DREG_TRACE_RD_HI     AMP_DREG(0x05Cu)
#define AMP_DREG_DBG_HALT        AMP_DREG(0x060u)
#define AMP_DREG_DBG_STEP        AMP_DREG(0x064u)
#define AMP_DREG_DBG_STATUS      AMP_DREG(0x068u)
#define AMP_DREG_DBG_RD_SEL      AMP_DREG(0x070u)
#define AMP_DREG_DBG_RD_ADDR     AMP_DREG(0x074u)
#define AMP_DREG_DBG_RD_CTRL     AMP_DREG(0x078u)
#define AMP_DREG_DBG_RD_DATA_LO  AMP_DREG(0x080u)
#define AMP_DREG_DBG_RD_DATA_HI  AMP_DREG(0x084u)
#define AMP_DREG_PERF_SEL(n)     AMP_DREG(0x400u + 4u * (uint32_t)(n))
#define AMP_DREG_PERF_CNT_LO(n)  AMP_DREG(0x800u + 8u * (uint32_t)(n))
#define AMP_DREG_PERF_CNT_HI(n)  AMP_DREG(0x804u + 8u * (uint32_t)(n))

#define AMP_PERF_FREEZE          (1u << 0)
#define AMP_PERF_SNAPSHOT        (1u << 1)
#define AMP_PERF_CLEAR           (1u << 2)
#define AMP_PERF_INFO_COUNTERS(v)    ((v) & 0xFFu)
#define AMP_PERF_INFO_TRACE_DEPTH(v) (((v) >> 8) & 0xFFFFu)
#define AMP_JTRACE_ENABLE        (1u << 0)
#define AMP_TRACE_ENABLE         (1u << 0)
#define AMP_TRACE_ARM            (1u << 1)
#define AMP_TRACE_TRIG(kind, qid) (((uint32_t)(kind) & 0x3u) | (((uint32_t)(qid) & 0x3Fu) << 8))
#define AMP_TRIG_NONE            0u
#define AMP_TRIG_QUEUE           1u
#define AMP_TRIG_JOB_ID          2u
#define AMP_TRIG_ERROR           3u
#define AMP_TRACE_TRIGGERED      (1u << 0)
#define AMP_TRACE_STOPPED        (1u << 1)
#define AMP_TRACE_WRAPPED        (1u << 2)
#define AMP_TRACE_WPTR(v)        ((v) >> 16)
#define AMP_HALT_RUN             0u
#define AMP_HALT_JOB             1u
#define AMP_HALT_BLOCK           2u
#define AMP_DBG_HALTED           (1u << 0)
#define AMP_DBG_RD_BUSY          (1u << 1)
#define AMP_DBG_RD_ERR           (1u << 2)
#define AMP_DBG_RD_SEL(target, lane) \
  (((uint32_t)(target) & 0xFu) | (((uint32_t)(lane) & 0xFu) << 8))
#define AMP_DRT_HASH             0u
#define AMP_DRT_HIST             1u
#define AMP_DRT_CODE             2u
#define AMP_DRT_CHIST            3u
#define AMP_DRT_IHIST            4u

/* Performance event select: kind << 3 | instance */
#define AMP_EVT(kind, inst)      ((((uint32_t)(kind) & 0x1Fu) << 3) | ((uint32_t)(inst) & 0x7u))
#define AMP_EVK_NONE             0u
#define AMP_EVK_CYCLES           1u
#define AMP_EVK_CL_BYTES_IN      2u
#define AMP_EVK_CL_BYTES_OUT     3u
#define AMP_EVK_LIT_TOKENS       4u
#define AMP_EVK_MATCH_TOKENS     5u
#define AMP_EVK_MATCH_LEN_BIN    6u
#define AMP_EVK_HASH_BANK_DROP   7u
#define AMP_EVK_STALL_FEED       8u
#define AMP_EVK_STALL_ENC_OUT    9u
#define AMP_EVK_STALL_HTB        10u
#define AMP_EVK_STALL_WR         11u
#define AMP_EVK_IL_BYTES_IN      12u
#define AMP_EVK_IL_BYTES_OUT     13u
#define AMP_EVK_STALL_IL_IN      14u
#define AMP_EVK_STALL_IL_OUT     15u
#define AMP_EVK_RD_LAT_BIN       16u
#define AMP_EVK_RD_BURSTS        17u
#define AMP_EVK_WR_BURSTS        18u
#define AMP_EVK_JOBS_DONE        19u
#define AMP_EVK_ERRORS           20u
#define AMP_EVK_HTB_TABLES       21u
#define AMP_EVK_CHAIN_DEPTH      22u

/* Event trace entry (64 bits) */
#define AMP_TEV_CYCLE(e)         ((uint32_t)((e) >> 32))
#define AMP_TEV_TYPE(e)          ((uint32_t)((e) >> 28) & 0xFu)
#define AMP_TEV_LOST(e)          ((uint32_t)((e) >> 27) & 0x1u)
#define AMP_TEV_UNIT(e)          ((uint32_t)((e) >> 24) & 0x7u)
#define AMP_TEV_QID(e)           ((uint32_t)((e) >> 18) & 0x3Fu)
#define AMP_TEV_TAG(e)           ((uint32_t)((e) >> 14) & 0xFu)
#define AMP_TEV_INFO(e)          ((uint32_t)(e) & 0x3FFFu)
#define AMP_TEV_JOB_CACHED       0u
#define AMP_TEV_JOB_DISPATCH     1u
#define AMP_TEV_LANE_START       2u
#define AMP_TEV_LANE_DONE        3u
#define AMP_TEV_JOB_DONE         4u
#define AMP_TEV_RECORD           5u

/* Descriptor control word */
#define AMP_OP_NOP          0u
#define AMP_OP_COMPRESS     1u
#define AMP_OP_DECOMPRESS   2u
#define AMP_FMT_RAW         0u
#define AMP_FMT_ZLIB        1u
#define AMP_FMT_GZIP        2u
#define AMP_FMT_LZ4         3u /* LZ4 block, no frame: a whole block per job, first and last */
#define AMP_FMT_ZSTD        4u /* Zstandard frames, decompress only (not yet decoded: BAD_FORMAT) */
#define AMP_LEVEL_FAST      0u
#define AMP_LEVEL_DEFAULT   1u
#define AMP_LEVEL_BEST      2u
#define AMP_HUFF_FIXED      0u
#define AMP_HUFF_DYNAMIC    1u
#define AMP_HUFF_AUTO       2u
/* fmt is the format code (AMP_FMT_*): its low two bits go to bits 5:4, its bit 2 to fmt_hi
 * (bit 13). */
#define AMP_CTRL(op, fmt, level, huff, lanes)                                        \
  ((uint32_t)(op) | (((uint32_t)(fmt) & 0x3u) << 4) | ((uint32_t)(level) << 6) |     \
   ((uint32_t)(huff) << 8) | ((uint32_t)(lanes) << 10) |                             \
   ((((uint32_t)(fmt) >> 2) & 0x1u) << 13))
#define AMP_CTRL_FMT(ctrl)  ((((ctrl) >> 4) & 0x3u) | ((((ctrl) >> 13) & 0x1u) << 2))
#define AMP_FLAG_FIRST      (1u << 16)
#define AMP_FLAG_LAST       (1u << 17)
#define AMP_FLAG_IRQ        (1u << 18)
#define AMP_FLAG_GATHER     (1u << 19)
#define AMP_FLAG_DICT       (1u << 20) /* preset dictionary at dict_addr, dict_len bytes */
#define AMP_DICT_MAX        32768u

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
  uint16_t dict_len;  /* AMP_FLAG_DICT: 1 .. AMP_DICT_MAX; else zero */
  uint64_t dict_addr; /* AMP_FLAG_DICT: device address of the dictionary; else zero */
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

/* Job trace record (64 bytes), written to the job trace ring */
struct amp_jtrace_rec {
  uint8_t status;
  uint8_t err;
  uint8_t qid;
  uint8_t tag;
  uint32_t job_id;
  uint32_t bytes_consumed;
  uint32_t bytes_produced;
  uint64_t start_cycle;
  uint64_t end_cycle;
  uint8_t opcode;
  uint8_t clane_mask;
  uint8_t ilane; /* 0xFF: none */
  uint8_t rsvd0;
  uint16_t desc_index;
  uint8_t rsvd1[26];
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

/* Error codes of LZ4 jobs (the others: formats page, "Error codes") */
#define AMP_ERR_LZ4_OPTION      0x0Cu /* validation: dictionary, stateful, or compress options */
#define AMP_ERR_LZ4_OFFSET_ZERO 0x50u
#define AMP_ERR_LZ4_OFFSET_FAR  0x51u
#define AMP_ERR_LZ4_TRUNCATED   0x52u
#define AMP_ERR_LZ4_END_RULE    0x53u
#define AMP_ERR_LZ4_LENGTH      0x54u

_Static_assert(sizeof(struct amp_desc) == 64, "descriptor is 64 bytes");
_Static_assert(sizeof(struct amp_cmpl) == 64, "completion record is 64 bytes");
_Static_assert(sizeof(struct amp_gather_entry) == 16, "gather entry is 16 bytes");
_Static_assert(sizeof(struct amp_jtrace_rec) == 64, "job trace record is 64 bytes");

#endif /* AMP_REGS_H */
