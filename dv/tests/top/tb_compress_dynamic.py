"""huff=dynamic and huff=auto compress jobs over all formats, both levels and the test mixes, with
lengths from 0 to 20,000 bytes on one lane, and one split job per mode (70 to 100 KB of the
text-and-binary mix, lanes 0 with prime 8K: two segments, each block of them under 65535
bytes).

Per the compression algorithm page ("Block type", "Huffman codes of a block", "Block bit costs",
"Bit stream of a segment"): under huff=dynamic every block of tokens is a dynamic block; under
huff=auto each block takes the type of smallest exact cost, so random bytes give stored blocks and
an input of a few bytes gives a fixed block (the dynamic header alone costs more than the few
tokens). Checks: each record against the reference model (scoreboard), the destination byte for
byte against the model's stream with nothing written past it, Python's zlib inflates every
output to its source, and the BTYPE of every block of the output, read by an independent block
walker (ampenv.deflate_blocks), equals the model's block types: all dynamic (with the segment-end
stored and final fixed empty blocks) under dynamic; under auto, stored for the incompressible
jobs and fixed for the tiny ones.
"""

import os
import random
import sys

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampmodel.codes import Fmt, Huff, Level, Status  # noqa: E402
from ampenv.deflate_blocks import deflate_blocks  # noqa: E402
from compress_jobs import JobFactory, model_btypes  # noqa: E402

MIXES = ("text_binary", "text", "binary", "runs", "incompressible", "mixed", "overlaps")
BT_STORED, BT_FIXED, BT_DYNAMIC = 0, 1, 2


@pyuvm.test()
class TbCompressDynamic(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 3_000_000, "seed": 341, "rd_latency": 50, "rd_jitter": 10,
                "wr_latency": 30, "reorder": True}

    async def body(self):
        d = self.drv
        cfg = self.cfg
        jobs = JobFactory(self)
        rng = random.Random(self.tbcfg.seed)
        await d.enable()
        queues = [await d.setup_queue(q, 5, msi=bool(q % 2)) for q in range(2)]
        cases = []
        sizes = (0, 1, 5, 17, 300, 4096, 9000, 20000)
        i = 0
        for huff in (Huff.DYNAMIC, Huff.AUTO):
            for k, kind in enumerate(MIXES):
                for fmt in (Fmt.RAW, Fmt.ZLIB, Fmt.GZIP):
                    level = (Level.FAST, Level.DEFAULT)[(k + int(fmt)) % 2]
                    n = sizes[(i * 5 + k) % len(sizes)]
                    data = casegen.KINDS[kind](rng.getrandbits(32), n)
                    cases.append(jobs.compress(queues[i % 2], data, fmt, level, huff=huff,
                                               lanes=1, src_offset=rng.randrange(64),
                                               dst_offset=rng.randrange(64),
                                               name=f"{huff.name}/{kind}{n}/{fmt.name}/"
                                                    f"L{int(level)}"))
                    cases[-1].queue = queues[i % 2]
                    i += 1
        # Tiny inputs under auto (fixed expected), random bytes under auto (stored expected),
        # and split jobs under both modes.
        for n in (1, 3, 8, 20):
            cases.append(jobs.compress(queues[0], casegen.text(n, n), Fmt.RAW, Level.FAST,
                                       huff=Huff.AUTO, lanes=1, name=f"AUTO/tiny{n}"))
            cases[-1].queue = queues[0]
            cases[-1].want = BT_FIXED
        for n in (3000, 40000):
            cases.append(jobs.compress(queues[1], casegen.incompressible(n, n), Fmt.ZLIB,
                                       Level.DEFAULT, huff=Huff.AUTO, lanes=1,
                                       name=f"AUTO/random{n}"))
            cases[-1].queue = queues[1]
            cases[-1].want = BT_STORED
        for j, huff in enumerate((Huff.DYNAMIC, Huff.AUTO)):
            n = rng.randint(70_000, 100_000)
            data = casegen.text_binary(rng.getrandbits(32), n)
            cases.append(jobs.compress(queues[j], data, Fmt.GZIP, Level.FAST, huff=huff,
                                       lanes=0, prime=8192, name=f"{huff.name}/split{n}"))
            cases[-1].queue = queues[j]
        for qs in queues:
            await jobs.post(qs, [c for c in cases if c.queue is qs])
        await d.wait_idle(queues, timeout_cycles=2_500_000)
        jobs.check_all(cases)
        problems = []
        n_types = [0, 0, 0]
        for c in cases:
            e = c.entry
            if e.record.status != Status.OK:
                problems.append(f"{c.name}: status {e.record.status}")
                continue
            blocks = deflate_blocks(self.mem.read(c.dst, e.record.bytes_produced),
                                    int(c.desc.fmt))
            got = [b.btype for b in blocks]
            want = model_btypes(e.expected)
            if got != want:
                problems.append(f"{c.name}: block types {got}, model {want}")
            # Data blocks: all but the final empty fixed block and the empty stored blocks
            # that end segments.
            data_blocks = [b.btype for b in blocks[:-1]
                           if not (b.btype == BT_STORED and b.src_bytes == 0)]
            for t in data_blocks:
                n_types[t] += 1
            if c.desc.huff == Huff.DYNAMIC and any(b != BT_DYNAMIC for b in data_blocks):
                problems.append(f"{c.name}: non-dynamic data block under huff=dynamic: {got}")
            want_type = getattr(c, "want", None)
            if want_type is not None and (not data_blocks or
                                          any(b != want_type for b in data_blocks)):
                problems.append(f"{c.name}: auto chose {data_blocks}, expected all "
                                f"{['stored', 'fixed', 'dynamic'][want_type]}")
        print(f"[{cfg.name}] {len(cases)} jobs; data blocks stored {n_types[BT_STORED]} fixed "
              f"{n_types[BT_FIXED]} dynamic {n_types[BT_DYNAMIC]}", flush=True)
        assert not problems, f"{len(problems)} problems; " + "; ".join(problems[:4])
