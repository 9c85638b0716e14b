"""Register map of the AXI4-Lite port (the specification's register map page; amp_pkg REG_*)."""

# Global registers
ID = 0x0000
VERSION = 0x0004
CONFIG0 = 0x0008
CONFIG1 = 0x000C
CONFIG2 = 0x0010
CONTROL = 0x0014
STATUS = 0x0018
SCRATCH = 0x001C
IRQ_STATUS = 0x0020
IRQ_ENABLE = 0x0024
QERR_LO = 0x0028
QERR_HI = 0x002C
CYCLE_LO = 0x0030
CYCLE_HI = 0x0034
BEST_NICE = 0x0038
BEST_GOOD = 0x003C

# Queue blocks: QBASE + q * QSTRIDE + offset
QBASE = 0x1000
QSTRIDE = 0x40
RING_BASE_LO = 0x00
RING_BASE_HI = 0x04
RING_SIZE = 0x08
QTAIL = 0x0C
QHEAD = 0x10
QCTRL = 0x14
QSTATUS = 0x18
MSI_ADDR_LO = 0x1C
MSI_ADDR_HI = 0x20
MSI_DATA = 0x24
QBLOCK_WORDS = 10  # mapped words 0x00 .. 0x24 of a block

# Values and fields
ID_VALUE = 0x414D5043  # "AMPC"
VERSION_VALUE = 0x00010000
CONTROL_ENABLE = 1 << 0
STATUS_IDLE = 1 << 0
IRQ_QUEUE_ERROR = 1 << 0
IRQ_COUNTER_OVF = 1 << 1
QCTRL_ENABLE = 1 << 0
QCTRL_MSI_ENABLE = 1 << 1
QCTRL_CLASS = 1 << 4
QCTRL_WEIGHT_SHIFT = 8
QCTRL_WEIGHT_MASK = 0xF << 8
QCTRL_DRAIN = 1 << 16
QCTRL_ABORT = 1 << 17
QSTATUS_ERROR = 1 << 0
QSTATUS_CAUSE_SHIFT = 1
QSTATUS_CAUSE_MASK = 0x7 << 1
QSTATUS_BUSY = 1 << 8
QSTATUS_EMPTY = 1 << 9
QSTATUS_DRAINED = 1 << 10

# QSTATUS.CAUSE (qerr_e)
QERR_NONE = 0
QERR_FETCH_SLV = 1
QERR_FETCH_DEC = 2
QERR_RECORD_WR = 3
QERR_MSI_WR = 4

# Writable bits of the RW registers (reserved bits read 0)
RW_MASK = {
    CONTROL: 0x00000001,
    SCRATCH: 0xFFFFFFFF,
    IRQ_ENABLE: 0x00000003,
    BEST_NICE: 0x000001FF,
    BEST_GOOD: 0x000001FF,
}
QRW_MASK = {
    RING_BASE_LO: 0xFFFFFFC0,
    RING_BASE_HI: 0x0000FFFF,
    RING_SIZE: 0x0000000F,
    QTAIL: 0x0000FFFF,
    # ABORT [17] is left out: writing it starts an abort (see QCTRL_RW_NO_ABORT).
    QCTRL: 0x00010F13,
    MSI_ADDR_LO: 0xFFFFFFFC,
    MSI_ADDR_HI: 0x0000FFFF,
    MSI_DATA: 0xFFFFFFFF,
}
# Bits of QCTRL that read back as written; a test of the writable bits writes this value, not
# all ones, so that it does not start an abort.
QCTRL_RW_NO_ABORT = 0x00010F13

GLOBAL_RO = (ID, VERSION, CONFIG0, CONFIG1, CONFIG2, STATUS, QERR_LO, QERR_HI, CYCLE_LO,
             CYCLE_HI)
GLOBAL_UNMAPPED = (0x0040, 0x0FFC)

# BEST_NICE.NICE_LEN and BEST_GOOD.GOOD_LEN, bits [8:0], reset 258 (register map)
BEST_LEN_MASK = 0x1FF
BEST_NICE_RESET = 0x102
BEST_GOOD_RESET = 0x102

# Debug and performance block (register map, "Debug and performance block"): DBG_BASE + offset
DBG_BASE = 0x2000
DBG_WINDOW = 0x1000
PERF_CTRL = DBG_BASE + 0x000
PERF_INFO = DBG_BASE + 0x004
PERF_OVF_LO = DBG_BASE + 0x008
PERF_OVF_HI = DBG_BASE + 0x00C
JTRACE_BASE_LO = DBG_BASE + 0x020
JTRACE_BASE_HI = DBG_BASE + 0x024
JTRACE_SIZE = DBG_BASE + 0x028
JTRACE_HEAD = DBG_BASE + 0x02C
JTRACE_CTRL = DBG_BASE + 0x030
TRACE_CTRL = DBG_BASE + 0x040
TRACE_TRIG = DBG_BASE + 0x044
TRACE_TRIG_ID = DBG_BASE + 0x048
TRACE_POST = DBG_BASE + 0x04C
TRACE_STATUS = DBG_BASE + 0x050
TRACE_RD_IDX = DBG_BASE + 0x054
TRACE_RD_LO = DBG_BASE + 0x058
TRACE_RD_HI = DBG_BASE + 0x05C
DBG_HALT = DBG_BASE + 0x060
DBG_STEP = DBG_BASE + 0x064
DBG_STATUS = DBG_BASE + 0x068
DBG_RD_SEL = DBG_BASE + 0x070
DBG_RD_ADDR = DBG_BASE + 0x074
DBG_RD_CTRL = DBG_BASE + 0x078
DBG_RD_DATA_LO = DBG_BASE + 0x080
DBG_RD_DATA_HI = DBG_BASE + 0x084
PERF_SEL_BASE = DBG_BASE + 0x400  # + 4 * n
PERF_CNT_BASE = DBG_BASE + 0x800  # + 8 * n (LO), + 8 * n + 4 (HI)

