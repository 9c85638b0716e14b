"""Strict priority between the two classes (register map: QCTRL.CLASS, "Queue QoS").

"Queue QoS": a request of class 1 always wins over a request of class 0, jobs already handed to
a unit are not preempted, and a class-0 flood delays a class-1 job by at most the jobs already
in service and one fetch.

Calibration, on an idle block: the doorbell-to-record latency ``L1`` of the class-1 job (a 1 KiB
compress on one lane) and ``S0`` of one flood job (a 4 KiB compress on one lane). Then class-0
queues (five on the server, three on bring-up) each post 32 (server) or 16 (bring-up) flood jobs
on one doorbell, which fill the descriptor cache and keep every compression lane busy; while
they run, the class-1 queue posts its job six times, each 1,000 cycles after the previous one's
record.

Bound per class-1 job, from the doorbell's response to the record: ``L1 + 2 * S0 + FETCH``.
One ``S0`` is the wait for a job in service to complete and free a descriptor-cache entry (the
cache is full of class-0 jobs), one ``FETCH`` (2 x the read latency plus its jitter, and 100
cycles) the class-1 descriptor fetch that takes the freed entry ahead of every class-0 fetch,
and a second ``S0`` the wait for a lane, as the lanes freed during that fetch may have taken
class-0 jobs already in the cache (jobs in service are not preempted). Every class-1 latency,
the bound and the mean latency of the flood jobs are printed; the flood jobs' mean latency must
exceed the bound (otherwise the flood does not congest the block and the test could not fail).
Records are checked against the model by the scoreboard, outputs byte for byte and by zlib.
"""

import os
import sys

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampenv.dvq_queues import now_ps, set_qos  # noqa: E402
from ampmodel.codes import Fmt, Level  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402

N_FLOOD = {"server": 32, "bringup": 16}  # per flood queue
N_HIGH = 6
GAP_CYCLES = 1000


@pyuvm.test()
class TbQueueQosClass(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 1_500_000, "seed": 2531, "rd_latency": 40, "rd_jitter": 10,
                "wr_latency": 20}

    def cycles(self, ps) -> int:
        return int(ps // self.clocks.core_period_ps)

    async def one(self, jobs, qs, data, name):
        """Post one job; returns (case, doorbell response time)."""
        c = jobs.compress(qs, data, Fmt.RAW, Level.FAST, lanes=1, irq=1, name=name)
        (c.entry,) = await self.drv.post(qs, [c.desc])
        return c, now_ps()

    async def latency_alone(self, jobs, qs, data, name):
        c, t0 = await self.one(jobs, qs, data, name)
        await self.drv.wait_idle([qs], timeout_cycles=50_000)
        return c, self.cycles(c.entry.t_record_ps - t0)

    async def body(self):
        d = self.drv
        jobs = JobFactory(self)
        nq = self.cfg.num_queues
        await d.enable()
        hq = 40 if nq >= 64 else 3
        flood_ids = (2, 11, 17, 25, 33) if nq >= 64 else (0, 1, 2)
        qh = await d.setup_queue(hq, 4, msi=True)
        await set_qos(self.reg, qh, 1, 0)
        floods = []
        for q in flood_ids:
            qs = await d.setup_queue(q, 6, msi=False)
            await set_qos(self.reg, qs, 0, 0)
            floods.append(qs)
        high_data = [casegen.KINDS["text"](4000 + k, 1024) for k in range(N_HIGH + 1)]
        cal_h, l1 = await self.latency_alone(jobs, qh, high_data[0], "class 1 alone")
        cal_f, s0 = await self.latency_alone(jobs, floods[0],
                                             casegen.KINDS["mixed"](4100, 4096), "flood alone")
        fetch = 2 * (self.tbcfg.rd_latency + self.tbcfg.rd_jitter) + 100
        bound = l1 + 2 * s0 + fetch
        self.log.info("calibration: class-1 job alone %d cycles, flood job alone %d cycles; "
                      "bound %d cycles", l1, s0, bound)
        flood_cases = []
        for i, qs in enumerate(floods):
            cs = [jobs.compress(qs, casegen.KINDS["mixed"](5000 + 100 * i + j, 4096), Fmt.RAW,
                                Level.FAST, lanes=1, irq=0, cap=9216, name=f"flood q{qs.q} {j}")
                  for j in range(N_FLOOD[self.cfg.name])]
            entries = await d.post(qs, [c.desc for c in cs], doorbell=False)
            for c, e in zip(cs, entries):
                c.entry = e
            flood_cases += cs
        t_flood = []
        for qs in floods:
            await d.doorbell(qs)
            t_flood.append(now_ps())
        await self.clocks.core_wait(1500)
        high = []
        lat = []
        for k in range(N_HIGH):
            c, t0 = await self.one(jobs, qh, high_data[k + 1], f"class 1 job {k}")
            await d.wait_jobs([qh], timeout_cycles=100_000)
            busy = sum(1 for f in flood_cases if f.entry.record is None)
            lat.append(self.cycles(c.entry.t_record_ps - t0))
            high.append(c)
            self.log.info("class-1 job %d: %d cycles (bound %d), %d flood jobs not complete", k,
                          lat[-1], bound, busy)
            assert busy > 0, "test construction: the flood ended before a class-1 job"
            await self.clocks.core_wait(GAP_CYCLES)
        await d.wait_idle([qh] + floods, timeout_cycles=600_000)
        flood_lat = [self.cycles(f.entry.t_record_ps - t_flood[floods.index(
            next(q for q in floods if q.q == f.entry.q))]) for f in flood_cases]
        mean_flood = sum(flood_lat) // len(flood_lat)
        self.log.info("class-1 latencies %s cycles, bound %d; flood jobs' mean latency %d "
                      "cycles (max %d)", lat, bound, mean_flood, max(flood_lat))
        jobs.check_all([cal_h, cal_f] + high + flood_cases)
        assert mean_flood > bound, (f"test construction: the flood's mean latency {mean_flood} "
                                    f"does not exceed the bound {bound}")
        over = [(k, v) for k, v in enumerate(lat) if v > bound]
        assert not over, f"class-1 jobs over the bound {bound} cycles: {over}"
