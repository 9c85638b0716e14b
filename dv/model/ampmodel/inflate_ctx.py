"""Context record of a stateful decompress stream (formats page, "Context record").

``StreamState`` holds every field of the record; ``pack`` gives the record bytes the lane writes
(0x200 header bytes, then the ``h = min(out_total, 32768)`` history bytes, oldest first) and
``unpack`` reads them back with the restore checks (magic, version, fmt, phase).

A stream that began with a preset dictionary D keeps D in its history while the window reaches
it (formats page, "Preset dictionaries"; decompression semantics page, "Preset dictionary"):
``dict_len`` (bytes 0x03C..0x03D) is the length of D taken into the history (0 without D, and
for zlib with FDICT clear), the same in every record of the stream, and the history holds
``h = min(out_total + dict_len, 32768)`` bytes, the last of D followed by the output;
``dict_id`` (bytes 0x040..0x043) is the Adler-32 of D while the zlib DICTID is still to be read
(phase ``STREAM_HDR``, ``hdr_state`` 11) and ``dict_len`` is not 0, else 0. A record of a
stream without D is unchanged.
"""

from dataclasses import dataclass, field
from typing import List, Optional

MAGIC = 0x58544341  # the bytes "A", "C", "T", "X"
VERSION = 1
RECORD_BYTES = 33280
HEADER_BYTES = 0x200
HISTORY = 32768
TOTAL_MASK = (1 << 48) - 1  # the lane keeps 48 bits of in_total and out_total

# phase
STREAM_HDR = 0
BLOCK_HDR = 1
STORED_LEN = 2
STORED_DATA = 3
DYN_COUNTS = 4
DYN_CLCODE = 5
DYN_LENS = 6
HUFF = 7
TRAILER = 8
END = 9
PHASE_NAMES = ("STREAM_HDR", "BLOCK_HDR", "STORED_LEN", "STORED_DATA", "DYN_COUNTS",
               "DYN_CLCODE", "DYN_LENS", "HUFF", "TRAILER", "END")

# hdr_state
HS_FIRST = 0  # zlib header's two bytes, or gzip ID1
HS_ID2 = 1
HS_CM = 2
HS_FLG = 3
HS_MTIME_XFL_OS = 4
HS_XLEN_LO = 5
HS_XLEN_HI = 6
HS_EXTRA = 7
HS_NAME = 8
HS_COMMENT = 9
HS_HCRC = 10
HS_DICTID = 11  # zlib: the four DICTID bytes after FLG with FDICT set
HS_ADLER = 16
HS_CRC = 17
HS_ISIZE = 18

DICT_LEN_OFFSET = 0x03C  # 2 bytes: preset dictionary bytes taken into the history
DICT_ID_OFFSET = 0x040  # 4 bytes: Adler-32 of D while DICTID is still to be read

FLAG_BFINAL = 0x01
FLAG_DYNAMIC = 0x02
FLAG_PEND_LEN = 0x04


class BadRecord(Exception):
    """The record fails the restore checks (UNSUPPORTED / UNSUP_STATEFUL)."""


