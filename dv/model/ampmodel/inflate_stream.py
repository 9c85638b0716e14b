"""Field-by-field inflate of one decompress job, stateless or stateful (decompression semantics
page; context record format on the formats page; RFC 1950, 1951, 1952).

The decoder takes one field at a time, and a field only when all its bits are present: the
zlib header's two bytes, a gzip header byte, the gzip XLEN bytes, HCRC and trailer fields, a
block header's three bits (with the bits to the byte boundary of a stored block), LEN with
NLEN, one stored byte, a dynamic header field (HLIT/HDIST/HCLEN; one code-length code length;
one code-length symbol with its extra bits), a literal/length code with its extra bits, a
distance code with its extra bits. The state between fields is exactly the context record's
(``inflate_ctx.StreamState``), so a job that is not the stream's last stops before the first
incomplete field and saves the state with the bits after the last complete field (the residue).

Readings of the specification where it is silent or two pages differ (the model's choices):

- The gzip ``XLEN`` is taken byte by byte (the context record has ``hdr_state`` 6 with the low
  byte in ``hdr_cnt``); the decompression semantics page lists ``XLEN`` as one field.
- Checks that need no further bits (the code-length code after its last length; the end of
  block length and the two codes after the last code length) are made when the field before
  them is taken, in the job that takes it.
- A bit pattern that is no code (single one-bit code, or a distance code with no code) is
  known as soon as the bits read are the prefix of no code: after one bit for a single code,
  after no bit for an empty distance code.
- ``flags`` bit 0 (``BFINAL``) and bit 1 (dynamic) are set only inside a block (phases
  ``STORED_LEN`` to ``HUFF``); ``hlit``, ``hdist``, ``hclen`` are non-zero in the phases
  ``DYN_CLCODE``, ``DYN_LENS`` and ``HUFF`` of a dynamic block; ``gz_flg`` keeps ``FLG`` from the
  time it is read to the end of the stream; the residue is empty in phase ``END``.
- A zlib header of which only the first byte is in the stream, in the stream's last job: CM and
  CINFO are checked first (``BAD_ZLIB_HDR``), else ``TRUNCATED``.
- Output beyond ``dst_cap``: ``bytes_consumed`` and ``checksum`` are not predicted (``None``).
- Preset dictionary D (formats page, "Preset dictionaries"; decompression semantics page,
  "Preset dictionary"): raw Deflate starts with D as history; zlib takes D into the history
  when FLG with FDICT set has been read, then DICTID as one 32-bit field (``hdr_state`` 11 in
  the context record, with D's Adler-32 kept as ``dict_id``), which ends the job with
  ``DICT_MISSING`` (no D) or ``DICT_MISMATCH`` at bit 16 once its 32 bits are present; zlib
  without FDICT ignores D. A first job whose source ends before FLG carries no D on.
"""

from dataclasses import dataclass
from typing import List, Optional, Sequence, Tuple

from . import inflate_ctx as C
from .codes import Err, Fmt, Status
from .framing import adler32, crc32

LENGTH_BASE = (3, 4, 5, 6, 7, 8, 9, 10, 11, 13, 15, 17, 19, 23, 27, 31, 35, 43, 51, 59, 67, 83,
               99, 115, 131, 163, 195, 227, 258)
LENGTH_EXTRA = (0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 2, 2, 2, 2, 3, 3, 3, 3, 4, 4, 4, 4, 5, 5, 5,
                5, 0)
DIST_BASE = (1, 2, 3, 4, 5, 7, 9, 13, 17, 25, 33, 49, 65, 97, 129, 193, 257, 385, 513, 769, 1025,
             1537, 2049, 3073, 4097, 6145, 8193, 12289, 16385, 24577)
DIST_EXTRA = (0, 0, 0, 0, 1, 1, 2, 2, 3, 3, 4, 4, 5, 5, 6, 6, 7, 7, 8, 8, 9, 9, 10, 10, 11, 11,
              12, 12, 13, 13)
