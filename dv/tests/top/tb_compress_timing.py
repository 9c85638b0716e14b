"""Memory latency and backpressure never change an output bit (architecture page, ordering and
determinism): the same six compress jobs run under five host-memory timings in turn: 1-cycle
memory; 200-cycle reads and writes; latency jitter with reordering across IDs; READY and VALID
held low at random on every AXI channel (half of the cycles), with the AXI4-Lite manager also
stalling; and R and B held back in nine cycles of ten. Each run's outputs must equal the first
run's byte for byte and the model's stream, each record must match the model, and Python's zlib
must inflate every output."""

import os
import sys

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampmodel.codes import Fmt, Level  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402

NO_PAUSE = {"aw": 0.0, "w": 0.0, "b": 0.0, "ar": 0.0, "r": 0.0}
PROFILES = (
    ("fast", {"rd_latency": 1, "wr_latency": 1, "rd_jitter": 0, "wr_jitter": 0,
              "reorder": False}, NO_PAUSE, 0.0),
    ("slow", {"rd_latency": 200, "wr_latency": 200, "rd_jitter": 0, "wr_jitter": 0,
              "reorder": False}, NO_PAUSE, 0.0),
    ("jitter", {"rd_latency": 30, "wr_latency": 20, "rd_jitter": 120, "wr_jitter": 80,
                "reorder": True}, NO_PAUSE, 0.0),
    ("pause", {"rd_latency": 40, "wr_latency": 30, "rd_jitter": 20, "wr_jitter": 20,
               "reorder": True}, {k: 0.5 for k in NO_PAUSE}, 0.5),
    ("held", {"rd_latency": 10, "wr_latency": 10, "rd_jitter": 0, "wr_jitter": 0,
              "reorder": False}, dict(NO_PAUSE, r=0.9, b=0.9), 0.0),
)
JOBS = (("text", 7000, Fmt.ZLIB, Level.FAST), ("binary", 5000, Fmt.GZIP, Level.DEFAULT),
        ("runs", 9000, Fmt.RAW, Level.FAST), ("incompressible", 3000, Fmt.RAW, Level.DEFAULT),
        ("overlaps", 4000, Fmt.GZIP, Level.FAST), ("mixed", 6000, Fmt.ZLIB, Level.DEFAULT))


@pyuvm.test()
class TbCompressTiming(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 2_500_000, "seed": 315}

    async def body(self):
        d = self.drv
        tb = self.tbcfg
        jobs = JobFactory(self)
        await d.enable()
        qs = await d.setup_queue(0, 4, msi=True)
        inputs = [(f"{k}{n}", casegen.KINDS[k](tb.seed + i, n), fmt, level)
                  for i, (k, n, fmt, level) in enumerate(JOBS)]
        first = None
        for pname, fields, pause, axil in PROFILES:
            for k, v in fields.items():
                setattr(tb, k, v)
            self.mem.set_pause(pause)
            self.reg.set_pause(axil)
            cases = [jobs.compress(qs, data, fmt, level, src_offset=(3 * i + 5) % 64,
                                   dst_offset=(7 * i + 1) % 64, name=f"{pname}/{name}")
                     for i, (name, data, fmt, level) in enumerate(inputs)]
            await jobs.post(qs, cases)
            await d.wait_idle([qs], timeout_cycles=400_000)
            jobs.check_all(cases)
            outs = [self.mem.read(c.dst, c.entry.record.bytes_produced) for c in cases]
            if first is None:
                first = outs
            for c, got, want in zip(cases, outs, first):
                assert got == want, f"{c.name}: output differs from the {PROFILES[0][0]} run's"
            self.log.info("timing %s: %d jobs, outputs equal to the first run's", pname,
                          len(cases))
