"""Reference decoder of Zstandard jobs (format 4, decompress only), written from "Zstandard
Compression Format" and the formats page ("LZ4 and Zstandard jobs", "Zstandard errors and
offsets").

``zstd_job(src, dst_cap)`` decodes the job's source (one or more frames, skippable frames
skipped) and returns a ``JobResult``: status, error code, bit offset of the first bad field,
bytes consumed and produced, the record's checksum (low 32 bits of the XXH64 of the output)
and the output. Errors are raised in the order the decoder reads the fields (stream order);
the formats page gives each code's condition and offset.
"""

from dataclasses import dataclass, field
from typing import Dict, List, Optional

from .codes import Err, Status, ZstdErr
from .job import JobResult
from .xxh64 import xxh64
from .zstd_fse import BackBits, FseTable, HufTable, ZstdError, read_fse_description
from .zstd_fse import read_huffman_description

MAGIC = 0xFD2FB528
SKIP_MAGIC_MIN = 0x184D2A50
SKIP_MAGIC_MAX = 0x184D2A5F
WINDOW_MAX = 8 << 20  # largest Window_Size a job may name
BLOCK_MAX = 128 << 10  # Block_Maximum_Size is at most this
MASK32 = (1 << 32) - 1
LIT_4_STREAMS_MIN = 6  # fewest literals in four streams (the reference library's limit)

BLOCK_RAW, BLOCK_RLE, BLOCK_COMPRESSED, BLOCK_RESERVED = range(4)
LIT_RAW, LIT_RLE, LIT_COMPRESSED, LIT_TREELESS = range(4)
MODE_PREDEFINED, MODE_RLE, MODE_FSE, MODE_REPEAT = range(4)

LL_BASE = list(range(16)) + [16, 18, 20, 22, 24, 28, 32, 40, 48, 64, 128, 256, 512, 1024,
                             2048, 4096, 8192, 16384, 32768, 65536]
LL_BITS = [0] * 16 + [1, 1, 1, 1, 2, 2, 3, 3, 4, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16]
ML_BASE = [m + 3 for m in range(32)] + [35, 37, 39, 41, 43, 47, 51, 59, 67, 83, 99, 131, 259,
                                        515, 1027, 2051, 4099, 8195, 16387, 32771, 65539]
ML_BITS = [0] * 32 + [1, 1, 1, 1, 2, 2, 3, 3, 4, 4, 5, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16]
LL_DEFAULT = [4, 3, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 1, 1, 1, 2, 2, 2, 2, 2, 2, 2, 2, 2, 3, 2,
              1, 1, 1, 1, 1, -1, -1, -1, -1]
ML_DEFAULT = [1, 4, 3, 2, 2, 2, 2, 2, 2] + [1] * 37 + [-1] * 7
OF_DEFAULT = [1, 1, 1, 1, 1, 1, 2, 2, 2] + [1] * 15 + [-1] * 5

# (name, accuracy log limit, largest symbol, default distribution, default log) per kind.
LL, OF, ML = "ll", "of", "ml"
KINDS = {
    LL: (9, 35, LL_DEFAULT, 6),
    OF: (8, 31, OF_DEFAULT, 5),
    ML: (9, 52, ML_DEFAULT, 6),
}
MODE_SHIFT = {LL: 6, OF: 4, ML: 2}  # bit of its mode field in Symbol_Compression_Modes
DEFAULT_TABLES = {k: FseTable(v[2], v[3]) for k, v in KINDS.items()}


@dataclass
class Stats:
    """What the decoder met, for the self-tests' reach counts."""

    counts: Dict[str, int] = field(default_factory=dict)

    def hit(self, name: str, n: int = 1) -> None:
        self.counts[name] = self.counts.get(name, 0) + n


class _Capacity(Exception):
    """Output past dst_cap."""


class _Frame:
    """Decoding state of one frame: window, tables kept for repeat modes, repeat offsets."""

    def __init__(self, window: int) -> None:
        self.window = window
        self.block_max = min(window, BLOCK_MAX)
        self.huf: Optional[HufTable] = None
        self.tables: Dict[str, Optional[FseTable]] = {LL: None, OF: None, ML: None}
        self.rep = [1, 4, 8]
        self.start = 0  # job output offset of the frame's first byte


