"""Faulty dynamic-Huffman blocks (decompression semantics page, dynamic block header): HLIT or
HDIST too large, the code-length code oversubscribed, incomplete or all zero, symbol 16 with no
previous length, repeats (16, 17, 18) that write too many lengths, no code for the end of block,
literal/length and distance codes oversubscribed or incomplete (also a single code of two
bits), the order of two faults in one header, bit patterns that are no code (the single one-bit
literal/length and distance codes, a distance code with no code), and a distance beyond the
bytes produced in a dynamic block. Each fault after no block or after a dynamic block of 3
literals (off a byte boundary), in raw, zlib and gzip frames, on two queues (both lanes). The stream and the
expected error code and bit offset come from the writer in dv/tests/cases/inflate_dynamic.py
(independent of the model); the test asserts that the model predicts the same code and offset
(a stimulus check) and that zlib rejects the stream; records, the bytes decoded before the
fault and nothing past them are checked against the model."""

import os
import random
import sys

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import inflate_dynamic as D  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampmodel.codes import Err, Fmt, Status  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402
from inflate_jobs import wait_cycles  # noqa: E402

HDR_BITS = {Fmt.RAW: 0, Fmt.ZLIB: 16, Fmt.GZIP: 80}


@pyuvm.test()
class TbInflateDynerr(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 600_000, "seed": 417, "rd_latency": 20, "wr_latency": 10}

    async def body(self):
        d = self.drv
        jobs = JobFactory(self)
        rng = random.Random(self.tbcfg.seed)
        await d.enable()
        nq = min(2, self.cfg.num_queues)
        queues = [await d.setup_queue((6 + k) % self.cfg.num_queues, 6, msi=True)
                  for k in range(nq)]
        jc = []
        want = {}
        for i, (name, raw, err, off, plain) in enumerate(D.dynamic_fault_cases((-1, 3))):
            assert D.zlib_rejects(raw), f"{name}: zlib accepts the faulty stream"
            fmt = (Fmt.RAW, Fmt.ZLIB, Fmt.GZIP)[i % 3]
            s = D.frame(raw, plain, fmt.name.lower())
            c = jobs.decompress(queues[i % nq], s, fmt, cap=len(plain) + 64,
                                src_offset=rng.randrange(64), dst_offset=rng.randrange(64),
                                name=f"{name}/{fmt.name}")
            want[c.name] = (Err[err], off + HDR_BITS[fmt])
            jc.append(c)
        for k in range(0, len(jc), 2 * 30):
            part = jc[k:k + 2 * 30]
            for q, qs in enumerate(queues):
                await jobs.post(qs, part[q::nq])
            # A faulty job still costs its descriptor fetch, reads and record (about 500
            # cycles on one lane): time-out per job on top of the byte count.
            await d.wait_idle(queues, timeout_cycles=wait_cycles(part) + 1500 * len(part))
        jobs.check_all(jc)
        for c in jc:
            exp = c.entry.expected
            assert (exp.status, exp.err, exp.err_bit_offset) == (
                (Status.DATA_ERR,) + want[c.name]), f"{c.name}: model and writer differ"
        self.log.info("%d faulty dynamic blocks, %d fault kinds", len(jc),
                      len({v[0] for v in want.values()}))
