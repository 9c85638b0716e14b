"""Completions of one queue at 200-cycle write-response latency (architecture: completion
engine; register map, "Queue behaviour": the MSI after the record's B response).

One queue, MSI enabled, write responses after 200 cycles: first 60 NOPs on one doorbell, then
12 compress jobs of 4 KiB on one lane (one doorbell). Checked on the AXI write channel (the host
memory's burst log, through the scoreboard): the records are written in ring order, each MSI's
AW comes after the B handshake of its own record's last burst and the MSIs come in ring order;
besides, every record against the model, outputs byte for byte and by zlib.

Printed, per phase: jobs per 1,000 cycles from the doorbell's response to the last record, and
the largest number of the queue's record bursts in flight at once (AW issued, B not yet
returned). The requirements give no target for this rate; the test checks ordering only and the
figures are printed, not compared against anything.
"""

import os
import sys

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampenv.dvq_queues import now_ps  # noqa: E402
from ampmodel.codes import Fmt, Level  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402
from inflate_jobs import max_concurrent  # noqa: E402


@pyuvm.test()
class TbCmplPipelined(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 400_000, "seed": 2633, "rd_latency": 40, "wr_latency": 200}

    def check_order(self, entries, what):
        recs = sorted(entries, key=lambda e: e.t_record_ps)
        assert [e.seq for e in recs] == sorted(e.seq for e in entries), (
            f"{what}: records not in ring order")
        msis = [e for e in entries if e.msi_expected]
        assert all(e.t_msi_ps is not None for e in msis), f"{what}: MSI missing"
        for e in msis:
            durable = e.record_durable_ps()
            assert durable is not None and e.t_msi_ps > durable, (
                f"{what}: MSI of slot {e.slot} at {e.t_msi_ps} ps, record durable at {durable}")
        by_msi = sorted(msis, key=lambda e: e.t_msi_ps)
        assert [e.seq for e in by_msi] == sorted(e.seq for e in msis), (
            f"{what}: MSIs not in ring order")

    def figures(self, entries, t0, what):
        period = self.clocks.core_period_ps
        t1 = max(e.t_record_ps for e in entries)
        cycles = (t1 - t0) / period
        rate = 1000 * len(entries) / cycles
        spans = [(b.t_addr, b.t_resp) for e in entries for b in e.record_bursts]
        inflight = max_concurrent(spans)
        self.log.info("%s: %d jobs in %d cycles: %.2f jobs per 1,000 cycles; at most %d record "
                      "bursts in flight at once", what, len(entries), cycles, rate, inflight)
        return rate

    async def body(self):
        d = self.drv
        jobs = JobFactory(self)
        nq = self.cfg.num_queues
        await d.enable()
        qs = await d.setup_queue(13 % nq, 7, msi=True)
        entries = await d.post(qs, [d.nop(qs, irq=1) for _ in range(60)], doorbell=False)
        await d.doorbell(qs)
        t0 = now_ps()
        await d.wait_idle([qs], timeout_cycles=100_000)
        self.check_order(entries, "NOPs")
        nop_rate = self.figures(entries, t0, "NOPs")
        cases = [jobs.compress(qs, casegen.KINDS["mixed"](6000 + k, 4096), Fmt.ZLIB, Level.FAST,
                               lanes=1, irq=1, name=f"4K job {k}") for k in range(12)]
        centries = await d.post(qs, [c.desc for c in cases], doorbell=False)
        for c, e in zip(cases, centries):
            c.entry = e
        await d.doorbell(qs)
        t0 = now_ps()
        await d.wait_idle([qs], timeout_cycles=150_000)
        jobs.check_all(cases)
        self.check_order(centries, "4 KiB compress jobs")
        comp_rate = self.figures(centries, t0, "4 KiB compress jobs")
        self.log.info("jobs per 1,000 cycles at 200-cycle write responses: NOP %.2f, 4 KiB "
                      "compress %.2f (printed; no target)", nop_rate, comp_rate)
