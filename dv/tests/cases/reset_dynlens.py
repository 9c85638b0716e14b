"""Stimulus and timing helpers of the top-level test of a context save in phase DYN_LENS soon
after a core reset (dv/tests/top/tb_inflate_reset_dynlens.py).

``dynlens_cut`` picks a byte cut inside the code lengths of a stream's one dynamic block from
the model's parse and checks, on the record the model saves for a first job ending there, that
the case is the one wanted: phase DYN_LENS of a dynamic block with code lengths read. The
record it returns is the model's (``inflate_stream.inflate_job``), computed here apart from the
scoreboard's prediction. ``first_write_ps`` gives the AW handshake of the first write burst into
an address range after a time, from the host memory's log. ``LaneEndWatch`` samples, per inflate
lane, the write DMA's writer ports of amp_top that the lane uses (interface instances
``wr[p]``, in amp_top's port order: records, MSI, one per compression lane, one per inflate
lane for its output, one per inflate lane for its context save): the cycles of the output
stream's status handshakes and of the context stream's opens. A lane forms a job's result when
its output stream's status returns, and a job without ``flag_last`` whose result is OK goes on
to its context save (inflate lane page, "Job control"): the status handshake is when the save
is due.
"""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge
from cocotb.utils import get_sim_time

from ampmodel.codes import Status
from ampmodel.inflate_ctx import DYN_LENS, FLAG_DYNAMIC, PHASE_NAMES, record_fields
from ampmodel.inflate_stream import inflate_job, parse

CODE_LEN = (0x080, 316)  # offset and size of code_len in the context record (formats page)
LENS_FIELD = "cl_sym"  # the model's parse names each code-length symbol so


def dynlens_cut(stream: bytes, fmt, frac: float, name: str):
    """(cut, record): a byte cut just past the start of the code-length symbol at fraction
    ``frac`` of the block's code-length symbols, and the model's record for a first job
    (``flag_first``, not ``flag_last``) that ends at the cut."""
    if not 0.0 < frac < 1.0:
        raise ValueError(f"{name}: fraction {frac} is not inside the code lengths")
    f = parse(stream, fmt)
    names = [n for n, _, _ in f]
    assert names.count("block_header") == 1 and names.count("HLIT_HDIST_HCLEN") == 1, (
        f"{name}: not one dynamic block")
    spans = [a for n, a, _ in f if n == LENS_FIELD]
    assert len(spans) >= 4, f"{name}: {len(spans)} code-length symbols"
    a = spans[int(len(spans) * frac)]
    cut = a // 8 + 1
    r, rec = inflate_job(stream[:cut], fmt, first=True, last=False)
    assert r.status == Status.OK and rec is not None, f"{name}: the model saves no record"
    fl = record_fields(rec)
    assert fl["phase"] == DYN_LENS and fl["flags"] & FLAG_DYNAMIC, (
        f"{name}: cut {cut} gives phase {PHASE_NAMES[fl['phase']]}, flags {fl['flags']:#x}, "
        "not DYN_LENS of a dynamic block")
    lens = rec[CODE_LEN[0]:CODE_LEN[0] + CODE_LEN[1]]
    assert any(lens), f"{name}: cut {cut}: the model's record holds no code length"
    return cut, rec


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
