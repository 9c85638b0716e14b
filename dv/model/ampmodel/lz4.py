"""LZ4 block jobs, both directions (formats page, "LZ4 and Zstandard jobs").

Compression follows the compression algorithm page, section "LZ4 compression": the job runs
whole as one segment through the lane's match search and selection at its level
(``compress.tokenize``) with the LZ4 rules as parameters (minimum match 4, a match only where
at least 12 bytes are left, the length limit 5 bytes before the end), then the sequence
formatter merges a match that directly follows a match of the same distance into one and
writes the sequences: token, literal-length bytes, literals, 2-byte little-endian offset,
match-length bytes; the last sequence has literals only.

Decompression follows the inflate lane page, section "LZ4 decoder" ("LZ4 Block Format
Description", "Compressed block format" and "End of block conditions"), with its error codes,
bit offsets and ``bytes_consumed``:

- an empty source: ``LZ4_TRUNCATED`` at bit 0;
- the source ends inside a sequence: ``LZ4_TRUNCATED`` at the first byte of the literal run
  that is cut, at the first byte of an offset that is cut, or at the missing length byte
  (``8 * src_len``) after a nibble of 15 or a length byte of 255;
- a literal or match length (the match's with its 4) above ``2^24 - 1``: ``LZ4_LENGTH`` at the
  length byte that would pass it;
- at a match, after its length bytes: offset 0 is ``LZ4_OFFSET_ZERO``, an offset above the
  bytes produced before the match ``LZ4_OFFSET_FAR`` (both ``DATA_ERR`` at the offset's first
  bit); an offset above ``history`` (the build's reach, 65,535 with far history, 32,768 without)
  that does not pass the output's start is ``UNSUPPORTED`` / ``LZ4_OFFSET_FAR`` at that bit;
- the source ends after a match, where a token would start: ``LZ4_END_RULE`` at
  ``8 * src_len`` with ``bytes_consumed = src_len``;
- output past ``dst_cap``: ``OUTPUT_OVERFLOW`` / ``OUTPUT_FULL`` as for Deflate (the first
  ``dst_cap`` bytes written, bit offset 0, ``bytes_consumed`` and the checksum not defined).

A data error's ``bytes_consumed`` is the position of the failing sequence's token; the bytes
of every earlier sequence and the literals of the failing one that are present (those before
the failing field) are written, and the checksum is the CRC-32 of the bytes written. End
conditions 2 and 3 are not checked (the output is defined by the sequences), and the match
nibble of the last sequence's token is not used.
"""

from typing import List, Optional, Sequence

from . import compress
from .codes import FMT_CODE_LZ4, Err, Level, Lz4Err, Opcode, Status
from .compress import Token
from .compress_best import BestLengths
from .config import Config
from .descriptor import FORMATS_LZ4, Descriptor
from .framing import crc32
from .job import JobResult

MIN_MATCH = 4  # MINM: a compare length of 3 is not a match
MATCH_START_MARGIN = 12  # the last match starts at least 12 bytes before the end
LAST_LITERALS = 5  # the last 5 bytes are literals
NIBBLE_EXT = 15  # a length nibble followed by length bytes
LEN_MAX = (1 << 24) - 1  # the inflate lane's literal and match length counters
OFFSET_MAX = 65535  # the block format's largest offset
HISTORY_NEAR = 32768  # the inflate lane's on-chip history (without far history)


def compress_bound(n: int) -> int:
    """The output bound of the compression page: ``n + floor(n / 255) + 16``."""
    return n + n // 255 + 16


def lz4_tokens(src: bytes, cfg: Config, level: int = Level.FAST,
               best: Optional[BestLengths] = None):
    """(tokens, drops) of the job's one segment under the LZ4 rules, before the merge."""
    return compress.tokenize(bytes(src), cfg, level, 0, len(src), 0, None, best,
                             min_match=MIN_MATCH, start_margin=MATCH_START_MARGIN,
                             tail_literals=LAST_LITERALS)


