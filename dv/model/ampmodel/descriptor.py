"""Job descriptor (amp_pkg::desc_t, 64 bytes, little-endian) and its validity rules.

Validity (``Descriptor.validate``) returns ``(Status.OK, Err.NONE)`` or
``(Status.INVALID_DESC, <code>)``. The checks run in this order and the first failing check
gives the code:

1. opcode: NOP, COMPRESS or DECOMPRESS, else BAD_OPCODE. A NOP is checked for its opcode only
   and is otherwise always valid.
2. reserved: ``rsvd_hi`` (word 0 bits 31:21) and ``rsvd_lo`` (word 0 bits 15:14) zero, and,
   without ``flag_dict``, ``dict_len`` and ``dict_addr`` (bytes 54..63) zero, else
   RSVD_NONZERO.
3. address: bits 63:48 zero in ``src_addr``, ``dst_addr``, ``cmpl_addr``, in ``ctx_addr``
   for DECOMPRESS and in ``dict_addr`` with ``flag_dict``
   (COMPRESS and DECOMPRESS alike, as the descriptor validation list of the formats page gives
   it without an opcode condition), else BAD_ADDRESS.
4. format: the format code ``{fmt_hi, fmt}`` (bit 13 and bits 5:4) is at most 4, and 4
   (Zstandard) only with DECOMPRESS, else BAD_FORMAT; a code that the build does not encode
   (COMPRESS) or decode (DECOMPRESS) is BAD_FORMAT too. ``validate(formats=...)`` names the
   build's pairs ``(opcode, format code)``. The default ``FORMATS_BUILT`` is this release's
   build as the formats page states it: the Deflate formats both ways and LZ4 DECOMPRESS (no
   LZ4 encoder, no Zstandard decoder). ``FORMATS_DEFLATE`` is the Deflate formats only,
   ``FORMATS_LZ4`` adds LZ4 both ways, ``FORMATS_NEXT`` adds Zstandard DECOMPRESS to it (the
   next release's formats, for the model's own tests of checks 12 and 13).
5. level (COMPRESS only): ``level <= 2`` (fast, default, best), else BAD_LEVEL.
6. huff (COMPRESS only): ``huff <= 2``, else BAD_HUFF.
7. lanes (COMPRESS only): 0, 1, 2 or 4, else BAD_LANES.
8. prime (COMPRESS only): ``prime <= 32768``, else BAD_PRIME.
9. gather: ``flag_gather`` set with ``gather_cnt == 0`` and ``src_len != 0``, else BAD_GATHER.
10. ``flag_dict`` with ``fmt`` gzip: DICT_GZIP.
11. ``flag_dict`` with ``dict_len`` 0 or above 32768, or with DECOMPRESS and ``flag_first``
    clear: BAD_DICT.
12. LZ4 (format code 3): ``flag_dict``, or ``flag_first`` or ``flag_last`` clear, or, for
    COMPRESS, ``lanes`` other than 0 or 1, ``prime`` not 0 or ``huff`` not 0: LZ4_OPTION.
13. Zstandard (format code 4): ``flag_dict``, or ``flag_first`` or ``flag_last`` clear:
    ZSTD_OPTION. Reached only with a ``formats`` set that holds Zstandard DECOMPRESS (check 4
    rejects every Zstandard job of this release's build first).

``validate`` keeps descriptor bit 13 (bit 0 of ``rsvd_lo``) reserved, as the RTL of this
release does. The formats page makes it ``fmt_hi``, the format code's high bit, with check 13
for Zstandard (format code 4). ``validate_zstd`` gives the checks of a build that decodes
Zstandard: with ``fmt_hi`` set, check 2 ignores that bit, check 4 accepts code 4 with
DECOMPRESS only (codes 5 to 7 and COMPRESS are BAD_FORMAT), checks 9 and 11 apply as to any
decompress job, and 13: ``flag_dict``, or ``flag_first`` or ``flag_last`` clear, is
ZSTD_OPTION. A build without the decoder ends a format-4 job with BAD_FORMAT (check 4).

Fields irrelevant to the opcode are ignored: level, huff, lanes and prime for DECOMPRESS; the
first/last flags for COMPRESS (but for the LZ4 check 12); gather_cnt when flag_gather is clear. The
configuration does not narrow these limits: a lanes or prime value above what the configuration
has is accepted (the segment scheduler clamps it).

``rsvd`` is the 80-bit value of bytes 54..63 (``dict_len`` in its low 16 bits, ``dict_addr``
above), the reserved bytes of the earlier release; the constructors and ``copy`` accept it as
a keyword and set the two fields from it.
"""

from dataclasses import asdict, dataclass, fields
from typing import Tuple

