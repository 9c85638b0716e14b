"""Job sets and expected event counts of the debug-unit tests (dv/tests/top/tb_dbg_*.py).

``JobSet`` posts, on an idle block, one compress job split into one segment per compression
lane (``split_len``: 1,000 bytes past the split rule's threshold for ``NUM_CLANES`` segments,
prime 1K, huff fixed; segment ``k`` runs on lane ``k``; or, with ``split`` False, a 4,000-byte
one-lane job, which runs on lane 0), one zlib decompress job (Python zlib level 6),
two invalid descriptors (status INVALID_DESC) and one NOP; after their records, a 3,000-byte
huff=dynamic level-default job on lane 0 of the idle block (the table builder runs). It then
gives what each performance event of the register map
("Performance events") must have counted: lane events from the model's segment split and
tokens (``ampmodel.debugview``), records and statuses from the completion records captured,
AR and AW handshakes and read latencies from the host memory's burst log.
"""

import zlib

import casegen
import compress_split
from ampenv import regs
from ampmodel.codes import Fmt, Huff, Level, Status
from ampmodel.debugview import RD_LAT_BIN_LO, compress_lane_counts, rd_lat_bin
from compress_jobs import JobFactory

PRIME = 1024
SPLIT_EXTRA = 1000  # bytes past the threshold of the split job's segment count
INFLATE_PLAIN = 4000
SMALL_BYTES = 4000  # one-lane compress of the rounds without per-lane events past lane 0
DYN_BYTES = 3000  # one-lane huff=dynamic compress (table builder and lazy matches)
LAT_SLACK = 2  # cycles of uncertainty on a read latency taken from the memory's log


def split_len(cfg, count: int, lanes: int, prime: int, extra: int) -> int:
    """A job length ``extra`` bytes past the threshold ``A * SEG_MIN + B * p`` of the count row
    that gives ``count`` segments (compression page, "Segment split"; the page's tables as
    dv/tests/cases/compress_split.py types them), checked to give exactly ``count``."""
    r = compress_split._requested(cfg, lanes)
    p = min(prime, cfg.cwin_bytes)
    rows = [(a, b) for a, b, n in compress_split.COUNTS[r] if n == count]
    if not rows:
        raise ValueError(f"no count row of r = {r} gives {count} segments")
    a, b = rows[0]
    n_bytes = a * compress_split.SEG_MIN + b * p + extra
    got = compress_split.segment_count(cfg, n_bytes, lanes, prime)
    if got != count:
        raise ValueError(f"{n_bytes} bytes (lanes {lanes}, prime {prime}) give {got} segments, "
                         f"not {count}")
    return n_bytes


def check_segments(cfg, case, count: int) -> None:
    """The model's split of ``case`` has ``count`` segments and equals the page's rule as
    compress_split types it (a construction check: the test means that many segments)."""
    d = case.desc
    segs = [tuple(s) for s in case.entry.expected.detail.segments]
    rule = compress_split.split(cfg, len(case.data), d.lanes, d.prime)
    assert segs == [tuple(s) for s in rule], f"{case.name}: model split {segs}, rule {rule}"
    assert len(segs) == count, f"{case.name}: {len(segs)} segments, the test needs {count}"


