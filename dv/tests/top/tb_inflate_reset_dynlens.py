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

Stimulus check: the first job's context save (the AW handshake of the first write burst into its
record buffer) begins fewer than 593 core cycles after the core reset's release, counted from the
release the test drives, so that the save falls inside the fixed build's time; a configuration
that cannot reach that fails here. Checked: the first job's context record byte for byte against
the model's record (computed here by ``inflate_stream.inflate_job``, and the scoreboard's
prediction equal to it); both jobs' completion records against the model (scoreboard); the
context record, its guards and the continuing job's reads (context monitor,
dv/tests/cases/inflate_jobs.py); both outputs, concatenated, against Python's zlib.decompress of
the stream. The bound checkers run throughout (the store's read port: ``amp_ilane_build_chk``).
"""

import os
import sys
import zlib

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampmodel.codes import Fmt, Status  # noqa: E402
from ampmodel.inflate_ctx import record_diff  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402
from inflate_jobs import CTX_BYTES, ContextMonitor, StatefulStream, wait_cycles  # noqa: E402
from inflate_streams import WBITS, check_valid, zlib_stream  # noqa: E402
from reset_dynlens import code_len_diff, dynlens_cut, first_write_ps  # noqa: E402

FIXED_BUILD_CYCLES = 593  # the fixed code's build after a reset (inflate lane page)
# (name, format, text seed, plain bytes, fraction of the code-length symbols before the cut)
PLAN = (("zlib_mid", Fmt.ZLIB, 5201, 4000, 0.5),
        ("gzip_quarter", Fmt.GZIP, 5202, 3000, 0.25))


@pyuvm.test()
class TbInflateResetDynlens(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 200_000, "seed": 5200, "rd_latency": 20, "wr_latency": 10}

    async def one_stream(self, k, name, fmt, seed, n, frac):
        """One stream posted right after the last reset release; returns the save's start in
        core cycles after that release."""
        d = self.drv
        period = self.clocks.core_period_ps
        t_rel = self.env.resets_release_ps
        assert t_rel is not None, "no core reset release recorded"
        plain = casegen.text(seed, n)
        s = zlib_stream(plain, 6, zlib.Z_DEFAULT_STRATEGY, fmt)
        check_valid(s, plain, fmt, name)
        cut, rec = dynlens_cut(s, fmt, frac, name)
        self.log.info("%s: core reset released at %d ps; first job cut at byte %d of %d",
                      name, t_rel, cut, len(s))
        # Nothing but the driver's set-up between the release and the doorbell.
        await d.enable()
        qs = await d.setup_queue((5 + k) % self.cfg.num_queues, 2, msi=True)
        st = StatefulStream(self.jobs, qs, s, fmt, [cut], plain=plain, name=name,
                            ctx_offset=24 * k)
        await self.jobs.post(qs, st.cases)
        t_bell = self.clocks.now_ps()
        exp = st.cases[0].entry.expected.ctx_record
        assert exp == rec, f"{name}: the scoreboard's predicted record is not the model's"
        await d.wait_idle([qs], timeout_cycles=wait_cycles(st.cases))
        # Stimulus: the save begins within the fixed build's time after the release.
        t_save = first_write_ps(self.mem, st.ctx, st.ctx + CTX_BYTES, t_rel)
        assert t_save is not None, f"{name}: the first job wrote no context record"
        cyc = (t_save - t_rel) / period
        self.log.info("%s: doorbell written %.1f, context save's first AW %.1f core cycles "
                      "after the core reset release", name, (t_bell - t_rel) / period, cyc)
        assert t_save - t_rel < FIXED_BUILD_CYCLES * period, (
            f"{name}: the context save began {cyc:.1f} core cycles after the core reset release, "
            f"not within the fixed build's {FIXED_BUILD_CYCLES} cycles: this configuration does "
            "not reach the case under test")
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
        mon = ContextMonitor(self)
        cycles = []
        for k, (name, fmt, seed, n, frac) in enumerate(PLAN):
            if k:
                await self.env.reset_under_traffic()
            cycles.append(await self.one_stream(k, name, fmt, seed, n, frac))
        mon.check()
        assert mon.saves == len(PLAN) and mon.restores == len(PLAN), (mon.saves, mon.restores)
        self.log.info("%d streams saved in DYN_LENS right after a reset, saves at %s core cycles",
                      len(PLAN), ", ".join(f"{c:.1f}" for c in cycles))
