"""R-channel beat log of the AXI4 manager port: the time and address of every read data beat.

``AmpRBeatMonitor(dut, mem)`` samples the R handshake every core cycle and assigns each beat to
its burst through the memory's AR log (AXI keeps read order per ID), so that a test can count
the beats that carried bytes of an address range in a time window: ``beats_in(lo, hi, t0, t1)``
and ``times_in(lo, hi)``. ``errors`` lists beats that matched no outstanding burst.
"""

from collections import defaultdict, deque

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge
from cocotb.utils import get_sim_time


class AmpRBeatMonitor:
    def __init__(self, dut, mem):
        self.dut = dut
        self.by_id = defaultdict(deque)
        self.beats = []  # (time_ps, beat start address, beat bytes)
        self.errors = []
        mem.read_listeners.append(self._on_ar)
        self._task = cocotb.start_soon(self._run())

    def _on_ar(self, b):
        self.by_id[b.axid].append([b, 0])

    async def _run(self):
        d = self.dut
        while True:
            await RisingEdge(d.core_clk_i)
            await ReadOnly()
            if not (int(d.m_axi_rvalid.value) and int(d.m_axi_rready.value)):
                continue
            rid = int(d.m_axi_rid.value)
            q = self.by_id.get(rid)
            if not q:
                self.errors.append(f"R beat with id {rid} and no burst outstanding")
                continue
            entry = q[0]
            b, n = entry
            entry[1] += 1
            if entry[1] == b.length:
                q.popleft()
            self.beats.append((get_sim_time("ps"), b.start + n * b.size, b.size))

    def times_in(self, lo: int, hi: int):
        """Times of the beats that carried bytes of [lo, hi)."""
        return [t for t, a, n in self.beats if a < hi and lo < a + n]

    def beats_in(self, lo: int, hi: int, t0: float, t1: float) -> int:
        """Beats carrying bytes of [lo, hi) with t0 <= time <= t1."""
        return sum(1 for t, a, n in self.beats if t0 <= t <= t1 and a < hi and lo < a + n)

    def all_beats_in(self, t0: float, t1: float) -> int:
        return sum(1 for t, _, _ in self.beats if t0 <= t <= t1)