def merge_matches(tokens: Sequence[Token]) -> List[Token]:
    """The formatter's merge: a match that directly follows a match of the same distance (no
    literal between them) joins it; the merged length is the sum."""
    out: List[Token] = []
    for t in tokens:
        if t[0] == "M" and out and out[-1][0] == "M" and out[-1][2] == t[2]:
            out[-1] = ("M", out[-1][1] + t[1], t[2])
        else:
            out.append(tuple(t))
    return out


def length_bytes(v: int) -> bytes:
    """The length bytes of a value ``v >= 0``: 255 while 255 or more is left, then the rest."""
    out = bytearray()
    while v >= 255:
        out.append(255)
        v -= 255
    out.append(v)
    return bytes(out)


def format_block(tokens: Sequence[Token]) -> bytes:
    """The LZ4 block of a token sequence (merged or not; merging is ``merge_matches``)."""
    out = bytearray()
    lits = bytearray()

    def sequence(ml: Optional[int], dist: int = 0) -> None:
        ll = len(lits)
        mnib = 0 if ml is None else min(ml - MIN_MATCH, NIBBLE_EXT)
        out.append(min(ll, NIBBLE_EXT) << 4 | mnib)
        if ll >= NIBBLE_EXT:
            out.extend(length_bytes(ll - NIBBLE_EXT))
        out.extend(lits)
        lits.clear()
        if ml is not None:
            if not (MIN_MATCH <= ml and 1 <= dist <= OFFSET_MAX):
                raise ValueError(f"match ({ml}, {dist}) cannot be coded")
            out.extend(dist.to_bytes(2, "little"))
            if ml - MIN_MATCH >= NIBBLE_EXT:
                out.extend(length_bytes(ml - MIN_MATCH - NIBBLE_EXT))

    for t in tokens:
        if t[0] == "L":
            lits.append(t[1])
        else:
            sequence(t[1], t[2])
    sequence(None)
    return bytes(out)


def compress_tokens(src: bytes, cfg: Config, level: int = Level.FAST,
                    best: Optional[BestLengths] = None):
    """(merged tokens, lane tokens, drops) of an LZ4 compress job of ``src``."""
    toks, drops = lz4_tokens(src, cfg, level, best)
    return merge_matches(toks), toks, drops


def compress_block(src: bytes, cfg: Config, level: int = Level.FAST,
                   best: Optional[BestLengths] = None) -> bytes:
    """The LZ4 block the engine writes for ``src`` at ``level``."""
    merged, _, _ = compress_tokens(src, cfg, level, best)
    return format_block(merged)


class _Stop(Exception):
    def __init__(self, status, err, bit, consumed):
        super().__init__(err)
        self.status, self.err, self.bit, self.consumed = status, err, bit, consumed


class _Full(Exception):
    pass