@dataclass
class StreamState:
    fmt: int
    phase: int = BLOCK_HDR
    bfinal: int = 0
    dynamic: int = 0
    pend: int = 0
    in_total: int = 0
    out_total: int = 0
    crc32: int = 0
    adler32: int = 1
    residue: int = 0
    residue_cnt: int = 0
    hdr_state: int = 0
    stored_rem: int = 0
    pend_len: int = 0
    hlit: int = 0
    hdist: int = 0
    hclen: int = 0
    n_read: int = 0
    prev_len: int = 0
    gz_flg: int = 0
    hdr_cnt: int = 0
    hdr_crc: int = 0
    cl_len: List[int] = field(default_factory=lambda: [0] * 19)
    code_len: List[int] = field(default_factory=lambda: [0] * 316)
    history: bytes = b""
    dict_len: int = 0  # bytes of the preset dictionary before the stream's output
    dict_id: int = 0  # Adler-32 of D while DICTID is still to be read

    def history_len(self) -> int:
        """Bytes of history the record holds."""
        return min(self.out_total + self.dict_len, HISTORY)

    def flags(self) -> int:
        return ((FLAG_BFINAL if self.bfinal else 0) | (FLAG_DYNAMIC if self.dynamic else 0)
                | (FLAG_PEND_LEN if self.pend else 0))

    def pack(self) -> bytes:
        """The record bytes the lane writes: the 0x200-byte header and the history."""
        r = bytearray(HEADER_BYTES)

        def put(off, n, v):
            r[off:off + n] = int(v).to_bytes(n, "little")

        put(0x000, 4, MAGIC)
        put(0x004, 1, VERSION)
        put(0x005, 1, self.fmt)
        put(0x006, 1, self.phase)
        put(0x007, 1, self.flags())
        put(0x008, 8, self.in_total & TOTAL_MASK)
        put(0x010, 8, self.out_total & TOTAL_MASK)
        put(0x018, 4, self.crc32)
        put(0x01C, 4, self.adler32)
        put(0x020, 8, self.residue)
        put(0x028, 1, self.residue_cnt)
        put(0x029, 1, self.hdr_state)
        put(0x02A, 2, self.stored_rem)
        put(0x02C, 2, self.pend_len)
        put(0x02E, 2, self.hlit)
        put(0x030, 1, self.hdist)
        put(0x031, 1, self.hclen)
        put(0x032, 2, self.n_read)
        put(0x034, 1, self.prev_len)
        put(0x035, 1, self.gz_flg)
        put(0x036, 2, self.hdr_cnt)
        put(0x038, 4, self.hdr_crc)
        put(DICT_LEN_OFFSET, 2, self.dict_len)
        put(DICT_ID_OFFSET, 4, self.dict_id)
        r[0x060:0x060 + 19] = bytes(self.cl_len)
        r[0x080:0x080 + 316] = bytes(self.code_len)
        h = self.history_len()
        if len(self.history) != h:
            raise AssertionError(f"history of {len(self.history)} bytes, out_total "
                                 f"{self.out_total}, dict_len {self.dict_len}")
        return bytes(r) + bytes(self.history)

    def copy(self) -> "StreamState":
        s = StreamState(**{k: getattr(self, k) for k in self.__dataclass_fields__})
        s.cl_len = list(self.cl_len)
        s.code_len = list(self.code_len)
        return s


def unpack(rec: bytes, fmt: int) -> StreamState:
    """State from a record (at least its 0x200 header bytes and the history it names).

    Raises ``BadRecord`` when magic, version or fmt do not match or the phase is above 9.
    """
    if len(rec) < HEADER_BYTES:
        raise ValueError("record shorter than its header")

    def get(off, n):
        return int.from_bytes(rec[off:off + n], "little")

    if get(0x000, 4) != MAGIC or get(0x004, 1) != VERSION or get(0x005, 1) != fmt:
        raise BadRecord("magic, version or fmt")
    phase = get(0x006, 1)
    if phase > END:
        raise BadRecord("phase")
    flags = get(0x007, 1)
    s = StreamState(fmt=fmt, phase=phase, bfinal=flags & 1, dynamic=(flags >> 1) & 1,
                    pend=(flags >> 2) & 1)
    s.in_total = get(0x008, 8) & TOTAL_MASK
    s.out_total = get(0x010, 8) & TOTAL_MASK
    s.crc32 = get(0x018, 4)
    s.adler32 = get(0x01C, 4)
    s.residue = get(0x020, 8)
    s.residue_cnt = get(0x028, 1)
    s.hdr_state = get(0x029, 1)
    s.stored_rem = get(0x02A, 2)
    s.pend_len = get(0x02C, 2)
    s.hlit = get(0x02E, 2)
    s.hdist = get(0x030, 1)
    s.hclen = get(0x031, 1)
    s.n_read = get(0x032, 2)
    s.prev_len = get(0x034, 1)
    s.gz_flg = get(0x035, 1)
    s.hdr_cnt = get(0x036, 2)
    s.hdr_crc = get(0x038, 4)
    s.dict_len = get(DICT_LEN_OFFSET, 2)
    s.dict_id = get(DICT_ID_OFFSET, 4)
    s.cl_len = list(rec[0x060:0x060 + 19])
    s.code_len = list(rec[0x080:0x080 + 316])
    h = s.history_len()
    s.history = bytes(rec[HEADER_BYTES:HEADER_BYTES + h])
    if len(s.history) != h:
        raise ValueError("record shorter than its history")
    return s