CL_ORDER = (16, 17, 18, 0, 8, 7, 9, 6, 10, 5, 11, 4, 12, 3, 13, 2, 14, 1, 15)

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


class _Need(Exception):
    """The next field's bits are not all present."""


class _Stop(Exception):
    def __init__(self, status: Status, err: Err, offset: int) -> None:
        super().__init__(f"{status.name}/{err.name} at bit {offset}")
        self.status = status
        self.err = err
        self.offset = offset


class _Overflow(Exception):
    pass


class _End(Exception):
    """The stream has ended (after the final block, or after the trailer)."""


class Code:
    """Canonical Huffman code from code lengths (RFC 1951, section 3.2.2)."""

    def __init__(self, lengths: Sequence[int]) -> None:
        self.count = [0] * 16
        for n in lengths:
            self.count[n] += 1
        self.count[0] = 0
        self.used = sum(self.count)
        offs = [0] * 17
        for n in range(1, 16):
            offs[n + 1] = offs[n] + self.count[n]
        self.symbol = [0] * self.used
        for sym, n in enumerate(lengths):
            if n:
                self.symbol[offs[n]] = sym
                offs[n] += 1
        left = 1
        self.oversubscribed = False
        for n in range(1, 16):
            left = (left << 1) - self.count[n]
            if left < 0:
                self.oversubscribed = True
        self.left = left
        # room[n]: length-n prefixes taken by the codes longer than n (rounded up).
        self.room = [0] * 16
        for n in range(16):
            tail = sum(self.count[m] << (15 - m) for m in range(n + 1, 16))
            self.room[n] = (tail + (1 << (15 - n)) - 1) >> (15 - n)

    def decode(self, peek, avail: int):
        """(symbol or -1 for no code, bits of the code); raises ``_Need`` when the bits
        present do not decide."""
        if self.used == 0:
            return -1, 0
        code = first = index = 0
        for n in range(1, 16):
            if n > avail:
                raise _Need()
            code |= (peek(n) >> (n - 1)) & 1
            cnt = self.count[n]
            if code - first < cnt:
                return self.symbol[index + code - first], n
            index += cnt
            first += cnt
            if code - first >= self.room[n]:
                return -1, n
            first <<= 1
            code <<= 1
        return -1, 15


FIXED_LIT = Code([8] * 144 + [9] * 112 + [7] * 24 + [8] * 8)
FIXED_DIST = Code([5] * 32)


