"""Compression throughput of one split job, the requirements' target case: 512 KiB of the
text-and-binary mix, level fast, prime 8K, lanes 4 (two lanes on bring-up), 200-cycle read and
write latency, no backpressure, measured from the doorbell (the accept of the QTAIL write on
AXI4-Lite) to the record's last W beat, in input bytes per core cycle.

This module runs huff=fixed and prints its figure in both configurations (the requirements
state their 27 B/cycle target for huff=dynamic, which tb_compress_throughput asserts). For
information the test also prints the compression ratio of the output beside Python's zlib at
levels 1 and 6 on the same bytes (raw Deflate, 32 KiB window). The record is checked against
the model and the output byte for byte and by zlib.
"""

import os
import sys
import zlib

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampmodel.codes import Fmt, Huff, Level, Status  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402

JOB_BYTES = 512 * 1024
HUFF = Huff.FIXED
TARGET_BYTES_PER_CYCLE = None  # no target stated for huff=fixed
LATENCY = 200


@pyuvm.test()
class TbCompressThroughputFixed(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 600_000, "seed": 403, "rd_latency": LATENCY,
                "wr_latency": LATENCY}

    async def body(self):
        d = self.drv
        cfg = self.cfg
        jobs = JobFactory(self)
        await d.enable()
        qs = await d.setup_queue(0, 2, msi=False)
        data = casegen.text_binary(401, JOB_BYTES)
        c = jobs.compress(qs, data, Fmt.RAW, Level.FAST, huff=HUFF, lanes=4, prime=8192,
                          name=f"throughput/{HUFF.name}")
        await jobs.post(qs, [c])
        await d.wait_idle([qs], timeout_cycles=400_000)
        jobs.check_all([c])
        e = c.entry
        assert e.record.status == Status.OK, f"{c.name}: {e.record.status}"
        cycles = self.clocks.core_cycles(e.t_record_ps - self.reg.accept_ps(e.doorbell))
        rate = JOB_BYTES / cycles
        size = e.record.bytes_produced
        segs = e.expected.detail.segments
        line = (f"512 KiB mix, fast, prime 8K, lanes 4 ({len(segs)} segments), huff="
                f"{HUFF.name.lower()}, {LATENCY}-cycle memory: doorbell to record {cycles:.0f} "
                f"cycles = {rate:.2f} input B/cycle; output {size} bytes")
        self.log.info("%s", line)
        print(f"[{cfg.name}] {line}", flush=True)
        z = {lvl: len(zlib.compress(data, lvl, wbits=-15)) for lvl in (1, 6)}
        line = (f"compression ratio on the 512 KiB mix, huff={HUFF.name.lower()}: "
                f"{JOB_BYTES / size:.3f}; zlib level 1 {JOB_BYTES / z[1]:.3f}, level 6 "
                f"{JOB_BYTES / z[6]:.3f} (information)")
        self.log.info("%s", line)
        print(f"[{cfg.name}] {line}", flush=True)
        if cfg.name == "server" and TARGET_BYTES_PER_CYCLE is not None:
            assert rate >= TARGET_BYTES_PER_CYCLE, (
                f"huff={HUFF.name.lower()}: {rate:.2f} input B/cycle, target "
                f"{TARGET_BYTES_PER_CYCLE}")