from .bitfields import pack_fields, unpack_fields
from .codes import (
    ADDR_BITS,
    DESC_BYTES,
    DICT_MAX,
    FMT_ZSTD,
    LANES_LEGAL,
    PRIME_MAX,
    FMT_CODE_LZ4,
    FMT_CODE_ZSTD,
    Err,
    Fmt,
    Huff,
    Level,
    Opcode,
    Status,
    ZstdErr,
)

# (name, lsb, width) of every field of desc_t, reserved ones included.
DESC_LAYOUT = (
    ("opcode", 0, 4),
    ("fmt", 4, 2),
    ("level", 6, 2),
    ("huff", 8, 2),
    ("lanes", 10, 3),
    ("fmt_hi", 13, 1),
    ("rsvd_lo", 14, 2),
    ("flag_first", 16, 1),
    ("flag_last", 17, 1),
    ("flag_irq", 18, 1),
    ("flag_gather", 19, 1),
    ("flag_dict", 20, 1),
    ("rsvd_hi", 21, 11),
    ("job_id", 32, 32),
    ("src_addr", 64, 64),
    ("dst_addr", 128, 64),
    ("src_len", 192, 32),
    ("dst_cap", 224, 32),
    ("cmpl_addr", 256, 64),
    ("ctx_addr", 320, 64),
    ("prime", 384, 32),
    ("gather_cnt", 416, 16),
    ("dict_len", 432, 16),
    ("dict_addr", 448, 64),
)

# (opcode, format code) pairs a build encodes or decodes (validation check 4).
FORMATS_DEFLATE = frozenset((op, f) for op in (Opcode.COMPRESS, Opcode.DECOMPRESS)
                            for f in (Fmt.RAW, Fmt.ZLIB, Fmt.GZIP))
FORMATS_LZ4 = FORMATS_DEFLATE | {(Opcode.COMPRESS, FMT_CODE_LZ4),
                                 (Opcode.DECOMPRESS, FMT_CODE_LZ4)}
FORMATS_NEXT = FORMATS_LZ4 | {(Opcode.DECOMPRESS, FMT_CODE_ZSTD)}
# This release's build (formats page, validation check 4): LZ4 decompress, no LZ4 compress, no
# Zstandard.
FORMATS_BUILT = FORMATS_DEFLATE | {(Opcode.DECOMPRESS, FMT_CODE_LZ4)}

DICT_LEN_BITS = 16  # dict_len: the low 16 bits of the former reserved bytes 54..63
FMT_HI_BIT = 1  # bit 0 of rsvd_lo is descriptor bit 13, fmt_hi (formats page)


def format_code(desc) -> int:
    """The format code ``{fmt_hi, fmt}`` (formats page, descriptor word 0)."""
    return desc.fmt | (desc.rsvd_lo & FMT_HI_BIT) << 2


def _legacy(values: dict) -> dict:
    """``rsvd`` (bytes 54..63 as one value) into ``dict_len`` and ``dict_addr``."""
    if "rsvd" in values:
        v = int(values.pop("rsvd"))
        if v < 0 or v >> 80:
            raise ValueError(f"rsvd={v:#x} does not fit in 80 bits")
        values["dict_len"] = v & ((1 << DICT_LEN_BITS) - 1)
        values["dict_addr"] = v >> DICT_LEN_BITS
    return values


