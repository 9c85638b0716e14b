"""Context saves inside a dynamic block on lanes whose last context read ended with an AXI error
beat (formats page, "Context record": ``code_len`` holds the block's code lengths in phases
DYN_LENS and HUFF of a dynamic block, ``flags`` bit 1; decompression semantics page, "Stateful
jobs", and "Completion record of a decompress job": a read error on the context record is
AXI_RD_ERR with its response's code, bit offset 0, counts 0).

Streams: zlib level 6 (Python's zlib) of 4,000 text bytes, one dynamic block each (asserted from
the model's parse), split into two jobs of one queue: cut inside the code lengths (phase
DYN_LENS) or inside the Huffman data (phase HUFF), the cut chosen from the model's parse and the
phase, the dynamic flag and nonzero code lengths of the record checked on the model's saved
record. Before each stream's first job, every inflate lane runs a continuing job whose context
record is answered SLVERR or DECERR on every beat of its 512 header bytes (AXI_RD_ERR, counts 0,
nothing written), so every lane's last context read ended with an error beat whatever the
simulator's initial values; on the server a stateless job of another queue holds lane 0 so that
the second of these runs on lane 1. The stream's second job runs on the first job's lane and, on
the server, also on the other lane (a stateless job of another queue holds the first lane while
it is dispatched; the lowest free lane is taken, queue manager page). Lanes are observed on the
``ijob`` ports and asserted. Checked: every record against the model; the first job's context
record byte for byte against the model's and the continuing jobs' record reads (context monitor,
dv/tests/cases/inflate_jobs.py); the two jobs' outputs against Python's zlib; every injected error
range was read.
"""

import os
import sys
import zlib

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest, regs  # noqa: E402
from ampmodel.codes import Err, Fmt, Status  # noqa: E402
from ampmodel.inflate_ctx import (  # noqa: E402
    DYN_LENS,
    HEADER_BYTES,
    HUFF,
    PHASE_NAMES,
    record_fields,
)
from ampmodel.job import JobResult  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402
from inflate_jobs import ContextMonitor, StatefulStream, dynamic_cut, wait_cycles  # noqa: E402
from inflate_streams import check_valid, zlib_stream  # noqa: E402
from lane_watch import LaneWatch, wait_records  # noqa: E402

PLAIN_BYTES = 4000
BLOCKER_BYTES = 12000  # a stateless job that holds a lane while another job is dispatched


