"""Register map basics: identity, configuration, reset values, RW masks, response rules.

From the register map page: ID and VERSION; CONFIG0..2 against the configuration (ampmodel
Config); reset values of the global registers and of sampled queue blocks; SCRATCH patterns;
the writable bits of every RW register (reserved bits read 0; QCTRL is written without ABORT,
which would start an abort); RING_SIZE above 15 and writes to read-only registers answered
SLVERR with no effect; partial strobes and misaligned addresses SLVERR with no effect
(misaligned reads return 0); unmapped words, offsets 0x28..0x3C of a queue block, the blocks of
queues q >= NUM_QUEUES, unlisted words of the debug block (0x2000..0x2FFF) and its counter words
of n >= NUM_COUNTERS answered DECERR (reads return 0), before the alignment and strobe rules; no
aliasing between queue blocks; the cycle counter against elapsed time; no descriptor fetch
while CONTROL.ENABLE is 0; irq_o low throughout.
"""

import random

import pyuvm
from ampenv import AmpBaseTest, regs
from cocotb.utils import get_sim_time


@pyuvm.test()
class TbRegsBasic(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 150_000, "seed": 101}

    async def body(self):
        r = self.reg
        cfg = self.cfg
        nq = cfg.num_queues
        rng = random.Random(self.tbcfg.seed)
        t_release = self.env.resets_release_ps

        # Identity and configuration
        await r.expect(regs.ID, regs.ID_VALUE, what="ID")
        await r.expect(regs.VERSION, regs.VERSION_VALUE, what="VERSION")
        c0, c1, c2 = regs.config_words(cfg)
        await r.expect(regs.CONFIG0, c0, what="CONFIG0")
        await r.expect(regs.CONFIG1, c1, what="CONFIG1")
        await r.expect(regs.CONFIG2, c2, what="CONFIG2")

        # Reset values (CYCLE_HI reads 0 before any CYCLE_LO read)
        for a, name in ((regs.CYCLE_HI, "CYCLE_HI"), (regs.CONTROL, "CONTROL"),
                        (regs.SCRATCH, "SCRATCH"), (regs.IRQ_STATUS, "IRQ_STATUS"),
                        (regs.IRQ_ENABLE, "IRQ_ENABLE"), (regs.QERR_LO, "QERR_LO"),
                        (regs.QERR_HI, "QERR_HI")):
            await r.expect(a, 0, what=f"{name} after reset")
        await r.expect(regs.STATUS, regs.STATUS_IDLE, what="STATUS after reset")
        await r.expect(regs.BEST_NICE, regs.BEST_NICE_RESET, what="BEST_NICE after reset")
        await r.expect(regs.BEST_GOOD, regs.BEST_GOOD_RESET, what="BEST_GOOD after reset")
        sample_q = sorted({0, nq - 1, nq // 2, rng.randrange(nq)})
        for q in sample_q:
            for off in range(0, 4 * regs.QBLOCK_WORDS, 4):
                # QSTATUS.EMPTY is QHEAD == QTAIL, which holds after reset.
                want = regs.QSTATUS_EMPTY if off == regs.QSTATUS else 0
                await r.expect(regs.qreg(q, off), want,
                               what=f"queue {q} offset {off:#x} after reset")

        # SCRATCH patterns
        for v in (0xA5A5A5A5, 0x5A5A5A5A, 0xFFFFFFFF, 0x00000000, 0x80000001,
                  rng.getrandbits(32), rng.getrandbits(32)):
            await r.write_ok(regs.SCRATCH, v)
            await r.expect(regs.SCRATCH, v, what="SCRATCH")

        # Writable bits of the global RW registers; IRQ_STATUS ignores 1s while nothing is set
        for a, mask in regs.RW_MASK.items():
            await r.write_ok(a, 0xFFFFFFFF)
            await r.expect(a, mask, what=f"{a:#06x} after writing all ones")
            await r.write_ok(a, 0)
            await r.expect(a, 0, what=f"{a:#06x} after writing 0")
        await r.write_ok(regs.IRQ_STATUS, 0xFFFFFFFF)
        await r.expect(regs.IRQ_STATUS, 0, what="IRQ_STATUS after W1C of nothing")

        # Queue blocks: writable bits, distinct patterns per queue (no aliasing)
        pat = {}
        for q in sample_q:
            for off, mask in regs.QRW_MASK.items():
                # RING_SIZE takes 15 at most; QCTRL all ones would start an abort (ABORT [17])
                v = {regs.RING_SIZE: 15, regs.QCTRL: regs.QCTRL_RW_NO_ABORT}.get(off, 0xFFFFFFFF)
                await r.write_ok(regs.qreg(q, off), v)
                await r.expect(regs.qreg(q, off), mask, what=f"queue {q} {off:#x} all ones")
            await r.write_ok(regs.qreg(q, regs.QSTATUS), 0xFFFFFFFF)
        for q in sample_q:
            pat[q] = {}
            for off, mask in regs.QRW_MASK.items():
                if off in (regs.RING_SIZE, regs.QTAIL, regs.QCTRL):
                    continue
                v = rng.getrandbits(32)
                pat[q][off] = v & mask
                await r.write_ok(regs.qreg(q, off), v)
        for q in sample_q:
            for off, v in pat[q].items():
                await r.expect(regs.qreg(q, off), v, what=f"queue {q} {off:#x} pattern")

        # RING_SIZE: values above 15 are SLVERR with no effect; a write zeroes QHEAD and QTAIL
        q = sample_q[-1]
        await r.write_ok(regs.qreg(q, regs.RING_SIZE), 4)
        await r.write_ok(regs.qreg(q, regs.QTAIL), 0xABCD0007)
        await r.expect(regs.qreg(q, regs.QTAIL), 7, what="QTAIL [15:0]")
        for bad in (16, 31, 0xFFFFFFFF):
            await r.expect_resp_write(regs.qreg(q, regs.RING_SIZE), bad, regs.SLVERR,
                                      what="RING_SIZE above 15")
            await r.expect(regs.qreg(q, regs.RING_SIZE), 4, what="RING_SIZE after SLVERR")
            await r.expect(regs.qreg(q, regs.QTAIL), 7, what="QTAIL after RING_SIZE SLVERR")
        await r.write_ok(regs.qreg(q, regs.RING_SIZE), 3)
        await r.expect(regs.qreg(q, regs.QTAIL), 0, what="QTAIL after RING_SIZE write")
        await r.expect(regs.qreg(q, regs.QHEAD), 0, what="QHEAD after RING_SIZE write")

        # Read-only registers: SLVERR, no effect
        ro_before = {}
        for a in (regs.ID, regs.VERSION, regs.CONFIG0, regs.CONFIG1, regs.CONFIG2,
                  regs.QERR_LO, regs.QERR_HI):
            ro_before[a] = await r.read_ok(a)
        for a in regs.GLOBAL_RO:
            await r.expect_resp_write(a, 0xFFFFFFFF, regs.SLVERR, what="write to RO register")
        for a, v in ro_before.items():
            await r.expect(a, v, what=f"RO register {a:#06x} after a write")
        await r.expect(regs.STATUS, regs.STATUS_IDLE, what="STATUS after a write")
        for q in sample_q:
            await r.expect_resp_write(regs.qreg(q, regs.QHEAD), 5, regs.SLVERR, what="write QHEAD")
            await r.expect(regs.qreg(q, regs.QHEAD), 0, what="QHEAD after a write")

        # Partial strobes: SLVERR, no effect (global, and queue window)
        await r.write_ok(regs.SCRATCH, 0x12345678)
        for strb in (0x0, 0x1, 0x2, 0x3, 0x5, 0x7, 0x8, 0xB, 0xE):
            await r.expect_resp_write(regs.SCRATCH, 0xFFFFFFFF, regs.SLVERR, strb=strb,
                                      what="partial strobe")
            await r.expect(regs.SCRATCH, 0x12345678, what="SCRATCH after a partial write")
        await r.expect_resp_write(regs.CONTROL, 1, regs.SLVERR, strb=0x1, what="partial strobe")
        await r.expect(regs.CONTROL, 0, what="CONTROL after a partial write")
        q0 = sample_q[0]
        v0 = pat[q0][regs.MSI_DATA]
        for strb in (0x1, 0x7, 0xC):
            await r.expect_resp_write(regs.qreg(q0, regs.MSI_DATA), ~v0 & 0xFFFFFFFF,
                                      regs.SLVERR, strb=strb, what="queue partial strobe")
        await r.expect(regs.qreg(q0, regs.MSI_DATA), v0, what="MSI_DATA after partial writes")

        # Misaligned addresses: SLVERR, reads return 0, writes have no effect
        for k in (1, 2, 3):
            await r.expect_resp_read(regs.SCRATCH + k, regs.SLVERR, 0, what="misaligned read")
            await r.expect_resp_write(regs.SCRATCH + k, 0, regs.SLVERR, what="misaligned write")
            await r.expect_resp_read(regs.qreg(q0, regs.MSI_DATA) + k, regs.SLVERR, 0,
                                     what="misaligned queue read")
            await r.expect_resp_write(regs.qreg(q0, regs.MSI_DATA) + k, 0, regs.SLVERR,
                                      what="misaligned queue write")
        await r.expect(regs.SCRATCH, 0x12345678, what="SCRATCH after misaligned writes")
        await r.expect(regs.qreg(q0, regs.MSI_DATA), v0, what="MSI_DATA after misaligned writes")

        # Unmapped: DECERR (reads 0), before the alignment and strobe rules
        # 0x2000..0x2FFF is the debug block: only its unlisted words and the counter words of
        # n >= NUM_COUNTERS are DECERR.
        nc = cfg.num_counters
        unmapped = [0x0040, 0x0044, 0x0100, 0x0FFC, 0x3000, 0x8000, 0xFFFC, 0x2010,
                    0x2038, 0x203C, 0x2FFC, regs.perf_sel(nc), regs.perf_cnt_lo(nc),
                    regs.perf_cnt_hi(63)]
        for q in (0, nq - 1):
            unmapped += [regs.qreg(q, off) for off in range(0x28, 0x40, 4)]
        unmapped += [regs.qreg(q, 0) for q in range(nq, 64)]
        unmapped += [regs.qreg(q, regs.RING_BASE_LO) + 4 * rng.randrange(16)
                     for q in range(nq, 64)][:4]
        for a in unmapped:
            await r.expect_resp_read(a, regs.DECERR, 0, what="unmapped read")
        for a in unmapped[:12] + unmapped[-6:]:
            await r.expect_resp_write(a, 0xFFFFFFFF, regs.DECERR, what="unmapped write")
        await r.expect_resp_read(0x0041, regs.DECERR, 0, what="misaligned unmapped read")
        await r.expect_resp_write(0x0042, 0, regs.DECERR, what="misaligned unmapped write")
        await r.expect_resp_write(0x0040, 0, regs.DECERR, strb=0x3, what="partial unmapped write")
        if nq < 64:
            # A block past NUM_QUEUES must not alias onto queue q mod NUM_QUEUES.
            await r.expect_resp_write(regs.qreg(nq, regs.MSI_DATA), ~v0 & 0xFFFFFFFF,
                                      regs.DECERR, what="queue block past NUM_QUEUES")
            await r.expect(regs.qreg(0, regs.MSI_DATA), pat[0][regs.MSI_DATA],
                           what="queue 0 after a write past NUM_QUEUES")
        await r.expect(regs.SCRATCH, 0x12345678, what="SCRATCH after unmapped writes")

        # Cycle counter: counts core cycles from the release of the core reset
        T = self.clocks.core_period_ps
        v1, a0, a1 = await r.read_cycle()
        await self.clocks.core_wait(1000)
        v2, b0, b1 = await r.read_cycle()
        lo = (b0 - a1) // T - 1
        hi = (b1 - a0) // T + 1
        assert lo <= v2 - v1 <= hi, (f"cycle counter advanced {v2 - v1} between reads that "
                                     f"bracket {lo}..{hi} core cycles")
        # The counter starts at 0 when the synchronized core reset releases, two to three
        # cycles after the reset input rises.
        since_lo = (a0 - t_release) // T - 4
        since_hi = (a1 - t_release) // T + 1
        assert since_lo <= v1 <= since_hi, (f"cycle counter {v1} at a read {since_lo}..{since_hi}"
                                            f" core cycles after the reset release")

        # No descriptor was fetched (CONTROL.ENABLE stayed 0); no interrupt
        assert not self.mem.reads, f"{len(self.mem.reads)} AXI reads with CONTROL.ENABLE = 0"
        assert not self.mem.writes, f"{len(self.mem.writes)} AXI writes with no job"
        assert int(self.env.dut.irq_o.value) == 0, "irq_o high with no error"
        self.log.info("register checks done at %d ns", int(get_sim_time("ns")))
