"""Completions of one queue at 200-cycle write-response latency (register map, "Queue
behaviour": records of a queue issued in ring order with several records and MSI writes in
flight, each MSI after its own record's B response, MSIs in ring order; queue manager page,
"Completion engine").

One queue, MSI enabled, write responses after 200 cycles: first 60 NOPs on one doorbell, then
12 compress jobs of 4 KiB on one lane (one doorbell). Checked on the AXI write channel (the host
memory's burst log, through the scoreboard): the records are opened (first AW of each record)
and land (last W beat) in ring order, each MSI's AW comes after the B handshake of its own
record's last burst, and the MSIs come in ring order; QHEAD never passes a job whose record is
not in memory (driver); besides, every record against the model, outputs byte for byte and by
zlib.

Printed, per phase: jobs per 1,000 cycles from the doorbell's response to the last record, and
the largest numbers of the queue's record bursts and MSI bursts in flight at once (AW issued, B
not yet returned). The requirements give no target for this rate and the queue manager page
gives estimates only (about 34 NOPs and 3 to 4 compress jobs per 1,000 cycles), not bounds: the
test checks ordering, and the figures are printed, not compared against anything.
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
            f"{what}: records not in ring order (last W beat)")
        assert all(e.record_bursts for e in entries), f"{what}: a record has no write burst"
        opens = sorted(entries, key=lambda e: min(b.seq for b in e.record_bursts))
        assert [e.seq for e in opens] == sorted(e.seq for e in entries), (
            f"{what}: records not opened in ring order (first AW)")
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
        msi_spans = [(e.msi_burst.t_addr, e.msi_burst.t_resp) for e in entries
                     if e.msi_burst is not None and e.msi_burst.t_resp is not None]
        msi_inflight = max_concurrent(msi_spans) if msi_spans else 0
        self.log.info("%s: %d jobs in %d cycles: %.2f jobs per 1,000 cycles; at most %d record "
                      "bursts and %d MSI bursts in flight at once", what, len(entries), cycles,
                      rate, inflight, msi_inflight)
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
