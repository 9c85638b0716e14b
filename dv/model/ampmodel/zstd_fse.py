"""Entropy tables of the Zstandard model: FSE table descriptions and decoding tables, the
backward bitstream, and Huffman literal tables ("Zstandard Compression Format", sections "FSE
Table Description", "From normalized distribution to decoding tables", "Huffman Tree
Description" and "Huffman-coded Streams"). Error codes and offsets follow the formats page,
"Zstandard errors and offsets".
"""

from typing import List, Tuple

from .codes import ZstdErr

HUF_MAX_BITS = 11  # longest Huffman code
HUF_WEIGHT_LOG_MAX = 6  # accuracy log limit of the FSE table of the Huffman weights
HUF_MAX_WEIGHTS = 255  # weights decoded from an FSE-coded description, at most


class ZstdError(Exception):
    """A Zstandard data error: its code and the bit offset in the job's source."""

    def __init__(self, err: int, bit_offset: int, why: str = "") -> None:
        super().__init__(f"{err.name} at bit {bit_offset}: {why}")
        self.err = err
        self.bit_offset = bit_offset


class BackBits:
    """A backward bitstream: the bytes ``src[start:end]``, read from the bit below the final
    1-bit of the last byte down to bit 0 of the first byte. Every error in it is reported at
    the stream's first bit (``8 * start``)."""

    def __init__(self, src: bytes, start: int, end: int) -> None:
        self.data = bytes(src[start:end])
        self.off = 8 * start
        if not self.data or self.data[-1] == 0:
            raise ZstdError(ZstdErr.ZSTD_BITSTREAM, self.off, "empty stream or last byte zero")
        self.pos = 8 * (len(self.data) - 1) + self.data[-1].bit_length() - 1

    def _peek_at(self, pos: int, n: int) -> int:
        """``n`` bits whose lowest is bit ``pos``; bits below the stream's start read as 0."""
        if n == 0:
            return 0
        if pos < 0:
            return self._peek_at(0, n + pos) << -pos if n + pos > 0 else 0
        b = pos >> 3
        e = (pos + n + 7) >> 3
        return (int.from_bytes(self.data[b:e], "little") >> (pos & 7)) & ((1 << n) - 1)

    def read(self, n: int) -> int:
        """``n`` bits (most significant first in stream order); past the start is an error."""
        if n > self.pos:
            raise ZstdError(ZstdErr.ZSTD_BITSTREAM, self.off, "read past the stream's start")
        self.pos -= n
        return self._peek_at(self.pos, n)

    def read_zero_fill(self, n: int) -> Tuple[int, bool]:
        """``n`` bits, those past the start read as 0; also whether the start was passed (the
        end condition of the Huffman weights' FSE stream)."""
        v = self._peek_at(self.pos - n, n)
        self.pos -= n
        return v, self.pos < 0

    def peek(self, n: int) -> int:
        return self._peek_at(self.pos - n, n)

    def skip(self, n: int) -> None:
        if n > self.pos:
            raise ZstdError(ZstdErr.ZSTD_BITSTREAM, self.off, "read past the stream's start")
        self.pos -= n

    def check_end(self) -> None:
        """The stream must be consumed to its first bit exactly."""
        if self.pos != 0:
            raise ZstdError(ZstdErr.ZSTD_BITSTREAM, self.off,
                            f"{self.pos} bits left at the stream's end")


