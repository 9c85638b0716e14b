"""An AXI error in one segment of a split compress job, on memory that reorders read bursts of
different IDs and varies their latency (the requirements' corner case of an error while the
job's reads are still returning and their IDs are being reused).

Round 1: a 256 KiB job, lanes 4 (two lanes on bring-up), prime 8K, whose source returns SLVERR
on one 64-byte stretch 5,000 bytes into its last segment. Round 2: the same with DECERR on a
destination write in the second half of its output. Around each, three other compress jobs run
on other queues at the same time (posted right after it, so that their reads take the IDs the
failed job's draining reads free), and one more after it on its own queue.

Expected (compression algorithm page, "Completion of a compress job"; read DMA page, "Errors"):
the failed job completes with AXI_RD_ERR / AXI_SLVERR (round 1) or AXI_WR_ERR / AXI_DECERR
(round 2); its other segments are cancelled, so its feeders stop reading: its source reads cover
less than three quarters of its bytes (round 1, where the error comes a few thousand cycles into
a job of about 8,000 lane cycles); every other job completes OK with its output byte for byte
equal to the model's and inflated by Python's zlib, so no beat of a freed ID reached a new owner;
the read DMA's ID rules are checked on the bus by the bound AXI checker.
"""

import os
import random
import sys

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest, regs  # noqa: E402
from ampmodel.codes import Err, Fmt, Huff, Level, Status  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402
from compress_split import split  # noqa: E402

JOB_BYTES = 256 * 1024


@pyuvm.test()
class TbCompressSplitErr(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 500_000, "seed": 381, "rd_latency": 80, "rd_jitter": 120,
                "wr_latency": 40, "wr_jitter": 30, "reorder": True}

    async def body(self):
        d = self.drv
        cfg = self.cfg
        jobs = JobFactory(self)
        rng = random.Random(self.tbcfg.seed)
        await d.enable()
        nq = min(4, cfg.num_queues)
        queues = [await d.setup_queue(q, 3, msi=bool(q % 2)) for q in range(nq)]
        for rnd, (where, resp) in enumerate((("rd", regs.SLVERR), ("wr", regs.DECERR))):
            data = casegen.text_binary(rng.getrandbits(32), JOB_BYTES)
            plan = split(cfg, JOB_BYTES, 4, 8192)
            bad = jobs.compress(queues[0], data, Fmt.ZLIB, Level.FAST, huff=Huff.FIXED,
                                lanes=4, prime=8192, name=f"round{rnd}/{where} error")
            others = []
            for k in range(3):
                q = queues[1 + k % (nq - 1)]
                n = rng.randint(20_000, 90_000)
                kind = ("text", "binary", "mixed")[k]
                c = jobs.compress(q, casegen.KINDS[kind](rng.getrandbits(32), n),
                                  (Fmt.RAW, Fmt.GZIP, Fmt.ZLIB)[k], Level.DEFAULT,
                                  huff=(Huff.FIXED, Huff.DYNAMIC, Huff.AUTO)[k],
                                  lanes=(1, 0, 2)[k], prime=(0, 8192, 32768)[k],
                                  src_offset=rng.randrange(64), name=f"round{rnd}/other{k}")
                c.queue = q
                others.append(c)
            tail = jobs.compress(queues[0], casegen.text(rnd, 7000), Fmt.RAW, Level.FAST,
                                 lanes=1, name=f"round{rnd}/after")
            if where == "rd":
                at = bad.src + plan[-1][0] + 5000
                self.mem.err_map.add(at, 64, resp, read=True, write=False)
                status, err = Status.AXI_RD_ERR, Err.AXI_SLVERR
            else:
                out_len = bad.cap - 1024
                self.mem.err_map.add(bad.dst + out_len * 3 // 4, 64, resp, read=False,
                                     write=True)
                status, err = Status.AXI_WR_ERR, Err.AXI_DECERR
            await jobs.post(queues[0], [bad])
            jobs.expect_axi_error(bad, status, err)
            for c in others:
                await jobs.post(c.queue, [c])
            await jobs.post(queues[0], [tail])
            # By estimate a round takes about 30,000 cycles on server and 80,000 on bring-up; the
            # bound finds a job that never completes without hours of simulation.
            await d.wait_idle(queues, timeout_cycles=200_000)
            self.mem.err_map.clear()
            jobs.check_all(others + [tail])
            rec = bad.entry.record
            reads = self.mem.reads_in(bad.src, bad.src + JOB_BYTES)
            covered = set()
            for b in reads:
                lo = max(b.start, bad.src) - bad.src
                hi = min(b.end, bad.src + JOB_BYTES) - bad.src
                covered.update(range(lo >> 8, (hi + 255) >> 8))
            frac = len(covered) * 256 / JOB_BYTES
            print(f"[{cfg.name}] round {rnd}: {where} error in a {len(plan)}-segment job: "
                  f"status {rec.status:#x} err {rec.err:#x}, {rec.bytes_produced} bytes "
                  f"produced, source read {frac:.1%}; other jobs "
                  + ", ".join(f"{c.name} {c.entry.record.status}" for c in others), flush=True)
            for c in others + [tail]:
                assert c.entry.record.status == Status.OK, f"{c.name}: {c.entry.record.status}"
            if where == "rd":
                assert frac < 0.75, (f"the failed job read {frac:.1%} of its source: its other "
                                     f"segments did not stop")
