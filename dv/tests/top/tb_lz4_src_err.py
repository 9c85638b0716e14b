"""Source read errors inside LZ4 blocks (inflate lane page, "LZ4 decoder": a truncation on a source
read that ended with an AXI error is AXI_RD_ERR as for Deflate; decompression semantics page,
"Completion record of a decompress job": AXI_RD_ERR with AXI_SLVERR or AXI_DECERR, bit offset 0,
byte counts not predicted; requirements, interfaces: the queue continues).

Two text blocks from the lz4 package (6,000 and 8,000 bytes of input). In each bad job one read
burst of the source, in the middle half of the block, is answered SLVERR (first block) or DECERR
(second block) on all its beats; every other beat is OKAY. The burst begins at a cut chosen from
the model's decoder on prefixes of the block (dv/tests/cases/lz4_src_cuts.py): at a token after
a match, right after a literal run (the offset is next), and inside a literal run; the source
buffer is placed so that a burst begins at that byte and the read DMA delivers exactly the bytes
before it. Each bad job must end AXI_RD_ERR with the response's code and bit offset 0; its
bytes_consumed may not pass the bytes before the burst, nor its bytes_produced their output (the
model's decode of that prefix); the bytes written must be the block's first output bytes and
nothing is written past them. Each bad job is followed on its queue by the same block from a
good buffer, which completes OK with the lz4 package's input (and the model's record). Every
error range must have been read.
"""

import os
import sys

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
import lz4_jobs as L  # noqa: E402
from ampenv import AmpBaseTest, regs  # noqa: E402
from ampmodel.codes import Err, Status  # noqa: E402
from ampmodel.lz4 import HISTORY_NEAR, decode_block  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402
from inflate_jobs import wait_cycles  # noqa: E402
from lane_watch import wait_records  # noqa: E402
from lz4_src_cuts import KINDS, pick_cut, place_source  # noqa: E402

BLOCKS = ((3901, 6000, regs.SLVERR), (3902, 8000, regs.DECERR))
CUT_STEP = 32  # cuts at multiples of the server's beat (and so of the bring-up's)


@pyuvm.test()
class TbLz4SrcErr(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 400_000, "seed": 439, "rd_latency": 30, "wr_latency": 20}

    async def body(self):
        d = self.drv
        jobs = JobFactory(self)
        await d.enable()
        beat = self.cfg.axi_data_bytes
        burst = 8 * beat
        assert CUT_STEP % beat == 0, f"cuts at multiples of {CUT_STEP} need beats dividing it"
        qs = await d.setup_queue(4 % self.cfg.num_queues, 5, msi=True)
        cases, bad = [], []
        for seed, n, resp in BLOCKS:
            plain = casegen.text(seed, n)
            block = L.compress(plain)
            L.check_stream(block, plain, f"text{n}")
            err = Err.AXI_SLVERR if resp == regs.SLVERR else Err.AXI_DECERR
            for kind in KINDS:
                p = pick_cut(block, kind, CUT_STEP)
                name = f"text{n}/{kind}@{p}/{'SLVERR' if resp == regs.SLVERR else 'DECERR'}"
                c = jobs.decompress(qs, block, L.FMT_LZ4, cap=n + 64, name=name)
                place_source(jobs, c, burst, p)
                assert (c.src + p) % burst == 0 and c.src % beat == 0
                r = self.mem.err_map.add(c.src + p, min(burst, len(block) - p), resp,
                                         read=True, write=False)
                prefix = decode_block(block[:p], history=HISTORY_NEAR)
                good = jobs.decompress(qs, block, L.FMT_LZ4, plain=plain, cap=n + 64,
                                       dst_offset=len(cases) % 64, name=f"{name}/next")
                bad.append((c, err, p, r, prefix, plain))
                cases += [c, good]
                self.log.info("%s: burst of %d bytes at source byte %d of %d; the prefix "
                              "decodes to %s/%s, %d bytes", name, r.hi - r.lo, p, len(block),
                              Status(prefix.status).name, Err(prefix.err).name,
                              prefix.bytes_produced)
        await jobs.post(qs, cases)
        for c, err, _, _, _, _ in bad:
            jobs.expect_axi_error(c, Status.AXI_RD_ERR, err)
        await wait_records(self, [qs], wait_cycles(cases))
        problems = []
        for c, err, p, r, prefix, plain in bad:
            rec = c.entry.record
            self.log.info("%s: record status %#x, error %#x, bit offset %d, consumed %d, "
                          "produced %d", c.name, int(rec.status), int(rec.err),
                          int(rec.err_bit_offset), int(rec.bytes_consumed),
                          int(rec.bytes_produced))
            if not r.hits:
                problems.append(f"{c.name}: the error range was never read")
            if rec.bytes_consumed > p:
                problems.append(f"{c.name}: {rec.bytes_consumed} bytes consumed, more than the "
                                f"{p} before the burst")
            if rec.bytes_produced > prefix.bytes_produced:
                problems.append(f"{c.name}: {rec.bytes_produced} bytes produced, more than the "
                                f"{prefix.bytes_produced} the {p} bytes before the burst give")
            n = min(rec.bytes_produced, c.cap)
            if self.mem.read(c.dst, n) != plain[:n]:
                problems.append(f"{c.name}: the {n} bytes written are not the block's first")
        await d.wait_idle([qs], timeout_cycles=20_000)
        jobs.check_all(cases)
        assert not problems, f"{len(problems)} problem(s); first: {problems[0]}"
        for c in cases[1::2]:
            assert c.entry.record.status == Status.OK, f"{c.name}: not OK"
