"""Inflate of one stateless decompress job, as the decompression semantics page defines it.

The result gives the output, bytes consumed, status, error code and the bit offset of the first
bad symbol or field. Bit ``8*i + k`` of the source is bit ``k`` of byte ``i``.

Readings of the specification where it is silent (they are the model's choice):

- A field is checked as soon as its bits are in the source; the source ending inside a field
  gives ``TRUNCATED`` at ``8 * src_len``. In a zlib header, ``CM`` and ``CINFO`` (byte 0) are
  checked before byte 1 is needed; in a gzip header every byte is checked as it is read; a gzip
  CRC-32 mismatch is reported even when ISIZE is cut off.
- A Huffman symbol is known once its code's bits are read; a symbol cut off by the end of the
  source gives ``TRUNCATED``. A distance is known after its extra bits, so a cut-off extra field
  gives ``TRUNCATED`` before ``DIST_TOO_FAR`` is decided.
- Each byte of a stored block's payload is produced on its own: a payload cut off by the end of
  the source leaves the bytes before the cut in the output.
- Output beyond ``dst_cap``: ``bytes_produced = dst_cap`` and ``err_bit_offset = 0``; the
  specification does not give ``bytes_consumed`` or ``checksum`` for this case, so the model
  leaves them ``None`` (not predicted).
- Dynamic blocks (``allow_dynamic=True``, for the next release): header-table faults are
  reported at the block's first bit, symbol faults at the symbol's first bit.
"""

from dataclasses import dataclass
from typing import List, Optional, Sequence

from .codes import Err, Fmt, Status
from .framing import adler32, checksum, crc32

LENGTH_BASE = (3, 4, 5, 6, 7, 8, 9, 10, 11, 13, 15, 17, 19, 23, 27, 31, 35, 43, 51, 59, 67, 83,
               99, 115, 131, 163, 195, 227, 258)
LENGTH_EXTRA = (0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 2, 2, 2, 2, 3, 3, 3, 3, 4, 4, 4, 4, 5, 5, 5,
                5, 0)
DIST_BASE = (1, 2, 3, 4, 5, 7, 9, 13, 17, 25, 33, 49, 65, 97, 129, 193, 257, 385, 513, 769, 1025,
             1537, 2049, 3073, 4097, 6145, 8193, 12289, 16385, 24577)
DIST_EXTRA = (0, 0, 0, 0, 1, 1, 2, 2, 3, 3, 4, 4, 5, 5, 6, 6, 7, 7, 8, 8, 9, 9, 10, 10, 11, 11,
              12, 12, 13, 13)
CL_ORDER = (16, 17, 18, 0, 8, 7, 9, 6, 10, 5, 11, 4, 12, 3, 13, 2, 14, 1, 15)

GZIP_FTEXT = 0x01
GZIP_FHCRC = 0x02
GZIP_FEXTRA = 0x04
GZIP_FNAME = 0x08
GZIP_FCOMMENT = 0x10
GZIP_FRESERVED = 0xE0


@dataclass
class InflateResult:
    status: Status
    err: Err
    err_bit_offset: int
    bytes_consumed: Optional[int]
    bytes_produced: int
    checksum: Optional[int]
    output: bytes


class _Stop(Exception):
    """Ends decoding with a status, an error and a bit offset."""

    def __init__(self, status: Status, err: Err, offset: int) -> None:
        super().__init__(f"{status.name}/{err.name} at bit {offset}")
        self.status = status
        self.err = err
        self.offset = offset


class _Overflow(Exception):
    pass


class _BitReader:
    def __init__(self, data: bytes) -> None:
        self.data = data
        self.nbits = 8 * len(data)
        self.pos = 0

    def truncated(self) -> _Stop:
        return _Stop(Status.DATA_ERR, Err.TRUNCATED, self.nbits)

    def peek(self, n: int) -> int:
        """Up to ``n`` bits from the cursor, zero beyond the source."""
        p = self.pos
        chunk = self.data[p >> 3:(p + n + 7 >> 3) + 1]
        return (int.from_bytes(chunk, "little") >> (p & 7)) & ((1 << n) - 1)

    def bits(self, n: int) -> int:
        if self.pos + n > self.nbits:
            raise self.truncated()
        v = self.peek(n)
        self.pos += n
        return v

    def align(self) -> None:
        self.pos = (self.pos + 7) & ~7

    def byte(self) -> int:
        """One byte at a byte boundary."""
        return self.bits(8)


