"""Counter control: reset values, SNAPSHOT, FREEZE, CLEAR, loads, overflow and its interrupt
(register map, "Debug and performance block" and "Performance counters").

No job runs; every counter selects CYCLES (or NONE where a value must hold), so the expected
values follow from the core cycles between the accesses, bracketed by their issue and response
times. Checks:

- PERF_INFO; reset values of PERF_CTRL, PERF_OVF_LO/HI, DBG_HALT, DBG_STATUS, TRACE_STATUS,
  JTRACE_HEAD, DBG_RD_DATA_LO and of sampled PERF_SEL and shadows (0); the writable bits of the
  debug block's RW registers; DBG_HALT = 3 answered SLVERR;
- SNAPSHOT copies every counter in one cycle: after one CLEAR the sampled CYCLES counters
  (first, last, middle, and 31 and 32 on server) are equal in the shadows; shadows hold between
  snapshots while the counters run;
- FREEZE: two snapshots far apart give equal values while it is 1; counting resumes after;
- CLEAR zeroes counters, shadows and PERF_OVF; SNAPSHOT with CLEAR in one write takes the
  values before the clear;
- a load (PERF_CNT_LO then PERF_CNT_HI) sets counter and shadow; a PERF_SEL write does not
  clear a counter;
- a counter loaded near 2^64 wraps: PERF_OVF bit set (LO for n < 32, HI for n >= 32 on server),
  IRQ_STATUS.COUNTER_OVF set, irq_o high only with IRQ_ENABLE.COUNTER_OVF, both cleared by
  W1C; a frozen counter loaded with 2^64 - 1 does not wrap until FREEZE is cleared.
"""

import pyuvm
from ampenv import AmpBaseTest, regs
from ampenv.dvd_dbg import AmpDbgAgent

R = regs
TOP = 1 << 64


