"""Inflate throughput with every inflate lane busy, measured and printed (requirements, targets:
at least 3 output bytes per cycle per lane on zlib level-6 streams of a text-and-binary mix,
both lanes busy, AXI read latency 200 cycles). This release decodes fixed-Huffman and stored
blocks only, and zlib's level-6 output with its default strategy is dynamic, so the figure is
measured on the same mix compressed by zlib at level 6 with strategy Z_FIXED (fixed-code
blocks). The target is not checked here: the stream it names cannot be decoded yet.

Two jobs per inflate lane (16 KiB of plain bytes each) are posted on two queues, with the
doorbells written back to back; the figure is the output bytes of all jobs divided by the core
cycles from the first doorbell's AXI4-Lite write to the last record's last W beat, divided by
the number of inflate lanes. Per-job figures (doorbell to its record) are printed too. Records
and outputs are checked against the model. The server simulates about 500 core cycles per
second, so the jobs are kept at 16 KiB each."""

import os
import sys
import zlib

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampmodel.codes import Fmt, Status  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402
from inflate_jobs import max_concurrent, output_span, wait_cycles  # noqa: E402
from inflate_streams import check_valid, zlib_stream  # noqa: E402

JOB_BYTES = 16 * 1024
JOBS_PER_LANE = 2
TARGET = 3.0  # output bytes per cycle per lane (requirements; dynamic level-6 streams)


def text_binary_mix(seed: int, n: int) -> bytes:
    """Alternating 2 KiB stretches of text-like and structured binary bytes."""
    out = bytearray()
    k = 0
    while len(out) < n:
        gen = casegen.text if k % 2 == 0 else casegen.binary
        out += gen(seed * 64 + k, 2048)
        k += 1
    return bytes(out[:n])


@pyuvm.test()
class TbInflateThroughput(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 600_000, "seed": 416, "rd_latency": 200, "wr_latency": 100}

    async def body(self):
        d = self.drv
        jobs = JobFactory(self)
        await d.enable()
        lanes = self.cfg.num_ilanes
        nq = min(2, self.cfg.num_queues)
        queues = [await d.setup_queue((8 + k) % self.cfg.num_queues, 3, msi=False)
                  for k in range(nq)]
        per_q = {qs.q: [] for qs in queues}
        cases = []
        for i in range(JOBS_PER_LANE * lanes):
            plain = text_binary_mix(4160 + i, JOB_BYTES)
            fmt = (Fmt.ZLIB, Fmt.RAW, Fmt.GZIP)[i % 3]
            s = zlib_stream(plain, 6, zlib.Z_FIXED, fmt)
            check_valid(s, plain, fmt, f"job {i}")
            qs = queues[i % nq]
            c = jobs.decompress(qs, s, fmt, plain=plain, name=f"tput{i}/{fmt.name}")
            per_q[qs.q].append(c)
            cases.append(c)
        for qs in queues:
            mine = per_q[qs.q]
            entries = await d.post(qs, [c.desc for c in mine], doorbell=False)
            for c, e in zip(mine, entries):
                c.entry = e
        bells = []
        for qs in queues:
            k = await d.doorbell(qs)
            for c in per_q[qs.q]:
                c.entry.doorbell = k
            bells.append(k)
        await d.wait_idle(queues, timeout_cycles=wait_cycles(cases))
        jobs.check_all(cases)
        for c in cases:
            assert c.entry.record.status == Status.OK, f"{c.name}: not OK"
        t0 = min(self.reg.accept_ps(k) for k in bells)
        t1 = max(c.entry.t_record_ps for c in cases)
        cycles = self.clocks.core_cycles(t1 - t0)
        total = sum(c.entry.record.bytes_produced for c in cases)
        per_lane = total / cycles / lanes
        conc = max_concurrent([output_span(self.mem, c) for c in cases])
        for c in cases:
            n = self.clocks.core_cycles(c.entry.t_record_ps - self.reg.accept_ps(c.entry.doorbell))
            self.log.info("%s: %d output bytes, %.0f cycles doorbell to record, %.2f B/cycle",
                          c.name, c.entry.record.bytes_produced, n,
                          c.entry.record.bytes_produced / n)
        msg = (f"[{self.cfg.name}] inflate, fixed-code level-6 mix, {len(cases)} jobs on {lanes} "
               f"lane(s), read latency {self.tbcfg.rd_latency}: {total} bytes in {cycles:.0f} "
               f"cycles, {per_lane:.2f} output B/cycle per lane (requirements' target "
               f"{TARGET} on dynamic level-6 streams, not checked); up to {conc} jobs writing "
               f"at once")
        self.log.info("%s", msg)
        print(msg, flush=True)
        if lanes >= 2:
            assert conc >= 2, "the lanes were not busy at the same time"