class _Huffman:
    """Canonical Huffman decoder from code lengths (RFC 1951, section 3.2.2)."""

    def __init__(self, lengths: Sequence[int]) -> None:
        self.count = [0] * 16
        for n in lengths:
            self.count[n] += 1
        self.count[0] = 0
        self.symbol = [0] * sum(self.count)
        offs = [0] * 17
        for n in range(1, 16):
            offs[n + 1] = offs[n] + self.count[n]
        for sym, n in enumerate(lengths):
            if n:
                self.symbol[offs[n]] = sym
                offs[n] += 1
        # left > 0: incomplete; left < 0: oversubscribed.
        left = 1
        self.oversubscribed = False
        for n in range(1, 16):
            left = (left << 1) - self.count[n]
            if left < 0:
                self.oversubscribed = True
                break
        self.left = left
        self.used = sum(self.count)

    def decode(self, br: _BitReader) -> int:
        """Symbol at the cursor; -1 for a bit pattern with no code (incomplete code)."""
        code = first = index = 0
        for n in range(1, 16):
            if br.pos >= br.nbits:
                raise br.truncated()
            code |= br.peek(1)
            br.pos += 1
            cnt = self.count[n]
            if code - cnt < first:
                return self.symbol[index + (code - first)]
            index += cnt
            first = (first + cnt) << 1
            code <<= 1
        return -1


def _fixed_tables():
    lit = [8] * 144 + [9] * 112 + [7] * 24 + [8] * 8
    return _Huffman(lit), _Huffman([5] * 32)


_FIXED_LIT, _FIXED_DIST = _fixed_tables()


