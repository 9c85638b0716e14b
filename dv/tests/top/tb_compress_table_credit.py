"""A split dynamic-Huffman job whose later segment waits on its full holding buffer while other
lanes need tables from the shared table builder (known issues, "Weaknesses": a possible
deadlock between a waiting lane that requests a third table while both of its encoder's table
halves are in use and the table builder's in-order results).

Write responses come after 300 to 340 cycles (150 to 190 on bring-up), W and B are paused at
random and AW is held off now and then, so that the earlier segments' output drains slowly and
the last segment's output (more than the holding buffer: 16 KiB on bring-up, 128 KiB on the
server) fills its buffer while an earlier segment still needs tables. Incompressible data, so
that each segment's output is about its input. Bring-up: one job of 72 KiB split into two
segments over both lanes. Server: one job of 448 KiB with lanes 2, while a second queue posts
dynamic one-lane jobs of 24 KiB that take lanes as they free up (their tables are requested
while the split job's later segment waits). The split rule gives lanes 2 at most four segments
(from 5 * SEG_MIN on), issued in order to whichever lane is free, and four is the only count at
which a segment of a lanes-2 job can exceed the server's holding buffer: the last segment holds
312/1024 of the job, 139,776 bytes at 448 KiB. huff=dynamic, level fast.

Checks: every job completes within ``BOUND`` core cycles of its doorbell (a deadlock shows as a
time-out with the jobs still pending); records against the model (scoreboard); outputs byte for
byte against the model and by Python's zlib; the split job was cut into ``SEGS`` segments (two
on bring-up, four on the server; model and this project's reading of the split rule agree) and
the model's output of its last segment is larger than the holding buffer. The test passes if
the design never deadlocks here; it guards the fix either way.
"""

import os
import sys

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampenv.dvq_queues import now_ps  # noqa: E402
from ampmodel.codes import Fmt, Huff, Level  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402
from compress_split import segment_count  # noqa: E402

BOUND = {"server": 300_000, "bringup": 300_000}
HOLD = {"server": 128 * 1024, "bringup": 16 * 1024}  # output holding buffer per lane
JOB_KIB = {"server": 448, "bringup": 72}  # the split job's length
SEGS = {"server": 4, "bringup": 2}  # its segment count under the split rule, lanes 2


@pyuvm.test()
class TbCompressTableCredit(AmpBaseTest):
    def settings(self):
        # Bring-up has 4 writes outstanding: 150-cycle write responses already halve its write
        # rate against the two lanes' output.
        wr = 300 if os.environ.get("AMP_CONFIG", "server") == "server" else 150
        return {"cycle_budget": 700_000, "seed": 2741, "rd_latency": 60, "wr_latency": wr,
                "wr_jitter": 40, "pause": {"aw": 0.1, "w": 0.3, "b": 0.2, "ar": 0.0, "r": 0.0}}

    async def body(self):
        d = self.drv
        jobs = JobFactory(self)
        nq = self.cfg.num_queues
        server = self.cfg.name == "server"
        await d.enable()
        qa = await d.setup_queue(6 % nq, 4, msi=True)
        data = casegen.KINDS["incompressible"](2741, JOB_KIB[self.cfg.name] * 1024)
        split = jobs.compress(qa, data, Fmt.ZLIB, Level.FAST, Huff.DYNAMIC, lanes=2,
                              cap=len(data) + len(data) // 8 + 4096, name="split dynamic")
        (split.entry,) = await d.post(qa, [split.desc])
        t0 = now_ps()
        segs = len(split.entry.expected.detail.segments)
        want = SEGS[self.cfg.name]
        assert segs == want == segment_count(self.cfg, len(data), 2), (
            f"test construction: the job is cut into {segs} segments, expected {want}")
        last = len(split.entry.expected.detail.seg_streams[segs - 1])
        assert last > HOLD[self.cfg.name], (
            f"test construction: the last segment's output of {last} bytes fits the holding "
            f"buffer")
        others = []
        if server:
            qb = await d.setup_queue(7, 4, msi=False)
            others = [jobs.compress(qb, casegen.KINDS["text_binary"](2800 + k, 24 * 1024),
                                    Fmt.GZIP, Level.FAST, Huff.DYNAMIC, lanes=1, cap=32768,
                                    name=f"one-lane dynamic {k}") for k in range(8)]
            await jobs.post(qb, others)
        queues = list(self.sb.queues.values())
        await d.wait_jobs(queues, timeout_cycles=BOUND[self.cfg.name])
        cycles = (split.entry.t_record_ps - t0) // self.clocks.core_period_ps
        self.log.info("split dynamic job of %d bytes: %d output bytes, record %d cycles after "
                      "the doorbell (bound %d)", len(data), split.entry.record.bytes_produced,
                      cycles, BOUND[self.cfg.name])
        await d.wait_idle(queues, timeout_cycles=10_000)
        jobs.check_all([split] + others)
