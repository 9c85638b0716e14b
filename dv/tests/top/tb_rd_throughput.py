"""Aggregate read rate at the top level with every compression lane streaming, 200-cycle reads.

The read DMA's target is 95 % of the 32-byte bus per cycle at 200-cycle read latency (server).
No single requester of this design consumes 32 B/cycle (a compress feeder takes its lane's
8 B/cycle; the one-requester figure is measured in the read DMA's unit bench,
``tb_rdma_throughput``), so the figure here is the aggregate: NUM_CLANES compress jobs, lanes=1,
huff=fixed, level fast, each of 96 KiB of the text-and-binary mix from a 64-byte aligned
source, posted on their own queues with one doorbell each, so that every lane's feeder streams
at once through the shared credit pool. Host memory answers every read burst 200 core cycles
after its AR handshake (writes after 20), with no backpressure.

Measured on the R channel (every beat logged with its address): the source bytes delivered in
the window during which every job is streaming (from the latest first source beat of any job to
the earliest last source beat), per core cycle of that window; printed with the fraction of
``AXI_DATA_W / 8``. Asserted on server: at least 95 % of 32 B/cycle. Bring-up has no stated
figure (its two 4-byte lanes consume half of its 16-byte bus): printed, not compared. Every
record is checked against the model and every output byte for byte and by zlib.
"""

import os
import sys

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampenv.r_beat_monitor import AmpRBeatMonitor  # noqa: E402
from ampmodel.codes import Fmt, Huff, Level, Status  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402

RD_LATENCY = 200
TARGET_FRACTION = 0.95
TARGET_BYTES = 32  # bytes per core cycle, server configuration
JOB_BYTES = 96 * 1024


@pyuvm.test()
class TbRdThroughput(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 400_000, "seed": 1313, "rd_latency": RD_LATENCY,
                "wr_latency": 20}

    async def body(self):
        d = self.drv
        cfg = self.cfg
        jobs = JobFactory(self)
        bus = cfg.axi_data_w // 8
        mon = AmpRBeatMonitor(self.env.dut, self.mem)
        await d.enable()
        queues = [await d.setup_queue(q, 2, msi=False) for q in range(cfg.num_clanes)]
        cases = []
        for k, qs in enumerate(queues):
            data = casegen.text_binary(1313 + k, JOB_BYTES)
            cases.append(jobs.compress(qs, data, Fmt.RAW, Level.FAST, huff=Huff.FIXED, lanes=1,
                                       src_align=64, src_offset=0, name=f"lane job {k}"))
        for qs, c in zip(queues, cases):
            c.entry = (await d.post(qs, [c.desc], doorbell=False))[0]
        for qs in queues:
            await d.doorbell(qs)
        await d.wait_idle(queues, timeout_cycles=300_000)
        jobs.check_all(cases)
        assert not mon.errors, mon.errors[0]
        spans = []
        for c in cases:
            assert c.entry.record.status == Status.OK, f"{c.name}: {c.entry.record.status}"
            ts = mon.times_in(c.src, c.src + JOB_BYTES)
            assert ts, f"{c.name}: no source beat seen"
            spans.append((min(ts), max(ts)))
        t0 = max(a for a, _ in spans)
        t1 = min(b for _, b in spans)
        assert t1 > t0, f"the jobs never streamed at the same time: spans {spans}"
        beats = sum(mon.beats_in(c.src, c.src + JOB_BYTES, t0, t1) for c in cases)
        cycles = self.clocks.core_cycles(t1 - t0) + 1
        rate = beats * bus / cycles
        line = (f"read throughput, {len(cases)} compress lanes streaming, {RD_LATENCY}-cycle "
                f"memory: {beats} source beats in {cycles:.0f} cycles = {rate:.2f} B/cycle "
                f"({100 * rate / bus:.1f} % of {bus} B/cycle)")
        self.log.info("%s", line)
        print(f"[{cfg.name}] {line}", flush=True)
        if cfg.name == "server":
            need = TARGET_FRACTION * TARGET_BYTES
            assert rate >= need, (f"aggregate read rate {rate:.2f} B/cycle below {need:.1f} "
                                  f"({TARGET_FRACTION:.0%} of {TARGET_BYTES})")
