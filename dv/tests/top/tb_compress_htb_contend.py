"""Every compression lane asks the shared Huffman table builder for a table at the same time.

NUM_CLANES huff=dynamic jobs of the same length and kind (text, 40,000 bytes, so each cuts the
same blocks at the same token counts), lanes=1, posted on their own queues and started by
doorbells in consecutive register writes, so that their block requests reach the builder
together; then the same with huff=auto and the text-and-binary mix. A monitor samples the request
valid of every lane's builder port (``htb_lane[l].req_valid`` at the top level, the amp_htb_if
array that connects each token buffer to the builder) every core cycle and records the largest
number of lanes requesting in one cycle. Asserted: that number reaches NUM_CLANES (every lane
waited on the builder at once, so the arbiter served all of them), and each output equals the
model's byte for byte, inflates with Python's zlib, and its records match the model.
"""

import os
import sys

import cocotb
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampmodel.codes import Fmt, Huff, Level, Status  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402

JOB_BYTES = 40_000


class ReqMonitor:
    """Largest number of lanes with req_valid high in one cycle, and cycles with all high."""

    def __init__(self, dut, lanes):
        try:
            self.sigs = [dut.htb_lane[l].req_valid for l in range(lanes)]
        except (AttributeError, IndexError) as exc:
            raise AssertionError(f"cannot reach htb_lane[].req_valid at the top level: {exc}")
        self.clk = dut.core_clk_i
        self.best = 0
        self.all_cycles = 0
        self.lanes = lanes
        cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await RisingEdge(self.clk)
            await ReadOnly()
            n = sum(int(s.value) for s in self.sigs)
            self.best = max(self.best, n)
            if n == self.lanes:
                self.all_cycles += 1


@pyuvm.test()
class TbCompressHtbContend(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 1_000_000, "seed": 411, "rd_latency": 30, "wr_latency": 30}

    async def body(self):
        d = self.drv
        cfg = self.cfg
        jobs = JobFactory(self)
        mon = ReqMonitor(self.env.dut, cfg.num_clanes)
        await d.enable()
        queues = [await d.setup_queue(q, 2, msi=bool(q % 2)) for q in range(cfg.num_clanes)]
        for rnd, (huff, kind, fmt) in enumerate(((Huff.DYNAMIC, "text", Fmt.ZLIB),
                                                 (Huff.AUTO, "text_binary", Fmt.GZIP))):
            data = casegen.KINDS[kind](411 + rnd, JOB_BYTES)
            cases = []
            for k, qs in enumerate(queues):
                c = jobs.compress(qs, data, fmt, Level.FAST, huff=huff, lanes=1,
                                  src_offset=k, name=f"{huff.name}/lane{k}")
                c.entry = (await d.post(qs, [c.desc], doorbell=False))[0]
                cases.append(c)
            for qs in queues:
                await d.doorbell(qs)
            await d.wait_idle(queues, timeout_cycles=400_000)
            jobs.check_all(cases)
            for c in cases:
                assert c.entry.record.status == Status.OK, f"{c.name}: {c.entry.record.status}"
            line = (f"round {rnd} ({huff.name.lower()}): at most {mon.best} of "
                    f"{cfg.num_clanes} lanes requesting a table in one cycle, all of them in "
                    f"{mon.all_cycles} cycles")
            self.log.info("%s", line)
            print(f"[{cfg.name}] {line}", flush=True)
        assert mon.best == cfg.num_clanes, (f"at most {mon.best} lanes requested a table at "
                                            f"once; expected all {cfg.num_clanes}")
