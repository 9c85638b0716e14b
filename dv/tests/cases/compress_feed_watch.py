"""Monitor of the compression lanes' inputs at the top level, for figures of the top-level tests.

``FeedWatch`` samples, once per core cycle after the clock edge, every lane's segment command
(``mlane_seg[l]``: the match lane takes a segment) and its byte port (``mlane_bytes[l]``: the
prime and segment bytes the lane searches). Per lane it keeps the segments taken, in order, as
``SegFeed`` (the command's ``seg_start``, ``seg_len`` and ``prime_len``, the time the command
was taken, and the time of the segment's final byte beat, the one with ``last``): the final
beat is the last input of that segment's search. Times are simulation times in ps. The fields
are read from the packed ``seg_cmd_t`` (rtl/pkg, amp_pkg), whose bit positions ``dvh_credit``
names.
"""

from dataclasses import dataclass
from typing import List, Optional

import cocotb
from ampenv.dvq_queues import now_ps
from cocotb.triggers import ReadOnly, RisingEdge
from dvh_credit import SEG_START_LSB

SEG_LEN_LSB = SEG_START_LSB - 32
PRIME_LEN_LSB = SEG_START_LSB - 64
MASK32 = 0xFFFF_FFFF


@dataclass
class SegFeed:
    lane: int
    seg_start: int
    seg_len: int
    prime_len: int
    t_cmd: int  # time (ps) the match lane took the command
    t_last: Optional[int] = None  # time (ps) of the final byte beat
    beats: int = 0  # byte beats taken
    nbytes: int = 0  # bytes taken (prime and segment)


class FeedWatch:
    def __init__(self, dut, lanes: int):
        self.clk = dut.core_clk_i
        self.lanes = lanes
        try:
            self.sig = [dict(
                cv=dut.mlane_seg[l].valid, cr=dut.mlane_seg[l].ready, cmd=dut.mlane_seg[l].cmd,
                bv=dut.mlane_bytes[l].valid, br=dut.mlane_bytes[l].ready,
                bn=dut.mlane_bytes[l].nbytes, bl=dut.mlane_bytes[l].last)
                for l in range(lanes)]
        except (AttributeError, IndexError) as exc:
            raise AssertionError(f"cannot reach mlane_seg[] / mlane_bytes[] at the top level: "
                                 f"{exc}")
        self.segs: List[SegFeed] = []
        self.open: List[List[SegFeed]] = [[] for _ in range(lanes)]  # commands not yet ended
        cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await RisingEdge(self.clk)
            await ReadOnly()
            t = now_ps()
            for l, s in enumerate(self.sig):
                # A command before the beats of the same cycle: a beat belongs to the oldest
                # segment of the lane not yet ended.
                if int(s["cv"].value) and int(s["cr"].value):
                    cmd = int(s["cmd"].value)
                    f = SegFeed(l, (cmd >> SEG_START_LSB) & MASK32, (cmd >> SEG_LEN_LSB) & MASK32,
                                (cmd >> PRIME_LEN_LSB) & MASK32, t)
                    self.segs.append(f)
                    self.open[l].append(f)
                if int(s["bv"].value) and int(s["br"].value):
                    q = self.open[l]
                    if not q:
                        raise AssertionError(f"lane {l}: byte beat at {t} ps with "
                                             f"no segment command taken")
                    q[0].beats += 1
                    q[0].nbytes += int(s["bn"].value)
                    if int(s["bl"].value):
                        q[0].t_last = t
                        q.pop(0)

    def since(self, t_ps: int) -> List[SegFeed]:
        """Segments whose command was taken at or after ``t_ps``, in the order taken."""
        return [f for f in self.segs if f.t_cmd >= t_ps]
