"""zlib (RFC 1950) and gzip (RFC 1952) framing of compress output; CRC-32 and Adler-32.

The checksums are computed here in pure Python, independently of Python's zlib, which the
self-tests use as the second implementation.
"""

from .codes import Fmt, Level
from .config import Config


def _crc_table():
    table = []
    for n in range(256):
        c = n
        for _ in range(8):
            c = (0xEDB88320 ^ (c >> 1)) if c & 1 else c >> 1
        table.append(c)
    return table


_CRC_TABLE = _crc_table()


def crc32(data: bytes, crc: int = 0) -> int:
    """CRC-32 of RFC 1952, section 8 (reflected polynomial 0xEDB88320)."""
    c = crc ^ 0xFFFFFFFF
    t = _CRC_TABLE
    for b in data:
        c = t[(c ^ b) & 0xFF] ^ (c >> 8)
    return c ^ 0xFFFFFFFF


ADLER_BASE = 65521
_ADLER_NMAX = 5552  # bytes before the sums must be reduced (RFC 1950, section 9)


def adler32(data: bytes, adler: int = 1) -> int:
    """Adler-32 of RFC 1950, section 8.2."""
    a = adler & 0xFFFF
    b = adler >> 16
    for i in range(0, len(data), _ADLER_NMAX):
        for x in data[i:i + _ADLER_NMAX]:
            a += x
            b += a
        a %= ADLER_BASE
        b %= ADLER_BASE
    return (b << 16) | a


def zlib_header(cfg: Config, level: int) -> bytes:
    cinfo = cfg.cwin_log2 - 8
    cmf = (cinfo << 4) | 8
    flevel = 1 if level == Level.FAST else 2
    flg = flevel << 6  # FDICT = 0
    flg |= (31 - (cmf * 256 + flg) % 31) % 31
    return bytes([cmf, flg])


def gzip_header(level: int) -> bytes:
    xfl = 4 if level == Level.FAST else 0
    return bytes([0x1F, 0x8B, 0x08, 0x00, 0, 0, 0, 0, xfl, 0xFF])


def header(fmt: int, cfg: Config, level: int) -> bytes:
    if fmt == Fmt.RAW:
        return b""
    if fmt == Fmt.ZLIB:
        return zlib_header(cfg, level)
    if fmt == Fmt.GZIP:
        return gzip_header(level)
    raise ValueError(fmt)


def trailer(fmt: int, src: bytes) -> bytes:
    if fmt == Fmt.RAW:
        return b""
    if fmt == Fmt.ZLIB:
        return adler32(src).to_bytes(4, "big")
    if fmt == Fmt.GZIP:
        return crc32(src).to_bytes(4, "little") + (len(src) & 0xFFFFFFFF).to_bytes(4, "little")
    raise ValueError(fmt)


def checksum(fmt: int, data: bytes) -> int:
    """The completion checksum: Adler-32 for zlib, CRC-32 for raw and gzip."""
    return adler32(data) if fmt == Fmt.ZLIB else crc32(data)
