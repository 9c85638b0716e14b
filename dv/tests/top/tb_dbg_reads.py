"""Debug reads of the lanes' RAMs while halted at a job boundary (register map, DBG_RD_* and
"Halt, step and debug reads"; expected data from ampmodel.debugview).

A huff=dynamic compress job split into one segment per compression lane (2,000 bytes past the
split rule's threshold for NUM_CLANES segments, prime 1K; with every lane empty segment k runs
on lane k, so each lane ends with its own segment) and a zlib decompress job of 34,000
bytes of runs (more than the 32 KiB history) run on an idle block with the job trace on (its
records give the inflate lane). With MODE RUN a debug read answers RD_ERR. Then DBG_HALT = JOB,
HALTED, and per compression lane l (segment l):

- HASH: sampled buckets (live and not live) against the model's final hash table of the
  segment: live bit, slot 0 position, slot 1 valid and position (lane positions modulo
  2^POS_W; bits the pipeline's bubbles decide are not compared);
- HIST: the symbols of the segment's last block (every used one in the sample, and unused ones)
  against the model's histogram of that block (end-of-block counted once);
- CODE: sampled symbols against the model's code lengths and codes of the segment's last
  dynamic block ([3:0] length, [31:16] code bits in stream order);
- CHIST: sampled history words against the segment's bytes at their history RAM addresses;

and for the inflate lane of the decompress job, IHIST words (sampled) against its output at
address p mod 32768. An index past 315 for HIST answers RD_ERR. MODE RUN at the end.
"""

import os
import random
import sys
import zlib

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest, regs  # noqa: E402
from ampenv.dvd_dbg import AmpDbgAgent, AmpJtraceMonitor  # noqa: E402
from ampmodel import debugview as dv  # noqa: E402
from ampmodel.codes import Fmt, Huff, Level, Opcode  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402
from dbg_jobs import check_segments, split_len  # noqa: E402

R = regs
# Samples per lane: a debug read costs five or six register accesses across the clock crossing,
# and the top level simulates a few hundred core cycles per second.
N_HASH = 6  # sampled buckets (three quarters live)
N_HIST = 5  # sampled HIST symbols (two thirds used in the block)
N_CODE = 4
N_CHIST = 2
N_IHIST = 4


