"""Stimulus and timing helpers of the top-level test of a context save in phase DYN_LENS soon
after a core reset (dv/tests/top/tb_inflate_reset_dynlens.py).

``code_len_diff`` lists the code lengths in which two context records differ.
``first_write_ps`` gives the AW handshake of the first write burst into an address range after a
time, from the host memory's log. ``LaneEndWatch`` samples, per inflate lane, the write DMA's
writer ports of amp_top that the lane uses (interface instances ``wr[p]``, in amp_top's port
order: records, MSI, one per compression lane, one per inflate lane for its output, one per
inflate lane for its context save): the cycles of the output stream's status handshakes and of
the context stream's opens. A lane forms a job's result when
its output stream's status returns, and a job without ``flag_last`` whose result is OK goes on
to its context save (inflate lane page, "Job control"): the status handshake is when the save
is due.
"""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge
from cocotb.utils import get_sim_time

from inflate_jobs import CODE_LEN


def code_len_diff(want: bytes, got: bytes) -> str:
    """The code_len bytes that differ between two records, as ``k: want/got`` (the first 12)."""
    off, n = CODE_LEN
    bad = [k for k in range(n) if want[off + k] != got[off + k]]
    if not bad:
        return "code_len equal"
    items = ", ".join(f"{k}: {want[off + k]}/{got[off + k]}" for k in bad[:12])
    return f"{len(bad)} code_len byte(s) differ (k: model/design) {items}"


def first_write_ps(mem, lo: int, hi: int, since_ps: int):
    """AW handshake time (ps) of the first write burst into [lo, hi) at or after ``since_ps``,
    or None when there is none."""
    writes = mem.writes_in(lo, hi, since_ps)
    return min(b.t_addr for b in writes) if writes else None


class LaneEndWatch:
    """Per inflate lane: times (ps) of the output stream's status handshakes and of the context
    stream's opens (time, address)."""

    def __init__(self, dut, cfg):
        out0 = 2 + cfg.num_clanes  # the first inflate lane's output port of amp_top
        ctx0 = out0 + cfg.num_ilanes  # the first inflate lane's context-save port
        try:
            self.sig = [(dut.wr[out0 + l].sts_valid, dut.wr[out0 + l].sts_ready,
                         dut.wr[ctx0 + l].open_valid, dut.wr[ctx0 + l].open_ready,
                         dut.wr[ctx0 + l].open_addr) for l in range(cfg.num_ilanes)]
        except (AttributeError, IndexError) as exc:
            raise AssertionError(f"cannot reach the inflate lanes' wr[] ports at the top: {exc}")
        self.clk = dut.core_clk_i
        self.status = [[] for _ in self.sig]
        self.opens = [[] for _ in self.sig]
        cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await RisingEdge(self.clk)
            await ReadOnly()
            t = int(get_sim_time("ps"))
            for lane, (sv, sr, ov, orr, oa) in enumerate(self.sig):
                if int(sv.value) and int(sr.value):
                    self.status[lane].append(t)
                if int(ov.value) and int(orr.value):
                    self.opens[lane].append((t, int(oa.value)))

    def first_status(self, lane: int, since_ps: int):
        """The lane's first output status handshake at or after ``since_ps`` (None: none)."""
        return next((t for t in self.status[lane] if t >= since_ps), None)

    def first_open(self, lane: int, addr: int, since_ps: int):
        """The lane's first context stream open at ``addr`` at or after ``since_ps``."""
        return next((t for t, a in self.opens[lane] if t >= since_ps and a == addr), None)