@dataclass
class Descriptor:
    """One 64-byte job descriptor; every field of amp_pkg::desc_t."""

    opcode: int = Opcode.NOP
    fmt: int = Fmt.RAW
    level: int = Level.FAST
    huff: int = Huff.FIXED
    lanes: int = 0
    fmt_hi: int = 0
    rsvd_lo: int = 0
    flag_first: int = 0
    flag_last: int = 0
    flag_irq: int = 0
    flag_gather: int = 0
    flag_dict: int = 0
    rsvd_hi: int = 0
    job_id: int = 0
    src_addr: int = 0
    dst_addr: int = 0
    src_len: int = 0
    dst_cap: int = 0
    cmpl_addr: int = 0
    ctx_addr: int = 0
    prime: int = 0
    gather_cnt: int = 0
    dict_len: int = 0
    dict_addr: int = 0

    @property
    def format_code(self) -> int:
        """``{fmt_hi, fmt}``: 0 raw, 1 zlib, 2 gzip, 3 LZ4 block, 4 Zstandard frames."""
        return self.fmt_hi << 2 | self.fmt

    @property
    def rsvd(self) -> int:
        """Bytes 54..63 as one value (``dict_len | dict_addr << 16``)."""
        return self.dict_len | self.dict_addr << DICT_LEN_BITS

    def pack(self) -> bytes:
        """The 64 bytes as the driver writes them to the ring."""
        return pack_fields(DESC_LAYOUT, asdict(self), DESC_BYTES)

    @classmethod
    def unpack(cls, data: bytes) -> "Descriptor":
        return cls(**unpack_fields(DESC_LAYOUT, data, DESC_BYTES))

    def validate(self, cfg=None, formats=FORMATS_BUILT) -> Tuple[Status, Err]:
        """Validity check; see the module docstring for the rules and their order.

        ``cfg`` is accepted for interface stability; no rule depends on it in this release.
        ``formats``: the (opcode, format code) pairs of the build (check 4).
        """
        del cfg
        invalid = Status.INVALID_DESC
        if self.opcode not in (Opcode.NOP, Opcode.COMPRESS, Opcode.DECOMPRESS):
            return invalid, Err.BAD_OPCODE
        if self.opcode == Opcode.NOP:
            return Status.OK, Err.NONE
        if self.rsvd_hi or self.rsvd_lo:
            return invalid, Err.RSVD_NONZERO
        if not self.flag_dict and (self.dict_len or self.dict_addr):
            return invalid, Err.RSVD_NONZERO  # the dictionary fields are reserved without it
        addrs = [self.src_addr, self.dst_addr, self.cmpl_addr]
        if self.opcode == Opcode.DECOMPRESS:
            addrs.append(self.ctx_addr)  # the context record is a decompress field only
        if self.flag_dict:
            addrs.append(self.dict_addr)
        if any(a >> ADDR_BITS for a in addrs):
            return invalid, Err.BAD_ADDRESS
        code = self.format_code
        if (code > FMT_CODE_ZSTD or (code == FMT_CODE_ZSTD and self.opcode != Opcode.DECOMPRESS)
                or (self.opcode, code) not in formats):
            return invalid, Err.BAD_FORMAT
        if self.opcode == Opcode.COMPRESS:
            if self.level > Level.BEST:
                return invalid, Err.BAD_LEVEL
            if self.huff > Huff.AUTO:
                return invalid, Err.BAD_HUFF
            if self.lanes not in LANES_LEGAL:
                return invalid, Err.BAD_LANES
            if self.prime > PRIME_MAX:
                return invalid, Err.BAD_PRIME
        if self.flag_gather and self.gather_cnt == 0 and self.src_len != 0:
            return invalid, Err.BAD_GATHER
        if self.flag_dict and self.fmt == Fmt.GZIP:
            return invalid, Err.DICT_GZIP
        if self.flag_dict and (not 1 <= self.dict_len <= DICT_MAX or
                               (self.opcode == Opcode.DECOMPRESS and not self.flag_first)):
            return invalid, Err.BAD_DICT
        if code == FMT_CODE_LZ4 and (
                self.flag_dict or not self.flag_first or not self.flag_last or
                (self.opcode == Opcode.COMPRESS and
                 (self.lanes not in (0, 1) or self.prime != 0 or self.huff != Huff.FIXED))):
            return invalid, Err.LZ4_OPTION
        if code == FMT_CODE_ZSTD and (self.flag_dict or not self.flag_first or
                                      not self.flag_last):
            return invalid, Err.ZSTD_OPTION
        return Status.OK, Err.NONE

    def copy(self, **changes) -> "Descriptor":
        values = {f.name: getattr(self, f.name) for f in fields(self)}
        values.update(_legacy(dict(changes)))
        return Descriptor(**values)

    @classmethod
    def compress(cls, src_addr, src_len, dst_addr, dst_cap, cmpl_addr, fmt=Fmt.RAW,
                 level=Level.FAST, huff=Huff.FIXED, job_id=0, **kw) -> "Descriptor":
        return cls(opcode=Opcode.COMPRESS, fmt=fmt, level=level, huff=huff, job_id=job_id,
                   src_addr=src_addr, src_len=src_len, dst_addr=dst_addr, dst_cap=dst_cap,
                   cmpl_addr=cmpl_addr, **_legacy(kw))

    @classmethod
    def decompress(cls, src_addr, src_len, dst_addr, dst_cap, cmpl_addr, fmt=Fmt.RAW,
                   job_id=0, first=1, last=1, **kw) -> "Descriptor":
        return cls(opcode=Opcode.DECOMPRESS, fmt=fmt, job_id=job_id, src_addr=src_addr,
                   src_len=src_len, dst_addr=dst_addr, dst_cap=dst_cap, cmpl_addr=cmpl_addr,
                   flag_first=first, flag_last=last, **_legacy(kw))

    @classmethod
    def nop(cls, cmpl_addr, job_id=0, **kw) -> "Descriptor":
        return cls(opcode=Opcode.NOP, cmpl_addr=cmpl_addr, job_id=job_id, **_legacy(kw))
