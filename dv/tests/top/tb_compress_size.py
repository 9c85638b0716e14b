"""Output size of a split job against the same job on one lane: the requirements' target is that
lanes=4 with prime=32K stays within 3 % of lanes=1.

Both jobs compress the same 512 KiB of the text-and-binary mix with level fast and huff=dynamic
(the throughput target's settings; the requirements name no Huffman mode for this figure). The
split job, lanes=4 prime=32K (two lanes on bring-up, with the prime clamped to its 4 KiB
window), runs on the engine and is checked against the model byte for byte and by zlib. The
lanes=1 size is the reference model's stream of the same job: a 512 KiB lanes=1 job costs
65,536 cycles of simulation on one lane (over three minutes of wall time), and the engine's
lanes=1 output equals the model's byte for byte in every other test (tb_compress_rate runs the
same 512 KiB lanes=1 on the engine). Printed: both sizes and the difference; asserted in both
configurations: the split output at most 3 % larger than the lanes=1 stream.
"""

import os
import sys

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampmodel.codes import Fmt, Huff, Level, Status  # noqa: E402
from compress_jobs import JobFactory, model_result  # noqa: E402

JOB_BYTES = 512 * 1024
TARGET = 0.03


@pyuvm.test()
class TbCompressSize(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 800_000, "seed": 402, "rd_latency": 40, "wr_latency": 40}

    async def body(self):
        d = self.drv
        cfg = self.cfg
        jobs = JobFactory(self)
        await d.enable()
        qs = await d.setup_queue(0, 2, msi=False)
        data = casegen.text_binary(401, JOB_BYTES)
        split = jobs.compress(qs, data, Fmt.RAW, Level.FAST, huff=Huff.DYNAMIC, lanes=4,
                              prime=32768, name="size/lanes4 prime32K")
        await jobs.post(qs, [split])
        await d.wait_idle([qs], timeout_cycles=600_000)
        jobs.check_all([split])
        assert split.entry.record.status == Status.OK, f"{split.entry.record.status}"
        whole = model_result(cfg, data, Fmt.RAW, Level.FAST, Huff.DYNAMIC, lanes=1)
        n4 = split.entry.record.bytes_produced
        n1 = whole.bytes_produced
        nseg = len(split.entry.expected.detail.segments)
        line = (f"512 KiB mix, fast, dynamic: lanes 4 prime 32K ({nseg} segments) {n4} bytes "
                f"(engine), lanes 1 {n1} bytes (model): {100 * (n4 / n1 - 1):+.2f} % (target "
                f"within {100 * TARGET:.0f} %)")
        self.log.info("%s", line)
        print(f"[{cfg.name}] {line}", flush=True)
        assert n4 <= (1 + TARGET) * n1, line
