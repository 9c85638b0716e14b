"""Halt at a block boundary of a huff=fixed compress job before its first token beat (register
map, "Halt, step and debug reads"; encoder page, "Halt at a block boundary"; architecture: the
compressed stream is a pure function of the input, the descriptor and the configuration).

Two zlib, level fast, huff=fixed, lanes=0 jobs of text (one segment, one block), run one after
the other:

1. DBG_HALT = BLOCK is written once the job's first source read is on AR, with a 300-cycle read
   latency, so that the write's response comes at least ``MARGIN_CYCLES`` before the first
   source beat is offered (no token beat can reach the encoder before that: checked). The
   encoder then waits at the block boundary after the zlib header. DBG_STATUS is polled until
   HALTED, the halt is held ``HOLD_CYCLES`` with HALTED still 1 at the end, then MODE = RUN.
2. The same, with one DBG_STEP while halted (one block: the job's only block then runs), held
   ``HOLD_CYCLES`` again, then MODE = RUN.

Each job's record is the model's (scoreboard) and, checked here as well, status OK with the
model's bytes_produced; its output matches the model byte for byte and inflates with Python's
zlib to its source.
"""

import os
import sys

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest, regs  # noqa: E402
from ampenv.dvd_dbg import AmpDbgAgent  # noqa: E402
from ampmodel.codes import Fmt, Huff, Level, Status  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402

R = regs
RD_LATENCY = 300  # core cycles from AR to the first R beat
MARGIN_CYCLES = 100  # halt written at least this long before the first source beat
HOLD_CYCLES = 600  # cycles held after HALTED reads 1 (and again after the step)


@pyuvm.test()
class TbCompressFixedHalt(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 400_000, "seed": 4040, "rd_latency": RD_LATENCY,
                "wr_latency": 20}

    async def halted_job(self, jobs, dbg, qs, data, name, step):
        """One job halted before its first token beat, held, optionally stepped, then RUN."""
        c = jobs.compress(qs, data, Fmt.ZLIB, Level.FAST, huff=Huff.FIXED, lanes=0, name=name)
        await jobs.post(qs, [c])
        lo, hi = c.src, c.src + len(c.data)
        await self.drv.wait_until(lambda: self.mem.reads_in(lo, hi), 100_000,
                                  f"{name}: first source read", poll_cycles=1)
        await dbg.halt(R.HALT_BLOCK)
        t_halt = dbg.now()
        first_beat = min(b.due for b in self.mem.reads_in(lo, hi))
        margin = (first_beat - t_halt) // self.clocks.core_period_ps
        assert margin >= MARGIN_CYCLES, (
            f"{name}: construction: DBG_HALT written {margin} cycles before the first source "
            f"beat, expected at least {MARGIN_CYCLES}")
        waited = await dbg.wait_halted(50_000, self.env.fail_on_errors)
        assert c.entry.record is None, f"{name}: record written before the halt took effect"
        await self.clocks.core_wait(HOLD_CYCLES)
        assert await dbg.status() & R.DBG_STATUS_HALTED, f"{name}: HALTED fell while held"
        if step:
            await dbg.step()
            await self.clocks.core_wait(HOLD_CYCLES)
        await dbg.halt(R.HALT_RUN)
        await self.drv.wait_idle([qs], timeout_cycles=100_000)
        jobs.check_all([c])
        rec = c.entry.record
        exp = c.entry.expected
        assert rec.status == Status.OK, f"{name}: status {rec.status!r}, expected OK"
        assert rec.bytes_produced == exp.bytes_produced, (
            f"{name}: bytes_produced {rec.bytes_produced}, model {exp.bytes_produced}")
        print(f"[{self.cfg.name}] {name}: {len(data)} B, halt {margin} cycles before the first "
              f"source beat, HALTED after {waited} cycles, held {HOLD_CYCLES}"
              f"{', one step' if step else ''}: OK, {rec.bytes_produced} B as the model",
              flush=True)

    async def body(self):
        jobs = JobFactory(self)
        dbg = AmpDbgAgent(self.reg, self.clocks, self.mem, self.cfg)
        await self.drv.enable()
        qs = await self.drv.setup_queue(1 % self.cfg.num_queues, 3, msi=True)
        await self.halted_job(jobs, dbg, qs, casegen.text(4041, 5 * 1024 + 77), "halt/run",
                              step=False)
        await self.halted_job(jobs, dbg, qs, casegen.text(4042, 3 * 1024 + 5), "halt/step/run",
                              step=True)