def record_fields(rec: bytes) -> dict:
    """Named header fields of a record (for messages)."""
    def get(off, n):
        return int.from_bytes(rec[off:off + n], "little")
    return dict(magic=get(0, 4), version=get(4, 1), fmt=get(5, 1), phase=get(6, 1),
                flags=get(7, 1), in_total=get(8, 8), out_total=get(0x10, 8),
                crc32=get(0x18, 4), adler32=get(0x1C, 4), residue=get(0x20, 8),
                residue_cnt=get(0x28, 1), hdr_state=get(0x29, 1), stored_rem=get(0x2A, 2),
                pend_len=get(0x2C, 2), hlit=get(0x2E, 2), hdist=get(0x30, 1),
                hclen=get(0x31, 1), n_read=get(0x32, 2), prev_len=get(0x34, 1),
                gz_flg=get(0x35, 1), hdr_cnt=get(0x36, 2), hdr_crc=get(0x38, 4),
                dict_len=get(0x3C, 2), dict_id=get(0x40, 4))


FIELD_SPANS = (("magic", 0x000, 4), ("version", 0x004, 1), ("fmt", 0x005, 1),
               ("phase", 0x006, 1), ("flags", 0x007, 1), ("in_total", 0x008, 8),
               ("out_total", 0x010, 8), ("crc32", 0x018, 4), ("adler32", 0x01C, 4),
               ("residue", 0x020, 8), ("residue_cnt", 0x028, 1), ("hdr_state", 0x029, 1),
               ("stored_rem", 0x02A, 2), ("pend_len", 0x02C, 2), ("hlit", 0x02E, 2),
               ("hdist", 0x030, 1), ("hclen", 0x031, 1), ("n_read", 0x032, 2),
               ("prev_len", 0x034, 1), ("gz_flg", 0x035, 1), ("hdr_cnt", 0x036, 2),
               ("hdr_crc", 0x038, 4), ("dict_len", DICT_LEN_OFFSET, 2),
               ("reserved_03e", 0x03E, 2), ("dict_id", DICT_ID_OFFSET, 4),
               ("reserved_044", 0x044, 28), ("cl_len", 0x060, 19),
               ("reserved_073", 0x073, 13), ("code_len", 0x080, 316),
               ("reserved_1bc", 0x1BC, 68))


def record_diff(want: bytes, got: bytes) -> Optional[str]:
    """Differences between two records by field name (every differing header field, then the
    first differing history byte), or None when they are equal."""
    out = []
    for name, off, n in FIELD_SPANS:
        a, b = want[off:off + n], got[off:off + n]
        if a != b:
            out.append(f"{name} (byte {off:#x}) expected {a.hex()}, got {b.hex()}")
    if want[HEADER_BYTES:] != got[HEADER_BYTES:len(want)]:
        i = next((k for k in range(HEADER_BYTES, min(len(want), len(got)))
                  if want[k] != got[k]), min(len(want), len(got)))
        out.append(f"history byte {i - HEADER_BYTES} differs (of {len(want) - HEADER_BYTES})")
    return "; ".join(out) if out else None
