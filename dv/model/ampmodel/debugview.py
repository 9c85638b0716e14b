"""Debug and performance view of the model: what the debug unit shows for a job.

Written from the register map ("Performance events", "Halt, step and debug reads"), the formats
page ("Job trace record", "Event trace entry"), the compression algorithm page (through the
model's tokenization, blocks and codes) and the match lane page ("Hash table RAMs",
"Invalidation", "History RAM and bypass": the bucket contents, lane positions and history byte
addresses the HASH and CHIST debug reads return).

- ``compress_lane_counts``: per compression lane, the amounts of the lane events of one compress
  job (bytes into the match lane with the prime, literal and match tokens, bank drops, encoder
  output bytes) and the match-length bins of all lanes, from the model's segment split and
  tokens. Segment ``k`` of a job that starts on an idle block runs on lane ``k`` (segment
  unit page: the next segment goes to the idle lane with the lowest index).
- ``hash_table``: the final hash table of one segment (bucket live, slot 0 and slot 1 with
  slot 1's valid bit) in lane positions modulo ``2^POS_W``; a bit whose value depends on the
  pipeline's bubbles is ``None`` (not predicted).
- ``hash_read_mismatch``: compares one HASH debug read with a predicted bucket.
- ``last_block_hist`` / ``last_dynamic_codes``: HIST and CODE debug read data of one segment.
- ``chist_words`` / ``ihist_words``: CHIST and IHIST debug read data (``None`` where the RAM
  holds no byte the specification defines).
- ``JobTraceRecord`` and ``TraceEntry``: the two formats, unpacked.
"""

from dataclasses import dataclass, field
from typing import Dict, List, Optional, Sequence, Tuple

from . import framing
from .compress import SegmentTrace, hash3, lane_windows, tokenize
from .config import Config
from .symbols import DIST_SYMS, LITLEN_SYMS, reverse_bits

# MATCH_LEN_BIN instances: inclusive length ranges (register map, "Performance events").
MATCH_LEN_BINS = ((3, 4), (5, 8), (9, 16), (17, 32), (33, 64), (65, 128), (129, 257),
                  (258, 258))
# RD_LAT_BIN instances: lower bounds in cycles.
RD_LAT_BIN_LO = (0, 64, 128, 192, 256, 384, 512, 1024)
HIST_SYMS = LITLEN_SYMS + DIST_SYMS  # HIST and CODE indices 0..315
HIST_KMAX = 32  # windows of slack of the match lane's history RAM
IHIST_BYTES = 32768  # inflate lane history


def match_len_bin(length: int) -> int:
    for k, (lo, hi) in enumerate(MATCH_LEN_BINS):
        if lo <= length <= hi:
            return k
    raise ValueError(f"match length {length} outside 3..258")


def rd_lat_bin(cycles: int) -> int:
    k = 0
    for i, lo in enumerate(RD_LAT_BIN_LO):
        if cycles >= lo:
            k = i
    return k


def pos_w(cfg: Config) -> int:
    """Bits of a stored lane position: log2(WIN) + 2."""
    return cfg.cwin_log2 + 2


