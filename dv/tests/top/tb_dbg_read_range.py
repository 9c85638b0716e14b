"""Debug reads refused for an index, lane or target out of range (register map, "Halt, step and
debug reads"; debug unit page, ``amp_dbg_halt``: a target above IHIST or a lane at or above the
target's lane count sets RD_ERR and makes no request; inflate lane page: an IHIST index of
4,096 or more is answered with ``rsp_err``).

A zlib decompress job of 6,000 bytes of text runs with the job trace on (its record gives the
inflate lane). Then DBG_HALT = JOB and HALTED. Before each refused read a read in range is made
(so RD_ERR is 0 before the refused one, and a read that is dropped without RD_ERR shows):
IHIST words of the job's lane in range against the model's history (``ampmodel.debugview``),
then IHIST indices 4,096, 4,096 + i for a word i in range (the address bits above the
history's would alias it) and 2^20 - 1 must answer RD_ERR; IHIST on lane ``NUM_ILANES``, HIST
on lane ``NUM_CLANES`` and target 5 (above IHIST) must answer RD_ERR; a read in range after
them answers without RD_ERR and with the model's data. MODE RUN at the end.
"""

import os
import sys
import zlib

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest, regs  # noqa: E402
from ampenv.dvd_dbg import AmpDbgAgent, AmpJtraceMonitor  # noqa: E402
from ampmodel import debugview as dv  # noqa: E402
from ampmodel.codes import Fmt, Opcode  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402

R = regs
IHIST_WORDS = 4096  # 32 KiB of inflate history in 8-byte words
ADDR_MAX = (1 << 20) - 1  # largest DBG_RD_ADDR index
TARGET_ABOVE = R.DRT_IHIST + 1


@pyuvm.test()
class TbDbgReadRange(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 1_000_000, "seed": 617, "rd_latency": 20, "wr_latency": 10}

    async def body(self):
        cfg = self.cfg
        d = self.drv
        jobs = JobFactory(self)
        dbg = AmpDbgAgent(self.reg, self.clocks, self.mem, cfg)
        problems = []

        def fail(msg):
            problems.append(msg)
            self.log.error("%s", msg)

        base = self.env.map.alloc(64 * 8, align=4096)
        await dbg.jtrace_setup(base, 3)
        mon = AmpJtraceMonitor(self.mem, base, 3)
        await d.enable()
        qs = await d.setup_queue(1 % cfg.num_queues, 3, msi=True)
        plain = casegen.KINDS["text"](617, 6000)
        ci = jobs.decompress(qs, zlib.compress(plain, 6), Fmt.ZLIB, plain=plain, name="inf6k")
        await jobs.post(qs, [ci])
        await d.wait_idle([qs], timeout_cycles=200_000)
        jobs.check_all([ci])
        trace = [t for _, _, t in mon.records if t.opcode == Opcode.DECOMPRESS]
        assert trace, "no job trace record of the decompress job (its inflate lane is unknown)"
        il = trace[-1].ilane
        words = dv.ihist_words(plain)
        defined = [i for i, w in enumerate(words) if w is not None]
        assert len(words) == IHIST_WORDS and len(defined) > 8, "model history of the job"

        await dbg.halt(R.HALT_JOB)
        await dbg.wait_halted(20_000, self.env.fail_on_errors)
        picks = [defined[0], defined[len(defined) // 2], defined[-2]]
        good = [0]

        async def good_read():
            i = picks[good[0] % len(picks)]
            good[0] += 1
            err, data = await dbg.dbg_read(R.DRT_IHIST, il, i)
            if err:
                fail(f"IHIST lane {il} index {i}: RD_ERR while halted")
            elif data != words[i]:
                fail(f"IHIST lane {il} index {i}: {data:#018x}, model {words[i]:#018x}")

        async def refused(target, lane, index, what):
            await good_read()
            err, data = await dbg.dbg_read(target, lane, index)
            if not err:
                fail(f"{what}: answered without RD_ERR (data {data})")

        for i in (IHIST_WORDS, IHIST_WORDS + picks[1], ADDR_MAX):
            await refused(R.DRT_IHIST, il, i, f"IHIST lane {il} index {i}")
        await refused(R.DRT_IHIST, cfg.num_ilanes, 0, f"IHIST lane {cfg.num_ilanes}")
        await refused(R.DRT_HIST, cfg.num_clanes, 0, f"HIST lane {cfg.num_clanes}")
        await refused(TARGET_ABOVE, 0, 0, f"target {TARGET_ABOVE}")
        await good_read()
        await dbg.halt(R.HALT_RUN)
        print(f"[{cfg.name}] debug read range: {good[0]} reads in range, 6 refused expected, "
              f"{len(problems)} wrong", flush=True)
        assert not problems, f"{len(problems)} problems; first: {problems[0]}"
