"""Deflate, zlib and gzip streams for the decompress top-level tests (dv/tests/top/tb_inflate_*).

``DeflateWriter`` builds raw Deflate streams item by item (RFC 1951: stored blocks, section
3.2.4; fixed-Huffman blocks, section 3.2.6) and keeps the plain bytes they stand for, computed
here by the copy rule of section 3.2.3 (a copy may overlap its own output). ``frame`` wraps a
raw stream in a zlib (RFC 1950, section 2.2) or gzip (RFC 1952, section 2.3) frame with its
trailer. ``zlib_stream`` compresses with Python's zlib. ``check_valid`` inflates a stream with
Python's zlib (the independent implementation); the tests call it on every stream that is meant
to be valid before they use it.
"""

import struct
import zlib

from ampmodel.bitstream import DIST_CODE, FIXED_DIST, FIXED_LITLEN, LENGTH_CODE, BitWriter
from ampmodel.codes import Fmt

WBITS = {Fmt.RAW: -15, Fmt.ZLIB: 15, Fmt.GZIP: 31}
END_OF_BLOCK = 256
ZLIB_HEADER = b"\x78\x01"  # CM 8, CINFO 7, FLEVEL 0, FCHECK makes CMF*256+FLG a multiple of 31
GZIP_HEADER = b"\x1f\x8b\x08\x00" + b"\x00\x00\x00\x00" + b"\x00\xff"


class DeflateWriter:
    """Raw Deflate stream writer with the plain bytes the stream decodes to.

    A fixed block is a list of items: ``bytes`` (literals), ``(length, distance)`` (a copy),
    ``("sym", s)`` (a literal/length code with no extra bits, for invalid symbols) or
    ``("dsym", s)`` (a distance code with no extra bits). ``check=False`` lets a copy reach past
    the bytes produced so far (error stimulus); ``plain`` then stops being meaningful.
    """

    def __init__(self):
        self.bw = BitWriter()
        self.plain = bytearray()

    @property
    def bit_pos(self) -> int:
        return self.bw.bit_count

    def copy(self, length: int, dist: int, check: bool = True) -> None:
        """Code one copy (length 3..258, distance 1..32768) and extend the plain bytes."""
        if check and not 1 <= dist <= len(self.plain):
            raise ValueError(f"distance {dist} with {len(self.plain)} bytes produced")
        sym, ev, eb = LENGTH_CODE[length]
        self.bw.bits(*FIXED_LITLEN[sym])
        self.bw.bits(ev, eb)
        dsym, dv, db = DIST_CODE[dist]
        self.bw.bits(*FIXED_DIST[dsym])
        self.bw.bits(dv, db)
        if dist <= len(self.plain):
            start = len(self.plain) - dist
            for j in range(length):
                self.plain.append(self.plain[start + j])

    def literals(self, data: bytes) -> None:
        for b in data:
            self.bw.bits(*FIXED_LITLEN[b])
        self.plain += data

    def fixed_block(self, items, final: bool = False, eob: bool = True,
                    check: bool = True) -> None:
        self.bw.bits(1 if final else 0, 1)
        self.bw.bits(1, 2)
        for it in items:
            if isinstance(it, (bytes, bytearray)):
                self.literals(bytes(it))
            elif it[0] == "sym":
                self.bw.bits(*FIXED_LITLEN[it[1]])
            elif it[0] == "dsym":
                self.bw.bits(*FIXED_DIST[it[1]])
            else:
                self.copy(it[0], it[1], check)
        if eob:
            self.bw.bits(*FIXED_LITLEN[END_OF_BLOCK])

    def stored_block(self, data: bytes, final: bool = False) -> None:
        if len(data) > 0xFFFF:
            raise ValueError("stored block over 65535 bytes")
        self.bw.bits(1 if final else 0, 1)
        self.bw.bits(0, 2)
        self.bw.align()
        self.bw.raw_bytes(struct.pack("<HH", len(data), len(data) ^ 0xFFFF) + bytes(data))
        self.plain += data

    def bits(self, value: int, nbits: int) -> None:
        self.bw.bits(value, nbits)

    def finish(self) -> bytes:
        self.bw.align()
        return self.bw.getvalue()


def frame(raw: bytes, plain: bytes, fmt: Fmt) -> bytes:
    """A raw Deflate stream in the format's frame, trailer from Python's zlib checksums."""
    if fmt == Fmt.RAW:
        return bytes(raw)
    if fmt == Fmt.ZLIB:
        return ZLIB_HEADER + bytes(raw) + struct.pack(">I", zlib.adler32(plain))
    if fmt == Fmt.GZIP:
        return (GZIP_HEADER + bytes(raw)
                + struct.pack("<II", zlib.crc32(plain), len(plain) & 0xFFFFFFFF))
    raise ValueError(fmt)


def zlib_stream(plain: bytes, level: int, strategy: int, fmt: Fmt) -> bytes:
    """Python's zlib output for ``plain`` at a level and strategy, in the format's frame."""
    c = zlib.compressobj(level, zlib.DEFLATED, WBITS[fmt], 8, strategy)
    return c.compress(plain) + c.flush()


def check_valid(stream: bytes, plain: bytes, fmt: Fmt, what: str) -> None:
    """Stimulus check: Python's zlib inflates ``stream`` to ``plain`` and nothing is left."""
    d = zlib.decompressobj(WBITS[fmt])
    got = d.decompress(stream) + d.flush()
    if got != plain or not d.eof or d.unused_data:
        raise AssertionError(f"{what}: stimulus stream is not a valid {fmt.name} stream of its "
                             f"{len(plain)} plain bytes")

