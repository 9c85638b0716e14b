"""Which inflate lane ran which job, and a wait for records that does not stop at a mismatch.

``LaneWatch`` samples the queue manager's inflate-lane ports ``ijob[l]`` (interface instances at
the top level, valid/ready) and keeps, per queue, the lanes of the handshakes in order. Jobs of
one queue are handed over in ring order and NOP and invalid descriptors are never dispatched
(queue manager page, "Dispatch"), so on a queue that holds only valid decompress jobs the k-th
handshake of the queue is its k-th job. A test uses it to check that a job ran where its
construction put it (a free lane is the lowest one, same page).

``wait_records`` waits until every posted job of the queues has its record and MSI without
failing at the first scoreboard mismatch, so that every job of a phase completes and every
mismatch is logged; the test's final ``wait_idle`` then fails on them.
"""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time


class LaneWatch:
    """Handshakes of ``ijob[l]``: per queue, the lanes in dispatch order."""

    def __init__(self, dut, lanes: int):
        try:
            self.sig = [(dut.ijob[l].valid, dut.ijob[l].ready, dut.ijob[l].qid)
                        for l in range(lanes)]
        except (AttributeError, IndexError) as exc:
            raise AssertionError(f"cannot reach ijob[] at the top level: {exc}")
        self.clk = dut.core_clk_i
        self.by_queue = {}
        cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await RisingEdge(self.clk)
            await ReadOnly()
            for lane, (v, r, q) in enumerate(self.sig):
                if int(v.value) and int(r.value):
                    self.by_queue.setdefault(int(q.value), []).append(lane)

    def count(self, q: int) -> int:
        """Jobs of queue ``q`` handed to a lane so far."""
        return len(self.by_queue.get(q, []))

    def lane(self, q: int, k: int):
        """Lane of the k-th dispatched job of queue ``q`` (None when not yet dispatched)."""
        lanes = self.by_queue.get(q, [])
        return lanes[k] if k < len(lanes) else None

    async def wait_dispatched(self, q: int, n: int, period_ps: int, timeout_cycles: int):
        """Wait until queue ``q`` has had ``n`` jobs dispatched; fail on time-out."""
        t_end = int(get_sim_time("ps")) + timeout_cycles * period_ps
        while self.count(q) < n:
            if int(get_sim_time("ps")) > t_end:
                raise AssertionError(f"queue {q}: {self.count(q)} jobs dispatched after "
                                     f"{timeout_cycles} cycles, expected {n}")
            await Timer(4 * period_ps, unit="ps")


async def wait_records(test, queues, timeout_cycles: int) -> None:
    """Wait until the scoreboard has every record and MSI of the queues' posted jobs (a
    time-out fails); mismatches found meanwhile stay recorded for the final checks."""
    drv = test.drv
    period = test.clocks.core_period_ps
    t_end = int(get_sim_time("ps")) + timeout_cycles * period
    while any(drv.outstanding(qs) for qs in queues):
        if int(get_sim_time("ps")) > t_end:
            raise AssertionError(f"time-out after {timeout_cycles} core cycles waiting for "
                                 f"records; {drv.pending_summary()}")
        await Timer(16 * period, unit="ps")
