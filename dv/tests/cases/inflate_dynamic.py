"""Dynamic-Huffman Deflate streams built bit by bit, valid and invalid, for the inflate tests.

Written from RFC 1951 (section 3.2.2 canonical codes, 3.2.5 length and distance codes, 3.2.7
dynamic block header), independently of the reference model: this module has its own bit
writer, canonical code assignment, length-limited code construction (package-merge) and
code-length run-length coding. The writer records the bit offset of every header field and
code-length symbol it writes (``marks``) so that a test can name the bit offset of a fault
from the stimulus itself and compare it with the model's.

A block is described by its literal/length and distance code lengths (or derived from the
items it codes), the code-length symbols that send those lengths (run-length coded here, or
given as a list for faulty streams), the code-length code lengths (derived, or given) and the
items: ("L", byte), ("M", length, distance), ("S", litlen symbol, no extra bits),
("D", distance symbol, no extra bits), ("X", value, nbits) raw bits.
"""

import heapq
import random
import struct
import zlib
from typing import Dict, List, Optional, Sequence, Tuple

# RFC 1951, section 3.2.5.
LEN_BASE = (3, 4, 5, 6, 7, 8, 9, 10, 11, 13, 15, 17, 19, 23, 27, 31, 35, 43, 51, 59, 67, 83, 99,
            115, 131, 163, 195, 227, 258)
LEN_EXTRA = (0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 2, 2, 2, 2, 3, 3, 3, 3, 4, 4, 4, 4, 5, 5, 5, 5,
             0)
DIST_BASE = (1, 2, 3, 4, 5, 7, 9, 13, 17, 25, 33, 49, 65, 97, 129, 193, 257, 385, 513, 769, 1025,
             1537, 2049, 3073, 4097, 6145, 8193, 12289, 16385, 24577)
DIST_EXTRA = (0, 0, 0, 0, 1, 1, 2, 2, 3, 3, 4, 4, 5, 5, 6, 6, 7, 7, 8, 8, 9, 9, 10, 10, 11, 11,
              12, 12, 13, 13)
# RFC 1951, section 3.2.7: order of the code-length code lengths in the header.
CL_ORDER = (16, 17, 18, 0, 8, 7, 9, 6, 10, 5, 11, 4, 12, 3, 13, 2, 14, 1, 15)
EOB = 256
WBITS = {"raw": -15, "zlib": 15, "gzip": 31}


def len_code(n: int) -> Tuple[int, int, int]:
    """(symbol, extra value, extra bits) of a length 3..258."""
    if n == 258:
        return 285, 0, 0
    i = max(k for k in range(28) if LEN_BASE[k] <= n)
    return 257 + i, n - LEN_BASE[i], LEN_EXTRA[i]


def dist_code(d: int) -> Tuple[int, int, int]:
    i = max(k for k in range(30) if DIST_BASE[k] <= d)
    return i, d - DIST_BASE[i], DIST_EXTRA[i]


