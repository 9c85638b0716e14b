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
QSTATUS_ERROR = 1 << 0
QSTATUS_CAUSE_SHIFT = 1
QSTATUS_CAUSE_MASK = 0x7 << 1
QSTATUS_BUSY = 1 << 8
QSTATUS_EMPTY = 1 << 9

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
}
QRW_MASK = {
    RING_BASE_LO: 0xFFFFFFC0,
    RING_BASE_HI: 0x0000FFFF,
    RING_SIZE: 0x0000000F,
    QTAIL: 0x0000FFFF,
    QCTRL: 0x00000003,
    MSI_ADDR_LO: 0xFFFFFFFC,
    MSI_ADDR_HI: 0x0000FFFF,
    MSI_DATA: 0xFFFFFFFF,
}
GLOBAL_RO = (ID, VERSION, CONFIG0, CONFIG1, CONFIG2, STATUS, QERR_LO, QERR_HI, CYCLE_LO,
             CYCLE_HI)
GLOBAL_UNMAPPED = (0x0038, 0x003C)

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
