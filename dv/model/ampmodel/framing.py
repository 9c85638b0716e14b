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


# CRC-32 combine by the GF(2) shift operator: the CRC register after ``len2`` more zero bytes
# is a linear function of the register; its matrix for 2^k bytes is the k-th power of squares.
_CRC_POLY = 0xEDB88320


def _gf2_times(mat, vec: int) -> int:
    out = 0
    i = 0
    while vec:
        if vec & 1:
            out ^= mat[i]
        vec >>= 1
        i += 1
    return out


def _gf2_square(mat):
    return [_gf2_times(mat, mat[n]) for n in range(32)]


def _crc_shift_powers():
    """Operator matrices for 2^k zero bytes, k = 0 .. 31 (the table of operator powers)."""
    one_bit = [_CRC_POLY] + [1 << n for n in range(31)]  # one zero bit
    m = _gf2_square(_gf2_square(_gf2_square(one_bit)))  # eight zero bits: one byte
    out = [m]
    for _ in range(31):
        m = _gf2_square(m)
        out.append(m)
    return out


_CRC_POWERS = _crc_shift_powers()


def crc32_combine(crc1: int, crc2: int, len2: int) -> int:
    """CRC-32 of ``A + B`` from ``crc32(A)``, ``crc32(B)`` and ``len(B)``: ``crc1`` shifted
    over ``len2`` zero bytes by one operator power per set bit of ``len2``, then XOR ``crc2``."""
    c = crc1
    k = 0
    n = len2
    while n:
        if n & 1:
            c = _gf2_times(_CRC_POWERS[k], c)
        n >>= 1
        k += 1
    return c ^ crc2


def adler32_combine(adler1: int, adler2: int, len2: int) -> int:
    """Adler-32 of ``A + B`` from the Adler-32 of ``A`` and of ``B`` and ``len(B)``:
    ``a = a1 + a2 - 1``, ``b = b1 + b2 + len2 * (a1 - 1)`` modulo 65521."""
    a1, b1 = adler1 & 0xFFFF, adler1 >> 16
    a2, b2 = adler2 & 0xFFFF, adler2 >> 16
    rem = len2 % ADLER_BASE
    a = (a1 + a2 - 1) % ADLER_BASE
    b = (b1 + b2 + rem * (a1 - 1)) % ADLER_BASE
    return (b << 16) | a


def combine(fmt: int, values, lengths) -> int:
    """The job's checksum from per-segment checksums in segment order."""
    acc = values[0]
    for v, n in zip(values[1:], lengths[1:]):
        acc = adler32_combine(acc, v, n) if fmt == Fmt.ZLIB else crc32_combine(acc, v, n)
    return acc


# zlib FLEVEL and gzip XFL of each level (compression algorithm page, "Framing").
FLEVEL = {Level.FAST: 1, Level.DEFAULT: 2, Level.BEST: 3}
XFL = {Level.FAST: 4, Level.DEFAULT: 0, Level.BEST: 2}


ZLIB_FDICT = 0x20  # FLG bit 5: a DICTID follows the two header bytes (RFC 1950, 2.2)


def zlib_header(cfg: Config, level: int, dictid=None) -> bytes:
    """CMF and FLG; with ``dictid`` (the Adler-32 of a preset dictionary) FDICT is set and
    DICTID follows, most significant byte first (formats page, "Preset dictionaries")."""
    cinfo = cfg.cwin_log2 - 8
    cmf = (cinfo << 4) | 8
    flevel = FLEVEL[level]
    flg = flevel << 6
    if dictid is not None:
        flg |= ZLIB_FDICT
    flg |= (31 - (cmf * 256 + flg) % 31) % 31
    out = bytes([cmf, flg])
    if dictid is not None:
        out += int(dictid).to_bytes(4, "big")
    return out


def gzip_header(level: int) -> bytes:
    xfl = XFL[level]
    return bytes([0x1F, 0x8B, 0x08, 0x00, 0, 0, 0, 0, xfl, 0xFF])


def header(fmt: int, cfg: Config, level: int, dictionary=None) -> bytes:
    """Stream header; ``dictionary``: the preset dictionary D of the job, or None (raw
    Deflate carries nothing of D; gzip cannot carry it)."""
    if fmt == Fmt.RAW:
        return b""
    if fmt == Fmt.ZLIB:
        return zlib_header(cfg, level, None if dictionary is None else adler32(dictionary))
    if fmt == Fmt.GZIP:
        if dictionary is not None:
            raise ValueError("gzip has no field for a preset dictionary")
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