class _Inflater:
    def __init__(self, src: bytes, fmt: int, dst_cap: Optional[int], allow_dynamic: bool):
        self.br = _BitReader(bytes(src))
        self.fmt = fmt
        self.cap = dst_cap
        self.allow_dynamic = allow_dynamic
        self.out = bytearray()

    # Output ---------------------------------------------------------------------------------
    def _put(self, b: int) -> None:
        if self.cap is not None and len(self.out) >= self.cap:
            raise _Overflow()
        self.out.append(b)

    def _copy(self, length: int, dist: int) -> None:
        start = len(self.out) - dist
        for j in range(length):
            self._put(self.out[start + j])

    # Headers --------------------------------------------------------------------------------
    def _zlib_header(self) -> None:
        br = self.br
        if br.nbits >= 8:
            cmf = br.peek(8)
            if (cmf & 0x0F) != 8 or (cmf >> 4) > 7:
                raise _Stop(Status.DATA_ERR, Err.BAD_ZLIB_HDR, 0)
        cmf = br.byte()
        flg = br.byte()
        if (cmf * 256 + flg) % 31:
            raise _Stop(Status.DATA_ERR, Err.BAD_ZLIB_HDR, 0)
        if flg & 0x20:
            raise _Stop(Status.UNSUPPORTED, Err.UNSUP_FDICT, 8)

    def _gzip_header(self) -> None:
        br = self.br
        hdr = bytearray()

        def byte() -> int:
            b = br.byte()
            hdr.append(b)
            return b

        for expect in (0x1F, 0x8B, 0x08):
            off = br.pos
            if byte() != expect:
                raise _Stop(Status.DATA_ERR, Err.BAD_GZIP_HDR, off)
        off = br.pos
        flg = byte()
        if flg & GZIP_FRESERVED:
            raise _Stop(Status.DATA_ERR, Err.BAD_GZIP_HDR, off)
        for _ in range(6):  # MTIME, XFL, OS
            byte()
        if flg & GZIP_FEXTRA:
            xlen = byte()
            xlen |= byte() << 8
            for _ in range(xlen):
                byte()
        if flg & GZIP_FNAME:
            while byte() != 0:
                pass
        if flg & GZIP_FCOMMENT:
            while byte() != 0:
                pass
        if flg & GZIP_FHCRC:
            off = br.pos
            hcrc = br.byte()
            hcrc |= br.byte() << 8
            if hcrc != crc32(bytes(hdr)) & 0xFFFF:
                raise _Stop(Status.DATA_ERR, Err.GZIP_HCRC, off)

    # Blocks ---------------------------------------------------------------------------------
    def _stored(self) -> None:
        br = self.br
        br.align()
        off = br.pos
        length = br.bits(16)
        nlen = br.bits(16)
        if nlen != length ^ 0xFFFF:
            raise _Stop(Status.DATA_ERR, Err.BAD_STORED_LEN, off)
        for _ in range(length):
            self._put(br.byte())

    def _codes(self, lit: _Huffman, dist: _Huffman) -> None:
        br = self.br
        while True:
            off = br.pos
            sym = lit.decode(br)
            if sym < 0 or sym > 285:
                raise _Stop(Status.DATA_ERR, Err.BAD_LITLEN_SYM, off)
            if sym < 256:
                self._put(sym)
                continue
            if sym == 256:
                return
            i = sym - 257
            length = LENGTH_BASE[i] + br.bits(LENGTH_EXTRA[i])
            off = br.pos
            dsym = dist.decode(br)
            if dsym < 0 or dsym > 29:
                raise _Stop(Status.DATA_ERR, Err.BAD_DIST_SYM, off)
            d = DIST_BASE[dsym] + br.bits(DIST_EXTRA[dsym])
            if d > len(self.out):
                raise _Stop(Status.DATA_ERR, Err.DIST_TOO_FAR, off)
            self._copy(length, d)

    def _dynamic_tables(self, block_off: int):
        br = self.br

        def fault(err: Err) -> _Stop:
            return _Stop(Status.DATA_ERR, err, block_off)

        hlit = br.bits(5) + 257
        hdist = br.bits(5) + 1
        hclen = br.bits(4) + 4
        if hlit > 286 or hdist > 30:
            raise fault(Err.BAD_CODE_LENGTHS)
        cl = [0] * 19
        for i in range(hclen):
            cl[CL_ORDER[i]] = br.bits(3)
        clh = _Huffman(cl)
        if clh.oversubscribed:
            raise fault(Err.OVERSUBSCRIBED)
        if clh.left:
            raise fault(Err.INCOMPLETE_CODE)
        lengths: List[int] = []
        while len(lengths) < hlit + hdist:
            sym = clh.decode(br)
            if sym < 16:
                lengths.append(sym)
                continue
            if sym == 16:
                if not lengths:
                    raise fault(Err.BAD_CODE_LENGTHS)
                rep, val = 3 + br.bits(2), lengths[-1]
            elif sym == 17:
                rep, val = 3 + br.bits(3), 0
            else:
                rep, val = 11 + br.bits(7), 0
            if len(lengths) + rep > hlit + hdist:
                raise fault(Err.BAD_CODE_LENGTHS)
            lengths += [val] * rep
        litl, distl = lengths[:hlit], lengths[hlit:]
        if litl[256] == 0:
            raise fault(Err.BAD_CODE_LENGTHS)
        lit = _Huffman(litl)
        dist = _Huffman(distl)
        for h in (lit, dist):
            if h.oversubscribed:
                raise fault(Err.OVERSUBSCRIBED)
            # An incomplete code is allowed only as a single code of one bit; a distance code
            # with no symbols at all is allowed (a block of literals only).
            if h.left and not (h.used == 1 and h.count[1] == 1) and not (h is dist and h.used == 0):
                raise fault(Err.INCOMPLETE_CODE)
        return lit, dist

    def _blocks(self) -> None:
        br = self.br
        while True:
            off = br.pos
            final = br.bits(1)
            btype = br.bits(2)
            if btype == 0:
                self._stored()
            elif btype == 1:
                self._codes(_FIXED_LIT, _FIXED_DIST)
            elif btype == 2:
                if not self.allow_dynamic:
                    raise _Stop(Status.UNSUPPORTED, Err.UNSUP_DYN_BLOCK, off)
                self._codes(*self._dynamic_tables(off))
            else:
                raise _Stop(Status.DATA_ERR, Err.BAD_BLOCK_TYPE, off)
            if final:
                return

    # Trailers -------------------------------------------------------------------------------
    def _trailer(self) -> None:
        br = self.br
        br.align()
        if self.fmt == Fmt.ZLIB:
            off = br.pos
            v = int.from_bytes(bytes(br.byte() for _ in range(4)), "big")
            if v != adler32(bytes(self.out)):
                raise _Stop(Status.DATA_ERR, Err.CHECKSUM_MISMATCH, off)
        elif self.fmt == Fmt.GZIP:
            off = br.pos
            v = int.from_bytes(bytes(br.byte() for _ in range(4)), "little")
            if v != crc32(bytes(self.out)):
                raise _Stop(Status.DATA_ERR, Err.CHECKSUM_MISMATCH, off)
            off = br.pos
            v = int.from_bytes(bytes(br.byte() for _ in range(4)), "little")
            if v != len(self.out) & 0xFFFFFFFF:
                raise _Stop(Status.DATA_ERR, Err.ISIZE_MISMATCH, off)

    def run(self) -> InflateResult:
        try:
            if self.fmt == Fmt.ZLIB:
                self._zlib_header()
            elif self.fmt == Fmt.GZIP:
                self._gzip_header()
            elif self.fmt != Fmt.RAW:
                raise ValueError(f"format {self.fmt}")
            self._blocks()
            self._trailer()
        except _Stop as stop:
            out = bytes(self.out)
            return InflateResult(stop.status, stop.err, stop.offset, stop.offset >> 3, len(out),
                                 checksum(self.fmt, out), out)
        except _Overflow:
            out = bytes(self.out)
            return InflateResult(Status.OUTPUT_OVERFLOW, Err.OUTPUT_FULL, 0, None, len(out), None,
                                 out)
        out = bytes(self.out)
        return InflateResult(Status.OK, Err.NONE, 0, (self.br.pos + 7) >> 3, len(out),
                             checksum(self.fmt, out), out)


def inflate(src: bytes, fmt: int, dst_cap: Optional[int] = None,
            allow_dynamic: bool = False) -> InflateResult:
    """Predicted result of a stateless decompress job over the source bytes ``src``."""
    return _Inflater(src, fmt, dst_cap, allow_dynamic).run()
