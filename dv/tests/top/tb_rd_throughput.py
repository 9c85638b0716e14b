"""Top-level read throughput of one requester with 200-cycle read latency.

Host memory answers every read burst 200 core cycles after its AR handshake, writes after 20,
with no backpressure. Two requesters of the read DMA are measured on the AXI4 R channel, each
alone on the bus (apart from the other requester's few reads):

- the compress feeder of one lane: one compress job (lanes=1, huff=fixed) whose source is read
  as one command, ``src_len`` bytes; measured over the source's read bursts from the first R beat
  to the last (the stream rate) and from the first AR to the last R beat (with the latency);
- the queue manager's descriptor fetch: a doorbell of 31 NOPs on each of 8 queues (4 on
  bring-up), measured over the ring reads from the first AR to the last R beat.

For each it prints bytes per core cycle, the fraction of the bus width (``AXI_DATA_W / 8`` bytes
per cycle) and the most read bursts it had in flight (AR handshake to last R beat); for the
feeder also the fraction of its lane's rate (``CLANE_BYTES`` per cycle), the consumer's bound. The issue
target is at least 95 % of 32 bytes per cycle for one requester in the server configuration;
it is checked there against the better of the two measured requesters. The bring-up
configuration has no stated target (8 reads outstanding cannot cover a 200-cycle latency): its
figures are printed, not compared. Every record is checked against the model, the compress
output byte for byte and by zlib.
"""

import os
import sys

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampmodel.codes import Fmt, Level, Status  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402

RD_LATENCY = 200
TARGET_FRACTION = 0.95
TARGET_BYTES = 32  # bytes per core cycle, one requester, server configuration


def in_flight_max(bursts) -> int:
    """Most bursts between their AR handshake and their last R beat at any time."""
    ev = []
    for b in bursts:
        ev.append((b.t_addr, 1))
        ev.append((b.t_data, -1))
    n = best = 0
    for _, k in sorted(ev, key=lambda x: (x[0], -x[1])):
        n += k
        best = max(best, n)
    return best


@pyuvm.test()
class TbRdThroughput(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 300_000, "seed": 1313, "rd_latency": RD_LATENCY,
                "wr_latency": 20}

    def bursts(self, lo, hi, since_ps):
        out = [b for b in self.mem.reads_in(lo, hi, since_ps=since_ps)]
        assert out, f"no read bursts in {lo:#x}..{hi:#x}"
        assert all(b.t_data is not None for b in out), "read burst without its last beat"
        assert all(b.resp == 0 for b in out), "read burst with an error response"
        return out

    def bytes_in(self, bursts, lo, hi) -> int:
        """Bytes of [lo, hi) that the bursts carried (each byte once)."""
        spans = sorted((max(b.start, lo), min(b.end, hi)) for b in bursts)
        total = 0
        cur = lo
        for a, e in spans:
            a = max(a, cur)
            if e > a:
                total += e - a
                cur = e
        return total

    async def feeder(self, jobs, qs):
        d = self.drv
        c = self.clocks.core_cycles
        server = self.cfg.name == "server"
        n = 65536 if server else 32768
        data = casegen.KINDS["mixed"](1313, n)
        case = jobs.compress(qs, data, Fmt.RAW, Level.FAST, lanes=1, name="feeder throughput")
        t0 = self.clocks.now_ps()
        await jobs.post(qs, [case])
        await d.wait_idle([qs], timeout_cycles=200_000)
        jobs.check_all([case])
        assert case.entry.record.status == Status.OK
        bs = self.bursts(case.src, case.src + n, t0)
        assert self.bytes_in(bs, case.src, case.src + n) == n, "source not read whole"
        first_ar = min(b.t_addr for b in bs)
        first_r = min(b.due for b in bs)  # first R beat offered (the memory's schedule)
        last_r = max(b.t_data for b in bs)
        stream = n / (c(last_r - first_r) + 1)
        total = n / (c(last_r - first_ar) + 1)
        self.log.info("compress feeder: %.1f %% of the lane's %d bytes per cycle",
                      100 * stream / self.cfg.clane_bytes, self.cfg.clane_bytes)
        print(f"[{self.cfg.name}] compress feeder: {100 * stream / self.cfg.clane_bytes:.1f} % "
              f"of the lane's {self.cfg.clane_bytes} bytes per cycle", flush=True)
        return {"name": "compress feeder (one lane)", "bytes": n, "stream": stream,
                "total": total, "in_flight": in_flight_max(bs), "bursts": len(bs)}

    async def fetch(self, queues):
        d = self.drv
        c = self.clocks.core_cycles
        t0 = self.clocks.now_ps()
        for qs in queues:
            await d.post(qs, [d.nop(qs, irq=0) for _ in range(qs.size - 1)], doorbell=False)
        for qs in queues:
            await d.doorbell(qs)
        await d.wait_idle(queues, timeout_cycles=100_000)
        bs = []
        n = 0
        for qs in queues:
            lo = qs.ring_base
            hi = lo + 64 * qs.size
            mine = self.bursts(lo, hi, t0)
            n += self.bytes_in(mine, lo, lo + 64 * (qs.size - 1))
            bs += mine
        want = sum(64 * (qs.size - 1) for qs in queues)
        assert n == want, f"{n} descriptor bytes read, {want} posted"
        first_ar = min(b.t_addr for b in bs)
        first_r = min(b.due for b in bs)
        last_r = max(b.t_data for b in bs)
        return {"name": "descriptor fetch (queue manager)", "bytes": n,
                "stream": n / (c(last_r - first_r) + 1), "total": n / (c(last_r - first_ar) + 1),
                "in_flight": in_flight_max(bs), "bursts": len(bs)}

    async def body(self):
        d = self.drv
        jobs = JobFactory(self)
        bus = self.cfg.axi_data_w // 8
        await d.enable()
        qc = await d.setup_queue(0, 2, msi=False)
        res = [await self.feeder(jobs, qc)]
        nq = 8 if self.cfg.num_queues >= 64 else self.cfg.num_queues - 1
        queues = [await d.setup_queue(1 + k, 5, msi=False) for k in range(nq)]
        res.append(await self.fetch(queues))
        for r in res:
            line = (f"[{self.cfg.name}] read throughput, {r['name']}, {RD_LATENCY}-cycle "
                    f"memory: {r['bytes']} bytes in {r['bursts']} bursts, "
                    f"{r['stream']:.2f} B/cycle first to last R beat "
                    f"({100 * r['stream'] / bus:.1f} % of {bus} B/cycle), "
                    f"{r['total']:.2f} B/cycle from the first AR, "
                    f"at most {r['in_flight']} bursts in flight")
            self.log.info("%s", line)
            print(line, flush=True)
        with open("rd_throughput.txt", "w") as fh:
            for r in res:
                fh.write(f"config {self.cfg.name} requester {r['name']!r} stream "
                         f"{r['stream']:.3f} total {r['total']:.3f} B_per_cycle in_flight "
                         f"{r['in_flight']}\n")
        if self.cfg.name == "server":
            best = max(res, key=lambda r: r["stream"])
            need = TARGET_FRACTION * TARGET_BYTES
            assert best["stream"] >= need, (
                f"read throughput of one requester: best {best['stream']:.2f} B/cycle "
                f"({best['name']}), target {need:.1f} B/cycle ({TARGET_FRACTION:.0%} of "
                f"{TARGET_BYTES}); " + "; ".join(f"{r['name']} {r['stream']:.2f}" for r in res))
