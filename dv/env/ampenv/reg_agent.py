"""Register agent: AXI4-Lite manager on s_axil_* (register clock)."""

import logging
import random

import cocotb
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiLiteBus
from cocotbext.axi.axil_channels import AxiLiteAWMonitor, AxiLiteWMonitor

from . import regs
from .axil_read import AmpAxilRead
from .axil_write import AmpAxilWrite
from .pause import AmpPause

RESP_NAME = {0: "OKAY", 1: "EXOKAY", 2: "SLVERR", 3: "DECERR", None: "none (reset)"}


class AmpRegAgent:
    """Single-word register reads and writes with their responses.

    ``read``/``write`` return the raw result (data and response; None when a reset flushed
    the access). ``read_ok``/``write_ok``/``expect`` raise AssertionError on any other response
    or value. Write accept times (the later of the AW and W handshakes, in ps) are kept per
    write, in issue order, for latency measurements: ``write`` returns its index in
    ``accept_ps``.
    """

    def __init__(self, dut, cfg):
        self.log = logging.getLogger("cocotb.amp.reg")
        bus = AxiLiteBus.from_prefix(dut, "s_axil")
        clock = dut.reg_clk_i
        reset = dut.reg_rst_ni
        self.wr = AmpAxilWrite(bus.write, clock, reset, False, on_reset=self._on_reset)
        self.rd = AmpAxilRead(bus.read, clock, reset, False)
        for m in (self.wr, self.rd):
            m.log.setLevel(logging.WARNING)
        self._aw_mon = AxiLiteAWMonitor(bus.write.aw, clock, reset, False)
        self._w_mon = AxiLiteWMonitor(bus.write.w, clock, reset, False)
        self._aw_ps = []
        self._w_ps = []
        self._issued = 0
        cocotb.start_soon(self._watch(self._aw_mon, self._aw_ps))
        cocotb.start_soon(self._watch(self._w_mon, self._w_ps))
        self.rng = random.Random(cfg.seed ^ 0xA11)
        self.set_pause(cfg.axil_pause)

    def set_pause(self, p: float) -> None:
        """VALID gaps on AW, W, AR and READY low on B, R with probability p."""
        chans = (self.wr.aw_channel, self.wr.w_channel, self.wr.b_channel, self.rd.ar_channel,
                 self.rd.r_channel)
        for ch in chans:
            if p > 0:
                ch.set_pause_generator(AmpPause(p, self.rng.randrange(1 << 30)))
            else:
                ch.clear_pause_generator()
                ch.pause = False

    async def _watch(self, mon, times):
        while True:
            await mon.recv()
            times.append(int(get_sim_time("ps")))

    def _on_reset(self, state):
        if state:
            # Accesses flushed by the reset never complete their handshakes: pad so that index
            # k keeps naming the k-th write issued.
            for times in (self._aw_ps, self._w_ps):
                del times[self._issued:]
                times.extend([None] * (self._issued - len(times)))
            self._aw_mon.clear()
            self._w_mon.clear()

    def accept_ps(self, k: int):
        """Time the k-th write was accepted (both AW and W handshakes), or None."""
        if k >= len(self._aw_ps) or k >= len(self._w_ps):
            return None
        a = self._aw_ps[k]
        w = self._w_ps[k]
        if a is None or w is None:
            return None
        return max(a, w)

    # Raw accesses ------------------------------------------------------------------------------
    async def read(self, addr: int):
        """(data, resp), or (None, None) when a reset flushed the read."""
        r = await self.rd.read_word(addr)
        if r is None:
            return None, None
        return r

    async def write(self, addr: int, value: int, strb: int = 0xF):
        """(resp, index); resp None when a reset flushed the write."""
        k = self._issued
        self._issued += 1
        resp = await self.wr.write_word(addr, value, strb)
        return resp, k

    # Checked accesses --------------------------------------------------------------------------
    async def read_ok(self, addr: int) -> int:
        data, resp = await self.read(addr)
        assert resp == regs.OKAY, (f"read {addr:#06x}: response {RESP_NAME.get(resp, resp)}, "
                                   f"expected OKAY")
        return data

    async def write_ok(self, addr: int, value: int) -> int:
        resp, k = await self.write(addr, value)
        assert resp == regs.OKAY, (f"write {addr:#06x} = {value:#010x}: response "
                                   f"{RESP_NAME.get(resp, resp)}, expected OKAY")
        return k

    async def expect(self, addr: int, value: int, mask: int = 0xFFFFFFFF, what: str = ""):
        data = await self.read_ok(addr)
        assert data & mask == value & mask, (f"{what or hex(addr)}: read {data:#010x}, "
                                             f"expected {value & mask:#010x} (mask {mask:#x})")
        return data

    async def expect_resp_read(self, addr: int, resp_exp: int, data_exp=None, what: str = ""):
        data, resp = await self.read(addr)
        assert resp == resp_exp, (f"{what or 'read'} {addr:#06x}: response "
                                  f"{RESP_NAME.get(resp, resp)}, expected "
                                  f"{RESP_NAME[resp_exp]}")
        if data_exp is not None:
            assert data == data_exp, (f"{what or 'read'} {addr:#06x}: data {data:#010x} with "
                                      f"{RESP_NAME[resp_exp]}, expected {data_exp:#010x}")
        return data

    async def expect_resp_write(self, addr: int, value: int, resp_exp: int, strb: int = 0xF,
                                what: str = ""):
        resp, _ = await self.write(addr, value, strb)
        assert resp == resp_exp, (f"{what or 'write'} {addr:#06x} = {value:#010x} strb "
                                  f"{strb:#x}: response {RESP_NAME.get(resp, resp)}, expected "
                                  f"{RESP_NAME[resp_exp]}")

    async def read_cycle(self):
        """64-bit cycle counter: CYCLE_LO then CYCLE_HI, with the issue and response times."""
        t0 = int(get_sim_time("ps"))
        lo = await self.read_ok(regs.CYCLE_LO)
        t1 = int(get_sim_time("ps"))
        hi = await self.read_ok(regs.CYCLE_HI)
        return (hi << 32) | lo, t0, t1
