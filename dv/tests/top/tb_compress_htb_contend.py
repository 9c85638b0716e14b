"""Every compression lane asks the shared Huffman table builder for a table at the same time,
by construction.

Construction. NUM_CLANES whole jobs (lanes=1) of the same bytes, one per lane, posted on one
queue with one doorbell, so that the queue manager fetches them in one burst and dispatches
them in consecutive cycles. Each job's bytes and length are chosen with the reference model so
that its first two blocks are: block 0, closed when it holds the token-buffer half's ``TB``
tokens, and block 1 of at most ``TAIL_CYCLES * CLANE_BYTES`` source bytes, closed at the end of
its taper zone. The block taper (compression algorithm page, "Blocks") decides where that can
happen: a block never spans two taper zones, every zone but a segment's first (in stream order)
is 8, 16, 24 or 32 KiB long and the 65535-byte limit is never reached inside a zone of at most
32 KiB, so block 1 can be short only as the rest of a first zone in which block 0 took ``TB``
tokens. The construction takes ``b0``, the source bytes of the model's first ``TB`` tokens of
the job's bytes, and makes the job ``lead + b0 + tail`` bytes long, where ``lead`` (0, 8192,
24576 or 49152, the shortest that allows it) puts the first zone at exactly ``b0 + tail``
bytes (checked with the model's ``taper_bounds``), then keeps the cut only if the model's
blocks are as above. ``TB`` tokens must fit in one zone: the job's bytes start at offset 0 of
the kind's bytes or, failing that, at one of the densest stretches of ``TB`` tokens the model
finds in them. Where no cut of a round's first kind reaches the state, its next kind is used,
and the printed line names the kind and offset used: on the server configuration (``TB`` =
16384) no stretch of the text-and-binary mix (seed 411) holds 16384 tokens in 32 KiB (its
densest in its first 400,000 bytes, by the model at level fast, covers 36,882 bytes), so round
0 there runs on the mixed kinds.
So each lane presents its second request at most about ``TAIL_CYCLES`` lane cycles after its
first. The table builder takes a request only while its front end is idle, and its front end
spends at least ``8 + sum over the 40 histogram reads of max(1, ceil(k / 4)) + (m_ll - 1) +
(m_d - 1) + 3`` cycles on a block (table builder page, "Timing"; ``k`` non-zero counters per
read, ``m_ll`` and ``m_d`` used symbols), ``F`` below, computed here from the model's histogram
of block 0. The first block-0 request taken keeps the front end busy for ``F`` cycles; its own
lane's block-1 request is presented within those cycles (``TAIL_CYCLES`` is well below ``F``),
and so is every other lane's block-0 request as long as the lanes' block-0 requests are less
than ``F - TAIL_CYCLES`` cycles apart. The lanes search the same bytes at the same rate from
starts a few cycles apart, so they are; the test measures that spread (the first
``req_valid`` of each lane) and reports a construction failure, not a pass, if it is too wide.
Then, in the last cycle of that front-end run, every lane's ``req_valid`` is high.

Two rounds: huff=dynamic on the text-and-binary mix (zlib; the mixed kinds, seed 411, where
the mix cannot be cut as above), and huff=auto on the mixed kinds (gzip, seed 412); both give
blocks of over 300 used symbols, so ``F`` is over 300 cycles. A monitor
samples the request valid of every lane's builder port (``htb_lane[l].req_valid`` at the top
level, the amp_htb_if array that connects each token buffer to the builder) every core cycle.
Asserted: the largest number of lanes requesting in one cycle reaches NUM_CLANES in each round
(the arbiter served all of them at once), each output equals the model's byte for byte and
inflates with Python's zlib, and its records match the model.
"""

import os
import sys

import cocotb
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampenv.dvq_queues import now_ps  # noqa: E402
from ampmodel.blocks import (  # noqa: E402
    TAPER_SHIFT,
    TAPER_Z0,
    TAPER_Z1,
    TAPER_Z2,
    histograms,
    taper_bounds,
)
from ampmodel.codes import STORED_MAX  # noqa: E402
from ampmodel.codes import Fmt, Huff, Level, Status  # noqa: E402
from ampmodel.compress import token_bytes  # noqa: E402
from compress_jobs import JobFactory, model_result  # noqa: E402

