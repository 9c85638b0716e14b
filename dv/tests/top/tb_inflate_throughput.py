"""Inflate throughput with every inflate lane busy (requirements, targets: at least 3 output
bytes per cycle per lane on zlib level-6 streams of a text-and-binary mix, both lanes busy,
AXI read latency 200 cycles; server configuration).

One job of 64 KiB of plain bytes per inflate lane, zlib level 6 with its default strategy
(dynamic blocks), on two queues with the doorbells written back to back. The figure is the
output bytes of the jobs divided by the core cycles from the first doorbell's AXI4-Lite write
to the last record's last W beat, divided by the number of inflate lanes; it is checked against
3.0 on the server configuration and printed on both (the bring-up configuration has one lane
and no target). Then, printed beside it and not checked: the same measurement on a stream of
literals only (random bytes in hand-built dynamic blocks) and on a stream of matches only (one
run of repeated short patterns), 4 KiB per lane (the top level simulates about 170 core
cycles per second, so this test runs about 4 minutes). Records and outputs against the
model."""

import os
import random
import sys
import zlib

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
import inflate_dynamic as D  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampmodel.codes import Fmt, Status  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402
from inflate_jobs import max_concurrent, output_span, wait_cycles  # noqa: E402
from inflate_streams import check_valid, zlib_stream  # noqa: E402

JOB_BYTES = 64 * 1024
SIDE_BYTES = 4 * 1024
TARGET = 3.0  # output bytes per cycle per lane (requirements, server configuration)


def text_binary_mix(seed: int, n: int) -> bytes:
    """Alternating 2 KiB stretches of text-like and structured binary bytes."""
    out = bytearray()
    k = 0
    while len(out) < n:
        gen = casegen.text if k % 2 == 0 else casegen.binary
        out += gen(seed * 64 + k, 2048)
        k += 1
    return bytes(out[:n])


def literals_only(seed: int, n: int):
    """Random bytes as literals in dynamic blocks of 4 KiB (no match)."""
    rng = random.Random(seed)
    data = rng.randbytes(n)
    w = D.BitOut()
    for i in range(0, n, 4096):
        D.DynBlock([("L", b) for b in data[i:i + 4096]], dist_lens=[0]).write(
            w, final=i + 4096 >= n)
    return w.value(), data


def matches_only(seed: int, n: int):
    """A short random pattern, then matches of 3 to 20 bytes at distances 1 to 16."""
    rng = random.Random(seed)
    items = [("L", b) for b in rng.randbytes(16)]
    made = 16
    while made < n:
        ln = min(rng.randint(3, 20), max(3, n - made))
        items.append(("M", ln, rng.randint(1, 16)))
        made += ln
    w = D.BitOut()
    D.DynBlock(items).write(w, final=True)
    return w.value(), D.plain_of(items)


@pyuvm.test()
class TbInflateThroughput(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 1_200_000, "seed": 416, "rd_latency": 200, "wr_latency": 100}

    async def run_batch(self, jobs, queues, streams, label):
        d = self.drv
        lanes = self.cfg.num_ilanes
        nq = len(queues)
        per_q = {qs.q: [] for qs in queues}
        cases = []
        for i, (s, plain, fmt) in enumerate(streams):
            check_valid(s, plain, fmt, f"{label} {i}")
            qs = queues[i % nq]
            c = jobs.decompress(qs, s, fmt, plain=plain, name=f"{label}{i}/{fmt.name}")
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
        conc = max_concurrent([output_span(self.mem, c) for c in cases])
        for c in cases:
            n = self.clocks.core_cycles(c.entry.t_record_ps - self.reg.accept_ps(c.entry.doorbell))
            self.log.info("%s: %d output bytes from %d source bytes, %.0f cycles doorbell to "
                          "record, %.2f B/cycle", c.name, c.entry.record.bytes_produced,
                          len(c.data), n, c.entry.record.bytes_produced / n)
        if lanes >= 2:
            assert conc >= 2, f"{label}: the lanes were not busy at the same time"
        return total, cycles, total / cycles / lanes, conc

    async def body(self):
        d = self.drv
        jobs = JobFactory(self)
        await d.enable()
        lanes = self.cfg.num_ilanes
        nq = min(2, self.cfg.num_queues)
        queues = [await d.setup_queue((8 + k) % self.cfg.num_queues, 3, msi=False)
                  for k in range(nq)]
        mix = []
        for i in range(lanes):
            plain = text_binary_mix(4160 + i, JOB_BYTES)
            fmt = (Fmt.ZLIB, Fmt.GZIP)[i % 2]
            mix.append((zlib_stream(plain, 6, zlib.Z_DEFAULT_STRATEGY, fmt), plain, fmt))
        total, cycles, per_lane, conc = await self.run_batch(jobs, queues, mix, "mix")
        lit = [literals_only(4170 + i, SIDE_BYTES) + (Fmt.RAW,) for i in range(lanes)]
        _, _, lit_rate, _ = await self.run_batch(jobs, queues, lit, "literals")
        mat = [matches_only(4180 + i, SIDE_BYTES) + (Fmt.RAW,) for i in range(lanes)]
        _, _, mat_rate, _ = await self.run_batch(jobs, queues, mat, "matches")
        server = self.cfg.name == "server"
        msg = (f"[{self.cfg.name}] inflate, zlib level-6 text-and-binary mix (dynamic blocks), "
               f"{len(mix)} jobs of {JOB_BYTES} bytes on {lanes} lane(s), read latency "
               f"{self.tbcfg.rd_latency}: {total} bytes in {cycles:.0f} cycles, "
               f"{per_lane:.2f} output B/cycle per lane (requirements' target {TARGET}, "
               f"{'checked' if server else 'not checked in this configuration'}); up to "
               f"{conc} jobs writing at once. Beside it: literals only {lit_rate:.2f}, "
               f"matches only {mat_rate:.2f} output B/cycle per lane")
        self.log.info("%s", msg)
        print(msg, flush=True)
        if server:
            assert per_lane >= TARGET, (f"{per_lane:.2f} output B/cycle per lane, the target "
                                        f"is {TARGET}")