@pyuvm.test()
class TbInflateCtxDyncut(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 500_000, "seed": 438, "rd_latency": 30, "wr_latency": 20}

    async def hold_lane(self, lane_expected: int):
        """Post a stateless job on the blocker queue and wait until it is on a lane (asserted
        ``lane_expected``); returns its case."""
        k = self.watch.count(self.qb.q)
        plain = casegen.text(4390 + k, BLOCKER_BYTES)
        s = zlib_stream(plain, 6, zlib.Z_DEFAULT_STRATEGY, Fmt.ZLIB)
        c = self.jobs.decompress(self.qb, s, Fmt.ZLIB, plain=plain, name=f"blocker{k}")
        await self.jobs.post(self.qb, [c])
        await self.watch.wait_dispatched(self.qb.q, k + 1, self.clocks.core_period_ps, 20_000)
        got = self.watch.lane(self.qb.q, k)
        assert got == lane_expected, f"blocker{k} ran on lane {got}, expected {lane_expected}"
        self.cases.append(c)
        return c

    async def poison_lanes(self, tag: str):
        """Every lane's last context read ends with an error beat: per lane a continuing job
        whose 512-byte record header answers SLVERR (lane 0) or DECERR (lane 1) on every beat;
        lane 1's job is dispatched while a stateless job holds lane 0."""
        ranges = []
        for lane in range(self.cfg.num_ilanes):
            if lane:
                await self.hold_lane(0)
            resp = regs.SLVERR if lane == 0 else regs.DECERR
            st = StatefulStream(self.jobs, self.qp, bytes(64), Fmt.ZLIB, [], flags=[(0, 1)],
                                name=f"{tag}/ctx_err{lane}")
            c = st.cases[0]
            ranges.append(self.mem.err_map.add(st.ctx, HEADER_BYTES, resp, read=True,
                                               write=False))
            k = self.watch.count(self.qp.q)
            await self.jobs.post(self.qp, [c])
            err = Err.AXI_SLVERR if resp == regs.SLVERR else Err.AXI_DECERR
            # Decompression semantics page: a restore error is AXI_RD_ERR, counts 0.
            c.entry.expected = JobResult(Status.AXI_RD_ERR, err, 0, 0, 0, None, b"")
            await self.watch.wait_dispatched(self.qp.q, k + 1, self.clocks.core_period_ps,
                                             20_000)
            got = self.watch.lane(self.qp.q, k)
            assert got == lane, f"{c.name} ran on lane {got}, expected {lane}"
            self.cases.append(c)
        await wait_records(self, [self.qa, self.qp, self.qb], 100_000)
        for r in ranges:
            assert r.hits, f"{tag}: a context record error range was never read"
            self.mem.err_map.remove(r)

    async def body(self):
        d = self.drv
        cfg = self.cfg
        assert cfg.num_ilanes in (1, 2), f"{cfg.num_ilanes} inflate lanes: test built for 1 or 2"
        self.jobs = JobFactory(self)
        self.watch = LaneWatch(self.env.dut, cfg.num_ilanes)
        self.cases = []
        mon = ContextMonitor(self)
        await d.enable()
        nq = cfg.num_queues
        self.qa = await d.setup_queue(5 % nq, 4, msi=True)  # the streams
        self.qp = await d.setup_queue(6 % nq, 4, msi=False)  # context read errors
        self.qb = await d.setup_queue(7 % nq, 4, msi=False)  # lane holders
        plan = [("lens", DYN_LENS, False), ("huff", HUFF, False)]
        if cfg.num_ilanes > 1:
            plan += [("lens_other", DYN_LENS, True), ("huff_other", HUFF, True)]
        streams = []
        for i, (name, phase, other) in enumerate(plan):
            plain = casegen.text(4380 + i, PLAIN_BYTES)
            s = zlib_stream(plain, 6, zlib.Z_DEFAULT_STRATEGY, Fmt.ZLIB)
            check_valid(s, plain, Fmt.ZLIB, name)
            cut, _ = dynamic_cut(s, Fmt.ZLIB, phase, 0.5, name)
            st = StatefulStream(self.jobs, self.qa, s, Fmt.ZLIB, [cut], plain=plain, name=name,
                                ctx_offset=(17 * i) % 64)
            await self.poison_lanes(name)
            # First job: both lanes are free, so it runs on lane 0.
            k = self.watch.count(self.qa.q)
            await self.jobs.post(self.qa, [st.cases[0]])
            await wait_records(self, [self.qa], wait_cycles(st.cases[:1]))
            lane1 = self.watch.lane(self.qa.q, k)
            assert lane1 == 0, f"{name}: first job on lane {lane1}, expected 0"
            # Second job: on the same lane, or on the other while a blocker holds lane 0.
            if other:
                await self.hold_lane(0)
            await self.jobs.post(self.qa, [st.cases[1]])
            await wait_records(self, [self.qa, self.qb], wait_cycles(st.cases) + 40_000)
            lane2 = self.watch.lane(self.qa.q, k + 1)
            want = 1 - lane1 if other else lane1
            assert lane2 == want, f"{name}: second job on lane {lane2}, expected {want}"
            rec = st.cases[0].entry.expected.ctx_record
            self.log.info("%s: cut at byte %d of %d (phase %s), jobs on lanes %d and %d; job "
                          "records %s", name, cut, len(s),
                          PHASE_NAMES[record_fields(rec)["phase"]], lane1, lane2,
                          [(hex(int(c.entry.record.status)), hex(int(c.entry.record.err)),
                            int(c.entry.record.err_bit_offset)) for c in st.cases])
            streams.append(st)
            self.cases += st.cases
        await d.wait_idle([self.qa, self.qp, self.qb], timeout_cycles=40_000)
        self.jobs.check_all(self.cases)
        mon.check()
        for st in streams:
            bad = [c.name for c in st.cases if c.entry.record.status != Status.OK]
            assert not bad, f"{st.name}: jobs not OK: {bad}"
            want = zlib.decompress(st.stream)
            assert st.outputs() == want == st.plain, f"{st.name}: output differs from zlib's"
        assert mon.saves >= len(streams), (mon.saves, len(streams))
        self.log.info("%d streams cut in a dynamic block, %d context saves checked",
                      len(streams), mon.saves)