TAIL_CYCLES = 24  # lane cycles of source in the last block, at most
HIST_READS = 40  # histogram reads of eight counters (table builder page, "Timing")
HIST_RD_N = 8
FRONT_FIXED = 8 + 3  # the front end's fixed cycles besides the reads and the merges
PROBE_BYTES = 1 << 18  # bytes of a kind searched for a stretch dense in tokens
OFFSETS_TRIED = 6  # start offsets tried besides 0, densest stretch first
OFFSET_GAP = 1024  # least distance between two start offsets tried
ZONE_MAX = 1 << TAPER_SHIFT  # the longest taper zone (compression algorithm page, "Blocks")
# (lead, room): a segment of ``lead + z`` bytes has a first zone (in stream order) of ``z``
# bytes for 0 < z <= room (compression algorithm page, "Blocks", taper zones); the shortest
# lead first.
LEADS = ((0, TAPER_Z0), (TAPER_Z0, TAPER_Z1 - TAPER_Z0), (TAPER_Z1, TAPER_Z2 - TAPER_Z1),
         (TAPER_Z2, ZONE_MAX))
# Kinds tried in each round, in order: the first whose model cut reaches the construction.
ROUNDS = ((Huff.DYNAMIC, ("text_binary", "mixed"), Fmt.ZLIB),
          (Huff.AUTO, ("mixed",), Fmt.GZIP))