@pyuvm.test()
class TbDbgSnapshotFreeze(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 400_000, "seed": 612}

    def irq(self) -> int:
        return int(self.env.dut.irq_o.value)

    async def body(self):
        cfg = self.cfg
        r = self.reg
        dbg = AmpDbgAgent(r, self.clocks, self.mem, cfg)
        nc = cfg.num_counters
        problems = []

        def check(ok, msg):
            if not ok:
                problems.append(msg)
                self.log.error("%s", msg)

        # Reset values and writable bits
        await r.expect(R.PERF_INFO, nc | cfg.trace_depth << 8, what="PERF_INFO")
        for a, name in ((R.PERF_CTRL, "PERF_CTRL"), (R.PERF_OVF_LO, "PERF_OVF_LO"),
                        (R.PERF_OVF_HI, "PERF_OVF_HI"), (R.DBG_HALT, "DBG_HALT"),
                        (R.DBG_STATUS, "DBG_STATUS"), (R.TRACE_STATUS, "TRACE_STATUS"),
                        (R.JTRACE_HEAD, "JTRACE_HEAD"), (R.DBG_RD_DATA_LO, "DBG_RD_DATA_LO")):
            await r.expect(a, 0, what=f"{name} after reset")
        sample = sorted({0, 1, nc // 2, nc - 1} | ({31, 32} if nc > 32 else set()))
        for n in sample:
            await r.expect(R.perf_sel(n), 0, what=f"PERF_SEL[{n}] after reset")
            check(await dbg.read_shadow(n) == 0, f"shadow {n} not 0 after reset")
        for a, mask in R.DBG_RW_MASK.items():
            await r.write_ok(a, 0xFFFFFFFF)
            await r.expect(a, mask, what=f"{a:#06x} after writing all ones")
            await r.write_ok(a, 0)
        await r.expect_resp_write(R.DBG_HALT, 3, R.SLVERR, what="DBG_HALT = 3")
        await r.expect(R.DBG_HALT, 0, what="DBG_HALT after SLVERR")
        await r.write_ok(R.perf_sel(0), 0xFFFFFFFF)
        await r.expect(R.perf_sel(0), 0xFF, what="PERF_SEL[0] [7:0]")

        # Every counter counts CYCLES; one CLEAR, one SNAPSHOT: all equal
        await dbg.select_all([(R.EVK_CYCLES, n % 8) for n in range(nc)])
        t_clr = await dbg.clear()
        await self.clocks.core_wait(300)
        t_s = await dbg.snapshot()
        v = [await dbg.read_shadow(n) for n in sample]
        lo, hi = dbg.cycles_between(t_clr, t_s)
        check(len(set(v)) == 1, f"shadows {sample} after one CLEAR and SNAPSHOT differ: {v}")
        check(lo <= v[0] <= hi, f"CYCLES {v[0]} outside {lo}..{hi} after CLEAR")
        # Shadows hold while the counters run
        await self.clocks.core_wait(200)
        v2 = [await dbg.read_shadow(n) for n in (sample[0], sample[-1])]
        check(v2 == [v[0], v[-1]], f"shadows changed without SNAPSHOT: {v2} vs {v[0]}")

        # FREEZE
        await dbg.set_freeze(True)
        await dbg.snapshot()
        a = await dbg.read_shadow(1)
        await self.clocks.core_wait(400)
        await dbg.snapshot()
        b = await dbg.read_shadow(1)
        check(a == b, f"counter 1 moved while frozen: {a} -> {b}")
        await r.expect(R.PERF_CTRL, R.PERF_CTRL_FREEZE, what="PERF_CTRL with FREEZE")
        t_unfreeze = await dbg.set_freeze(False)
        await self.clocks.core_wait(250)
        t_s = await dbg.snapshot()
        c = await dbg.read_shadow(1)
        lo, hi = dbg.cycles_between(t_unfreeze, t_s)
        check(lo <= c - b <= hi, f"after FREEZE cleared counter advanced {c - b}, expected "
                                 f"{lo}..{hi}")

        # SNAPSHOT and CLEAR in one write: the snapshot takes the values before the clear
        before = c
        t_sc = await dbg.perf_ctrl(snapshot=True, clear=True)
        s = await dbg.read_shadow(2)
        check(s >= before, f"SNAPSHOT|CLEAR shadow {s} below the earlier value {before}")
        await self.clocks.core_wait(100)
        t_s = await dbg.snapshot()
        s2 = await dbg.read_shadow(2)
        lo, hi = dbg.cycles_between(t_sc, t_s)
        check(lo <= s2 <= hi, f"after SNAPSHOT|CLEAR counter 2 is {s2}, expected {lo}..{hi}")
        await r.expect(R.PERF_CTRL, 0, what="PERF_CTRL (SNAPSHOT and CLEAR read 0)")

        # Load; PERF_SEL write does not clear
        k = 3 % nc
        await dbg.select(k, R.EVK_NONE)
        val = 0x1234_5678_9ABC_DEF0
        await dbg.load(k, val)
        check(await dbg.read_shadow(k) == val, "shadow after a load")
        await dbg.select(k, 22)
        await dbg.snapshot()
        check(await dbg.read_shadow(k) == val, "counter after a PERF_SEL write (kind 22)")

        # Overflow: CYCLES counter loaded 100 below 2^64
        k = 4 % nc
        await r.write_ok(R.IRQ_ENABLE, 0)
        await dbg.select(k, R.EVK_CYCLES)
        t_load = await dbg.load(k, TOP - 100)
        await self.clocks.core_wait(250)
        ovf = await dbg.read_ovf()
        check(ovf >> k & 1, f"PERF_OVF {ovf:#x}: bit {k} not set after the wrap")
        check(ovf == 1 << k, f"PERF_OVF {ovf:#x}: bits other than {k}")
        st = await r.read_ok(R.IRQ_STATUS)
        check(st & R.IRQ_COUNTER_OVF, f"IRQ_STATUS {st:#x}: COUNTER_OVF not set")
        check(self.irq() == 0, "irq_o high with IRQ_ENABLE = 0")
        await r.write_ok(R.IRQ_ENABLE, R.IRQ_COUNTER_OVF)
        await self.clocks.core_wait(4)
        check(self.irq() == 1, "irq_o low with COUNTER_OVF set and enabled")
        t_s = await dbg.snapshot()
        w = await dbg.read_shadow(k)
        lo, hi = dbg.cycles_between(t_load, t_s)
        check(lo - 100 <= w <= hi - 100, f"wrapped counter {w}, expected {lo - 100}..{hi - 100}")
        await r.write_ok(R.PERF_OVF_LO, 1 << k)
        ovf = await dbg.read_ovf()
        check(ovf == 0, f"PERF_OVF {ovf:#x} after W1C")
        await r.write_ok(R.IRQ_STATUS, R.IRQ_COUNTER_OVF)
        await self.clocks.core_wait(4)
        st = await r.read_ok(R.IRQ_STATUS)
        check(not st & R.IRQ_COUNTER_OVF, f"IRQ_STATUS {st:#x} after W1C")
        check(self.irq() == 0, "irq_o high after COUNTER_OVF cleared")

        # High word of PERF_OVF (server: counter 40)
        if nc > 32:
            k = 40
            await dbg.select(k, R.EVK_CYCLES)
            await dbg.load(k, TOP - 20)
            await self.clocks.core_wait(100)
            ovf = await dbg.read_ovf()
            check(ovf == 1 << k, f"PERF_OVF {ovf:#x}: expected only bit {k} (PERF_OVF_HI)")
            await r.write_ok(R.PERF_OVF_HI, 1 << (k - 32))
            await r.write_ok(R.IRQ_STATUS, R.IRQ_COUNTER_OVF)

        # Frozen counter at 2^64 - 1 does not wrap until FREEZE clears
        k = 5 % nc
        await dbg.select(k, R.EVK_CYCLES)
        await dbg.set_freeze(True)
        await dbg.load(k, TOP - 1)
        await self.clocks.core_wait(100)
        ovf = await dbg.read_ovf()
        check(ovf == 0, f"PERF_OVF {ovf:#x} while frozen")
        await dbg.set_freeze(False)
        await self.clocks.core_wait(20)
        ovf = await dbg.read_ovf()
        check(ovf == 1 << k, f"PERF_OVF {ovf:#x} after FREEZE cleared, expected bit {k}")
        check(self.irq() == 1, "irq_o low after a wrap with COUNTER_OVF enabled")
        # CLEAR zeroes PERF_OVF too (IRQ_STATUS stays set until its W1C)
        await dbg.clear()
        ovf = await dbg.read_ovf()
        check(ovf == 0, f"PERF_OVF {ovf:#x} after CLEAR")
        await r.write_ok(R.IRQ_STATUS, R.IRQ_COUNTER_OVF)
        await r.write_ok(R.IRQ_ENABLE, 0)
        await self.clocks.core_wait(4)
        check(self.irq() == 0, "irq_o high at the end")
        assert not problems, f"{len(problems)} problems; first: {problems[0]}"
