"""Descriptor fetch never reads a ring slot at or past QTAIL, with QoS credit to spare.

Per the queue manager page, "Fetch pipeline": a fetch takes n = min(4, available, to_wrap,
credits, qos) descriptors with available = (tail - fptr) mod 2^size, so it "never includes an
index at or past the tail". With WEIGHT = 0 the queue's QoS credit is 1 and every fetch is one
descriptor whatever the tail, so this test gives the queue WEIGHT = 3 (a credit of 4 per round,
register map "Queue QoS") and posts 1 to 3 descriptors per doorbell, with gaps long and short,
on a ring of 32 entries that is filled once (no slot is reused). The ring slots that are never
posted hold valid NOP descriptors with their own record slots, so a fetch past the tail would
also run jobs that were never posted. Checks: every descriptor read (AR of the ring) covers
only slots whose doorbell was accepted before the AR; every posted slot is read exactly once;
no slot past the last posted one is read; every record matches the model (scoreboard); QHEAD
equals QTAIL at the end and no record lands in the unposted jobs' record slots.
"""

import random

import pyuvm
from ampenv import AmpBaseTest, regs
from ampenv.dvq_queues import burst_slots, ring_reads, set_qos


@pyuvm.test()
class TbMutFetchTail(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 200_000, "seed": 909, "rd_latency": 30, "rd_jitter": 10,
                "wr_latency": 12}

    async def body(self):
        d = self.drv
        rng = random.Random(self.tbcfg.seed)
        log2size = 5
        await d.enable()
        qs = await d.setup_queue(0, log2size, msi=False)
        await set_qos(self.reg, qs, 0, 3)
        # Valid NOPs in every slot before any doorbell; their record slots are the upper half
        # of the queue's record region, which posted jobs never use (31 jobs, 64 slots).
        decoy_base = qs.cmpl_base + 64 * (self.env.map.CMPL_SLOTS // 2)
        assert self.env.map.CMPL_SLOTS // 2 >= qs.size, "record region too small for the decoys"
        for s in range(qs.size):
            decoy = d.nop(qs, irq=0)
            decoy.cmpl_addr = decoy_base + 64 * s
            self.mem.write(qs.slot_addr(s), decoy.pack())
            self.mem.write(decoy.cmpl_addr, bytes(64))
        qs.cmpl_next = 0  # posted jobs take the lower record slots
        posted_ps = {}  # slot -> time its doorbell was accepted
        n_total = qs.size - 1
        while qs.posted < n_total:
            k = min(rng.randint(1, 3), n_total - qs.posted)
            entries = await d.post(qs, [d.nop(qs, irq=0) for _ in range(k)])
            t = self.reg.accept_ps(entries[0].doorbell)
            assert t is not None, "doorbell write not seen accepted"
            for e in entries:
                posted_ps[e.slot] = t
            # Mostly gaps longer than a fetch and a NOP, so that one to three descriptors are
            # available at a fetch; some doorbells back to back.
            await self.clocks.core_wait(rng.choice((0, 5, 150, 300, 400)))
        await d.wait_idle([qs], timeout_cycles=20_000)
        # Let a fetch past the tail, if any, reach the memory.
        await self.clocks.core_wait(500)

        reads = {}
        problems = []
        for b in ring_reads(self.mem, qs):
            for s in burst_slots(qs, b):
                reads[s] = reads.get(s, 0) + 1
                t_post = posted_ps.get(s)
                if t_post is None:
                    problems.append(f"slot {s} read at {b.t_addr} ps was never posted "
                                    f"(QTAIL {qs.tail})")
                elif b.t_addr < t_post:
                    problems.append(f"slot {s} read at {b.t_addr} ps before its doorbell was "
                                    f"accepted at {t_post} ps")
        for s in posted_ps:
            if reads.get(s, 0) != 1:
                problems.append(f"slot {s} read {reads.get(s, 0)} times, expected once")
        decoys = self.mem.writes_in(decoy_base, decoy_base + 64 * qs.size)
        if decoys:
            problems.append(f"{len(decoys)} write bursts to the record slots of descriptors "
                            f"that were never posted")
        h = await self.reg.read_ok(regs.qreg(qs.q, regs.QHEAD))
        if h != qs.tail:
            problems.append(f"QHEAD {h} after all records, QTAIL {qs.tail}")
        multi = sum(1 for b in ring_reads(self.mem, qs) if len(burst_slots(qs, b)) > 1)
        self.log.info("%d descriptors posted in %d doorbells, %d ring reads (%d of more "
                      "than one descriptor), %d problems", n_total, len(set(posted_ps.values())),
                      len(ring_reads(self.mem, qs)), multi, len(problems))
        for p in problems[:10]:
            self.log.error("%s", p)
        assert not problems, f"{len(problems)} fetch problems; first: {problems[0]}"
        # The weight must have allowed multi-descriptor fetches, else the test shows nothing.
        assert multi > 0, "no fetch took more than one descriptor: the QoS credit did not apply"
