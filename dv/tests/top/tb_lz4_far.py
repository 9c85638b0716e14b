"""LZ4 block decompression with matches past the inflate lane's 32 KiB history (architecture,
"Far history"; inflate lane page, "Far history"; formats page, "LZ4 and Zstandard jobs": offsets
1 to 65,535).

1. Blocks from the lz4 package (default and high-compression modes) of random bytes with copies
   exactly 32,769, 40,000, 65,535 and other distances back (``casegen.far_repeat``), 40 KiB to
   128 KiB, and text-like inputs of 64 KiB and 512 KiB: every output against the input, the
   record's checksum against zlib.crc32 of it.
2. A far read that must wait for its write responses: the same kind of block with the test's
   host memory holding every B response 3,000 cycles, so that the bytes a far match reads back
   are not yet durable when the match is decoded.
3. Rate (architecture, "Performance budgets"): one 512 KiB text-and-binary job (lz4 default
   mode) per inflate lane, both lanes busy, 200-cycle read latency: at least 6 output bytes per
   cycle per lane from the first doorbell to the last record (checked on server; printed on
   bring-up, which has one lane).

Far history is not built in this release (known issues): the first far match ends its job with
UNSUPPORTED / LZ4_OFFSET_FAR, and this test fails on its first job.
"""

import os
import sys

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
import lz4_jobs as L  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampmodel.codes import Status  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402
from inflate_jobs import max_concurrent, output_span, wait_cycles  # noqa: E402

TARGET = 6.0  # output bytes per cycle per inflate lane (architecture, performance budgets)
MIX_BYTES = 512 * 1024


@pyuvm.test()
class TbLz4Far(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 3_000_000, "seed": 720, "rd_latency": 20, "wr_latency": 10}

    async def run(self, jobs, queues, cases):
        for q in queues:
            mine = [c for c in cases if c.queue is q]
            if mine:
                await jobs.post(q, mine)
                L.set_expected(mine)
        await self.drv.wait_idle(queues, timeout_cycles=wait_cycles(cases, per_byte=4))
        jobs.check_all(cases)
        bad = [f"{c.name}: {Status(c.entry.record.status).name}/{c.entry.record.err:#x}"
               for c in cases if c.entry.record.status != Status.OK]
        assert not bad, f"{len(bad)} of {len(cases)} far-history blocks not OK: {bad[:4]}"

    def far_cases(self, jobs, queues, seed, sizes_dists):
        cases = []
        for i, (n, dist, hc) in enumerate(sizes_dists):
            plain = casegen.far_repeat(seed + i, n, dist)
            s = L.compress(plain, hc=hc)
            L.check_stream(s, plain, f"far{dist}")
            q = queues[i % len(queues)]
            c = L.lz4_job(jobs, q, s, L.ok_expect(s, plain), cap=n + 32,
                          name=f"far{dist}/{n}/{'hc' if hc else 'default'}")
            c.queue = q
            cases.append(c)
        return cases

    async def body(self):
        d = self.drv
        jobs = JobFactory(self)
        await d.enable()
        nq = min(2, self.cfg.num_queues)
        queues = [await d.setup_queue((6 + k) % self.cfg.num_queues, 3, msi=False)
                  for k in range(nq)]

        # 1. Far matches.
        cases = self.far_cases(jobs, queues, 7600, [
            (40 * 1024, 32769, False), (48 * 1024, 40000, True), (80 * 1024, 65535, False),
            (128 * 1024, 50001, True)])
        for k, n in enumerate((64 * 1024, MIX_BYTES)):
            plain = casegen.text(7610 + k, n)
            s = L.compress(plain, hc=bool(k))
            c = L.lz4_job(jobs, queues[k % nq], s, L.ok_expect(s, plain), name=f"text{n}")
            c.queue = queues[k % nq]
            cases.append(c)
        await self.run(jobs, queues, cases)

        # 2. B responses held: far reads wait for durability.
        self.tbcfg.wr_latency = 3000
        cases = self.far_cases(jobs, queues[:1], 7620, [(40 * 1024, 32769, False)])
        await self.run(jobs, queues[:1], cases)
        self.tbcfg.wr_latency = 10

        # 3. Rate on the 512 KiB mix, every lane busy, 200-cycle memory.
        lanes = self.cfg.num_ilanes
        self.tbcfg.rd_latency = 200
        self.tbcfg.wr_latency = 100
        cases = []
        for k in range(lanes):
            q = queues[k % nq]
            plain = casegen.text_binary(7630 + k, MIX_BYTES)
            s = L.compress(plain)
            c = L.lz4_job(jobs, q, s, L.ok_expect(s, plain), name=f"mix{k}")
            c.queue = q
            cases.append(c)
        bells = []
        for q in queues:
            mine = [c for c in cases if c.queue is q]
            if not mine:
                continue
            entries = await d.post(q, [c.desc for c in mine], doorbell=False)
            for c, e in zip(mine, entries):
                c.entry = e
            L.set_expected(mine)
        for q in queues:
            mine = [c for c in cases if c.queue is q]
            if mine:
                k = await d.doorbell(q)
                for c in mine:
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
        server = self.cfg.name == "server"
        msg = (f"[{self.cfg.name}] LZ4 inflate, {lanes} job(s) of {MIX_BYTES} bytes of the "
               f"text-and-binary mix (lz4 default mode), read latency 200: {total} bytes in "
               f"{cycles:.0f} cycles, {per_lane:.2f} output B/cycle per lane (target {TARGET}, "
               f"{'checked' if server else 'not checked in this configuration'}); up to {conc} "
               f"jobs writing at once")
        self.log.info("%s", msg)
        print(msg, flush=True)
        if server:
            assert conc >= 2, "the lanes were not busy at the same time"
            assert per_lane >= TARGET, f"{per_lane:.2f} output B/cycle per lane, target {TARGET}"
