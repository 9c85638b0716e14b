"""Round trip through the engine: compress jobs (huff=fixed, levels fast and default, raw, zlib
and gzip, lengths 0 to 12000 of every input kind), then decompress jobs whose source is each
compress job's destination buffer as the engine wrote it (bytes_produced of its record), on a
second queue. The decompressed output must equal the original input (requirements,
verification: every output inflates to its input). The compress records and outputs are checked
against the model as in the compress tests, the decompress records against the model's inflate
of the bytes in memory, and Python's zlib also inflates every compressed output."""

import os
import random
import sys

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampmodel.codes import Fmt, Huff, Level, Status  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402
from inflate_jobs import decompress_in_place, wait_cycles  # noqa: E402

LENGTHS = (0, 1, 7, 64, 333, 1024, 2500, 4096, 7000, 12000)


@pyuvm.test()
class TbInflateRoundtrip(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 1_500_000, "seed": 413, "rd_latency": 40, "wr_latency": 20}

    async def body(self):
        d = self.drv
        jobs = JobFactory(self)
        rng = random.Random(self.tbcfg.seed)
        await d.enable()
        nq = self.cfg.num_queues
        qc = await d.setup_queue(1 % nq, 4, msi=True)
        qd = await d.setup_queue(2 % nq, 4, msi=False)
        kinds = sorted(casegen.KINDS)
        comp = []
        for i, n in enumerate(LENGTHS * 2):
            fmt = (Fmt.RAW, Fmt.ZLIB, Fmt.GZIP)[i % 3]
            level = (Level.FAST, Level.DEFAULT)[(i // 3) % 2]
            kind = kinds[i % len(kinds)]
            data = casegen.KINDS[kind](4130 + i, n)
            comp.append(jobs.compress(qc, data, fmt, level, Huff.FIXED, lanes=1,
                                      src_offset=rng.randrange(64), dst_offset=rng.randrange(64),
                                      name=f"c{i}/{fmt.name}/{level.name}/{kind}/{n}"))
        dec = []
        for k in range(0, len(comp), 5):
            batch = comp[k:k + 5]
            await jobs.post(qc, batch)
            await d.wait_idle([qc], timeout_cycles=wait_cycles(batch, per_byte=8))
            jobs.check_all(batch)
            mine = []
            for c in batch:
                assert c.entry.record.status == Status.OK, f"{c.name}: compress not OK"
                mine.append(decompress_in_place(jobs, qd, c, dst_offset=rng.randrange(64)))
            await jobs.post(qd, mine)
            await d.wait_idle([qd], timeout_cycles=wait_cycles(mine))
            jobs.check_all(mine)
            for x in mine:
                assert x.entry.record.status == Status.OK, f"{x.name}: decompress not OK"
            dec += mine
        assert all(x.entry.record.bytes_produced == len(x.plain) for x in dec)
        self.log.info("%d round trips, %d plain bytes", len(dec),
                      sum(len(x.plain) for x in dec))
