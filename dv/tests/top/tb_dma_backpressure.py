"""Records and MSI writes through the real DMAs under latency, jitter and random backpressure.

The host memory holds READY low on AW, W and AR and inserts VALID gaps on R and B at random
(about a third of the cycles), answers reads after 40 to 100 core cycles and writes after 20 to
60, out of order across IDs, while the AXI4-Lite manager also stalls at random. Several queues
post NOPs (MSI on or off per job) and invalid descriptors (an invalid format code, reserved
control bits, a bad opcode, a stateful LZ4 DECOMPRESS: the model's validation gives each its
code), with record addresses aligned and
unaligned to 64 bytes (a record that straddles bus words and bursts). Checks: every record
against the model in per-queue order, every MSI after its record's B response with the right
data, descriptor reads inside the rings and writes inside the record and MSI words (access
policy), the bound AXI checkers, and QHEAD == QTAIL at the end.
"""

import random

import cocotb
import pyuvm
from ampenv import AmpBaseTest
from ampmodel.codes import FMT_CODE_LZ4, Opcode, Status

# Invalid variants of a NOP (formats page, "Descriptor validation").
INVALID_KINDS = ("format", "reserved", "opcode", "lz4_stateful")


@pyuvm.test()
class TbDmaBackpressure(AmpBaseTest):
    def settings(self):
        p = 0.3
        return {"cycle_budget": 600_000, "seed": 707, "rd_latency": 40, "rd_jitter": 60,
                "wr_latency": 20, "wr_jitter": 40, "reorder": True, "axil_pause": 0.3,
                "pause": {"aw": p, "w": p, "b": p, "ar": p, "r": p}}

    async def feed(self, qs, n_jobs, rng):
        d = self.drv
        left = n_jobs
        while left:
            k = min(left, rng.randint(1, 4), qs.size - 1)
            descs = []
            for _ in range(k):
                off = rng.choice((0, 0, 8, 36, 60))
                x = d.nop(qs, irq=rng.random() < 0.6, cmpl_offset=off)
                if rng.random() < 0.25:
                    x = self.invalid(x, rng)
                descs.append(x)
            await d.post(qs, descs)
            left -= k
            await self.clocks.core_wait(rng.randrange(0, 60))

    def invalid(self, x, rng):
        """``x`` made invalid: format code 5 to 7 (check 4), control bits 15:14 (check 2), a bad
        opcode (check 1) or an LZ4 DECOMPRESS without ``flag_first`` (check 12)."""
        kind = rng.choice(INVALID_KINDS)
        op = rng.choice((Opcode.COMPRESS, Opcode.DECOMPRESS))
        if kind == "format":
            x = x.copy(opcode=op, fmt=rng.choice((1, 2, 3)), fmt_hi=1)
        elif kind == "reserved":
            x = x.copy(opcode=op, rsvd_lo=rng.choice((1, 2, 3)))
        elif kind == "opcode":
            x = x.copy(opcode=9, fmt=FMT_CODE_LZ4)
        else:
            x = x.copy(opcode=Opcode.DECOMPRESS, fmt=FMT_CODE_LZ4, flag_last=1)
        st, _ = x.validate(self.cfg)
        assert st == Status.INVALID_DESC, f"test construction: model finds {x} valid"
        return x

    async def body(self):
        d = self.drv
        rng = random.Random(self.tbcfg.seed)
        nq = self.cfg.num_queues
        qids = [0, 9, 31, 32, nq - 1] if nq >= 64 else list(range(nq))
        sizes = [3, 2, 4, 1, 3]
        await d.enable()
        queues = [await d.setup_queue(q, sizes[i % len(sizes)], msi=True)
                  for i, q in enumerate(qids)]
        n_jobs = 30 if nq >= 64 else 36
        tasks = [cocotb.start_soon(self.feed(qs, n_jobs, random.Random(rng.random())))
                 for qs in queues]
        for t in tasks:
            await t
        await d.wait_idle(queues, timeout_cycles=200_000)
        for qs in queues:
            assert len(qs.done) == n_jobs, f"queue {qs.q}: {len(qs.done)} of {n_jobs} records"
        unaligned = sum(1 for qs in queues for e in qs.done if e.cmpl_addr % 64)
        assert unaligned > 0
        self.log.info("%d records (%d at unaligned addresses), %d MSI writes, %d read and %d "
                      "write bursts", self.sb.records, unaligned, self.sb.msis,
                      len(self.mem.reads), len(self.mem.writes))
