"""Every inflate lane busy: one set of decompress jobs (Python zlib streams at level 0 and
Z_FIXED levels 1 to 9, raw, zlib and gzip, 300 to 6000 bytes, with two damaged streams among
them) spread over four queues and posted at once, three times under different host memory
timing: short fixed latency; long latency with jitter and out-of-order read return; random
READY/VALID pauses on all five AXI channels and on the register port. Each run's records and
outputs are checked against the model, and the three runs must give identical records (apart
from the cycle stamps) and identical output bytes (architecture: output is a pure function of
input). On the server configuration the output write spans of at least two jobs must overlap in
time in every run (both lanes producing output at once; asserted)."""

import os
import random
import sys
import zlib

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampmodel.codes import Fmt, Status  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402
from inflate_jobs import (  # noqa: E402
    compare_runs,
    max_concurrent,
    output_span,
    snapshot,
    wait_cycles,
)
from inflate_streams import zlib_stream  # noqa: E402

N_JOBS = 14
RUNS = (
    {"rd_latency": 20, "rd_jitter": 0, "wr_latency": 10, "wr_jitter": 0, "reorder": False,
     "pause": 0.0, "axil_pause": 0.0},
    {"rd_latency": 150, "rd_jitter": 50, "wr_latency": 60, "wr_jitter": 40, "reorder": True,
     "pause": 0.0, "axil_pause": 0.0},
    {"rd_latency": 40, "rd_jitter": 60, "wr_latency": 20, "wr_jitter": 40, "reorder": True,
     "pause": 0.3, "axil_pause": 0.3},
)


@pyuvm.test()
class TbInflateLanes(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 1_500_000, "seed": 414}

    def streams(self, rng):
        out = []
        kinds = ("text", "binary", "runs", "mixed", "overlaps")
        for i in range(N_JOBS):
            fmt = (Fmt.RAW, Fmt.ZLIB, Fmt.GZIP)[i % 3]
            level = i % 10
            n = rng.randint(300, 6000)
            plain = casegen.KINDS[kinds[i % len(kinds)]](4140 + i, n)
            s = zlib_stream(plain, level, zlib.Z_FIXED if level else zlib.Z_DEFAULT_STRATEGY,
                            fmt)
            name = f"j{i}/L{level}/{fmt.name}/{n}"
            if i == 5:
                s = s[:len(s) // 2]  # truncated
                plain = None
                name += "/truncated"
            elif i == 10:
                s = s[:-1] + bytes([s[-1] ^ 0x10])  # trailer mismatch
                plain = None
                name += "/trailer"
            out.append((name, fmt, s, plain))
        return out

    def set_timing(self, t):
        cfg = self.tbcfg
        for k in ("rd_latency", "rd_jitter", "wr_latency", "wr_jitter", "reorder"):
            setattr(cfg, k, t[k])
        p = t["pause"]
        self.mem.set_pause({"aw": p, "w": p, "b": p, "ar": p, "r": p})
        self.reg.set_pause(t["axil_pause"])

    async def body(self):
        d = self.drv
        jobs = JobFactory(self)
        rng = random.Random(self.tbcfg.seed)
        await d.enable()
        nq = self.cfg.num_queues
        qids = [0, 17, 40, 63] if nq >= 64 else list(range(min(4, nq)))
        queues = [await d.setup_queue(q, 4, msi=bool(k % 2)) for k, q in enumerate(qids)]
        streams = self.streams(rng)
        runs = []
        for r, timing in enumerate(RUNS):
            self.set_timing(timing)
            cases = []
            for i, (name, fmt, s, plain) in enumerate(streams):
                qs = queues[i % len(queues)]
                c = jobs.decompress(qs, s, fmt, plain=plain, src_offset=rng.randrange(64),
                                    dst_offset=rng.randrange(64), cap=8192,
                                    name=f"run{r}/{name}")
                c.queue = qs
                cases.append(c)
            for qs in queues:
                await jobs.post(qs, [c for c in cases if c.queue is qs])
            await d.wait_idle(queues, timeout_cycles=wait_cycles(cases))
            jobs.check_all(cases)
            ok = sum(1 for c in cases if c.entry.record.status == Status.OK)
            assert ok == N_JOBS - 2, f"run {r}: {ok} jobs OK, expected {N_JOBS - 2}"
            conc = max_concurrent([output_span(self.mem, c) for c in cases])
            self.log.info("run %d: up to %d jobs writing output at once", r, conc)
            if self.cfg.num_ilanes >= 2:
                assert conc >= 2, f"run {r}: no two jobs produced output at the same time"
            runs.append([snapshot(jobs, c) for c in cases])
        names = [s[0] for s in streams]
        problems = []
        for r in range(1, len(runs)):
            problems += [f"run {r}: {p}" for p in compare_runs(runs[0], runs[r], names)]
        for p in problems[:10]:
            self.log.error("%s", p)
        assert not problems, f"{len(problems)} difference(s) between runs; first: {problems[0]}"
