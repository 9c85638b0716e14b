"""Directed copies on the copy engine (requirements, verification corner cases; RFC 1951,
section 3.2.3): for every distance 1 to 15 (shorter than the 16-byte copy width, so the copy
reads bytes it writes itself) copies of lengths 3 to 258 after a seed of that many literals,
back to back with no literal between them; copies at distances 16, 17, 31, 32 and 33 around the
copy width; chains of copies at random distances 1 to 40 that each read the previous copy's
output (read-after-write through the bypass); and copies at distance 32768, the whole history,
after a 32768-byte stored block, with length 258 and 3, in raw, zlib and gzip frames. Every
stream is built here, checked with Python's zlib, and the records and outputs are checked
against the model."""

import os
import random
import sys

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

from ampenv import AmpBaseTest  # noqa: E402
from ampmodel.codes import Fmt, Status  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402
from inflate_jobs import wait_cycles  # noqa: E402
from inflate_streams import DeflateWriter, check_valid, frame  # noqa: E402

HISTORY = 32768


def period_stream(dist: int, rng: random.Random) -> DeflateWriter:
    """``dist`` literals, then copies at distance ``dist`` of every length class."""
    w = DeflateWriter()
    lengths = [3, 4, 5, dist, dist + 1, 2 * dist, 17, 31, 32, 33, 64, 100, 257, 258]
    lengths = [n for n in lengths if 3 <= n <= 258]
    rng.shuffle(lengths)
    items = [rng.randbytes(dist)] + [(n, dist) for n in lengths]
    items += [rng.randbytes(rng.randint(1, 3)), (258, dist), (3, dist), (258, dist)]
    w.fixed_block(items, final=True)
    return w


def chain_stream(rng: random.Random, n_copies: int) -> DeflateWriter:
    """Copies at random distances 1..40, mostly without literals between them, in two fixed
    blocks, so that a copy often reads bytes that the copy before it has just written."""
    w = DeflateWriter()
    items = [rng.randbytes(40)]
    for k in range(n_copies):
        if rng.random() < 0.15:
            items.append(rng.randbytes(rng.randint(1, 4)))
        items.append((rng.choice((3, 4, rng.randint(3, 40), rng.randint(3, 258))),
                      rng.randint(1, 40)))
        if k == n_copies // 2:
            w.fixed_block(items)
            items = []
    w.fixed_block(items, final=True)
    return w


def far_stream(rng: random.Random, tail_len: int) -> DeflateWriter:
    """A 32768-byte stored block, then copies at distance 32768 (length 258 and 3) mixed with
    nearer ones, so the copies read the oldest byte of the history."""
    w = DeflateWriter()
    w.stored_block(rng.randbytes(HISTORY))
    items = [(258, HISTORY), (3, HISTORY), rng.randbytes(5), (258, HISTORY), (10, 1),
             (258, HISTORY - 1), (3, HISTORY), rng.randbytes(tail_len), (258, HISTORY)]
    w.fixed_block(items, final=True)
    return w


@pyuvm.test()
class TbInflateOverlap(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 1_000_000, "seed": 412, "rd_latency": 30, "wr_latency": 20}

    async def body(self):
        d = self.drv
        jobs = JobFactory(self)
        rng = random.Random(self.tbcfg.seed)
        await d.enable()
        qs = await d.setup_queue(6 % self.cfg.num_queues, 4, msi=True)
        streams = []
        for dist in range(1, 16):
            streams.append((f"dist{dist}", Fmt.RAW, period_stream(dist, rng)))
        for dist in (16, 17, 31, 32, 33):
            streams.append((f"dist{dist}", Fmt.ZLIB, period_stream(dist, rng)))
        for k in range(3):
            streams.append((f"chain{k}", (Fmt.RAW, Fmt.ZLIB, Fmt.GZIP)[k],
                            chain_stream(rng, 60)))
        for k, fmt in enumerate((Fmt.RAW, Fmt.ZLIB, Fmt.GZIP)):
            streams.append((f"dist32768/{fmt.name}", fmt, far_stream(rng, 7 * k)))
        cases = []
        for name, fmt, w in streams:
            plain = bytes(w.plain)
            s = frame(w.finish(), plain, fmt)
            check_valid(s, plain, fmt, name)
            cases.append(jobs.decompress(qs, s, fmt, plain=plain, src_offset=rng.randrange(64),
                                         dst_offset=rng.randrange(64), name=name))
        for k in range(0, len(cases), 8):
            await jobs.post(qs, cases[k:k + 8])
            for c in cases[k:k + 8]:
                assert c.entry.expected.status == Status.OK, f"{c.name}: stimulus not valid"
            await d.wait_idle([qs], timeout_cycles=wait_cycles(cases[k:k + 8]))
        jobs.check_all(cases)
