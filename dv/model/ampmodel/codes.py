"""Status, error and field codes of Amphora-CDE, as defined in the shared package (amp_pkg)."""

from enum import IntEnum


class Status(IntEnum):
    """Completion status (amp_pkg::status_e)."""

    OK = 0x00
    INVALID_DESC = 0x01
    UNSUPPORTED = 0x02
    AXI_RD_ERR = 0x03
    AXI_WR_ERR = 0x04
    OUTPUT_OVERFLOW = 0x05
    ABORTED = 0x06
    DATA_ERR = 0x07


class Err(IntEnum):
    """Completion error code (amp_pkg::err_e)."""

    NONE = 0x00
    # Status.INVALID_DESC
    BAD_OPCODE = 0x01
    BAD_FORMAT = 0x02
    BAD_LEVEL = 0x03
    BAD_HUFF = 0x04
    BAD_LANES = 0x05
    BAD_PRIME = 0x06
    RSVD_NONZERO = 0x07
    BAD_ADDRESS = 0x08
    BAD_GATHER = 0x09
    BAD_DICT = 0x0A
    DICT_GZIP = 0x0B
    LZ4_OPTION = 0x0C  # validation check 12
    ZSTD_OPTION = 0x0D  # validation check 13
    # Status.UNSUPPORTED
    UNSUP_HUFF = 0x10
    UNSUP_DYN_BLOCK = 0x11
    UNSUP_FDICT = 0x12
    UNSUP_STATEFUL = 0x13
    UNSUP_MULTILANE = 0x14
    # Status.AXI_RD_ERR, Status.AXI_WR_ERR
    AXI_SLVERR = 0x20
    AXI_DECERR = 0x21
    # Status.OUTPUT_OVERFLOW
    OUTPUT_FULL = 0x28
    # Status.DATA_ERR (inflate)
    BAD_BLOCK_TYPE = 0x30
    BAD_STORED_LEN = 0x31
    BAD_LITLEN_SYM = 0x32
    BAD_DIST_SYM = 0x33
    DIST_TOO_FAR = 0x34
    BAD_ZLIB_HDR = 0x35
    BAD_GZIP_HDR = 0x36
    CHECKSUM_MISMATCH = 0x37
    ISIZE_MISMATCH = 0x38
    TRUNCATED = 0x39
    OVERSUBSCRIBED = 0x3A
    INCOMPLETE_CODE = 0x3B
    BAD_CODE_LENGTHS = 0x3C
    GZIP_HCRC = 0x3D
    DICT_MISSING = 0x3E
    DICT_MISMATCH = 0x3F
    # Status.ABORTED
    ABORTED = 0x40
    # Status.DATA_ERR (LZ4 decompress; formats page, "Error codes")
    LZ4_OFFSET_ZERO = 0x50
    LZ4_OFFSET_FAR = 0x51
    LZ4_TRUNCATED = 0x52
    LZ4_END_RULE = 0x53
    LZ4_LENGTH = 0x54
    # Status.DATA_ERR (Zstandard decompress; formats page, "Error codes"; no decoder is built)
    ZSTD_MAGIC = 0x60
    ZSTD_RESERVED = 0x61
    ZSTD_DICT_ID = 0x62
    ZSTD_WINDOW = 0x63
    ZSTD_BLOCK_SIZE = 0x64
    ZSTD_FSE = 0x65
    ZSTD_HUFFMAN = 0x66
    ZSTD_BITSTREAM = 0x67
    ZSTD_OFFSET = 0x68
    ZSTD_LIT_COUNT = 0x69
    ZSTD_CONTENT_SIZE = 0x6A
    ZSTD_CHECKSUM = 0x6B


class ZstdErr(IntEnum):
    """The error codes of Zstandard jobs, a view of ``Err`` (each code is defined once, in ``Err``,
    which mirrors amp_pkg::err_e); as IntEnum values they compare equal to the Err members of
    the same code."""

    ZSTD_OPTION = Err.ZSTD_OPTION.value
    ZSTD_MAGIC = Err.ZSTD_MAGIC.value
    ZSTD_RESERVED = Err.ZSTD_RESERVED.value
    ZSTD_DICT_ID = Err.ZSTD_DICT_ID.value
    ZSTD_WINDOW = Err.ZSTD_WINDOW.value
    ZSTD_BLOCK_SIZE = Err.ZSTD_BLOCK_SIZE.value
    ZSTD_FSE = Err.ZSTD_FSE.value
    ZSTD_HUFFMAN = Err.ZSTD_HUFFMAN.value
    ZSTD_BITSTREAM = Err.ZSTD_BITSTREAM.value
    ZSTD_OFFSET = Err.ZSTD_OFFSET.value
    ZSTD_LIT_COUNT = Err.ZSTD_LIT_COUNT.value
    ZSTD_CONTENT_SIZE = Err.ZSTD_CONTENT_SIZE.value
    ZSTD_CHECKSUM = Err.ZSTD_CHECKSUM.value


class Opcode(IntEnum):
    """Descriptor opcode (amp_pkg::opcode_e)."""

    NOP = 0
    COMPRESS = 1
    DECOMPRESS = 2


class Fmt(IntEnum):
    """Stream format (amp_pkg::fmt_e)."""

    RAW = 0
    ZLIB = 1
    GZIP = 2


class Level(IntEnum):
    """Compression level (amp_pkg::level_e)."""

    FAST = 0
    DEFAULT = 1
    BEST = 2


class Huff(IntEnum):
    """Huffman mode (amp_pkg::huff_e)."""

    FIXED = 0
    DYNAMIC = 1
    AUTO = 2


# Format code {fmt_hi, fmt} of Zstandard frames (formats page; fmt_e has 2 bits, without it).
FMT_ZSTD = 4

# Legal values of the descriptor lanes field (amp_pkg::LANES_*).
LANES_AUTO = 0
LANES_1 = 1
LANES_2 = 2
LANES_4 = 4
LANES_LEGAL = (LANES_AUTO, LANES_1, LANES_2, LANES_4)

# Fixed limits of amp_pkg.
ADDR_BITS = 48
PRIME_MAX = 32768
DICT_MAX = 32768  # largest preset dictionary (formats page, "Preset dictionaries")
MAX_DISTANCE = 32768
MIN_MATCH = 3
MAX_MATCH = 258
STORED_MAX = 65535
IHIST_BYTES = 32768
DESC_BYTES = 64
CMPL_BYTES = 64
GATHER_ENTRY_BYTES = 16

# Format codes {fmt_hi, fmt} of the formats page beside the Deflate formats of Fmt.
FMT_CODE_LZ4 = 3  # LZ4 block, both directions
FMT_CODE_ZSTD = 4  # Zstandard frames, decompress only


class Lz4Err(IntEnum):
    """The error codes of LZ4 jobs, a view of ``Err`` (each code is defined once, in ``Err``,
    which mirrors amp_pkg::err_e); as IntEnum values they compare equal to the Err members of
    the same code."""

    LZ4_OPTION = Err.LZ4_OPTION.value  # Status.INVALID_DESC, validation check 12
    LZ4_OFFSET_ZERO = Err.LZ4_OFFSET_ZERO.value  # Status.DATA_ERR from here on
    LZ4_OFFSET_FAR = Err.LZ4_OFFSET_FAR.value  # also Status.UNSUPPORTED: past the history
    LZ4_TRUNCATED = Err.LZ4_TRUNCATED.value
    LZ4_END_RULE = Err.LZ4_END_RULE.value
    LZ4_LENGTH = Err.LZ4_LENGTH.value