def read_fse_description(src: bytes, start: int, end: int, max_log: int,
                         max_sym: int) -> Tuple[List[int], int, int]:
    """An FSE table description at byte ``start`` (it may not reach byte ``end``).

    Returns (normalized probabilities, accuracy log, bytes used). Every fault is ZSTD_FSE at
    the description's first bit: accuracy log above ``max_log``, a description running past
    ``end``, probabilities that do not sum to ``1 << log`` by symbol ``max_sym`` (a
    probability, zero or not, above ``max_sym``), fewer than two symbols of nonzero
    probability.
    """
    off = 8 * start
    limit = 8 * (end - start)
    data = bytes(src[start:end])
    val = int.from_bytes(data, "little")
    bitpos = 0

    def bits(n: int) -> int:
        nonlocal bitpos
        if bitpos + n > limit:
            raise ZstdError(ZstdErr.ZSTD_FSE, off, "description runs past its section")
        v = (val >> bitpos) & ((1 << n) - 1)
        bitpos += n
        return v

    def peek(n: int) -> int:
        return (val >> bitpos) & ((1 << n) - 1)

    log = bits(4) + 5
    if log > max_log:
        raise ZstdError(ZstdErr.ZSTD_FSE, off, f"accuracy log {log} above {max_log}")
    total = 1 << log
    allocated = 0
    probs: List[int] = []
    while allocated < total:
        upper = total - allocated + 1  # largest value: probability remaining + 1
        nb = upper.bit_length()  # smallest T with (1 << T) > upper
        low_count = (1 << nb) - 1 - upper
        small = peek(nb - 1)
        if small < low_count:
            value = bits(nb - 1)
        else:
            value = bits(nb)
            if value >= 1 << (nb - 1):
                value -= low_count
        prob = value - 1
        probs.append(prob)
        allocated += 1 if prob == -1 else prob
        if prob == 0:
            while True:
                rep = bits(2)
                probs.extend([0] * rep)
                if rep != 3:
                    break
        if len(probs) > max_sym + 1:
            raise ZstdError(ZstdErr.ZSTD_FSE, off, "a probability above the last symbol")
    if allocated != total:
        raise ZstdError(ZstdErr.ZSTD_FSE, off, "probabilities do not sum")
    if sum(1 for p in probs if p != 0) < 2:
        raise ZstdError(ZstdErr.ZSTD_FSE, off, "fewer than two symbols")
    return probs, log, (bitpos + 7) >> 3


class FseTable:
    """FSE decoding table: per state its symbol, bit count and baseline."""

    def __init__(self, probs: List[int], log: int) -> None:
        size = 1 << log
        self.log = log
        sym = [0] * size
        high = size - 1
        for s, p in enumerate(probs):
            if p == -1:
                sym[high] = s
                high -= 1
        step = (size >> 1) + (size >> 3) + 3
        pos = 0
        for s, p in enumerate(probs):
            for _ in range(max(p, 0)):
                sym[pos] = s
                pos = (pos + step) & (size - 1)
                while pos > high:
                    pos = (pos + step) & (size - 1)
        nxt = [1 if p == -1 else p for p in probs]
        self.sym = sym
        self.nbits = [0] * size
        self.base = [0] * size
        for u in range(size):
            s = sym[u]
            x = nxt[s]
            nxt[s] += 1
            nb = log - (x.bit_length() - 1)
            self.nbits[u] = nb
            self.base[u] = (x << nb) - size

    @classmethod
    def rle(cls, symbol: int) -> "FseTable":
        t = cls.__new__(cls)
        t.log = 0
        t.sym = [symbol]
        t.nbits = [0]
        t.base = [0]
        return t


