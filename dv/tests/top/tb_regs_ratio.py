"""Register accesses across the clock crossing at several clock ratios.

The register map places the registers in core_clk and the AXI4-Lite port in reg_clk, with one
access at a time crossing. For each pair of clocks (500/200 MHz, the specified one; 250/333 MHz,
the register clock faster; 500/499.5 MHz, nearly equal with a drifting phase; 500/50 MHz, a slow
register clock; 125/500 MHz, the register clock four times faster) the test restarts both clocks,
resets the block and runs: identity reads; back-to-back (pipelined) writes to RW registers of the
global and queue blocks followed by back-to-back reads checked against a shadow copy; interleaved
reads and writes with random AXI4-Lite stalls; SLVERR and DECERR cases; the cycle counter against
the elapsed core cycles.
"""

import random

import cocotb
import pyuvm
from ampenv import AmpBaseTest, regs

RATIOS = [  # (core period ps, register period ps, register phase ps)
    (2000, 5000, 1370),
    (4000, 3000, 777),
    (2000, 2002, 500),
    (2000, 20000, 3333),
    (8000, 2000, 130),
]


@pyuvm.test()
class TbRegsRatio(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 400_000, "seed": 808}

    def rw_targets(self, nq):
        t = [(regs.SCRATCH, 0xFFFFFFFF), (regs.IRQ_ENABLE, 0x3)]
        for q in sorted({0, nq - 1, nq // 2}):
            for off in (regs.RING_BASE_LO, regs.RING_BASE_HI, regs.MSI_ADDR_LO, regs.MSI_ADDR_HI,
                        regs.MSI_DATA):
                t.append((regs.qreg(q, off), regs.QRW_MASK[off]))
        return t

    async def one_ratio(self, core_ps, reg_ps, phase_ps, rng):
        r = self.reg
        self.clocks.start(core_ps, reg_ps, phase_ps)
        await self.env.resets.pulse(core_cycles=20, reg_cycles=10)
        self.log.info("clocks: core %d ps, register %d ps", core_ps, reg_ps)
        await r.expect(regs.ID, regs.ID_VALUE, what="ID")
        c0, _, _ = regs.config_words(self.cfg)
        await r.expect(regs.CONFIG0, c0, what="CONFIG0")
        await r.expect(regs.SCRATCH, 0, what="SCRATCH after reset")
        targets = self.rw_targets(self.cfg.num_queues)
        shadow = {a: 0 for a, _ in targets}
        for rnd in range(4):
            r.set_pause(0.4 if rnd % 2 else 0.0)
            # Back-to-back writes, then back-to-back reads
            vals = {a: rng.getrandbits(32) for a, _ in targets}
            ws = [cocotb.start_soon(r.write_ok(a, v)) for a, v in vals.items()]
            for w in ws:
                await w
            for a, m in targets:
                shadow[a] = vals[a] & m
            rs = {a: cocotb.start_soon(r.read_ok(a)) for a, _ in targets}
            for a, t in rs.items():
                got = await t
                assert got == shadow[a], (f"{a:#06x}: read {got:#010x}, expected "
                                          f"{shadow[a]:#010x} (core {core_ps} ps, reg {reg_ps} ps)")
            # Interleaved single accesses with error responses among them
            for _ in range(12):
                a, m = rng.choice(targets)
                k = rng.randrange(4)
                if k == 0:
                    v = rng.getrandbits(32)
                    await r.write_ok(a, v)
                    shadow[a] = v & m
                elif k == 1:
                    await r.expect(a, shadow[a], what=f"{a:#06x}")
                elif k == 2:
                    await r.expect_resp_read(rng.choice((0x0040, 0x0FF0, 0x3040)), regs.DECERR, 0)
                else:
                    await r.expect_resp_write(a, ~shadow[a], regs.SLVERR,
                                              strb=rng.choice((1, 3, 0xE)))
                    await r.expect(a, shadow[a], what=f"{a:#06x} after a partial write")
        r.set_pause(0.0)
        # Cycle counter against elapsed time
        T = self.clocks.core_period_ps
        v1, a0, a1 = await r.read_cycle()
        await self.clocks.core_wait(500)
        v2, b0, b1 = await r.read_cycle()
        lo = (b0 - a1) // T - 1
        hi = (b1 - a0) // T + 1
        assert lo <= v2 - v1 <= hi, (f"cycle counter advanced {v2 - v1}, reads bracket "
                                     f"{lo}..{hi} core cycles (core {core_ps} ps)")

    async def body(self):
        rng = random.Random(self.tbcfg.seed)
        for core_ps, reg_ps, phase_ps in RATIOS:
            await self.one_ratio(core_ps, reg_ps, phase_ps, rng)
        assert not self.mem.reads and not self.mem.writes, "AXI4 traffic with no job"