PERF_CTRL_FREEZE = 1 << 0
PERF_CTRL_SNAPSHOT = 1 << 1
PERF_CTRL_CLEAR = 1 << 2
JTRACE_CTRL_ENABLE = 1 << 0
TRACE_CTRL_ENABLE = 1 << 0
TRACE_CTRL_ARM = 1 << 1
TRACE_TRIG_NONE = 0
TRACE_TRIG_QUEUE = 1
TRACE_TRIG_JOB_ID = 2
TRACE_TRIG_ERROR = 3
TRACE_TRIG_QUEUE_SHIFT = 8
TRACE_STATUS_TRIGGERED = 1 << 0
TRACE_STATUS_STOPPED = 1 << 1
TRACE_STATUS_WRAPPED = 1 << 2
TRACE_STATUS_WPTR_SHIFT = 16
DBG_STATUS_HALTED = 1 << 0
DBG_STATUS_RD_BUSY = 1 << 1
DBG_STATUS_RD_ERR = 1 << 2
DBG_RD_SEL_LANE_SHIFT = 8

# DBG_HALT.MODE (halt_mode_e)
HALT_RUN = 0
HALT_JOB = 1
HALT_BLOCK = 2

# DBG_RD_SEL.TARGET (dbg_target_e)
DRT_HASH = 0
DRT_HIST = 1
DRT_CODE = 2
DRT_CHIST = 3
DRT_IHIST = 4

# Event kinds (evt_kind_e); PERF_SEL[n] = kind << 3 | instance
EVK_NONE = 0
EVK_CYCLES = 1
EVK_CL_BYTES_IN = 2
EVK_CL_BYTES_OUT = 3
EVK_LIT_TOKENS = 4
EVK_MATCH_TOKENS = 5
EVK_MATCH_LEN_BIN = 6
EVK_HASH_BANK_DROP = 7
EVK_STALL_FEED = 8
EVK_STALL_ENC_OUT = 9
EVK_STALL_HTB = 10
EVK_STALL_WR = 11
EVK_IL_BYTES_IN = 12
EVK_IL_BYTES_OUT = 13
EVK_STALL_IL_IN = 14
EVK_STALL_IL_OUT = 15
EVK_RD_LAT_BIN = 16
EVK_RD_BURSTS = 17
EVK_WR_BURSTS = 18
EVK_JOBS_DONE = 19
EVK_ERRORS = 20
EVK_HTB_TABLES = 21
EVK_LAST = 21  # kinds 22 to 31 never count

# Event trace entry types (trace_evt_e)
TEV_JOB_CACHED = 0
TEV_JOB_DISPATCH = 1
TEV_LANE_START = 2
TEV_LANE_DONE = 3
TEV_JOB_DONE = 4
TEV_RECORD = 5
TEV_NAMES = {0: "JOB_CACHED", 1: "JOB_DISPATCH", 2: "LANE_START", 3: "LANE_DONE",
             4: "JOB_DONE", 5: "RECORD"}

# Writable bits of the debug block's RW registers
DBG_RW_MASK = {
    JTRACE_BASE_LO: 0xFFFFFFC0,
    JTRACE_BASE_HI: 0x0000FFFF,
    JTRACE_SIZE: 0x0000000F,
    JTRACE_CTRL: 0x00000001,
    TRACE_TRIG: 0x00003F03,
    TRACE_TRIG_ID: 0xFFFFFFFF,
    TRACE_POST: 0x0000FFFF,
    TRACE_RD_IDX: 0x0000FFFF,
    DBG_RD_SEL: 0x00000F0F,
    DBG_RD_ADDR: 0x000FFFFF,
}


def perf_sel(n: int) -> int:
    """Byte address of ``PERF_SEL[n]``."""
    return PERF_SEL_BASE + 4 * n


def perf_cnt_lo(n: int) -> int:
    """Byte address of ``PERF_CNT_LO[n]``."""
    return PERF_CNT_BASE + 8 * n


def perf_cnt_hi(n: int) -> int:
    """Byte address of ``PERF_CNT_HI[n]``."""
    return PERF_CNT_BASE + 8 * n + 4


def evt_sel(kind: int, instance: int = 0) -> int:
    """Event select value of ``PERF_SEL``: kind in [7:3], instance in [2:0]."""
    if not 0 <= kind < 32 or not 0 <= instance < 8:
        raise ValueError(f"event kind {kind} / instance {instance} out of range")
    return kind << 3 | instance

# AXI responses
OKAY = 0
EXOKAY = 1
SLVERR = 2
DECERR = 3


def qreg(q: int, off: int) -> int:
    """Byte address of register ``off`` of queue ``q``'s block."""
    return QBASE + q * QSTRIDE + off


def config_words(cfg):
    """CONFIG0..2 as the register map defines them, from an ampmodel Config."""
    def log2(v):
        return v.bit_length() - 1
    c0 = cfg.num_clanes | cfg.clane_bytes << 8 | cfg.num_ilanes << 16 | cfg.num_queues << 24
    c1 = cfg.axi_data_w | cfg.rd_outstanding << 16 | cfg.wr_outstanding << 24
    c2 = (log2(cfg.hash_buckets) | cfg.hash_banks << 8 | log2(cfg.cwin_bytes) << 16
          | log2(cfg.tokbuf_depth) << 24)
    return c0, c1, c2