class HufTable:
    """Huffman literal table from its weights: ``max_bits`` and a lookup of
    ``1 << max_bits`` entries of (symbol, code length)."""

    def __init__(self, weights: List[int], off: int) -> None:
        """``weights``: the described weights (the last symbol's is deduced here); ``off``:
        the description's first bit, where every fault is reported (ZSTD_HUFFMAN)."""
        if len(weights) > HUF_MAX_WEIGHTS:
            raise ZstdError(ZstdErr.ZSTD_HUFFMAN, off, "too many weights")
        if any(w > HUF_MAX_BITS for w in weights):
            raise ZstdError(ZstdErr.ZSTD_HUFFMAN, off, "weight above 11")
        total = sum(1 << (w - 1) for w in weights if w)
        if total == 0:
            raise ZstdError(ZstdErr.ZSTD_HUFFMAN, off, "all weights zero")
        max_bits = total.bit_length()  # the next power of 2 above total
        rest = (1 << max_bits) - total
        if max_bits > HUF_MAX_BITS:
            raise ZstdError(ZstdErr.ZSTD_HUFFMAN, off, "tree deeper than 11 bits")
        if rest & (rest - 1):
            raise ZstdError(ZstdErr.ZSTD_HUFFMAN, off, "last weight is not a power of 2")
        w = list(weights) + [rest.bit_length()]
        if sum(1 for x in w if x) < 2 or 1 not in w:
            raise ZstdError(ZstdErr.ZSTD_HUFFMAN, off, "fewer than two symbols or no weight 1")
        self.max_bits = max_bits
        size = 1 << max_bits
        self.sym = [0] * size
        self.nbits = [0] * size
        # Codes in ascending order from the lowest weight; a code of length n fills
        # 1 << (max_bits - n) lookup entries.
        pos = 0
        for weight in range(1, max_bits + 1):
            n = max_bits + 1 - weight
            span = 1 << (max_bits - n)
            for s, ws in enumerate(w):
                if ws == weight:
                    for i in range(pos, pos + span):
                        self.sym[i] = s
                        self.nbits[i] = n
                    pos += span

    def decode(self, bs: BackBits, count: int) -> bytes:
        out = bytearray(count)
        mb = self.max_bits
        sym = self.sym
        nbits = self.nbits
        for i in range(count):
            k = bs.peek(mb)
            out[i] = sym[k]
            bs.skip(nbits[k])
        bs.check_end()
        return bytes(out)


def read_huffman_description(src: bytes, start: int, end: int) -> Tuple[HufTable, int]:
    """A Huffman_Tree_Description at byte ``start`` within a literals section ending at
    ``end``. Returns the table and the description's size in bytes. Faults: ZSTD_HUFFMAN at
    the header byte's first bit (a description past ``end``, bad weights); the FSE-coded
    weights' own description faults are ZSTD_FSE at that description, their bitstream's are
    ZSTD_BITSTREAM."""
    off = 8 * start
    if start >= end:
        raise ZstdError(ZstdErr.ZSTD_HUFFMAN, off, "no description")
    hb = src[start]
    if hb >= 128:
        nw = hb - 127
        size = 1 + (nw + 1) // 2
        if start + size > end:
            raise ZstdError(ZstdErr.ZSTD_HUFFMAN, off, "direct weights past the section")
        weights = []
        for i in range(nw):
            b = src[start + 1 + i // 2]
            weights.append(b >> 4 if i % 2 == 0 else b & 15)
        return HufTable(weights, off), size
    size = 1 + hb
    if hb == 0 or start + size > end:
        raise ZstdError(ZstdErr.ZSTD_HUFFMAN, off, "FSE-coded weights past the section")
    probs, log, used = read_fse_description(src, start + 1, start + size, HUF_WEIGHT_LOG_MAX,
                                            HUF_MAX_BITS)
    table = FseTable(probs, log)
    bs = BackBits(src, start + 1 + used, start + size)
    s1 = bs.read(log)
    s2 = bs.read(log)
    weights: List[int] = []
    states = [s1, s2]
    # Two interleaved states; when a state update passes the stream's start, the other
    # state's symbol is the last weight.
    while True:
        for k in (0, 1):
            st = states[k]
            weights.append(table.sym[st])
            if len(weights) > HUF_MAX_WEIGHTS:
                raise ZstdError(ZstdErr.ZSTD_HUFFMAN, off, "more than 255 weights")
            v, over = bs.read_zero_fill(table.nbits[st])
            states[k] = table.base[st] + v
            if over:
                weights.append(table.sym[states[1 - k]])
                return HufTable(weights, off), size