@pyuvm.test()
class TbDbgReads(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 3_000_000, "seed": 616, "rd_latency": 20, "wr_latency": 10}

    async def body(self):
        cfg = self.cfg
        d = self.drv
        jobs = JobFactory(self)
        dbg = AmpDbgAgent(self.reg, self.clocks, self.mem, cfg)
        rng = random.Random(self.tbcfg.seed)
        problems = []

        def fail(msg):
            problems.append(msg)
            self.log.error("%s", msg)

        base = self.env.map.alloc(64 * 8, align=4096)
        await dbg.jtrace_setup(base, 3)
        mon = AmpJtraceMonitor(self.mem, base, 3)
        await d.enable()
        qs = await d.setup_queue(3 % cfg.num_queues, 3, msi=True)
        prime = 1024
        n = split_len(cfg, cfg.num_clanes, 0, prime, 2000)
        src = casegen.text_binary(61, n)
        c = jobs.compress(qs, src, Fmt.ZLIB, Level.DEFAULT, huff=Huff.DYNAMIC, lanes=0,
                          prime=prime, cap=2 * n, name=f"split{n}")
        plain = casegen.runs(62, 34_000)  # past 32 KiB; long matches inflate fast
        ci = jobs.decompress(qs, zlib.compress(plain, 6), Fmt.ZLIB, plain=plain, name="inf40k")
        await jobs.post(qs, [c, ci])
        await d.wait_idle([qs], timeout_cycles=2_000_000)
        jobs.check_all([c, ci])
        detail = c.entry.expected.detail
        check_segments(cfg, c, cfg.num_clanes)

        # Not halted: RD_ERR, no data
        err, _ = await dbg.dbg_read(R.DRT_HIST, 0, 0)
        if not err:
            fail("debug read with MODE RUN answered without RD_ERR")

        await dbg.halt(R.HALT_JOB)
        await dbg.wait_halted(20_000, self.env.fail_on_errors)
        counts = {"HASH": 0, "HIST": 0, "CODE": 0, "CHIST": 0, "IHIST": 0}

        async def read(target, lane, idx, name, high=True):
            err, data = await dbg.dbg_read(target, lane, idx, high)
            counts[name] += 1
            if err:
                fail(f"{name} lane {lane} index {idx}: RD_ERR while halted")
            return data

        for lane in range(cfg.num_clanes):
            seg = detail.segments[lane]
            # HASH
            table = dv.hash_table(src, cfg, seg, int(c.desc.level))
            live = [h for h, b in table.items() if b.live]
            dead = [h for h, b in table.items() if b.live is False]
            sample = rng.sample(live, min(len(live), N_HASH * 3 // 4))
            sample += rng.sample(dead, min(len(dead), N_HASH - len(sample)))
            for h in sample:
                data = await read(R.DRT_HASH, lane, h, "HASH")
                if data is not None:
                    m = dv.hash_read_mismatch(table[h], data, cfg)
                    if m:
                        fail(f"HASH lane {lane} bucket {h:#x}: {m} (data {data:#018x})")
            # HIST
            seg_blocks = detail.blocks[lane]
            hist = dv.last_block_hist(seg_blocks)
            used = [s for s, v in enumerate(hist) if v]
            unused = [s for s, v in enumerate(hist) if not v]
            sample = rng.sample(used, min(len(used), N_HIST * 2 // 3))
            sample += rng.sample(unused, min(len(unused), N_HIST - len(sample)))
            for s in sorted(sample):
                data = await read(R.DRT_HIST, lane, s, "HIST", high=s % 4 == 0)
                if data is not None and data != hist[s]:
                    fail(f"HIST lane {lane} symbol {s}: {data}, model {hist[s]}")
            # CODE
            codes = dv.last_dynamic_codes(seg_blocks)
            assert codes is not None, "huff=dynamic segment without a dynamic block"
            used = [s for s, v in enumerate(codes) if v]
            sample = rng.sample(used, min(len(used), N_CODE - 2)) + [
                s for s, v in enumerate(codes) if not v][:2]
            for s in sorted(sample):
                data = await read(R.DRT_CODE, lane, s, "CODE", high=False)
                if data is not None and data & dv.CODE_MASK != codes[s]:
                    fail(f"CODE lane {lane} symbol {s}: {data & dv.CODE_MASK:#010x}, model "
                         f"{codes[s]:#010x}")
            # CHIST
            words = dv.chist_words(src, cfg, seg)
            defined = [i for i, w in enumerate(words) if w is not None]
            for i in sorted(rng.sample(defined, min(len(defined), N_CHIST))):
                data = await read(R.DRT_CHIST, lane, i, "CHIST")
                if data is not None and data != words[i]:
                    fail(f"CHIST lane {lane} index {i}: {data:#018x}, model {words[i]:#018x}")
        # IHIST of the decompress job's inflate lane
        trace = [t for _, _, t in mon.records if t.opcode == Opcode.DECOMPRESS]
        if not trace:
            fail("no job trace record of the decompress job (its inflate lane is unknown)")
        else:
            il = trace[-1].ilane
            words = dv.ihist_words(plain)
            for i in sorted(rng.sample(range(len(words)), N_IHIST)):
                if words[i] is None:
                    continue
                data = await read(R.DRT_IHIST, il, i, "IHIST")
                if data is not None and data != words[i]:
                    fail(f"IHIST lane {il} index {i}: {data:#018x}, model {words[i]:#018x}")
        # Index out of range
        err, _ = await dbg.dbg_read(R.DRT_HIST, 0, 316)
        if not err:
            fail("HIST index 316 answered without RD_ERR")
        await dbg.halt(R.HALT_RUN)
        print(f"[{cfg.name}] debug reads: {counts}, {len(problems)} wrong", flush=True)
        assert not problems, f"{len(problems)} problems; first: {problems[0]}"
