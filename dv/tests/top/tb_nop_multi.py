"""NOP jobs on several queues at once: per-queue order, multi-descriptor doorbells, ring wrap.

Per the register map and the integration guide's memory contract: several queues post NOPs
concurrently, each doorbell posting 1 to 4 descriptors (up to the ring's free space, which
the driver learns from QHEAD), on rings of 2, 4, 8 and 32 entries so that every ring wraps
several times (a ring of 2 holds one descriptor at a time). Every record is checked against the
model and must be the oldest pending job of its queue; MSI writes follow their record's B
response; descriptor reads stay inside the rings; at the end QHEAD equals QTAIL everywhere.
"""

import random

import cocotb
import pyuvm
from ampenv import AmpBaseTest


@pyuvm.test()
class TbNopMulti(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 400_000, "seed": 303, "rd_latency": 30, "rd_jitter": 20,
                "wr_latency": 15, "wr_jitter": 10, "reorder": True}

    async def feed(self, qs, n_jobs, rng):
        d = self.drv
        left = n_jobs
        while left:
            k = min(left, rng.randint(1, 4), qs.size - 1)
            descs = [d.nop(qs, irq=rng.random() < 0.7) for _ in range(k)]
            await d.post(qs, descs)
            left -= k
            await self.clocks.core_wait(rng.randrange(0, 120))

    async def body(self):
        d = self.drv
        rng = random.Random(self.tbcfg.seed)
        nq = self.cfg.num_queues
        if nq >= 8:
            qids = [0, 1, 17, 33, 62, nq - 1]
        else:
            qids = list(range(nq))
        sizes = [1, 2, 3, 5, 2, 3]
        await d.enable()
        queues = []
        for i, q in enumerate(qids):
            queues.append(await d.setup_queue(q, sizes[i % len(sizes)], msi=True))
        n_jobs = 40 if nq >= 8 else 50
        tasks = [cocotb.start_soon(self.feed(qs, n_jobs, random.Random(rng.random())))
                 for qs in queues]
        for t in tasks:
            await t
        await d.wait_idle(queues, timeout_cycles=100_000)
        for qs in queues:
            assert len(qs.done) == n_jobs, f"queue {qs.q}: {len(qs.done)} records of {n_jobs}"
            assert qs.posted > qs.size, f"queue {qs.q}: ring did not wrap"
        self.log.info("%d records, %d MSI writes on %d queues", self.sb.records, self.sb.msis,
                      len(queues))
        assert int(self.env.dut.irq_o.value) == 0, "irq_o high with no error"