class _Job:
    def __init__(self, st: C.StreamState, src: bytes, last: bool, dst_cap: Optional[int],
                 trace: Optional[list], dictionary: Optional[bytes] = None) -> None:
        self.st = st
        self.src = bytes(src)
        self.last = last
        self.cap = dst_cap
        self.rcnt = st.residue_cnt
        self.res = st.residue
        self.nbits = self.rcnt + 8 * len(self.src)
        self.p = 0  # bit position in residue + source
        self.base = 8 * st.in_total - self.rcnt  # stream bit of buffer bit 0
        self.out = bytearray()
        self.hist = bytearray(st.history)
        self.dictionary = None if dictionary is None else bytes(dictionary)
        if self.dictionary is not None and st.fmt == Fmt.RAW:
            self.load_dictionary()
        self.trace = trace
        self.crc0, self.adler0, self.out0 = st.crc32, st.adler32, st.out_total
        self.lit = self.dist = None
        if st.phase == C.HUFF:
            self._tables()

    # Bits -----------------------------------------------------------------------------------
    def peek(self, n: int, at: Optional[int] = None) -> int:
        """``n`` bits at buffer position ``at`` (default the cursor), zero past the end."""
        p = self.p if at is None else at
        if p >= self.rcnt:
            q = p - self.rcnt
            chunk = self.src[q >> 3:((q + n + 7) >> 3) + 1]
            return (int.from_bytes(chunk, "little") >> (q & 7)) & ((1 << n) - 1)
        low = self.res >> p
        k = self.rcnt - p
        if k >= n:
            return low & ((1 << n) - 1)
        return (low | (self.peek(n - k, self.rcnt) << k)) & ((1 << n) - 1)

    def avail(self) -> int:
        return self.nbits - self.p

    def need(self, n: int) -> None:
        if self.p + n > self.nbits:
            raise _Need()

    def pos(self) -> int:
        """Stream bit of the cursor."""
        return self.base + self.p

    def take(self, n: int, name: str) -> int:
        self.need(n)
        v = self.peek(n)
        self._field(name, n)
        self.p += n
        return v

    def _field(self, name: str, n: int) -> None:
        if self.trace is not None:
            self.trace.append((name, self.pos(), self.pos() + n))

    def stop(self, err: Err, offset: int, status: Status = Status.DATA_ERR) -> _Stop:
        return _Stop(status, err, offset)

    # Output ---------------------------------------------------------------------------------
    def put(self, b: int) -> None:
        if self.cap is not None and len(self.out) >= self.cap:
            raise _Overflow()
        self.out.append(b)
        self.hist.append(b)

    def history_bytes(self) -> int:
        return min(len(self.hist), C.HISTORY)

    def load_dictionary(self) -> None:
        """D becomes the history before the stream's first block."""
        if self.hist or self.st.out_total or self.st.dict_len:
            raise AssertionError("a preset dictionary after the stream's first output")
        self.hist = bytearray(self.dictionary)
        self.st.dict_len = len(self.dictionary)

    # Header phases --------------------------------------------------------------------------
    def zlib_header(self) -> None:
        st = self.st
        if self.avail() < 16:
            if self.last and self.avail() >= 8:
                cmf = self.peek(8)
                if (cmf & 0x0F) != 8 or (cmf >> 4) > 7:
                    raise self.stop(Err.BAD_ZLIB_HDR, 0)
            raise _Need()
        v = self.take(16, "zlib_header")
        cmf, flg = v & 0xFF, v >> 8
        if (cmf & 0x0F) != 8 or (cmf >> 4) > 7 or (cmf * 256 + flg) % 31:
            raise self.stop(Err.BAD_ZLIB_HDR, 0)
        if flg & 0x20:
            if self.dictionary is not None:
                self.load_dictionary()
                st.dict_id = adler32(self.dictionary)
            st.hdr_state = C.HS_DICTID
            return
        st.phase = C.BLOCK_HDR
        st.hdr_state = 0

    def dictid(self) -> None:
        """DICTID, then the dictionary check (formats page, "Preset dictionaries")."""
        st = self.st
        off = self.pos()
        v = self.take(32, "DICTID")
        dictid = int.from_bytes(v.to_bytes(4, "little"), "big")
        if st.dict_len == 0:
            raise self.stop(Err.DICT_MISSING, off)
        if dictid != st.dict_id:
            raise self.stop(Err.DICT_MISMATCH, off)
        st.dict_id = 0
        st.phase = C.BLOCK_HDR
        st.hdr_state = 0

    def gz_byte(self, name: str) -> int:
        b = self.take(8, name)
        self.st.hdr_crc = crc32(bytes([b]), self.st.hdr_crc)
        return b

    def gzip_next_after(self, hs: int) -> None:
        """Move to the header field after ``hs`` that the flags call for."""
        st = self.st
        order = ((C.HS_XLEN_LO, GZIP_FEXTRA), (C.HS_NAME, GZIP_FNAME),
                 (C.HS_COMMENT, GZIP_FCOMMENT), (C.HS_HCRC, GZIP_FHCRC))
        for state, bit in order:
            if state > hs and st.gz_flg & bit:
                st.hdr_state = state
                st.hdr_cnt = 0
                return
        st.phase = C.BLOCK_HDR
        st.hdr_state = 0
        st.hdr_cnt = 0
        st.hdr_crc = 0

    def gzip_header(self) -> None:
        st = self.st
        hs = st.hdr_state
        off = self.pos()
        if hs in (C.HS_FIRST, C.HS_ID2, C.HS_CM):
            want = (0x1F, 0x8B, 0x08)[hs]
            if self.gz_byte(("ID1", "ID2", "CM")[hs]) != want:
                raise self.stop(Err.BAD_GZIP_HDR, off)
            st.hdr_state = hs + 1
        elif hs == C.HS_FLG:
            flg = self.gz_byte("FLG")
            if flg & GZIP_FRESERVED:
                raise self.stop(Err.BAD_GZIP_HDR, off)
            st.gz_flg = flg
            st.hdr_state = C.HS_MTIME_XFL_OS
            st.hdr_cnt = 6
        elif hs == C.HS_MTIME_XFL_OS:
            self.gz_byte("MTIME_XFL_OS")
            st.hdr_cnt -= 1
            if st.hdr_cnt == 0:
                self.gzip_next_after(C.HS_MTIME_XFL_OS)
        elif hs == C.HS_XLEN_LO:
            st.hdr_cnt = self.gz_byte("XLEN_lo")
            st.hdr_state = C.HS_XLEN_HI
        elif hs == C.HS_XLEN_HI:
            xlen = st.hdr_cnt | (self.gz_byte("XLEN_hi") << 8)
            if xlen:
                st.hdr_state = C.HS_EXTRA
                st.hdr_cnt = xlen
            else:
                self.gzip_next_after(C.HS_EXTRA)
        elif hs == C.HS_EXTRA:
            self.gz_byte("EXTRA")
            st.hdr_cnt -= 1
            if st.hdr_cnt == 0:
                self.gzip_next_after(C.HS_EXTRA)
        elif hs in (C.HS_NAME, C.HS_COMMENT):
            if self.gz_byte("NAME" if hs == C.HS_NAME else "COMMENT") == 0:
                self.gzip_next_after(hs)
        elif hs == C.HS_HCRC:
            v = self.take(16, "HCRC")
            if v != st.hdr_crc & 0xFFFF:
                raise self.stop(Err.GZIP_HCRC, off)
            self.gzip_next_after(C.HS_HCRC)
        else:
            raise AssertionError(f"gzip header state {hs}")

    def trailer(self) -> None:
        st = self.st
        hs = st.hdr_state
        off = self.pos()
        if hs == C.HS_ADLER:
            v = int.from_bytes(self.take(32, "adler32").to_bytes(4, "little"), "big")
            if v != adler32(bytes(self.out), self.adler0):
                raise self.stop(Err.CHECKSUM_MISMATCH, off)
            self.end()
        elif hs == C.HS_CRC:
            if self.take(32, "crc32") != crc32(bytes(self.out), self.crc0):
                raise self.stop(Err.CHECKSUM_MISMATCH, off)
            st.hdr_state = C.HS_ISIZE
        elif hs == C.HS_ISIZE:
            if self.take(32, "isize") != (self.out0 + len(self.out)) & 0xFFFFFFFF:
                raise self.stop(Err.ISIZE_MISMATCH, off)
            self.end()
        else:
            raise AssertionError(f"trailer state {hs}")

    def end(self) -> None:
        st = self.st
        st.phase = C.END
        st.hdr_state = 0
        raise _End()

    # Blocks ---------------------------------------------------------------------------------
    def end_of_block(self) -> None:
        """After a block's last field: the next block, or the trailer (the bits to the byte
        boundary are consumed with that last field)."""
        st = self.st
        final = st.bfinal
        st.bfinal = 0
        st.dynamic = 0
        st.hlit = st.hdist = st.hclen = 0
        st.code_len = [0] * 316
        self.lit = self.dist = None
        if not final:
            st.phase = C.BLOCK_HDR
            return
        self.p += (-self.pos()) % 8
        if st.fmt == Fmt.ZLIB:
            st.phase = C.TRAILER
            st.hdr_state = C.HS_ADLER
        elif st.fmt == Fmt.GZIP:
            st.phase = C.TRAILER
            st.hdr_state = C.HS_CRC
        else:
            self.end()

    def block_header(self) -> None:
        st = self.st
        off = self.pos()
        v = self.take(3, "block_header")
        final, btype = v & 1, v >> 1
        if btype == 3:
            raise self.stop(Err.BAD_BLOCK_TYPE, off)
        st.bfinal = final
        if btype == 0:
            self.p += (-self.pos()) % 8
            st.phase = C.STORED_LEN
        elif btype == 1:
            st.phase = C.HUFF
            st.dynamic = 0
            self.lit, self.dist = FIXED_LIT, FIXED_DIST
        else:
            st.phase = C.DYN_COUNTS
            st.dynamic = 1

    def stored_len(self) -> None:
        st = self.st
        off = self.pos()
        v = self.take(32, "LEN_NLEN")
        ln, nlen = v & 0xFFFF, v >> 16
        if nlen != ln ^ 0xFFFF:
            raise self.stop(Err.BAD_STORED_LEN, off)
        if ln == 0:
            self.end_of_block()
            return
        st.stored_rem = ln
        st.phase = C.STORED_DATA

    def stored_data(self) -> None:
        st = self.st
        b = self.take(8, "stored_byte")
        self.put(b)
        st.stored_rem -= 1
        if st.stored_rem == 0:
            self.end_of_block()

    def dyn_counts(self) -> None:
        st = self.st
        off = self.pos()
        v = self.take(14, "HLIT_HDIST_HCLEN")
        hlit, hdist, hclen = (v & 31) + 257, ((v >> 5) & 31) + 1, (v >> 10) + 4
        if hlit > 286 or hdist > 30:
            raise self.stop(Err.BAD_CODE_LENGTHS, off)
        st.hlit, st.hdist, st.hclen = hlit, hdist, hclen
        st.n_read = 0
        st.cl_len = [0] * 19
        st.phase = C.DYN_CLCODE

    def dyn_clcode(self) -> None:
        st = self.st
        st.cl_len[CL_ORDER[st.n_read]] = self.take(3, "cl_len")
        st.n_read += 1
        if st.n_read < st.hclen:
            return
        code = Code(st.cl_len)
        if code.oversubscribed:
            raise self.stop(Err.OVERSUBSCRIBED, self.pos())
        if code.left:
            raise self.stop(Err.INCOMPLETE_CODE, self.pos())
        st.n_read = 0
        st.prev_len = 0
        st.code_len = [0] * 316
        st.phase = C.DYN_LENS

    def dyn_lens(self) -> None:
        st = self.st
        clc = Code(st.cl_len)
        off = self.pos()
        sym, n = clc.decode(self.peek, self.avail())
        extra = {16: 2, 17: 3, 18: 7}.get(sym, 0)
        self.need(n + extra)
        ev = self.peek(extra, self.p + n) if extra else 0
        self._field("cl_sym", n + extra)
        total = st.hlit + st.hdist
        if sym < 16:
            vals = [sym]
        elif sym == 16:
            if st.n_read == 0:
                raise self.stop(Err.BAD_CODE_LENGTHS, off)
            vals = [st.prev_len] * (3 + ev)
        elif sym == 17:
            vals = [0] * (3 + ev)
        else:
            vals = [0] * (11 + ev)
        if st.n_read + len(vals) > total:
            raise self.stop(Err.BAD_CODE_LENGTHS, off)
        self.p += n + extra
        for v in vals:
            st.code_len[st.n_read] = v
            st.n_read += 1
        st.prev_len = vals[-1]
        if st.n_read < total:
            return
        # The checks after the last code length, at the block's first symbol.
        at = self.pos()
        lit = st.code_len[:st.hlit]
        dist = st.code_len[st.hlit:total]
        if lit[256] == 0:
            raise self.stop(Err.BAD_CODE_LENGTHS, at)
        for code_, is_dist in ((Code(lit), False), (Code(dist), True)):
            if code_.oversubscribed:
                raise self.stop(Err.OVERSUBSCRIBED, at)
            single = code_.used == 1 and code_.count[1] == 1
            if code_.left and not single and not (is_dist and code_.used == 0):
                raise self.stop(Err.INCOMPLETE_CODE, at)
        st.n_read = 0
        st.prev_len = 0
        st.cl_len = [0] * 19
        st.phase = C.HUFF
        self._tables()

    def _tables(self) -> None:
        st = self.st
        if st.dynamic:
            self.lit = Code(st.code_len[:st.hlit])
            self.dist = Code(st.code_len[st.hlit:st.hlit + st.hdist])
        else:
            self.lit, self.dist = FIXED_LIT, FIXED_DIST

    def huff(self) -> None:
        st = self.st
        off = self.pos()
        if st.pend:
            dsym, n = self.dist.decode(self.peek, self.avail())
            if dsym < 0 or dsym > 29:
                if dsym >= 0:
                    self.need(n)
                raise self.stop(Err.BAD_DIST_SYM, off)
            eb = DIST_EXTRA[dsym]
            self.need(n + eb)
            d = DIST_BASE[dsym] + (self.peek(eb, self.p + n) if eb else 0)
            if d > self.history_bytes():
                raise self.stop(Err.DIST_TOO_FAR, off)
            self._field("dist", n + eb)
            self.p += n + eb
            length = st.pend_len
            st.pend = 0
            st.pend_len = 0
            self.copy(length, d)
            return
        sym, n = self.lit.decode(self.peek, self.avail())
        if sym < 0 or sym > 285:
            if sym >= 0:
                self.need(n)
            raise self.stop(Err.BAD_LITLEN_SYM, off)
        if sym < 256:
            self.need(n)
            self._field("literal", n)
            self.p += n
            self.put(sym)
            return
        if sym == 256:
            self.need(n)
            self._field("eob", n)
            self.p += n
            self.end_of_block()
            return
        eb = LENGTH_EXTRA[sym - 257]
        self.need(n + eb)
        length = LENGTH_BASE[sym - 257] + (self.peek(eb, self.p + n) if eb else 0)
        self._field("length", n + eb)
        self.p += n + eb
        st.pend = 1
        st.pend_len = length

    def copy(self, length: int, dist: int) -> None:
        h = self.hist
        for _ in range(length):
            self.put(h[-dist])

    def saved_history(self) -> bytes:
        """The history the record keeps: the last ``history_len()`` bytes (D included)."""
        h = self.st.history_len()
        return bytes(self.hist[-h:]) if h else b""

    # Run ------------------------------------------------------------------------------------
    HANDLERS = {
        C.BLOCK_HDR: "block_header",
        C.STORED_LEN: "stored_len",
        C.STORED_DATA: "stored_data",
        C.DYN_COUNTS: "dyn_counts",
        C.DYN_CLCODE: "dyn_clcode",
        C.DYN_LENS: "dyn_lens",
        C.HUFF: "huff",
        C.TRAILER: "trailer",
    }

    def step(self) -> None:
        st = self.st
        if st.phase == C.STREAM_HDR:
            if st.fmt == Fmt.ZLIB and st.hdr_state == C.HS_DICTID:
                self.dictid()
            elif st.fmt == Fmt.ZLIB:
                self.zlib_header()
            else:
                self.gzip_header()
            return
        getattr(self, self.HANDLERS[st.phase])()

    def run(self):
        """(InflateResult, saved state or None)."""
        st = self.st
        b = st.in_total
        out0 = st.out_total
        crc0, adler0 = st.crc32, st.adler32
        ended_before = st.phase == C.END

        def sums(data):
            return crc32(data, crc0), adler32(data, adler0)

        def checksum(c, a):
            return a if st.fmt == Fmt.ZLIB else c

        try:
            if ended_before:
                raise _End()
            while True:
                self.step()
        except _End:
            out = bytes(self.out)
            c, a = sums(out)
            consumed = 0 if ended_before else max(0, (self.pos() + 7) // 8 - b)
            st.crc32, st.adler32 = c, a
            st.out_total = out0 + len(out)
            st.history = self.saved_history()
            st.residue = st.residue_cnt = 0
            st.in_total = b + len(self.src)
            res = InflateResult(Status.OK, Err.NONE, 0, consumed, len(out), checksum(c, a), out)
            return res, (None if self.last else st)
        except _Need:
            out = bytes(self.out)
            c, a = sums(out)
            if self.last:
                n = b + len(self.src)
                return InflateResult(Status.DATA_ERR, Err.TRUNCATED, 8 * n, len(self.src),
                                     len(out), checksum(c, a), out), None
            rcnt = self.nbits - self.p
            if rcnt >= 32:
                raise AssertionError(f"residue of {rcnt} bits")
            st.residue = self.peek(rcnt) if rcnt else 0
            st.residue_cnt = rcnt
            st.crc32, st.adler32 = c, a
            st.out_total = out0 + len(out)
            st.history = self.saved_history()
            st.in_total = b + len(self.src)
            return InflateResult(Status.OK, Err.NONE, 0, len(self.src), len(out),
                                 checksum(c, a), out), st
        except _Stop as e:
            out = bytes(self.out)
            c, a = sums(out)
            return InflateResult(e.status, e.err, e.offset, max(0, e.offset // 8 - b),
                                 len(out), checksum(c, a), out), None
        except _Overflow:
            out = bytes(self.out)
            return InflateResult(Status.OUTPUT_OVERFLOW, Err.OUTPUT_FULL, 0, None, len(out),
                                 None, out), None


def new_stream(fmt: int) -> C.StreamState:
    st = C.StreamState(fmt=int(fmt))
    st.phase = C.BLOCK_HDR if fmt == Fmt.RAW else C.STREAM_HDR
    return st


def inflate_job(src: bytes, fmt: int, dst_cap: Optional[int] = None, first: bool = True,
                last: bool = True, record: Optional[bytes] = None,
                trace: Optional[list] = None,
                dictionary: Optional[bytes] = None) -> Tuple[InflateResult, Optional[bytes]]:
    """One decompress job: (result, record saved at ctx_addr or None).

    ``record`` is the context record read at ``ctx_addr`` for a job without ``first`` (its
    bytes, at least the header and the history it names). ``trace`` collects (field name,
    first stream bit, end stream bit) of every field taken. ``dictionary``: the preset
    dictionary D of a first job with ``flag_dict`` (raw: history before the first block; zlib:
    used when FDICT is set).
    """
    if dictionary is not None and not first:
        raise ValueError("a preset dictionary starts a stream (flag_first)")
    if fmt not in (Fmt.RAW, Fmt.ZLIB, Fmt.GZIP):
        raise ValueError(f"format {fmt}")
    if first:
        st = new_stream(fmt)
    else:
        if record is None:
            raise ValueError("a job without first needs the context record")
        try:
            st = C.unpack(record, int(fmt))
        except C.BadRecord:
            return InflateResult(Status.UNSUPPORTED, Err.UNSUP_STATEFUL, 0, 0, 0, None,
                                 b""), None
    res, saved = _Job(st, src, bool(last), dst_cap, trace, dictionary).run()
    return res, (saved.pack() if saved is not None else None)


def inflate_split(stream: bytes, fmt: int, cuts: Sequence[int], dst_cap: Optional[int] = None):
    """The stream over jobs cut at the byte positions ``cuts``: list of (result, record)."""
    bounds = [0] + sorted(cuts) + [len(stream)]
    out = []
    rec = None
    for k in range(len(bounds) - 1):
        src = stream[bounds[k]:bounds[k + 1]]
        r, saved = inflate_job(src, fmt, dst_cap, first=k == 0, last=k == len(bounds) - 2,
                               record=rec)
        out.append((r, saved))
        if saved is not None:
            rec = saved
        elif k < len(bounds) - 2:
            break
    return out


def parse(stream: bytes, fmt: int) -> List[Tuple[str, int, int]]:
    """Fields of a stream as the decoder takes them: (name, first bit, end bit)."""
    trace: list = []
    inflate_job(stream, fmt, trace=trace)
    return trace
