"""Per-queue completion order when jobs of one queue finish out of order across lanes.

Per the requirements (queue manager: completions stay in order per queue, even though jobs
finish out of order across lanes) and the queue manager page (ordering): one doorbell posts a
long compress job, then short compress jobs, a NOP and an invalid descriptor on one queue. The
short jobs run on other lanes and finish first (their destination writes all have their B
responses before the long job's last data write: asserted, so that the case is reached), yet
every record of the queue is written in ring order, each after its own job's data writes. A
second queue's NOPs, posted after that doorbell, complete while the long job still runs (no
order across queues). Twice, with the short jobs before and after a NOP. Records against the
model; destinations byte for byte and by zlib.
"""

import os
import sys

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampmodel.codes import Fmt, Level  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402


@pyuvm.test()
class TbQueueOrder(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 300_000, "seed": 1717, "rd_latency": 40, "wr_latency": 20}

    def data_writes(self, case):
        ws = self.mem.writes_in(case.dst, case.dst + case.cap)
        assert ws, f"{case.name}: no destination write"
        return ws

    async def round(self, jobs, qx, qy, k):
        d = self.drv
        n_long = 24576 if self.cfg.name == "server" else 16384
        long_job = jobs.compress(qx, casegen.KINDS["mixed"](1700 + k, n_long), Fmt.ZLIB,
                                 Level.FAST, lanes=1, name=f"long {k}")
        short1 = jobs.compress(qx, casegen.KINDS["text"](1710 + k, 300), Fmt.RAW, Level.FAST,
                               name=f"short {k}.1")
        short2 = jobs.compress(qx, casegen.KINDS["binary"](1720 + k, 1500), Fmt.GZIP,
                               Level.DEFAULT, name=f"short {k}.2")
        nop = d.nop(qx, irq=1)
        bad = d.nop(qx, irq=1).copy(opcode=1, fmt=3)  # COMPRESS with fmt 3: INVALID_DESC
        if k == 0:
            descs = [long_job.desc, short1.desc, nop, bad, short2.desc]
        else:
            descs = [long_job.desc, nop, short1.desc, short2.desc, bad]
        entries = await d.post(qx, descs)
        for c in (long_job, short1, short2):
            c.entry = entries[descs.index(c.desc)]
        ys = await d.post(qy, [d.nop(qy, irq=1) for _ in range(3)])
        await d.wait_idle([qx, qy], timeout_cycles=100_000)
        jobs.check_all([long_job, short1, short2])
        long_last_w = max(b.t_data for b in self.data_writes(long_job))
        for c in (short1, short2):
            short_durable = max(b.t_resp for b in self.data_writes(c))
            assert short_durable < long_last_w, (
                f"test construction: {c.name} was durable at {short_durable} ps, not before the "
                f"long job's last data write at {long_last_w} ps")
        t_long = long_job.entry.t_record_ps
        for e in entries:
            assert e.t_record_ps >= t_long or e.seq < long_job.entry.seq, (
                f"slot {e.slot} recorded before the older long job")
        assert all(y.t_record_ps < t_long for y in ys), (
            "the other queue's NOPs waited for this queue's long job")
        order = [e.slot for e in sorted(entries, key=lambda e: e.t_record_ps)]
        self.log.info("round %d: records of slots %s in that order; shorts durable before the "
                      "long job's last write", k, order)

    async def body(self):
        d = self.drv
        jobs = JobFactory(self)
        nq = self.cfg.num_queues
        await d.enable()
        qx = await d.setup_queue(2 if nq > 2 else 0, 3, msi=True)
        qy = await d.setup_queue(nq - 1, 3, msi=True)
        for k in range(2):
            await self.round(jobs, qx, qy, k)
