"""Output placement past the holding buffers: split jobs whose later segments produce more output
than their lane's holding buffer keeps while the earlier segments run, so that the overflow goes
to the provisional region of the destination and the compaction path moves it to its final
place through the read and write DMA.

A segment's offset in the destination is known only when every earlier segment has ended; until
then it writes into its lane's holding buffer and, once that is full, provisionally into the
destination (architecture, "Multi-lane output placement"). Random bytes under huff=auto (stored
blocks, output about the size of the input) and under huff=fixed (9 bits a byte, more than the
input) make that overflow certain for a segment that runs while a long segment before it is
still running: 160 KiB jobs, lanes 4 (two lanes on bring-up), and one text job under dynamic
Huffman for a mix of held and direct output.

Checks: each record against the model (scoreboard), each output byte for byte against the
model's stream and inflated by Python's zlib, nothing written outside [dst, dst + cap) (memory
policy) or past the stream (guard pattern). The compaction path is recognised on the bus: read
bursts inside a job's own destination (only compaction reads a destination back). On bring-up,
whose holding buffers are small (large jobs force the overflow there), such reads are required
for every random-byte job; on server the figure is printed (its holding buffers are sized so that
the 512 KiB target job needs no read-back).
"""

import os
import sys

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampmodel.codes import Fmt, Huff, Level, Status  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402

JOB_BYTES = 160 * 1024


@pyuvm.test()
class TbCompressCompaction(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 2_000_000, "seed": 391, "rd_latency": 60, "wr_latency": 60,
                "reorder": True}

    async def body(self):
        d = self.drv
        cfg = self.cfg
        jobs = JobFactory(self)
        await d.enable()
        qs = await d.setup_queue(0, 3, msi=True)
        cases = [
            jobs.compress(qs, casegen.incompressible(1, JOB_BYTES), Fmt.GZIP, Level.FAST,
                          huff=Huff.AUTO, lanes=4, prime=4096, dst_offset=13,
                          name="random/auto"),
            jobs.compress(qs, casegen.incompressible(2, JOB_BYTES - 777), Fmt.RAW, Level.FAST,
                          huff=Huff.FIXED, lanes=4, prime=0, dst_offset=40,
                          name="random/fixed"),
            jobs.compress(qs, casegen.text(3, JOB_BYTES), Fmt.ZLIB, Level.DEFAULT,
                          huff=Huff.DYNAMIC, lanes=0, prime=32768, name="text/dynamic"),
        ]
        for c in cases:
            await jobs.post(qs, [c])
            await d.wait_idle([qs], timeout_cycles=1_000_000)
        jobs.check_all(cases)
        problems = []
        for c in cases:
            assert c.entry.record.status == Status.OK, f"{c.name}: {c.entry.record.status}"
            back = self.mem.reads_in(c.dst, c.dst + c.cap)
            nbytes = sum(b.end - b.start for b in back)
            line = (f"{c.name}: {len(c.entry.expected.detail.segments)} segments, "
                    f"{c.entry.record.bytes_produced} bytes out, destination read back by "
                    f"{len(back)} bursts ({nbytes} bytes)")
            self.log.info("%s", line)
            print(f"[{cfg.name}] {line}", flush=True)
            if cfg.name == "bringup" and c.name.startswith("random") and not back:
                problems.append(f"{c.name}: no compaction read of the destination")
        assert not problems, "; ".join(problems)
