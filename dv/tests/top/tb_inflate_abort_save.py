"""Queue abort during a context save (register map, "Abort"; decompression semantics page,
ABORTED: a stateful job writes no context record for it unless its save had already begun;
inflate lane page, "Job abort": a save that has started runs to its end and the job is still
reported aborted). The bound checkers of the top runner are compiled in; an assertion stops the
simulation and fails the test.

A stateful raw job of fixed blocks (``flag_first``, not ``flag_last``, about 40 KiB of output,
so its record holds the full 32 KiB history: 33,280 bytes) is posted with a stateless decompress
job behind it on the same queue. ``QCTRL`` with ``ABORT = 1`` is written in the cycle the job's
first write burst into its context record is seen valid on AW. Checks:

- construction: context-record write bursts still had their AW after the ABORT write's response
  (the save was running when the abort was issued);
- the stateful job's record is ABORTED (or the model's OK record, had it completed first), the
  job behind it is the model's or ABORTED (scoreboard), nothing is written past either
  destination's capacity, and the save ran to its end: the context record in memory is the
  model's, with the guard bytes around it untouched;
- ABORT and ENABLE fall; with ENABLE set again the queue goes on: a job left in the ring, a
  stateless decompress job and a new stateful stream of three jobs on the same queue complete
  with the model's records, outputs and context records (context monitor).
"""

import os
import sys
import zlib

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest, regs  # noqa: E402
from ampenv.dvq_queues import QCTRL_ABORT, check_dest, now_ps, write_qctrl  # noqa: E402
from ampmodel.codes import Fmt, Status  # noqa: E402
from ampmodel.completion import is_aborted  # noqa: E402
from ampmodel.inflate_ctx import record_diff  # noqa: E402
from compress_jobs import JobFactory, guard_pattern  # noqa: E402
from inflate_jobs import (CTX_BYTES, GUARD_CTX, ContextMonitor, StatefulStream,  # noqa: E402
                          wait_cycles)
from inflate_streams import check_valid, zlib_stream  # noqa: E402

PLAIN_BYTES = 46 * 1024  # stream's plain bytes; the first job's source is the first 40/46


