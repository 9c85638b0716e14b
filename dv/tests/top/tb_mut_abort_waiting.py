"""A compress job aborted while it holds a job slot but no segment of it was issued yet.

Per the segment unit page, "Stop": a stop "cancels the job's segments not yet issued. A job
aborted before its first segment was issued has none: the cancel of its first segment starts
the slot ... and marks its split as known with zero segments, so its result is formed at
once"; and "Job slots": a job holds one of JOB_SLOTS = NUM_CLANES slots, and a segment is
issued only to a lane with a free context. Queue B posts a compress job S long enough for
2 * NUM_CLANES segments (every lane context), then queue A posts a small compress job X: X
takes the other slot and waits for a lane. ABORT on queue A while S still runs. Checks: X's
record is ABORTED and lands within ABORT_CYCLES of the ABORT write's response, before S's
record; X's source is never read (construction: its segment was never issued); QCTRL.ABORT
and ENABLE read 0 afterwards; S's record and output match the model and inflate with zlib.
"""

import os
import random
import sys

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

from ampenv import AmpBaseTest, regs  # noqa: E402
from ampenv.dvq_queues import write_qctrl  # noqa: E402
from ampmodel.codes import Fmt, Huff, Level  # noqa: E402
from ampmodel.completion import is_aborted  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402
from compress_split import segment_count  # noqa: E402

ABORT_CYCLES = 5_000  # X's record after the ABORT write (its result is formed at once)


def text(rng, n):
    words = [bytes(rng.choice(b"abcdefghijklmnop") for _ in range(rng.randint(2, 9)))
             for _ in range(400)]
    out = bytearray()
    while len(out) < n:
        out += rng.choice(words) + b" "
    return bytes(out[:n])


@pyuvm.test()
class TbMutAbortWaiting(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 600_000, "seed": 505, "rd_latency": 30, "wr_latency": 12}

    async def body(self):
        d = self.drv
        jobs = JobFactory(self)
        rng = random.Random(self.tbcfg.seed)
        lanes = self.cfg.num_clanes
        n_bytes = next(k * 16384 for k in range(4, 64)
                       if segment_count(self.cfg, k * 16384, lanes) >= 2 * lanes)
        await d.enable()
        qa = await d.setup_queue(0, 3, msi=False)
        qb = await d.setup_queue(1, 3, msi=False)
        s = jobs.compress(qb, text(rng, n_bytes), fmt=Fmt.RAW, level=Level.FAST,
                          huff=Huff.FIXED, lanes=lanes, name="S", irq=0)
        await jobs.post(qb, [s])
        await self.clocks.core_wait(400)
        x = jobs.compress(qa, text(rng, 2000), fmt=Fmt.RAW, level=Level.FAST, huff=Huff.FIXED,
                          lanes=1, name="X", irq=0)
        await jobs.post(qa, [x])
        self.sb.allow_abort([x.entry])
        await self.clocks.core_wait(400)
        assert x.entry.record is None and s.entry.record is None, "a job ended before ABORT"
        t_abort = await write_qctrl(self.reg, qa, abort=True)
        T = self.clocks.core_period_ps
        await d.wait_until(lambda: x.entry.record is not None, ABORT_CYCLES,
                           "the waiting job's record after ABORT")
        rec = x.entry.record
        assert is_aborted(rec), f"X: record status {rec.status:#x}, expected ABORTED"
        x_cycles = (x.entry.t_record_ps - t_abort) // T
        assert s.entry.record is None, "S completed before X's record: X did not wait"
        srcs = self.mem.reads_in(x.src, x.src + len(x.data))
        assert not srcs, f"X's source was read ({len(srcs)} bursts): its segment was issued"
        # The queue's jobs are done: hardware clears ABORT and ENABLE.
        for _ in range(50):
            v = await self.reg.read_ok(regs.qreg(qa.q, regs.QCTRL))
            if not v & (regs.QCTRL_ABORT | regs.QCTRL_ENABLE):
                break
            await self.clocks.core_wait(50)
        assert not v & (regs.QCTRL_ABORT | regs.QCTRL_ENABLE), f"QCTRL {v:#x} after the abort"
        qa.enable = False
        await d.wait_until(lambda: s.entry.record is not None, 400_000, "S's record")
        jobs.check_all([s])
        self.log.info("S: %d bytes in %d segments; X aborted while waiting: record %d cycles "
                      "after the ABORT write's response", n_bytes,
                      segment_count(self.cfg, n_bytes, lanes), x_cycles)