class JobSet:
    """The jobs of one counting round on queue ``qs``; ``seed`` varies the data."""

    def __init__(self, test, qs, seed: int, split: bool = True):
        self.t = test
        self.cfg = test.cfg
        self.qs = qs
        self.jobs = JobFactory(test)
        self.split = split
        if split:
            n = split_len(self.cfg, self.cfg.num_clanes, 0, PRIME, SPLIT_EXTRA)
            data = casegen.text_binary(seed, n)
            self.compress = self.jobs.compress(qs, data, Fmt.ZLIB, Level.FAST,
                                               huff=Huff.FIXED, lanes=0, prime=PRIME,
                                               cap=2 * n, name=f"split{n}")
        else:
            data = casegen.text_binary(seed, SMALL_BYTES)
            self.compress = self.jobs.compress(qs, data, Fmt.ZLIB, Level.FAST,
                                               huff=Huff.FIXED, lanes=1,
                                               name=f"one-lane{SMALL_BYTES}")
        # Posted after the others have completed, so that it runs on lane 0 of an idle block.
        self.dynamic = self.jobs.compress(qs, casegen.text(seed + 2, DYN_BYTES), Fmt.RAW,
                                          Level.DEFAULT, huff=Huff.DYNAMIC, lanes=1,
                                          name=f"dynamic{DYN_BYTES}")
        plain = casegen.text(seed + 1, INFLATE_PLAIN)
        stream = zlib.compress(plain, 6)
        self.inflate = self.jobs.decompress(qs, stream, Fmt.ZLIB, plain=plain,
                                            name=f"inflate{len(plain)}")
        bad = [self.jobs.compress(qs, b"abc", Fmt.RAW, level=3, access=False,
                                  name="bad-level"),
               self.jobs.compress(qs, b"abc", Fmt.RAW, huff=3, access=False,
                                  name="bad-huff")]
        self.invalid = bad
        self.cases = [self.compress, self.inflate] + bad
        self.nop = None

    async def run(self, timeout_cycles: int) -> None:
        d = self.t.drv
        await self.jobs.post(self.qs, self.cases)
        self.nop = d.nop(self.qs)
        await d.post(self.qs, [self.nop])
        await d.wait_idle([self.qs], timeout_cycles=timeout_cycles)
        await self.jobs.post(self.qs, [self.dynamic])
        await d.wait_idle([self.qs], timeout_cycles=timeout_cycles)
        self.cases.append(self.dynamic)
        self.jobs.check_all(self.cases)
        if self.split:
            check_segments(self.cfg, self.compress, self.cfg.num_clanes)
        for c in self.cases[:2] + [self.dynamic]:
            assert c.entry.record.status == Status.OK, f"{c.name}: {c.entry.record.status!r}"
        for c in self.invalid:
            assert c.entry.record.status == Status.INVALID_DESC, (
                f"{c.name}: {c.entry.record.status!r}, expected INVALID_DESC")

    def expected(self, since_ps: int, until_ps: int):
        """{(kind, instance): (lowest, highest)} of every event this test predicts, counted
        between ``since_ps`` and ``until_ps`` (CLEAR's response and SNAPSHOT's issue)."""
        cfg = self.cfg
        exp = {}

        def exact(kind, inst, v):
            exp[(kind, inst)] = (v, v)

        counts = None
        for c in (self.compress, self.dynamic):
            d = c.entry.expected.detail
            k = compress_lane_counts(d, c.desc.fmt, c.desc.level, cfg)
            if counts is None:
                counts = k
            else:
                counts.add(k)
        for lane in range(8):
            lc = counts.lanes.get(lane) if lane < cfg.num_clanes else None
            exact(regs.EVK_CL_BYTES_IN, lane, lc.bytes_in if lc else 0)
            exact(regs.EVK_CL_BYTES_OUT, lane, lc.bytes_out if lc else 0)
            exact(regs.EVK_LIT_TOKENS, lane, lc.lit_tokens if lc else 0)
            exact(regs.EVK_MATCH_TOKENS, lane, lc.match_tokens if lc else 0)
            exact(regs.EVK_HASH_BANK_DROP, lane, lc.drops if lc else 0)
        for k, n in enumerate(counts.len_bins):
            exact(regs.EVK_MATCH_LEN_BIN, k, n)
        exact(regs.EVK_HTB_TABLES, 0, counts.tables)
        statuses = [int(c.entry.record.status) for c in self.cases] + [Status.OK]  # + NOP
        exact(regs.EVK_JOBS_DONE, 0, len(statuses))
        exact(regs.EVK_ERRORS, 0, sum(1 for s in statuses if s != Status.OK))
        for s in range(1, 8):
            exact(regs.EVK_ERRORS, s, sum(1 for x in statuses if x == s))
        mem = self.t.mem
        reads = [b for b in mem.reads if since_ps < b.t_addr < until_ps]
        writes = [b for b in mem.writes if since_ps < b.t_addr < until_ps]
        exact(regs.EVK_RD_BURSTS, 0, len(reads))
        exact(regs.EVK_WR_BURSTS, 0, len(writes))
        period = self.t.clocks.core_period_ps
        lo = [0] * len(RD_LAT_BIN_LO)
        hi = [0] * len(RD_LAT_BIN_LO)
        for b in reads:
            lat = (b.t_data - b.t_addr) // period
            a = rd_lat_bin(max(0, lat - LAT_SLACK))
            z = rd_lat_bin(lat + LAT_SLACK + 8)  # the R beat may be taken after it is offered
            if a == z:
                lo[a] += 1
            for k in range(a, z + 1):
                hi[k] += 1
        for k in range(len(RD_LAT_BIN_LO)):
            exp[(regs.EVK_RD_LAT_BIN, k)] = (lo[k], hi[k])
        return exp

    def inflate_totals(self):
        """(compressed bytes in, bytes out) of the decompress job, on one inflate lane."""
        r = self.inflate.entry.record
        return len(self.inflate.data), r.bytes_produced