def decode_block(src: bytes, dst_cap: Optional[int] = None,
                 history: int = OFFSET_MAX) -> JobResult:
    """Completion of an LZ4 decompress job of ``src`` (see the module docstring).

    ``dst_cap`` None: no capacity limit. ``history``: the largest offset the build serves
    (``OFFSET_MAX`` with far history, ``HISTORY_NEAR`` without)."""
    src = bytes(src)
    n = len(src)
    out = bytearray()
    cap = dst_cap

    def put(data) -> None:
        if cap is not None and len(out) + len(data) > cap:
            out.extend(data[:cap - len(out)])
            raise _Full()
        out.extend(data)

    def copy(length: int, dist: int) -> None:
        start = len(out) - dist
        if dist >= length:
            put(out[start:start + length])
            return
        # Overlapping copy: the bytes repeat the last ``dist`` bytes, as a byte-by-byte copy.
        pattern = bytes(out[start:])
        put((pattern * (length // dist + 1))[:length])

    def length_field(pos: int, acc: int, tok: int):
        while True:
            if pos == n:
                raise _Stop(Status.DATA_ERR, Lz4Err.LZ4_TRUNCATED, 8 * pos, tok)
            b = src[pos]
            if acc + b > LEN_MAX:
                raise _Stop(Status.DATA_ERR, Lz4Err.LZ4_LENGTH, 8 * pos, tok)
            acc += b
            pos += 1
            if b != 255:
                return pos, acc

    pos = 0
    try:
        if n == 0:
            raise _Stop(Status.DATA_ERR, Lz4Err.LZ4_TRUNCATED, 0, 0)
        while True:
            tok = pos
            if pos == n:  # after a match: the last sequence is not literals only
                raise _Stop(Status.DATA_ERR, Lz4Err.LZ4_END_RULE, 8 * n, n)
            token = src[pos]
            pos += 1
            ll = token >> 4
            if ll == NIBBLE_EXT:
                pos, ll = length_field(pos, ll, tok)
            take = min(ll, n - pos)
            put(src[pos:pos + take])
            if take < ll:
                raise _Stop(Status.DATA_ERR, Lz4Err.LZ4_TRUNCATED, 8 * pos, tok)
            pos += take
            if pos == n:
                return JobResult(Status.OK, Err.NONE, 0, n, len(out), crc32(bytes(out)),
                                 bytes(out))
            if pos + 1 == n:
                raise _Stop(Status.DATA_ERR, Lz4Err.LZ4_TRUNCATED, 8 * pos, tok)
            off_bit = 8 * pos
            dist = src[pos] | src[pos + 1] << 8
            pos += 2
            ml = (token & 0xF) + MIN_MATCH
            if token & 0xF == NIBBLE_EXT:
                pos, ml = length_field(pos, ml, tok)
            if dist == 0:
                raise _Stop(Status.DATA_ERR, Lz4Err.LZ4_OFFSET_ZERO, off_bit, tok)
            if dist > len(out):
                raise _Stop(Status.DATA_ERR, Lz4Err.LZ4_OFFSET_FAR, off_bit, tok)
            if dist > history:
                raise _Stop(Status.UNSUPPORTED, Lz4Err.LZ4_OFFSET_FAR, off_bit, tok)
            copy(ml, dist)
    except _Stop as e:
        return JobResult(e.status, e.err, e.bit, e.consumed, len(out), crc32(bytes(out)),
                         bytes(out))
    except _Full:
        return JobResult(Status.OUTPUT_OVERFLOW, Err.OUTPUT_FULL, 0, None, len(out), None,
                         bytes(out))


def expected_lz4(desc: Descriptor, src: bytes, cfg: Config,
                 best: Optional[BestLengths] = None, formats=FORMATS_LZ4,
                 history: int = OFFSET_MAX) -> JobResult:
    """Predicted completion of an LZ4 job (format code 3) with source bytes ``src``.

    ``formats`` and ``history`` describe the build (validation check 4; the decoder's reach).
    """
    status, err = desc.validate(cfg, formats)
    if status != Status.OK:
        return JobResult(status, err)
    if desc.format_code != FMT_CODE_LZ4:
        raise ValueError("not an LZ4 job")
    src = bytes(src)
    if desc.opcode == Opcode.DECOMPRESS:
        return decode_block(src, desc.dst_cap, history)
    merged, toks, drops = compress_tokens(src, cfg, desc.level, best)
    block = format_block(merged)
    res = JobResult(Status.OK, Err.NONE, 0, len(src), len(block), crc32(src), block, [toks],
                    [drops])
    if len(block) > desc.dst_cap:
        res.status = Status.OUTPUT_OVERFLOW
        res.err = Err.OUTPUT_FULL
        res.bytes_produced = desc.dst_cap
        res.checksum = None  # the job may stop before it has read all of S
        res.output = block[:desc.dst_cap]
    return res

