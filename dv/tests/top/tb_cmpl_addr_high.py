"""Completion records of descriptors whose cmpl_addr has bits 63:48 set.

Per the formats page (descriptor validation and the note after it) and the queue manager page
(record fields): a NOP checks nothing but its opcode, so a NOP with cmpl_addr bits 63:48 set
completes OK; a COMPRESS or DECOMPRESS with them set fails BAD_ADDRESS, unless an earlier rule
fails first (a nonzero reserved field gives RSVD_NONZERO; a bad format, a later rule, still
gives BAD_ADDRESS); in every case the record is written at the low 48 bits of cmpl_addr
(64-byte aligned or not), followed by the queue's MSI when flag_irq is set. The jobs are mixed
with plain NOPs in doorbells of several descriptors on two queues; every record is checked
against the model (status, error code, queue, job_id, desc_index, per-queue order) by the
scoreboard, and no job reads or writes its data buffers (outside every region of the access
policy).
"""

import random

import pyuvm
from ampenv import AmpBaseTest, AmpJobEntry
from ampmodel import Descriptor
from ampmodel.codes import Err, Opcode, Status
from ampmodel.job import expected_result

ADDR_MASK = (1 << 48) - 1


class LowAddrEntry(AmpJobEntry):
    """A job whose record is expected at the low 48 bits of its cmpl_addr."""

    @property
    def cmpl_addr(self) -> int:
        return self.desc.cmpl_addr & ADDR_MASK


@pyuvm.test()
class TbCmplAddrHigh(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 200_000, "seed": 1616, "rd_latency": 24, "wr_latency": 12}

    async def post(self, qs, descs):
        """The driver's posting, with each record watched at the low 48 bits of cmpl_addr."""
        d = self.drv
        assert len(descs) <= qs.size - 1 - d.in_ring(qs)
        entries = []
        for x in descs:
            slot = qs.tail
            self.mem.write(qs.slot_addr(slot), x.pack())
            self.mem.write(x.cmpl_addr & ADDR_MASK, bytes(64))
            e = LowAddrEntry(q=qs.q, slot=slot, desc=x,
                             expected=expected_result(x, self.mem.read, self.cfg),
                             msi_expected=bool(x.flag_irq) and qs.msi_enable, seq=qs.posted)
            qs.pending.append(e)
            self.env.rec_mon.watch(e)
            entries.append(e)
            qs.tail = (qs.tail + 1) % qs.size
            qs.posted += 1
        await d.doorbell(qs)
        return entries

    def variants(self, qs, rng):
        d = self.drv
        src = self.env.map.alloc(4096)
        dst = self.env.map.alloc(4096)

        def high(a):
            return a | rng.randrange(1, 1 << 16) << 48

        def cmpl(offset=0):
            a = d.next_cmpl(qs) + offset
            if offset:
                d.next_cmpl(qs)  # the record spills into the next slot
            return a

        v = []
        for off in (0, 0, 24, 63):
            v.append((Descriptor.nop(high(cmpl(off)), job_id=d.next_job_id(), flag_irq=1),
                      Status.OK, Err.NONE))
        for off in (0, 40):
            v.append((Descriptor.compress(src, 1000, dst, 4096, high(cmpl(off)),
                                          job_id=d.next_job_id(), flag_irq=1),
                      Status.INVALID_DESC, Err.BAD_ADDRESS))
            v.append((Descriptor.decompress(src, 1000, dst, 4096, high(cmpl(off)),
                                            job_id=d.next_job_id(), flag_irq=0),
                      Status.INVALID_DESC, Err.BAD_ADDRESS))
        v.append((Descriptor.compress(src, 1000, dst, 4096, high(cmpl()), job_id=d.next_job_id(),
                                      rsvd_hi=1, flag_irq=1),
                  Status.INVALID_DESC, Err.RSVD_NONZERO))
        v.append((Descriptor.compress(src, 1000, dst, 4096, high(cmpl()), job_id=d.next_job_id(),
                                      fmt=3, flag_irq=1),
                  Status.INVALID_DESC, Err.BAD_ADDRESS))
        v.append((Descriptor.decompress(src, 1000, dst, 4096, high(cmpl()),
                                        job_id=d.next_job_id(), fmt=3, level=3, flag_irq=1),
                  Status.INVALID_DESC, Err.BAD_ADDRESS))
        return v

    async def body(self):
        d = self.drv
        rng = random.Random(self.tbcfg.seed)
        nq = self.cfg.num_queues
        await d.enable()
        queues = [await d.setup_queue(0, 4, msi=True), await d.setup_queue(nq - 1, 3, msi=True)]
        count = 0
        for qs in queues:
            descs = []
            for x, st, err in self.variants(qs, rng):
                got = x.validate(self.cfg)
                assert got == (st, err), (f"test construction: the model gives {got} for "
                                          f"{x.opcode}, the formats page {st}, {err}")
                assert x.cmpl_addr >> 48, "test construction: cmpl_addr bits 63:48 are zero"
                descs.append(x)
            descs += [d.nop(qs, irq=1) for _ in range(3)]
            rng.shuffle(descs)
            i = 0
            while i < len(descs):
                k = min(rng.randint(1, 5), len(descs) - i, qs.size - 1)
                while qs.size - 1 - d.in_ring(qs) < k:
                    await d.read_qhead(qs)
                    await self.clocks.core_wait(32)
                await self.post(qs, descs[i:i + k])
                i += k
            count += len(descs)
        await d.wait_idle(queues, timeout_cycles=30_000)
        high_seen = sum(1 for qs in queues for e in qs.done if e.desc.cmpl_addr >> 48)
        assert self.sb.records == count and high_seen == count - 6, (
            f"{self.sb.records} records of {count}, {high_seen} with high cmpl_addr bits")
        assert all(e.desc.opcode == Opcode.NOP or e.record.status == Status.INVALID_DESC
                   for qs in queues for e in qs.done)
