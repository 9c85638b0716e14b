"""Every compression lane asks the shared Huffman table builder for a table at the same time,
by construction.

Construction. NUM_CLANES whole jobs (lanes=1) of the same bytes, one per lane, posted on one
queue with one doorbell, so that the queue manager fetches them in one burst and dispatches
them in consecutive cycles. Each job's length is chosen with the reference model so that its
first two blocks are: block 0, closed when it holds the token-buffer half's ``TB`` tokens (or its
65535 source bytes), and block 1 of at most ``TAIL_CYCLES * CLANE_BYTES`` source bytes, closed at
the segment's end or at the start of a tail zone where the token buffer closes blocks early.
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

Two rounds: huff=dynamic on the text-and-binary mix (zlib), and huff=auto on the mixed kinds
(gzip); both give blocks of over 300 used symbols, so ``F`` is over 300 cycles. A monitor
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
from ampmodel.blocks import histograms  # noqa: E402
from ampmodel.codes import Fmt, Huff, Level, Status  # noqa: E402
from compress_jobs import JobFactory, model_result  # noqa: E402

TAIL_CYCLES = 24  # lane cycles of source in the last block, at most
HIST_READS = 40  # histogram reads of eight counters (table builder page, "Timing")
HIST_RD_N = 8
FRONT_FIXED = 8 + 3  # the front end's fixed cycles besides the reads and the merges
# Widths of the tail zones the token buffer closes blocks at (compression algorithm page,
# "Blocks": 8192, 24576 and 49152 bytes before the segment's end), and none.
ZONES = (0, 8192, 24576, 49152)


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


def two_block_source(cfg, kind: str, seed: int, fmt, huff):
    """Bytes of ``kind`` cut so that the model's first two blocks are a full block (``TB``
    tokens or 65535 source bytes) and one of at most ``TAIL_CYCLES * CLANE_BYTES`` source bytes;
    returns (bytes, front-end bound of block 0, tokens of block 0, bytes of block 1). Block 1
    closes at the end of the segment or, where the token buffer closes blocks early before the
    segment's end (compression algorithm page, "Blocks"), at the start of the next tail zone, so
    the job is cut at block 0's end plus a short tail plus each zone width in turn."""
    tail_max = TAIL_CYCLES * cfg.clane_bytes
    # Block 0 covers at most 65535 source bytes, so the probe holds it, any tail and any zone.
    probe = casegen.KINDS[kind](seed, 65536 + 4 * cfg.tokbuf_depth + max(ZONES))
    first = model_result(cfg, probe[:65536 + 4 * cfg.tokbuf_depth], fmt, Level.FAST, huff)
    blk0 = first.detail.blocks[0][0]
    b0 = block_hist(blk0)[2]
    for zone in ZONES:
        for tail in (tail_max // 2, tail_max // 4, tail_max):
            data = probe[:b0 + tail + zone]
            blocks = model_result(cfg, data, fmt, Level.FAST, huff).detail.blocks[0]
            if len(blocks) < 2 or len(blocks[0].tokens) != len(blk0.tokens):
                continue
            last = block_hist(blocks[1])[2]
            if 0 < last <= tail_max:
                f_ll, f_d, _ = block_hist(blocks[0])
                return data, front_end_cycles(f_ll, f_d), len(blocks[0].tokens), last
    raise AssertionError(f"test construction: no cut of {kind} (seed {seed}) gives a full block "
                         f"followed by one of at most {tail_max} source bytes")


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
        for rnd, (huff, kind, fmt) in enumerate(((Huff.DYNAMIC, "text_binary", Fmt.ZLIB),
                                                 (Huff.AUTO, "mixed", Fmt.GZIP))):
            data, front, tok0, last = two_block_source(cfg, kind, 411 + rnd, fmt, huff)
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
            line = (f"round {rnd} ({huff.name.lower()}, {len(data)} bytes: block 0 of {tok0} "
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