@pyuvm.test()
class TbInflateAbortSave(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 800_000, "seed": 4141, "rd_latency": 40, "wr_latency": 20}

    async def watch_ctx_aw(self, lo, hi, seen):
        """Time (ps) of the first cycle with AWVALID high and AWADDR in [lo, hi)."""
        dut = cocotb.top
        while True:
            await RisingEdge(dut.core_clk_i)
            if int(dut.m_axi_awvalid.value) and lo <= int(dut.m_axi_awaddr.value) < hi:
                seen.append(now_ps())
                return

    async def body(self):
        d = self.drv
        jobs = JobFactory(self)
        await d.enable()
        qs = await d.setup_queue(3 % self.cfg.num_queues, 4, msi=True)

        plain = casegen.text(4141, PLAIN_BYTES)
        s = zlib_stream(plain, 6, zlib.Z_FIXED, Fmt.RAW)
        check_valid(s, plain, Fmt.RAW, "fixed stream")
        cut = len(s) * 40 // 46
        st = StatefulStream(jobs, qs, s[:cut], Fmt.RAW, [], plain=plain, name="abort",
                            flags=[(1, 0)])
        job = st.cases[0]
        p2 = casegen.text(4142, 6000)
        behind = jobs.decompress(qs, zlib_stream(p2, 6, zlib.Z_DEFAULT_STRATEGY, Fmt.ZLIB),
                                 Fmt.ZLIB, plain=p2, name="behind")
        ctx = st.ctx
        seen = []
        watch = cocotb.start_soon(self.watch_ctx_aw(ctx, ctx + CTX_BYTES, seen))
        entries = await jobs.post(qs, [job, behind])
        self.sb.allow_abort(entries)
        want = job.entry.expected.ctx_record
        assert want is not None and len(want) == CTX_BYTES, (
            f"stimulus: the model's context record is "
            f"{None if want is None else len(want)} bytes, expected {CTX_BYTES}")

        await d.wait_until(lambda: seen, wait_cycles([job]), "the first context write on AW",
                           poll_cycles=1)
        t_abort = await write_qctrl(self.reg, qs, abort=True)
        watch.cancel()
        t_end = now_ps() + 100_000 * self.clocks.core_period_ps
        while True:
            v = await self.reg.read_ok(regs.qreg(qs.q, regs.QCTRL))
            if not v & QCTRL_ABORT:
                break
            assert now_ps() < t_end, f"QCTRL {v:#x}: ABORT still 1 after 100,000 cycles"
            d.fail_check()
            await self.clocks.core_wait(50)
        assert not v & regs.QCTRL_ENABLE, f"QCTRL {v:#x}: ENABLE still 1 after the abort"
        await d.wait_until(lambda: job.entry.record is not None, 20_000,
                           "the stateful job's record")

        # The abort was issued while the save was running.
        ctx_aw = [b.t_addr for b in self.mem.writes_in(ctx, ctx + CTX_BYTES)]
        late = [t for t in ctx_aw if t > t_abort]
        assert late, (f"construction: all {len(ctx_aw)} context write bursts had their AW before "
                      f"the ABORT write's response")
        rec = job.entry.record
        assert is_aborted(rec) or rec.status == Status.OK, (
            f"stateful job: status {rec.status!r}, expected ABORTED or OK")
        # The save ran to its end: the whole record, the model's, nothing around it.
        diff = record_diff(want, self.mem.read(ctx, len(want)))
        assert diff is None, f"context record after the aborted save: {diff}"
        lo = ctx - GUARD_CTX
        hi = ctx + CTX_BYTES
        assert self.mem.read(lo, GUARD_CTX) == guard_pattern(lo, GUARD_CTX), (
            "bytes written before the context record")
        assert self.mem.read(hi, GUARD_CTX) == guard_pattern(hi, GUARD_CTX), (
            "bytes written past the context record")
        self.log.info("ABORT written %d cycles after the first context AW; %d of %d context "
                      "bursts after it; stateful job %s", (t_abort - seen[0]) //
                      self.clocks.core_period_ps, len(late), len(ctx_aw),
                      "ABORTED" if is_aborted(rec) else "OK")

        # The queue goes on.
        mon = ContextMonitor(self)
        qs.enable = True
        await write_qctrl(self.reg, qs)
        p3 = casegen.text(4143, 5000)
        after = jobs.decompress(qs, zlib_stream(p3, 6, zlib.Z_DEFAULT_STRATEGY, Fmt.RAW),
                                Fmt.RAW, plain=p3, name="after")
        p4 = casegen.mixed(4144, 9000)
        s4 = zlib_stream(p4, 6, zlib.Z_FIXED, Fmt.ZLIB)
        check_valid(s4, p4, Fmt.ZLIB, "restart stream")
        st2 = StatefulStream(jobs, qs, s4, Fmt.ZLIB, [len(s4) // 3, 2 * len(s4) // 3],
                             plain=p4, name="restart")
        new = [after] + st2.cases
        await jobs.post(qs, new)
        await d.wait_idle([qs], timeout_cycles=wait_cycles(new + [behind]) + 50_000)
        problems = check_dest(jobs, job) + check_dest(jobs, behind)
        assert not problems, f"destinations of the aborted queue's jobs: {problems[:3]}"
        jobs.check_all(new)
        mon.check()
        bad = [c.name for c in new if c.entry.record.status != Status.OK]
        assert not bad, f"jobs after the restart not OK: {bad}"
        assert st2.outputs() == p4, "restart stream: output differs"
        print(f"[{self.cfg.name}] abort {(t_abort - seen[0]) // self.clocks.core_period_ps} "
              f"cycles after the first context AW, {len(late)} of {len(ctx_aw)} context bursts "
              f"after it: stateful job {'ABORTED' if is_aborted(rec) else 'OK'}, record whole; "
              f"job behind {'ABORTED' if is_aborted(behind.entry.record) else 'OK'}; "
              f"{len(new)} jobs after the restart OK", flush=True)