def front_end_cycles(f_ll, f_d) -> int:
    """Lower bound of the builder's front-end cycles on one block (table builder page)."""
    cnt = list(f_ll) + list(f_d)
    cnt += [0] * (HIST_READS * HIST_RD_N - len(cnt))
    reads = sum(max(1, -(-sum(1 for c in cnt[i:i + HIST_RD_N] if c) // 4))
                for i in range(0, HIST_READS * HIST_RD_N, HIST_RD_N))
    m_ll = sum(1 for c in f_ll if c)
    m_d = sum(1 for c in f_d if c)
    return FRONT_FIXED + reads + max(0, m_ll - 1) + max(0, m_d - 1)


def block_hist(block):
    """(f_ll, f_d, source bytes) of a model block, the end-of-block counted."""
    return histograms(block.tokens)


def job_tokens(cfg, data, fmt, huff):
    """The model's tokens of a one-lane job over ``data``, all blocks in order."""
    blocks = model_result(cfg, data, fmt, Level.FAST, huff).detail.blocks[0]
    return [t for b in blocks for t in b.tokens]


def start_offsets(cfg, probe, fmt, huff):
    """0, then the starts of the probe's densest stretches of ``TB`` tokens (fewest source
    bytes), at least ``OFFSET_GAP`` apart, each with room for the longest job after it."""
    toks = job_tokens(cfg, probe, fmt, huff)
    pos = [0]
    for t in toks:
        pos.append(pos[-1] + token_bytes(t))
    tb = cfg.tokbuf_depth
    room = TAPER_Z2 + ZONE_MAX
    wins = sorted((pos[i + tb] - pos[i], pos[i]) for i in range(len(toks) - tb)
                  if pos[i] + room <= len(probe))
    out = [0]
    for _, p in wins:
        if len(out) > OFFSETS_TRIED:
            break
        if all(abs(p - q) >= OFFSET_GAP for q in out):
            out.append(p)
    return out


def two_block_source(cfg, kind: str, seed: int, fmt, huff):
    """Bytes of ``kind`` cut so that the model's first two blocks are a full block (``TB``
    tokens or 65535 source bytes) and one of at most ``TAIL_CYCLES * CLANE_BYTES`` source bytes;
    returns (bytes, front-end bound of block 0, tokens of block 0, bytes of block 1), or None
    if no cut tried reaches that.

    A block never spans two taper zones (compression algorithm page, "Blocks"), every zone but
    the first (in stream order) is 8, 16, 24 or 32 KiB long, and a zone of at most 32 KiB never
    reaches the 65535-byte limit: so the only way to a short block right after a full one is a
    first zone that holds ``TB`` tokens (block 0, closed by the token limit) and a few bytes
    more (block 1, closed by the zone's end). For a start offset into the kind's bytes, ``b0``
    is the source bytes of the first ``TB`` tokens there (model); the first zone is made
    ``b0 + tail`` bytes long by the job length ``lead + b0 + tail`` (``LEADS``), the shortest
    lead whose first zone can be that long. Offsets tried: 0, then the densest stretches."""
    tail_max = TAIL_CYCLES * cfg.clane_bytes
    tb = cfg.tokbuf_depth
    probe = casegen.KINDS[kind](seed, PROBE_BYTES)
    for off in start_offsets(cfg, probe, fmt, huff):
        src = probe[off:off + TAPER_Z2 + ZONE_MAX]
        toks = job_tokens(cfg, src, fmt, huff)
        if len(toks) <= tb:
            continue
        b0 = sum(token_bytes(t) for t in toks[:tb])
        for tail in (tail_max // 2, tail_max // 4, tail_max):
            z = b0 + tail
            lead = next((ld for ld, room in LEADS if z <= room), None)
            if lead is None or lead + z > len(src):
                continue
            data = src[:lead + z]
            if taper_bounds(len(data))[0] != z:
                raise AssertionError(f"test construction: a job of {len(data)} bytes has a "
                                     f"first taper zone of {taper_bounds(len(data))[0]} bytes, "
                                     f"not {z}")
            blocks = model_result(cfg, data, fmt, Level.FAST, huff).detail.blocks[0]
            if len(blocks) < 2:
                continue
            n0 = len(blocks[0].tokens)
            if n0 != tb and block_hist(blocks[0])[2] != STORED_MAX:
                continue
            last = block_hist(blocks[1])[2]
            if 0 < last <= tail_max:
                f_ll, f_d, _ = block_hist(blocks[0])
                return data, front_end_cycles(f_ll, f_d), n0, last, off
    return None


def round_source(cfg, kinds, seed: int, fmt, huff):
    """The first of ``kinds`` that ``two_block_source`` can cut; fails the construction if
    none can."""
    tail_max = TAIL_CYCLES * cfg.clane_bytes
    for kind in kinds:
        got = two_block_source(cfg, kind, seed, fmt, huff)
        if got is not None:
            return (kind,) + got
    raise AssertionError(f"test construction: no cut of {' or '.join(kinds)} (seed {seed}) "
                         f"gives a full block followed by one of at most {tail_max} source "
                         f"bytes")


class ReqMonitor:
    """Per round: the largest number of lanes with req_valid high in one cycle, the cycles with
    all of them high, and each lane's first req_valid cycle."""

    def __init__(self, dut, lanes):
        try:
            self.sigs = [dut.htb_lane[l].req_valid for l in range(lanes)]
        except (AttributeError, IndexError) as exc:
            raise AssertionError(f"cannot reach htb_lane[].req_valid at the top level: {exc}")
        self.clk = dut.core_clk_i
        self.lanes = lanes
        self.cycle = 0
        self.reset()
        cocotb.start_soon(self._run())

    def reset(self):
        self.best = 0
        self.all_cycles = 0
        self.first = [None] * self.lanes

    async def _run(self):
        while True:
            await RisingEdge(self.clk)
            await ReadOnly()
            self.cycle += 1
            v = [int(s.value) for s in self.sigs]
            for l, x in enumerate(v):
                if x and self.first[l] is None:
                    self.first[l] = self.cycle
            n = sum(v)
            self.best = max(self.best, n)
            if n == self.lanes:
                self.all_cycles += 1


@pyuvm.test()
class TbCompressHtbContend(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 1_000_000, "seed": 411, "rd_latency": 30, "wr_latency": 30}

    async def body(self):
        d = self.drv
        cfg = self.cfg
        jobs = JobFactory(self)
        mon = ReqMonitor(self.env.dut, cfg.num_clanes)
        await d.enable()
        qs = await d.setup_queue(1, 3, msi=True)
        problems = []
        for rnd, (huff, kinds, fmt) in enumerate(ROUNDS):
            kind, data, front, tok0, last, off = round_source(cfg, kinds, 411 + rnd, fmt, huff)
            cases = [jobs.compress(qs, data, fmt, Level.FAST, huff=huff, lanes=1, src_offset=k,
                                   name=f"{huff.name}/job{k}") for k in range(cfg.num_clanes)]
            for c, e in zip(cases, await d.post(qs, [c.desc for c in cases], doorbell=False)):
                c.entry = e
            mon.reset()
            await d.doorbell(qs)
            t0 = now_ps()
            await d.wait_idle([qs], timeout_cycles=400_000)
            jobs.check_all(cases)
            for c in cases:
                assert c.entry.record.status == Status.OK, f"{c.name}: {c.entry.record.status}"
            firsts = [f for f in mon.first if f is not None]
            spread = max(firsts) - min(firsts) if len(firsts) == cfg.num_clanes else None
            line = (f"round {rnd} ({huff.name.lower()}, {kind} from offset {off}, "
                    f"{len(data)} bytes: block 0 of {tok0} "
                    f"tokens, last block {last} bytes, front end at least {front} cycles): "
                    f"first requests of the lanes {spread} cycles apart; at most {mon.best} of "
                    f"{cfg.num_clanes} lanes requesting a table in one cycle, all of them in "
                    f"{mon.all_cycles} cycles")
            self.log.info("%s (round started at %d ps)", line, t0)
            print(f"[{cfg.name}] {line}", flush=True)
            if spread is None or spread >= front - TAIL_CYCLES:
                problems.append(f"test construction, round {rnd}: the lanes' first requests "
                                f"are {spread} cycles apart, not below {front - TAIL_CYCLES}")
            if mon.best != cfg.num_clanes:
                problems.append(f"round {rnd}: at most {mon.best} lanes requested a table at "
                                f"once; expected all {cfg.num_clanes}")
        assert not problems, "; ".join(problems)