def hist_bytes(cfg: Config) -> int:
    """Bytes of the match lane's history RAM: (WIN / W + KMAX) words of W bytes."""
    return (cfg.cwin_bytes // cfg.clane_bytes + HIST_KMAX) * cfg.clane_bytes


# Lane events of compress jobs ----------------------------------------------------------------
@dataclass
class LaneCounts:
    """Lane event amounts of one compression lane."""

    bytes_in: int = 0
    bytes_out: int = 0
    lit_tokens: int = 0
    match_tokens: int = 0
    drops: int = 0

    def add(self, other: "LaneCounts") -> None:
        self.bytes_in += other.bytes_in
        self.bytes_out += other.bytes_out
        self.lit_tokens += other.lit_tokens
        self.match_tokens += other.match_tokens
        self.drops += other.drops


@dataclass
class CompressCounts:
    lanes: Dict[int, LaneCounts] = field(default_factory=dict)
    len_bins: List[int] = field(default_factory=lambda: [0] * len(MATCH_LEN_BINS))
    tables: int = 0  # blocks planned by the table builder (huff dynamic or auto)

    def lane(self, lane: int) -> LaneCounts:
        return self.lanes.setdefault(lane, LaneCounts())

    def add(self, other: "CompressCounts") -> None:
        for lane, c in other.lanes.items():
            self.lane(lane).add(c)
        for k, n in enumerate(other.len_bins):
            self.len_bins[k] += n
        self.tables += other.tables


def compress_lane_counts(detail, fmt: int, level: int, cfg: Config,
                         lanes: Optional[Sequence[int]] = None) -> CompressCounts:
    """Lane event amounts of one compress job (``job.CompressDetail``).

    ``lanes[k]`` is the lane of segment ``k`` (default: lane ``k``). Encoder output bytes are
    the segment's bits (byte-aligned by its closing stored block), with the zlib or gzip header
    on segment 0 and the trailer on the last segment.
    """
    out = CompressCounts()
    n = len(detail.segments)
    lanes = list(range(n)) if lanes is None else list(lanes)
    hdr = len(framing.header(fmt, cfg, level))
    trl = len(framing.trailer(fmt, b""))
    for k, (_, seg_len, prime_len) in enumerate(detail.segments):
        c = out.lane(lanes[k])
        c.bytes_in += prime_len + seg_len
        toks = detail.tokens[k]
        c.lit_tokens += sum(1 for t in toks if t[0] == "L")
        c.match_tokens += sum(1 for t in toks if t[0] == "M")
        c.drops += detail.drops[k]
        c.bytes_out += len(detail.seg_streams[k]) + (hdr if k == 0 else 0) + (
            trl if k == n - 1 else 0)
        for t in toks:
            if t[0] == "M":
                out.len_bins[match_len_bin(t[1])] += 1
        out.tables += sum(1 for b in detail.blocks[k] if b.plan is not None)
    return out


# Hash table (HASH debug read) ----------------------------------------------------------------
@dataclass
class Bucket:
    """One bucket as a HASH debug read shows it; ``None``: not predicted."""

    live: Optional[bool]
    slot0: Optional[int] = None  # lane position modulo 2^POS_W
    slot1: Optional[int] = None
    slot1_valid: Optional[bool] = None


def hash_table(src: bytes, cfg: Config, seg: Tuple[int, int, int],
               level: int = 0) -> Dict[int, Bucket]:
    """Final hash table of the segment ``(seg_start, seg_len, prime_len)`` of ``src``.

    Buckets never written in the segment are not live. Live at the end: written in the
    segment, in the epoch of the last written window or the one before (epoch =
    floor(window position / WIN)). Slot 1 valid: the bucket was live when the window that
    wrote it last read it; it was certainly live when written by one of the two windows before
    (forwarded), or when no window of epoch >= E' + 2 (E' its previous write's epoch) is among
    the windows up to the one before; certainly not when window ``y - 3`` already had such an
    epoch. Between the two the pipeline's bubbles decide and the bit is not predicted.
    """
    seg_start, seg_len, prime_len = seg
    seg_end = seg_start + seg_len
    width = cfg.clane_bytes
    trace = SegmentTrace()
    tokenize(src, cfg, level, seg_start, seg_end, prime_len, trace)
    pmask = (1 << pos_w(cfg)) - 1
    shift = cfg.cwin_log2
    # Lane positions count from g (the start of prime window 0); windows in processing order.
    g, windows = lane_windows(seg_start, seg_end, prime_len, cfg)
    n_prime = (seg_start - g) // (2 * width) if prime_len else 0

    def window_of(p: int) -> int:
        if p < seg_start:
            return (p - g) // (2 * width)
        return n_prime + (p - seg_start) // width

    def epoch(y: int) -> int:
        return (windows[y][0] - g) >> shift

    # bucket -> [slot0 pos, slot1 pos, slot1 valid, last write window]
    state: Dict[int, list] = {}
    last_win_written = None
    for p in trace.winners:
        y = window_of(p)
        h = hash3(src[p], src[p + 1], src[p + 2], cfg)
        old = state.get(h)
        if old is None:
            valid = False
        else:
            yw = old[3]
            e_need = epoch(yw) + 2
            if yw >= y - 2:
                valid = True
            elif y - 1 >= 0 and epoch(y - 1) < e_need:
                valid = True
            elif y - 3 >= 0 and epoch(y - 3) >= e_need:
                valid = False
            else:
                valid = None
        state[h] = [p - g, None if old is None else old[0], valid, y]
        last_win_written = y
    out: Dict[int, Bucket] = {}
    n_windows = len(windows)
    for h in range(cfg.hash_buckets):
        st = state.get(h)
        if st is None:
            out[h] = Bucket(live=False)
            continue
        e = epoch(st[3])
        e_lo = epoch(last_win_written)
        e_hi = epoch(max(n_windows - 1, last_win_written))
        if e >= e_hi - 1:
            live = True
        elif e < e_lo - 1:
            live = False
        else:
            live = None
        out[h] = Bucket(live=live, slot0=st[0] & pmask,
                        slot1=None if st[1] is None else st[1] & pmask, slot1_valid=st[2])
    return out


def hash_read_mismatch(b: Bucket, data: int, cfg: Config) -> Optional[str]:
    """Difference between a HASH debug read's data and the predicted bucket, or None."""
    live = bool(data >> 63 & 1)
    v1 = bool(data >> 62 & 1)
    s1 = data >> 32 & 0x3FFFFFFF
    s0 = data & 0xFFFFFFFF
    if b.live is None:
        return None
    if live != b.live:
        return f"live {int(live)}, model {int(b.live)}"
    if not b.live:
        return None
    if s0 != b.slot0:
        return f"slot 0 position {s0:#x}, model {b.slot0:#x}"
    if b.slot1_valid is not None and v1 != b.slot1_valid:
        return f"slot 1 valid {int(v1)}, model {int(b.slot1_valid)}"
    if v1 and b.slot1_valid and s1 != b.slot1:
        return f"slot 1 position {s1:#x}, model {b.slot1:#x}"
    return None


# Histograms and code tables (HIST, CODE) -----------------------------------------------------
def last_block_hist(seg_blocks) -> List[int]:
    """HIST data of a lane whose last segment had ``seg_blocks`` (``blocks.SegmentBlock``): the
    symbol counts of its last block, literal/length 0..285 (end-of-block counted once) then
    distance 0..29."""
    from .blocks import histograms
    if not seg_blocks:
        raise ValueError("segment without blocks")
    f_ll, f_d, _ = histograms(seg_blocks[-1].tokens)
    return list(f_ll) + list(f_d)


CODE_MASK = 0xFFFF000F  # [3:0] length, [31:16] code bits in stream order


def last_dynamic_codes(seg_blocks) -> Optional[List[int]]:
    """CODE data of the last dynamic block of the segment (None when it has none)."""
    from .blocks import BT_DYNAMIC
    dyn = [b for b in seg_blocks if b.plan is not None and b.plan.btype == BT_DYNAMIC]
    if not dyn:
        return None
    p = dyn[-1].plan
    out = []
    for code, n in p.table:
        out.append((reverse_bits(code, n) << 16 | n) if n else 0)
    return out


# History reads (CHIST, IHIST) ----------------------------------------------------------------
def _words(ram: List[Optional[int]], nwords: int) -> List[Optional[int]]:
    out = []
    for i in range(nwords):
        bs = ram[8 * i:8 * i + 8]
        if any(b is None for b in bs):
            out.append(None)
        else:
            out.append(int.from_bytes(bytes(bs), "little"))
    return out


def chist_words(src: bytes, cfg: Config, seg: Tuple[int, int, int]) -> List[Optional[int]]:
    """CHIST data of every index after the segment: word y holds lane positions y*W .. (lane
    position 0 at the start of prime window 0, ``g``), so lane position q sits at RAM byte
    q mod (HWORDS * W). Words holding a byte no position of the segment wrote (the prime
    windows' alignment before ``P0`` included) are None."""
    seg_start, seg_len, prime_len = seg
    p0 = seg_start - prime_len
    g, _ = lane_windows(seg_start, seg_start + seg_len, prime_len, cfg)
    span = seg_start + seg_len - g
    nbytes = hist_bytes(cfg)
    ram: List[Optional[int]] = [None] * nbytes
    for q in range(max(p0 - g, span - nbytes), span):
        ram[q % nbytes] = src[g + q]
    return _words(ram, nbytes // 8)


def ihist_words(out: bytes) -> List[Optional[int]]:
    """IHIST data after a stream whose output so far is ``out``: output position p at history
    address p mod 32768."""
    ram: List[Optional[int]] = [None] * IHIST_BYTES
    for p in range(max(0, len(out) - IHIST_BYTES), len(out)):
        ram[p % IHIST_BYTES] = out[p]
    return _words(ram, IHIST_BYTES // 8)


# Formats -------------------------------------------------------------------------------------
@dataclass
class JobTraceRecord:
    """Job trace record (formats page, 64 bytes little-endian)."""

    status: int
    err: int
    qid: int
    tag_byte: int
    job_id: int
    bytes_consumed: int
    bytes_produced: int
    start_cycle: int
    end_cycle: int
    opcode: int
    clane_mask: int
    ilane: int
    rsvd35: int
    desc_index: int
    rsvd_hi: bytes

    @property
    def tag(self) -> int:
        return self.tag_byte & 0xF

    @classmethod
    def unpack(cls, b: bytes) -> "JobTraceRecord":
        if len(b) != 64:
            raise ValueError("a job trace record is 64 bytes")

        def u(lo, n):
            return int.from_bytes(b[lo:lo + n], "little")

        return cls(status=b[0], err=b[1], qid=b[2], tag_byte=b[3], job_id=u(4, 4),
                   bytes_consumed=u(8, 4), bytes_produced=u(12, 4), start_cycle=u(16, 8),
                   end_cycle=u(24, 8), opcode=b[32], clane_mask=b[33], ilane=b[34],
                   rsvd35=b[35], desc_index=u(36, 2), rsvd_hi=bytes(b[38:64]))

    def reserved_zero(self) -> bool:
        return self.tag_byte >> 4 == 0 and self.rsvd35 == 0 and not any(self.rsvd_hi)


@dataclass
class TraceEntry:
    """Event trace entry (formats page, 64 bits)."""

    cycle: int
    type: int
    lost: int
    unit: int
    qid: int
    tag: int
    info: int

    @classmethod
    def unpack(cls, w: int) -> "TraceEntry":
        return cls(cycle=w >> 32 & 0xFFFFFFFF, type=w >> 28 & 0xF, lost=w >> 27 & 1,
                   unit=w >> 24 & 0x7, qid=w >> 18 & 0x3F, tag=w >> 14 & 0xF,
                   info=w & 0x3FFF)
