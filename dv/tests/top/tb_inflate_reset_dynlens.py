"""A context save in phase DYN_LENS soon after a core reset (formats page, "Context record":
``code_len`` in phase DYN_LENS holds at byte k the k-th code length of the header read so far;
no document asks software to wait after a reset before it posts work; inflate lane page,
"Code-length store and table build": the lane builds the fixed code once after a reset, in 593
cycles, and the context save reads the code-length store).

Twice, each time right after a release of both resets (the power-on reset, then a pulse of both
resets with nothing in flight): the engine is enabled, one queue is set up (the driver's set-up,
nothing else before it) and a stateful stream's two jobs are posted with one doorbell: the first
(``flag_first``, not ``flag_last``) ends inside the code lengths of the stream's one dynamic block,
the second (``flag_last``) takes the rest. Streams: zlib level 6 (Python's zlib) of 4,000 text
bytes, cut at the middle code-length symbol; gzip level 6 of 3,000 text bytes, cut at the first
quarter's end. The cut comes from the model's parse, and the model's record for the first job is
asserted to be in phase DYN_LENS of a dynamic block with code lengths read.

Stimulus check: the first job's save is due fewer than 593 core cycles after the core reset's
release, counted from the release the test drives, so that it falls inside the fixed build's
time; a configuration that cannot reach that fails here. The save is due when the job's output
stream status returns to its lane (inflate lane page, "Job control": the result is formed then,
and a job without ``last`` whose result is OK goes to its save), sampled on the lane's writer
port of amp_top (dv/tests/cases/reset_dynlens.py), on the lane the job was dispatched to
(``ijob`` ports). The save's stream open and first AW are logged, not bounded: a lane may hold
the save until its table builder is idle, which puts them after the build.

Checked: the first job's context record byte for byte against the model's record (computed here
by ``inflate_stream.inflate_job``, and the scoreboard's prediction equal to it); both jobs'
completion records against the model (scoreboard); the context record, its guards and the
continuing job's reads (context monitor, dv/tests/cases/inflate_jobs.py); both outputs,
concatenated, against Python's zlib.decompress of the stream. The bound checkers run throughout
(the code-length store's read port: ``amp_ilane_build_chk``).
"""

import os
import sys
import zlib

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampmodel.codes import Fmt, Status  # noqa: E402
from ampmodel.inflate_ctx import DYN_LENS, record_diff  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402
from inflate_jobs import (  # noqa: E402
    CTX_BYTES,
    ContextMonitor,
    StatefulStream,
    dynamic_cut,
    wait_cycles,
)
from inflate_streams import WBITS, check_valid, zlib_stream  # noqa: E402
from lane_watch import LaneWatch  # noqa: E402
from reset_dynlens import LaneEndWatch, code_len_diff, first_write_ps  # noqa: E402

FIXED_BUILD_CYCLES = 593  # the fixed code's build after a reset (inflate lane page)
# (name, format, text seed, plain bytes, fraction of the code-length symbols before the cut)
PLAN = (("zlib_mid", Fmt.ZLIB, 5201, 4000, 0.5),
        ("gzip_quarter", Fmt.GZIP, 5202, 3000, 0.25))


@pyuvm.test()
class TbInflateResetDynlens(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 200_000, "seed": 5200, "rd_latency": 20, "wr_latency": 10}

    async def one_stream(self, k, name, fmt, seed, n, frac):
        """One stream posted right after the last reset release; returns the cycle, after that
        release, at which the first job's save was due."""
        d = self.drv
        period = self.clocks.core_period_ps
        t_rel = self.env.resets_release_ps
        assert t_rel is not None, "no core reset release recorded"
        plain = casegen.text(seed, n)
        s = zlib_stream(plain, 6, zlib.Z_DEFAULT_STRATEGY, fmt)
        check_valid(s, plain, fmt, name)
        cut, rec = dynamic_cut(s, fmt, DYN_LENS, frac, name)
        self.log.info("%s: core reset released at %d ps; first job cut at byte %d of %d",
                      name, t_rel, cut, len(s))
        # Nothing but the driver's set-up between the release and the doorbell.
        await d.enable()
        qs = await d.setup_queue((5 + k) % self.cfg.num_queues, 2, msi=True)
        st = StatefulStream(self.jobs, qs, s, fmt, [cut], plain=plain, name=name,
                            ctx_offset=24 * k)
        n0 = self.lanes.count(qs.q)
        await self.jobs.post(qs, st.cases)
        t_bell = self.clocks.now_ps()
        exp = st.cases[0].entry.expected.ctx_record
        assert exp == rec, f"{name}: the scoreboard's predicted record is not the model's"
        await d.wait_idle([qs], timeout_cycles=wait_cycles(st.cases))
        # Stimulus: the save is due within the fixed build's time after the release.
        lane = self.lanes.lane(qs.q, n0)
        assert lane is not None, f"{name}: the first job was not seen on an ijob port"
        t_due = self.ends.first_status(lane, t_rel)
        t_open = self.ends.first_open(lane, st.ctx, t_rel)
        t_aw = first_write_ps(self.mem, st.ctx, st.ctx + CTX_BYTES, t_rel)
        assert None not in (t_due, t_open, t_aw), (
            f"{name}: lane {lane}: output status at {t_due}, context open at {t_open}, first "
            f"context AW at {t_aw} ps: one is missing")
        assert t_due <= t_open <= t_aw, (
            f"{name}: lane {lane}: output status at {t_due}, context open at {t_open}, first "
            f"context AW at {t_aw} ps: not in that order")
        cyc = (t_due - t_rel) / period
        self.log.info("%s: lane %d; after the core reset release (core cycles): doorbell written "
                      "%.1f, save due (output status) %.1f, context stream open %.1f, first "
                      "context AW %.1f", name, lane, (t_bell - t_rel) / period, cyc,
                      (t_open - t_rel) / period, (t_aw - t_rel) / period)
        assert t_due - t_rel < FIXED_BUILD_CYCLES * period, (
            f"{name}: the first job's save was due {cyc:.1f} core cycles after the core reset "
            f"release, not within the fixed build's {FIXED_BUILD_CYCLES} cycles: this "
            "configuration does not reach the case under test")
        # The record byte for byte against the model's.
        got = self.mem.read(st.ctx, len(rec))
        assert got == rec, (f"{name}: context record differs from the model's: "
                            f"{code_len_diff(rec, got)}; {record_diff(rec, got)}")
        self.jobs.check_all(st.cases)
        bad = [(c.name, hex(int(c.entry.record.status))) for c in st.cases
               if c.entry.record.status != Status.OK]
        assert not bad, f"{name}: jobs not OK: {bad}"
        want = zlib.decompress(s, WBITS[fmt])
        assert st.outputs() == want == plain, f"{name}: output differs from zlib's"
        return cyc

    async def body(self):
        self.jobs = JobFactory(self)
        self.lanes = LaneWatch(self.env.dut, self.cfg.num_ilanes)
        self.ends = LaneEndWatch(self.env.dut, self.cfg)
        mon = ContextMonitor(self)
        cycles = []
        for k, (name, fmt, seed, n, frac) in enumerate(PLAN):
            if k:
                await self.env.reset_under_traffic()
            cycles.append(await self.one_stream(k, name, fmt, seed, n, frac))
        mon.check()
        assert mon.saves == len(PLAN) and mon.restores == len(PLAN), (mon.saves, mon.restores)
        self.log.info("%d streams saved in DYN_LENS right after a reset, saves due at %s core "
                      "cycles after the release", len(PLAN), ", ".join(f"{c:.1f}" for c in cycles))