class BitOut:
    """Bit writer: fields least significant bit first, Huffman codes most significant first."""

    def __init__(self):
        self.acc = 0
        self.pos = 0
        self.marks: List[Tuple[str, int]] = []

    def mark(self, name: str) -> int:
        self.marks.append((name, self.pos))
        return self.pos

    def bits(self, value: int, n: int) -> "BitOut":
        if n:
            if value < 0 or value >> n:
                raise ValueError(f"value {value} does not fit {n} bits")
            self.acc |= value << self.pos
            self.pos += n
        return self

    def code(self, code: int, n: int) -> "BitOut":
        r = 0
        for k in range(n):
            r |= ((code >> k) & 1) << (n - 1 - k)
        return self.bits(r, n)

    def align(self) -> "BitOut":
        self.pos = (self.pos + 7) & ~7
        return self

    def raw_bytes(self, data: bytes) -> "BitOut":
        self.align()
        for b in data:
            self.bits(b, 8)
        return self

    def append_stream(self, data: bytes, nbits: Optional[int] = None) -> "BitOut":
        """The first ``nbits`` bits of a byte string, at the current (any) bit position."""
        nbits = 8 * len(data) if nbits is None else nbits
        v = int.from_bytes(data, "little") & ((1 << nbits) - 1)
        self.acc |= v << self.pos
        self.pos += nbits
        return self

    def value(self) -> bytes:
        return self.acc.to_bytes((self.pos + 7) // 8, "little")

    def where(self, name: str) -> int:
        """Bit offset of the last mark of that name."""
        for n, p in reversed(self.marks):
            if n == name:
                return p
        raise KeyError(name)


def canonical(lengths: Sequence[int]) -> Dict[int, Tuple[int, int]]:
    """Canonical codes of RFC 1951, section 3.2.2: symbol -> (code, length), used symbols."""
    bl_count = [0] * 16
    for n in lengths:
        bl_count[n] += 1
    bl_count[0] = 0
    next_code = [0] * 16
    code = 0
    for bits in range(1, 16):
        code = (code + bl_count[bits - 1]) << 1
        next_code[bits] = code
    out = {}
    for sym, n in enumerate(lengths):
        if n:
            out[sym] = (next_code[n], n)
            next_code[n] += 1
    return out


def kraft(lengths: Sequence[int]) -> int:
    """Sum of 2^(15 - len) over used symbols: 2^15 for a complete code."""
    return sum(1 << (15 - n) for n in lengths if n)


def limited_lengths(freqs: Sequence[int], limit: int) -> List[int]:
    """Optimal code lengths of at most ``limit`` bits for the non-zero frequencies
    (package-merge); a single used symbol gets one bit."""
    used = [(f, s) for s, f in enumerate(freqs) if f]
    out = [0] * len(freqs)
    if not used:
        return out
    if len(used) == 1:
        out[used[0][1]] = 1
        return out
    if len(used) > (1 << limit):
        raise ValueError("too many symbols for the length limit")
    leaves = [(f, [s]) for f, s in sorted(used)]
    packages: List[Tuple[int, List[int]]] = []
    for _ in range(limit - 1):
        merged = sorted(leaves + packages, key=lambda x: x[0])
        packages = [(merged[i][0] + merged[i + 1][0], merged[i][1] + merged[i + 1][1])
                    for i in range(0, len(merged) - 1, 2)]
    # The 2n-2 cheapest items of the last level give the lengths (each appearance is a bit).
    merged = sorted(leaves + packages, key=lambda x: x[0])
    for _, syms in merged[:2 * len(leaves) - 2]:
        for s in syms:
            out[s] += 1
    return out


def random_complete_lengths(rng: random.Random, nsyms: int, nused: int, maxlen: int = 15,
                            must: Sequence[int] = (), deep: bool = False) -> List[int]:
    """Lengths of a random complete prefix code of ``nused`` symbols among ``nsyms`` (every
    symbol of ``must`` included), at most ``maxlen`` bits. ``deep`` splits the deepest leaf
    first, so that codes of ``maxlen`` bits appear."""
    if nused == 1:
        lengths = [0] * nsyms
        lengths[must[0] if must else rng.randrange(nsyms)] = 1
        return lengths
    depths = [1, 1]
    while len(depths) < nused:
        cand = [i for i, d in enumerate(depths) if d < maxlen]
        if deep:
            top = max(depths[i] for i in cand)
            i = next(i for i in cand if depths[i] == top)
        else:
            i = rng.choice(cand)
        d = depths.pop(i)
        depths += [d + 1, d + 1]
    syms = list(must) + rng.sample([s for s in range(nsyms) if s not in must],
                                   nused - len(must))
    rng.shuffle(depths)
    lengths = [0] * nsyms
    for s, d in zip(syms, depths):
        lengths[s] = d
    return lengths


def rle_lengths(lengths: Sequence[int]) -> List[Tuple[int, int]]:
    """Code-length symbols (sym, extra value) for a length sequence (RFC 1951, 3.2.7): 16
    repeats the previous length 3..6 times, 17 zeros 3..10 times, 18 zeros 11..138 times.
    The sequence is coded as one run list, so a run may cross from the literal/length lengths
    into the distance lengths when the caller passes them concatenated."""
    out = []
    i = 0
    n = len(lengths)
    while i < n:
        v = lengths[i]
        run = 1
        while i + run < n and lengths[i + run] == v:
            run += 1
        if v == 0 and run >= 3:
            take = min(run, 138)
            out.append((18, take - 11) if take >= 11 else (17, take - 3))
            i += take
            continue
        out.append((v, 0))
        i += 1
        run -= 1
        while v != 0 and run >= 3:
            take = min(run, 6)
            out.append((16, take - 3))
            i += take
            run -= take
        # A remainder below 3 is sent as literal lengths by the next turns of the loop.
    return out


CL_EXTRA = {16: 2, 17: 3, 18: 7}


class DynBlock:
    """One dynamic block: code lengths, the code-length symbols that send them, the items.

    ``lit_lens`` (HLIT = len - 257 is derived; ``hlit`` overrides the field), ``dist_lens``
    (``hdist`` overrides), ``cl_syms`` (default: run-length coded over the concatenated
    lengths; ``split_runs=True`` codes the two lists separately as zlib does), ``cl_lens``
    (default: limited to 7 bits from the symbol counts), ``hclen`` (default: trailing zero
    lengths in CL_ORDER trimmed, at least 4).
    """

    def __init__(self, items, lit_lens=None, dist_lens=None, cl_syms=None, cl_lens=None,
                 hlit=None, hdist=None, hclen=None, split_runs=False, eob=True):
        self.items = list(items)
        if lit_lens is None or dist_lens is None:
            lf, df = item_freqs(self.items, eob)
            if lit_lens is None:
                lit_lens = limited_lengths(lf, 15)
                if not any(lit_lens):
                    lit_lens[EOB] = 1
                last = max(s for s, n in enumerate(lit_lens) if n)
                lit_lens = lit_lens[:max(257, last + 1)]
            if dist_lens is None:
                dist_lens = limited_lengths(df, 15)
                used = [s for s, n in enumerate(dist_lens) if n]
                dist_lens = dist_lens[:max(1, used[-1] + 1 if used else 1)]
        self.lit_lens = list(lit_lens)
        self.dist_lens = list(dist_lens)
        if cl_syms is None:
            if split_runs:
                cl_syms = rle_lengths(self.lit_lens) + rle_lengths(self.dist_lens)
            else:
                cl_syms = rle_lengths(self.lit_lens + self.dist_lens)
        self.cl_syms = list(cl_syms)
        if cl_lens is None:
            cf = [0] * 19
            for s, _ in self.cl_syms:
                cf[s] += 1
            cl_lens = limited_lengths(cf, 7)
        self.cl_lens = list(cl_lens)
        if hclen is None:
            hclen = 19
            while hclen > 4 and self.cl_lens[CL_ORDER[hclen - 1]] == 0:
                hclen -= 1
        self.hclen = hclen
        self.hlit = len(self.lit_lens) - 257 if hlit is None else hlit
        self.hdist = len(self.dist_lens) - 1 if hdist is None else hdist
        self.eob = eob

    def write(self, out: BitOut, final: bool = False, tag: str = "") -> None:
        """The block at the writer's position; marks are named ``tag`` + field."""
        out.mark(tag + "block")
        out.bits(int(final), 1)
        out.bits(2, 2)
        out.mark(tag + "hlit")
        out.bits(self.hlit, 5)
        out.bits(self.hdist, 5)
        out.bits(self.hclen - 4, 4)
        out.mark(tag + "cl_lens")
        for i in range(self.hclen):
            out.bits(self.cl_lens[CL_ORDER[i]], 3)
        clc = canonical(self.cl_lens)
        for k, (s, ev) in enumerate(self.cl_syms):
            out.mark(f"{tag}cl{k}")
            if s not in clc:
                raise ValueError(f"code-length symbol {s} has no code")
            out.code(*clc[s])
            out.bits(ev, CL_EXTRA.get(s, 0))
        out.mark(tag + "data")
        litc = canonical(self.lit_lens)
        distc = canonical(self.dist_lens)
        for k, it in enumerate(self.items):
            kind = it[0]
            out.mark(f"{tag}item{k}")
            if kind == "L":
                out.code(*litc[it[1]])
            elif kind == "S":
                out.code(*litc[it[1]])
            elif kind == "D":
                out.mark(f"{tag}dist{k}")
                out.code(*distc[it[1]])
            elif kind == "X":
                out.bits(it[1], it[2])
            else:
                s, ev, eb = len_code(it[1])
                out.code(*litc[s])
                out.bits(ev, eb)
                out.mark(f"{tag}dist{k}")
                ds, dv, db = dist_code(it[2])
                out.code(*distc[ds])
                out.bits(dv, db)
        if self.eob:
            out.mark(tag + "eob")
            out.code(*litc[EOB])


def item_freqs(items, eob=True):
    lf = [0] * 286
    df = [0] * 30
    for it in items:
        if it[0] == "L":
            lf[it[1]] += 1
        elif it[0] == "S":
            lf[it[1]] += 1
        elif it[0] == "D":
            df[it[1]] += 1
        elif it[0] == "M":
            lf[len_code(it[1])[0]] += 1
            df[dist_code(it[2])[0]] += 1
    if eob:
        lf[EOB] += 1
    return lf, df


def plain_of(items, history: bytes = b"") -> bytes:
    """The bytes the items decode to after ``history`` (a copy may overlap its output)."""
    out = bytearray(history)
    for it in items:
        if it[0] == "L":
            out.append(it[1])
        elif it[0] == "M":
            n, d = it[1], it[2]
            if d > len(out):
                raise ValueError(f"distance {d} with {len(out)} bytes")
            for _ in range(n):
                out.append(out[-d])
    return bytes(out[len(history):])


def stored(out: BitOut, data: bytes, final: bool = False, nlen=None, tag: str = "") -> None:
    out.mark(tag + "block")
    out.bits(int(final), 1)
    out.bits(0, 2)
    out.align()
    out.mark(tag + "len")
    n = len(data)
    out.bits(n, 16)
    out.bits((n ^ 0xFFFF) if nlen is None else nlen, 16)
    out.raw_bytes(bytes(data))


def items_from_data(rng: random.Random, data: bytes, match_rate: float = 0.3,
                    max_dist: int = 32768, history: int = 0) -> list:
    """Items that code ``data`` (after ``history`` bytes already produced): greedy matches
    found by a small hash of 3-byte prefixes, taken with probability ``match_rate``."""
    items = []
    table: Dict[bytes, int] = {}
    i = 0
    n = len(data)
    while i < n:
        key = data[i:i + 3]
        j = table.get(key)
        if len(key) == 3:
            table[key] = i
        if j is not None and i - j <= max_dist and rng.random() < match_rate:
            ln = 0
            while i + ln < n and ln < 258 and data[j + ln] == data[i + ln]:
                ln += 1
            if ln >= 3:
                items.append(("M", ln, i - j))
                for k in range(i + 1, min(i + ln, n - 2)):
                    table[data[k:k + 3]] = k
                i += ln
                continue
        items.append(("L", data[i]))
        i += 1
    return items


def dynamic_stream(rng: random.Random, data: bytes, block_bytes: int = 4096,
                   match_rate: float = 0.7, split_runs: bool = False) -> bytes:
    """A raw stream of ``data`` in dynamic blocks of about ``block_bytes`` plain bytes each,
    tables from each block's symbol counts; the repeats of the code lengths cross from the
    literal/length lengths into the distance lengths unless ``split_runs``."""
    out = BitOut()
    pos = 0
    n = len(data)
    while True:
        end = min(n, pos + block_bytes)
        # Matches may reach back into earlier blocks: find them over the whole prefix.
        items = _items_range(rng, data, pos, end, match_rate)
        DynBlock(items, split_runs=split_runs).write(out, final=end >= n)
        pos = end
        if pos >= n:
            break
    return out.value()


def _items_range(rng, data, start, end, match_rate):
    items = []
    table: Dict[bytes, int] = {}
    for k in range(max(0, start - 32768), start):
        table[data[k:k + 3]] = k
    i = start
    while i < end:
        key = data[i:i + 3]
        j = table.get(key)
        if len(key) == 3:
            table[key] = i
        if j is not None and i - j <= 32768 and rng.random() < match_rate:
            ln = 0
            while i + ln < end and ln < 258 and data[j + ln] == data[i + ln]:
                ln += 1
            if ln >= 3:
                items.append(("M", ln, i - j))
                for k in range(i + 1, min(i + ln, len(data) - 2)):
                    table[data[k:k + 3]] = k
                i += ln
                continue
        items.append(("L", data[i]))
        i += 1
    return items


def frame(raw: bytes, plain: bytes, fmt: str) -> bytes:
    """A raw stream in a zlib (RFC 1950) or gzip (RFC 1952) frame with its trailer."""
    if fmt == "raw":
        return bytes(raw)
    if fmt == "zlib":
        return b"\x78\x9c" + bytes(raw) + struct.pack(">I", zlib.adler32(plain))
    hdr = b"\x1f\x8b\x08\x00\x00\x00\x00\x00\x00\x03"
    return hdr + bytes(raw) + struct.pack("<II", zlib.crc32(plain), len(plain) & 0xFFFFFFFF)


def zlib_ok(stream: bytes, plain: bytes, fmt: str = "raw") -> bool:
    """Python zlib (the independent implementation) inflates the stream to ``plain``."""
    d = zlib.decompressobj(WBITS[fmt])
    try:
        got = d.decompress(stream) + d.flush()
    except zlib.error:
        return False
    return got == plain and d.eof


def zlib_rejects(stream: bytes, fmt: str = "raw") -> bool:
    """Python zlib reports an error for the stream (before or at its end)."""
    d = zlib.decompressobj(WBITS[fmt])
    try:
        d.decompress(stream)
        d.flush()
    except zlib.error:
        return True
    return not d.eof


def heap_lengths(freqs: Sequence[int]) -> List[int]:
    """Unlimited Huffman code lengths (for stimulus that needs codes longer than 15 bits to
    be cut by the caller)."""
    heap = [(f, i, [s]) for i, (s, f) in enumerate((s, f) for s, f in enumerate(freqs) if f)]
    heapq.heapify(heap)
    out = [0] * len(freqs)
    k = len(heap)
    while len(heap) > 1:
        fa, _, a = heapq.heappop(heap)
        fb, _, b = heapq.heappop(heap)
        for s in a + b:
            out[s] += 1
        heapq.heappush(heap, (fa + fb, k, a + b))
        k += 1
    return out


# ------------------------------------------------------------------------------------------------
# Faulty dynamic blocks, each with the error and bit offset the decompression semantics page
# gives ("Dynamic block header"), the offset taken from the writer's marks.
# ------------------------------------------------------------------------------------------------
PAD = bytes(8)  # bytes after a fault, so that no fault is hidden by the end of the source


def _lens(pairs, n):
    out = [0] * n
    for s, ln in pairs:
        out[s] = ln
    return out


def _prefix(out: BitOut, kind: int) -> bytes:
    """A block before the faulty one: none, a stored block, or a fixed block of ``kind``
    literals (which leaves the faulty block off a byte boundary); returns its plain bytes."""
    if kind < 0:
        return b""
    if kind == 0:
        stored(out, b"pre", tag="pre_")
        return b"pre"
    data = bytes(0x61 + (j % 26) for j in range(kind))
    DynBlock([("L", b) for b in data]).write(out, tag="pre_")
    return data


def _fault(name, kind, build, err):
    """``build(out)`` writes the faulty block and returns the name of the mark at the fault's
    bit offset (or the offset); the case is (name, raw stream, error name, bit offset, plain
    bytes before the fault)."""
    out = BitOut()
    plain = _prefix(out, kind)
    key = build(out)
    off = out.where(key) if isinstance(key, str) else key
    return (f"{name}/pre{kind}", out.value() + PAD, err, off, plain)


def _counts_block(out, hlit, hdist):
    out.mark("block")
    out.bits(1, 1)
    out.bits(2, 2)
    out.mark("hlit")
    out.bits(hlit, 5)
    out.bits(hdist, 5)
    out.bits(15, 4)
    out.bits(0, 32)
    return "hlit"


def dynamic_fault_cases(prefixes=(-1, 0, 3, 5)):
    """(name, raw stream, error name, bit offset, plain bytes decoded before the fault)."""
    cases = []
    ok_lit = _lens([(0x61, 2), (0x62, 2), (256, 2), (257, 2)], 258)
    ok_dist = [1, 1]

    def add(name, build, err):
        for k in prefixes:
            cases.append(_fault(name, k, build, err))

    # HLIT + 257 > 286 or HDIST + 1 > 30: at the HLIT field.
    for hlit, hdist in ((30, 0), (31, 5), (0, 30), (29, 31)):
        add(f"counts_{hlit}_{hdist}", lambda o, a=hlit, b=hdist: _counts_block(o, a, b),
            "BAD_CODE_LENGTHS")
    # Code-length code: oversubscribed, incomplete, all zero (at the bit after its lengths).
    for nm, cl, err in (("cl_over", _lens([(0, 1), (1, 1), (2, 1)], 19), "OVERSUBSCRIBED"),
                        ("cl_over7", _lens([(k, 1) for k in (16, 17, 18)] + [(0, 7)], 19),
                         "OVERSUBSCRIBED"),
                        ("cl_incomplete", _lens([(0, 1), (2, 2)], 19), "INCOMPLETE_CODE"),
                        ("cl_single", _lens([(2, 1)], 19), "INCOMPLETE_CODE"),
                        ("cl_zero", [0] * 19, "INCOMPLETE_CODE")):
        def b(o, cl=cl):
            DynBlock([], lit_lens=ok_lit, dist_lens=ok_dist, cl_syms=[], cl_lens=cl,
                     hclen=19, eob=False).write(o, final=True)
            return "data"
        add(nm, b, err)
    # Symbol 16 first (no previous length): at the symbol 16.
    for ev in (0, 3):
        def b(o, ev=ev):
            syms = [(16, ev)] + rle_lengths(ok_lit + ok_dist)
            DynBlock([], lit_lens=ok_lit, dist_lens=ok_dist, cl_syms=syms,
                     eob=False).write(o, final=True)
            return "cl0"
        add(f"rep16_first_{ev}", b, "BAD_CODE_LENGTHS")
    # Too many lengths: a repeat (16, 17 or 18) that writes past HLIT + 257 + HDIST + 1.
    for sym, ev in ((16, 3), (17, 7), (18, 127), (18, 0)):
        def b(o, sym=sym, ev=ev):
            # Every length but the last, then a repeat of at least three.
            cut = rle_lengths((ok_lit + ok_dist)[:-1])
            DynBlock([], lit_lens=ok_lit, dist_lens=ok_dist, cl_syms=cut + [(sym, ev)],
                     eob=False).write(o, final=True)
            return f"cl{len(cut)}"
        add(f"too_many_{sym}_{ev}", b, "BAD_CODE_LENGTHS")
    # End of block without a code (at the bit after the last code length).
    add("no_eob", lambda o: (DynBlock([], lit_lens=_lens([(0x61, 1), (0x62, 1)], 257),
                                      dist_lens=ok_dist, eob=False).write(o, final=True),
                             "data")[1], "BAD_CODE_LENGTHS")
    # No end of block and an oversubscribed code: the end-of-block check comes first.
    add("no_eob_over", lambda o: (DynBlock([], lit_lens=_lens([(0x61, 1), (0x62, 1), (0x63, 1)],
                                                              257),
                                           dist_lens=ok_dist, eob=False).write(o, final=True),
                                  "data")[1], "BAD_CODE_LENGTHS")
    for nm, lit, dist, err in (
            ("lit_over", _lens([(0x61, 1), (256, 1), (257, 2)], 258), ok_dist, "OVERSUBSCRIBED"),
            ("lit_over15", _lens([(0x61, 1), (256, 1), (257, 15)], 258), ok_dist,
             "OVERSUBSCRIBED"),
            ("lit_incomplete", _lens([(0x61, 1), (256, 2)], 257), ok_dist, "INCOMPLETE_CODE"),
            ("lit_incomplete15", _lens([(0x61, 1), (256, 2), (257, 15)], 258), ok_dist,
             "INCOMPLETE_CODE"),
            ("lit_single2", _lens([(256, 2)], 257), ok_dist, "INCOMPLETE_CODE"),
            ("dist_over", ok_lit, [1, 1, 1], "OVERSUBSCRIBED"),
            ("dist_incomplete", ok_lit, [1, 2], "INCOMPLETE_CODE"),
            ("dist_single2", ok_lit, [0, 2], "INCOMPLETE_CODE"),
            ("lit_inc_dist_over", _lens([(0x61, 1), (256, 2)], 257), [1, 1, 1],
             "INCOMPLETE_CODE")):
        add(nm, lambda o, lit=lit, dist=dist: (DynBlock([], lit_lens=lit, dist_lens=dist,
                                                        eob=False).write(o, final=True),
                                               "data")[1], err)
    # Bit patterns that are no code: the single one-bit codes and the empty distance code.
    one_eob = _lens([(256, 1)], 257)
    add("lit_single_bad", lambda o: (DynBlock([("X", 1, 1)], lit_lens=one_eob, dist_lens=[0],
                                              eob=False).write(o, final=True), "item0")[1],
        "BAD_LITLEN_SYM")
    lit3 = _lens([(0x61, 2), (0x62, 2), (256, 2), (257, 2)], 258)
    add("dist_single_bad", lambda o: (DynBlock([("L", 0x61), ("S", 257), ("X", 1, 1)],
                                               lit_lens=lit3, dist_lens=[0, 1],
                                               eob=False).write(o, final=True), "item2")[1],
        "BAD_DIST_SYM")
    # No distance code: the error is at the bit after the length code.
    add("dist_empty_bad", lambda o: (DynBlock([("L", 0x61), ("S", 257)], lit_lens=lit3,
                                              dist_lens=[0], eob=False).write(o, final=True),
                                     o.pos)[1], "BAD_DIST_SYM")
    # A distance beyond the bytes produced, in a dynamic block.
    add("too_far", lambda o: (DynBlock([("L", 0x61), ("L", 0x62), ("M", 3, 40)])
                              .write(o, final=True), "dist2")[1], "DIST_TOO_FAR")
    # Literals decoded before the fault inside the faulty block.
    before = {"too_far": b"ab", "dist_single_bad": b"a", "dist_empty_bad": b"a"}
    for i, c in enumerate(cases):
        extra = before.get(c[0].split("/")[0], b"")
        cases[i] = c[:4] + (c[4] + extra,)
    return cases


def gzip_with_fields(plain: bytes, raw: bytes, extra: bytes = b"AB\x05\x00vwxyz",
                     name: bytes = b"stream.bin", comment: bytes = b"split over jobs") -> bytes:
    """A gzip member (RFC 1952) with FTEXT, FHCRC, FEXTRA, FNAME and FCOMMENT around ``raw``."""
    flg = 0x1F
    hdr = bytearray([0x1F, 0x8B, 8, flg]) + struct.pack("<I", 0x5EED1234) + bytes([2, 3])
    hdr += struct.pack("<H", len(extra)) + extra + name + b"\x00" + comment + b"\x00"
    hdr += struct.pack("<H", zlib.crc32(bytes(hdr)) & 0xFFFF)
    return bytes(hdr) + bytes(raw) + struct.pack("<II", zlib.crc32(plain),
                                                 len(plain) & 0xFFFFFFFF)