class ZstdDecoder:
    def __init__(self, src: bytes, dst_cap: int, stats: Optional[Stats] = None) -> None:
        self.src = bytes(src)
        self.cap = dst_cap
        self.out = bytearray()
        self.stats = stats if stats is not None else Stats()
        self.consumed = 0  # end of the last complete block, frame trailer or skippable frame
        self.good_out = 0  # output length at that point

    # -- source access -------------------------------------------------------------------
    def need(self, pos: int, n: int) -> None:
        if pos + n > len(self.src):
            raise ZstdError(Err.TRUNCATED, 8 * len(self.src), "input ends inside a field")

    def le(self, pos: int, n: int) -> int:
        self.need(pos, n)
        return int.from_bytes(self.src[pos:pos + n], "little")

    def _complete(self, pos: int) -> None:
        self.consumed = pos
        self.good_out = len(self.out)

    # -- output --------------------------------------------------------------------------
    def emit(self, data: bytes) -> None:
        room = self.cap - len(self.out)
        if len(data) > room:
            self.out += data[:max(room, 0)]
            raise _Capacity()
        self.out += data

    def copy_match(self, off: int, length: int) -> None:
        room = self.cap - len(self.out)
        n = min(length, max(room, 0))
        o = self.out
        start = len(o) - off
        if off >= n:
            o += o[start:start + n]
        else:
            for i in range(n):
                o.append(o[start + i])
        if n < length:
            raise _Capacity()

    # -- job -----------------------------------------------------------------------------
    def run(self) -> JobResult:
        try:
            pos = 0
            if not self.src:
                raise ZstdError(Err.TRUNCATED, 0, "no frame")
            while pos < len(self.src):
                pos = self.frame(pos)
        except ZstdError as e:
            out = bytes(self.out[:self.good_out])
            return JobResult(Status.DATA_ERR, e.err, e.bit_offset, self.consumed, len(out),
                             xxh64(out) & MASK32, out)
        except _Capacity:
            out = bytes(self.out)
            return JobResult(Status.OUTPUT_OVERFLOW, Err.OUTPUT_FULL, 0, None, len(out), None,
                             out)
        out = bytes(self.out)
        return JobResult(Status.OK, Err.NONE, 0, len(self.src), len(out), xxh64(out) & MASK32,
                         out)

    def frame(self, pos: int) -> int:
        magic = self.le(pos, 4)
        if SKIP_MAGIC_MIN <= magic <= SKIP_MAGIC_MAX:
            size = self.le(pos + 4, 4)
            self.need(pos + 8, size)
            self.stats.hit("skippable_frame")
            self._complete(pos + 8 + size)
            return pos + 8 + size
        if magic != MAGIC:
            raise ZstdError(ZstdErr.ZSTD_MAGIC, 8 * pos, f"magic {magic:#010x}")
        p = pos + 4
        fhd = self.le(p, 1)
        if fhd & 0x08:
            raise ZstdError(ZstdErr.ZSTD_RESERVED, 8 * p + 3, "Reserved_bit set")
        fcs_flag = fhd >> 6
        single = (fhd >> 5) & 1
        has_checksum = (fhd >> 2) & 1
        did_size = (0, 1, 2, 4)[fhd & 3]
        fcs_size = (1 if single else 0, 2, 4, 8)[fcs_flag]
        p += 1
        window = None
        if not single:
            wd = self.le(p, 1)
            wlog = 10 + (wd >> 3)
            window = (1 << wlog) + ((1 << wlog) >> 3) * (wd & 7)
            if window > WINDOW_MAX:
                raise ZstdError(ZstdErr.ZSTD_WINDOW, 8 * p, f"Window_Size {window}")
            p += 1
        if did_size:
            did = self.le(p, did_size)
            if did:
                raise ZstdError(ZstdErr.ZSTD_DICT_ID, 8 * p, f"Dictionary_ID {did}")
            p += did_size
        fcs = None
        fcs_at = 8 * p
        if fcs_size:
            fcs = self.le(p, fcs_size) + (256 if fcs_size == 2 else 0)
            if single and fcs > WINDOW_MAX:
                raise ZstdError(ZstdErr.ZSTD_WINDOW, fcs_at, f"single segment of {fcs} bytes")
            p += fcs_size
        if single:
            window = fcs
            self.stats.hit("single_segment")
        else:
            self.stats.hit("window_descriptor")
        self.stats.hit("content_size" if fcs is not None else "no_content_size")
        fr = _Frame(window)
        fr.start = len(self.out)
        self._complete(p)
        while True:
            last, p = self.block(fr, p)
            self._complete(p)
            if last:
                break
        produced = len(self.out) - fr.start
        if fcs is not None and produced != fcs:
            raise ZstdError(ZstdErr.ZSTD_CONTENT_SIZE, fcs_at,
                            f"frame output {produced}, content size {fcs}")
        if has_checksum:
            self.stats.hit("checksum")
            want = self.le(p, 4)
            got = xxh64(bytes(self.out[fr.start:])) & MASK32
            if want != got:
                raise ZstdError(ZstdErr.ZSTD_CHECKSUM, 8 * p, f"{got:#x} != {want:#x}")
            p += 4
            self._complete(p)
        self.stats.hit("frame")
        return p

    def block(self, fr: _Frame, p: int):
        hdr = self.le(p, 3)
        last = hdr & 1
        btype = (hdr >> 1) & 3
        bsize = hdr >> 3
        size_at = 8 * p + 3
        if btype == BLOCK_RESERVED:
            raise ZstdError(ZstdErr.ZSTD_RESERVED, 8 * p + 1, "Block_Type 3")
        if bsize > fr.block_max:
            raise ZstdError(ZstdErr.ZSTD_BLOCK_SIZE, size_at,
                            f"Block_Size {bsize} above {fr.block_max}")
        c = p + 3
        if btype == BLOCK_RAW:
            self.need(c, bsize)
            self.stats.hit("block_raw")
            self.emit(self.src[c:c + bsize])
            return last, c + bsize
        if btype == BLOCK_RLE:
            self.need(c, 1)
            self.stats.hit("block_rle")
            self.emit(self.src[c:c + 1] * bsize)
            return last, c + 1
        self.need(c, bsize)
        self.stats.hit("block_compressed")
        self.compressed(fr, c, c + bsize, size_at)
        return last, c + bsize

    # -- compressed block ----------------------------------------------------------------
    def compressed(self, fr: _Frame, p: int, end: int, size_at: int) -> None:
        def short(what: str) -> ZstdError:
            return ZstdError(ZstdErr.ZSTD_BLOCK_SIZE, size_at, f"{what} past the block's end")

        lits, p = self.literals(fr, p, end, short)
        # Sequences_Section_Header
        if p >= end:
            raise short("sequences section header")
        b0 = self.src[p]
        if b0 < 128:
            nseq, hl = b0, 1
        elif b0 < 255:
            if p + 2 > end:
                raise short("Number_of_Sequences")
            nseq, hl = ((b0 - 128) << 8) + self.src[p + 1], 2
        else:
            if p + 3 > end:
                raise short("Number_of_Sequences")
            nseq, hl = self.src[p + 1] + (self.src[p + 2] << 8) + 0x7F00, 3
        p += hl
        if nseq == 0:
            if p != end:
                raise ZstdError(ZstdErr.ZSTD_BLOCK_SIZE, size_at, "bytes after an empty sequences "
                                "section")
            self.stats.hit("no_sequences")
            self._block_out(fr, len(lits), size_at)
            self.emit(lits)
            return
        if p >= end:
            raise short("Symbol_Compression_Modes")
        modes = self.src[p]
        modes_at = 8 * p
        if modes & 3:
            raise ZstdError(ZstdErr.ZSTD_RESERVED, modes_at, "Symbol_Compression_Modes bits 1:0")
        p += 1
        tables = {}
        for kind in (LL, OF, ML):
            mode = (modes >> MODE_SHIFT[kind]) & 3
            max_log, max_sym, _, _ = KINDS[kind]
            self.stats.hit(f"seq_{kind}_{('predefined', 'rle', 'fse', 'repeat')[mode]}")
            if mode == MODE_PREDEFINED:
                t = DEFAULT_TABLES[kind]
            elif mode == MODE_RLE:
                if p >= end:
                    raise short("RLE symbol")
                if self.src[p] > max_sym:
                    raise ZstdError(ZstdErr.ZSTD_FSE, 8 * p, f"RLE symbol {self.src[p]}")
                t = FseTable.rle(self.src[p])
                p += 1
            elif mode == MODE_FSE:
                probs, log, used = read_fse_description(self.src, p, end, max_log, max_sym)
                t = FseTable(probs, log)
                p += used
            else:
                t = fr.tables[kind]
                if t is None:
                    raise ZstdError(ZstdErr.ZSTD_FSE, modes_at + MODE_SHIFT[kind],
                                    "repeat mode without an earlier table")
            tables[kind] = t
            fr.tables[kind] = t
        self.sequences(fr, lits, nseq, tables, p, end, size_at)

    def _block_out(self, fr: _Frame, n: int, size_at: int) -> None:
        if n > fr.block_max:
            raise ZstdError(ZstdErr.ZSTD_BLOCK_SIZE, size_at, "block output above its maximum")

    def literals(self, fr: _Frame, p: int, end: int, short):
        if p >= end:
            raise short("literals section header")
        b0 = self.src[p]
        ltype = b0 & 3
        sf = (b0 >> 2) & 3
        if ltype in (LIT_RAW, LIT_RLE):
            if sf in (0, 2):
                hl, regen, regen_bit = 1, b0 >> 3, 3
            elif sf == 1:
                hl, regen_bit = 2, 4
            else:
                hl, regen_bit = 3, 4
            if p + hl > end:
                raise short("literals section header")
            if hl > 1:
                regen = int.from_bytes(self.src[p:p + hl], "little") >> 4
            if regen > fr.block_max:
                raise ZstdError(ZstdErr.ZSTD_BLOCK_SIZE, 8 * p + regen_bit, "Regenerated_Size")
            q = p + hl
            if ltype == LIT_RAW:
                if q + regen > end:
                    raise short("raw literals")
                self.stats.hit("lit_raw")
                return self.src[q:q + regen], q + regen
            if q + 1 > end:
                raise short("RLE literal")
            self.stats.hit("lit_rle")
            return self.src[q:q + 1] * regen, q + 1
        hl, field_bits = ((3, 10), (3, 10), (4, 14), (5, 18))[sf]
        streams = 1 if sf == 0 else 4
        if p + hl > end:
            raise short("literals section header")
        v = int.from_bytes(self.src[p:p + hl], "little")
        mask = (1 << field_bits) - 1
        regen = (v >> 4) & mask
        csize = (v >> (4 + field_bits)) & mask
        if regen > fr.block_max:
            raise ZstdError(ZstdErr.ZSTD_BLOCK_SIZE, 8 * p + 4, "Regenerated_Size")
        q = p + hl
        lend = q + csize
        if lend > end:
            raise ZstdError(ZstdErr.ZSTD_BLOCK_SIZE, 8 * p + 4 + field_bits, "Compressed_Size "
                            "past the block's end")
        if streams == 4 and regen < LIT_4_STREAMS_MIN:
            raise ZstdError(ZstdErr.ZSTD_HUFFMAN, 8 * p, "four streams for fewer than 6 literals")
        if ltype == LIT_COMPRESSED:
            fr.huf, used = read_huffman_description(self.src, q, lend)
            self.stats.hit("huf_direct" if self.src[q] >= 128 else "huf_fse")
            q += used
            self.stats.hit("lit_huffman")
        else:
            if fr.huf is None:
                raise ZstdError(ZstdErr.ZSTD_HUFFMAN, 8 * p, "treeless literals without a table")
            self.stats.hit("lit_treeless")
        huf = fr.huf
        if streams == 1:
            self.stats.hit("lit_1_stream")
            return huf.decode(BackBits(self.src, q, lend), regen), lend
        self.stats.hit("lit_4_streams")
        jt = 8 * q
        if q + 6 > lend:
            raise ZstdError(ZstdErr.ZSTD_BITSTREAM, jt, "jump table past the literals")
        s1, s2, s3 = (int.from_bytes(self.src[q + 2 * i:q + 2 * i + 2], "little")
                      for i in range(3))
        q += 6
        if q + s1 + s2 + s3 > lend:
            raise ZstdError(ZstdErr.ZSTD_BITSTREAM, jt, "jump table past the literals")
        per = (regen + 3) // 4
        bounds = [q, q + s1, q + s1 + s2, q + s1 + s2 + s3, lend]
        counts = [per, per, per, regen - 3 * per]
        out = b"".join(huf.decode(BackBits(self.src, bounds[i], bounds[i + 1]), counts[i])
                       for i in range(4))
        return out, lend

    def sequences(self, fr: _Frame, lits: bytes, nseq: int, t, p: int, end: int,
                  size_at: int) -> None:
        bs = BackBits(self.src, p, end)
        at = bs.off
        ll_t, of_t, ml_t = t[LL], t[OF], t[ML]
        s_ll = bs.read(ll_t.log)
        s_of = bs.read(of_t.log)
        s_ml = bs.read(ml_t.log)
        lit_pos = 0
        block_out = 0
        rep = fr.rep
        for i in range(nseq):
            of_code = of_t.sym[s_of]
            ll_code = ll_t.sym[s_ll]
            ml_code = ml_t.sym[s_ml]
            ofv = (1 << of_code) + bs.read(of_code)
            ml = ML_BASE[ml_code] + bs.read(ML_BITS[ml_code])
            ll = LL_BASE[ll_code] + bs.read(LL_BITS[ll_code])
            if i != nseq - 1:
                s_ll = ll_t.base[s_ll] + bs.read(ll_t.nbits[s_ll])
                s_ml = ml_t.base[s_ml] + bs.read(ml_t.nbits[s_ml])
                s_of = of_t.base[s_of] + bs.read(of_t.nbits[s_of])
            # Offset and repeat offsets ("Repeat offsets").
            if ofv > 3:
                off = ofv - 3
                rep = [off, rep[0], rep[1]]
            else:
                idx = ofv - 1 + (1 if ll == 0 else 0)
                self.stats.hit(f"repeat_{idx}")
                if idx == 0:
                    off = rep[0]
                elif idx == 1:
                    off = rep[1]
                    rep = [rep[1], rep[0], rep[2]]
                elif idx == 2:
                    off = rep[2]
                    rep = [rep[2], rep[0], rep[1]]
                else:
                    off = rep[0] - 1
                    rep = [off, rep[0], rep[1]]
            # Execution: literals, then the match.
            if ll > len(lits) - lit_pos:
                raise ZstdError(ZstdErr.ZSTD_LIT_COUNT, at, "literals length past the literals")
            block_out += ll
            self._block_out(fr, block_out, size_at)
            self.emit(lits[lit_pos:lit_pos + ll])
            lit_pos += ll
            if off == 0:
                raise ZstdError(ZstdErr.ZSTD_OFFSET, at, "offset 0")
            if off > fr.window:
                raise ZstdError(ZstdErr.ZSTD_OFFSET, at, f"offset {off} past the window")
            if off > len(self.out) - fr.start:
                raise ZstdError(ZstdErr.ZSTD_OFFSET, at, f"offset {off} before the frame's output")
            block_out += ml
            self._block_out(fr, block_out, size_at)
            self.copy_match(off, ml)
        bs.check_end()
        fr.rep = rep
        self.stats.hit("sequences", nseq)
        rest = lits[lit_pos:]
        block_out += len(rest)
        self._block_out(fr, block_out, size_at)
        self.emit(rest)


def zstd_job(src: bytes, dst_cap: int, stats: Optional[Stats] = None) -> JobResult:
    """Expected result of a Zstandard decompress job on ``src`` with ``dst_cap``."""
    return ZstdDecoder(src, dst_cap, stats).run()


def expected_zstd(desc, src: bytes, stats: Optional[Stats] = None) -> JobResult:
    """Expected result of a valid Zstandard descriptor ``desc`` on its source bytes."""
    return zstd_job(src, desc.dst_cap, stats)


__all__: List[str] = ["Stats", "ZstdError", "expected_zstd", "zstd_job"]
