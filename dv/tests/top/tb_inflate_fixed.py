"""Decompress jobs over Python zlib streams without dynamic blocks: level 0 (stored blocks) and
strategy Z_FIXED at levels 1 to 9 (fixed-Huffman blocks, and stored blocks where zlib finds them
smaller), in raw, zlib and gzip form (requirements, verification; decompression semantics page).
Each of the 30 level x format pairs gets lengths from 0 bytes up, with unaligned source and
destination buffers, on two queues at once so that every inflate lane works. Long streams are
added: level 0 of 96 KiB (zlib makes stored blocks of 65531 and 32773 bytes and an empty final
one), a hand-made stored block of the 65535-byte maximum, and a Z_FIXED level-9 stream of
72 KiB, past the 32 KiB history twice and past 65536 output bytes (copies after the history has
wrapped).

The requirements name lengths up to 1 MiB; the server top simulates about 500 core cycles per
second, so the longest streams here are 96 KiB (stored) and 72 KiB (fixed) to keep the test
within about three minutes per configuration; longer streams are not run. Every record is
checked against the model (dv/model inflate) and every output against the original bytes."""

import os
import random
import sys
import zlib

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampmodel.codes import Fmt, Status  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402
from inflate_jobs import wait_cycles  # noqa: E402
from inflate_streams import DeflateWriter, check_valid, frame, zlib_stream  # noqa: E402

LENGTHS = (0, 1, 2, 3, 15, 16, 17, 31, 32, 33, 100, 255, 600, 1000, 1500, 2047, 2049, 3000, 4096,
           5000)
KINDS = ("text", "binary", "runs", "mixed", "overlaps", "incompressible")
LONG_STORED = 96 * 1024
LONG_FIXED = 72 * 1024
STORED_MAX = 65535


@pyuvm.test()
class TbInflateFixed(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 1_500_000, "seed": 411, "rd_latency": 40, "rd_jitter": 10,
                "wr_latency": 20}

    async def body(self):
        d = self.drv
        jobs = JobFactory(self)
        rng = random.Random(self.tbcfg.seed)
        await d.enable()
        nq = min(2, self.cfg.num_queues)
        queues = [await d.setup_queue((3 + 5 * k) % self.cfg.num_queues, 4, msi=bool(k))
                  for k in range(nq)]
        specs = []
        for level in range(10):
            for f, fmt in enumerate((Fmt.RAW, Fmt.ZLIB, Fmt.GZIP)):
                n = LENGTHS[(3 * level + 7 * f) % len(LENGTHS)]
                kind = KINDS[(level + 2 * f) % len(KINDS)]
                specs.append((level, fmt, kind, n))
        # Lengths 0 and 1 in every format, whatever the table above picked.
        for fmt in (Fmt.RAW, Fmt.ZLIB, Fmt.GZIP):
            specs.append((0, fmt, "text", 0))
            specs.append((4, fmt, "binary", 1))
        specs.append((0, Fmt.GZIP, "mixed", LONG_STORED))
        specs.append((9, Fmt.ZLIB, "text", LONG_FIXED))
        streams = []
        for i, (level, fmt, kind, n) in enumerate(specs):
            plain = casegen.KINDS[kind](4110 + i, n)
            strategy = zlib.Z_DEFAULT_STRATEGY if level == 0 else zlib.Z_FIXED
            streams.append((f"L{level}/{fmt.name}/{kind}/{n}", fmt, plain,
                            zlib_stream(plain, level, strategy, fmt)))
        w = DeflateWriter()
        w.stored_block(casegen.binary(4109, STORED_MAX), final=True)
        plain = bytes(w.plain)
        streams.append(("stored65535/ZLIB", Fmt.ZLIB, plain, frame(w.finish(), plain, Fmt.ZLIB)))
        cases = []
        for i, (name, fmt, plain, stream) in enumerate(streams):
            check_valid(stream, plain, fmt, name)
            qs = queues[i % nq]
            c = jobs.decompress(qs, stream, fmt, plain=plain, src_offset=rng.randrange(64),
                                dst_offset=rng.randrange(64), name=name)
            c.queue = qs
            cases.append(c)
        for k in range(0, len(cases), 8):
            batch = cases[k:k + 8]
            for qs in queues:
                mine = [c for c in batch if c.queue is qs]
                if mine:
                    await jobs.post(qs, mine)
            for c in batch:
                assert c.entry.expected.status == Status.OK, (
                    f"{c.name}: the model does not decode this stream in full; stimulus wrong")
            await d.wait_idle(queues, timeout_cycles=wait_cycles(batch))
        jobs.check_all(cases)
        out = sum(c.entry.record.bytes_produced for c in cases)
        self.log.info("%d streams, %d output bytes, longest %d", len(cases), out,
                      max(len(c.plain) for c in cases))
