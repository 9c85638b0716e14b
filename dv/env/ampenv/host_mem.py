"""Host memory on the AXI4 manager port: cocotbext-axi AxiRam with latency and backpressure."""

import logging
import random

import cocotb
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiBus, AxiRam
from cocotbext.axi.axi_channels import AxiBMonitor
from cocotbext.axi.memory import Memory

from .err_map import AmpErrMap
from .mem_read import AmpMemRead
from .mem_write import AmpMemWrite
from .pause import AmpPause


class AmpHostMem(AxiRam):
    """The host memory model of the top-level tests (core clock, m_axi_* port).

    An AxiRam whose read and write halves (``AmpMemRead``, ``AmpMemWrite``) keep many bursts in
    flight and answer each after the programmed latency, with random pauses on every channel
    (READY low on AW, W and AR; VALID gaps on B and R) from ``AmpPause`` generators, and an error
    map (``AmpErrMap``) for SLVERR/DECERR injection. It logs every burst with its handshake
    times, calls listeners on stored write data and on B handshakes, and checks an access
    policy: every read must lie in a readable region (rounded out to bus words) and every stored
    byte in a writable region. Protocol and policy violations are collected in ``errors``.
    """

    def __init__(self, dut, clocks, cfg, size=2 ** 48):
        self.log = logging.getLogger("cocotb.amp.mem")
        self.cfg = cfg
        self.clocks = clocks
        self.rng = random.Random(cfg.seed ^ 0x3E3)
        self.err_map = AmpErrMap()
        self.errors = []
        self.reads = []
        self.writes = []
        self.read_listeners = []
        self.write_listeners = []
        self.b_listeners = []
        self.write_done_listeners = []
        self.readable = []
        self.writable = []
        self.policy = True
        self._seq = 0
        self.write_if = None
        self.read_if = None
        Memory.__init__(self, size)
        bus = AxiBus.from_prefix(dut, "m_axi")
        clock = dut.core_clk_i
        reset = dut.core_rst_ni
        self.byte_lanes = len(bus.write.w.wdata) // 8
        self.write_if = AmpMemWrite(bus.write, clock, reset, False, self.mem, self)
        self.read_if = AmpMemRead(bus.read, clock, reset, False, self.mem, self)
        for m in (self.write_if, self.read_if):
            m.log.setLevel(logging.WARNING)
        self.b_mon = AxiBMonitor(bus.write.b, clock, reset, False)
        self.b_mon.log.setLevel(logging.WARNING)
        self._b_watch = cocotb.start_soon(self._watch_b())
        self.set_pause(cfg.pause)

    # Settings -------------------------------------------------------------------------------
    def set_pause(self, pause: dict) -> None:
        """Pause probability per channel (aw, w, b, ar, r); 0 removes the generator."""
        chans = {"aw": self.write_if.aw_channel, "w": self.write_if.w_channel,
                 "b": self.write_if.b_channel, "ar": self.read_if.ar_channel,
                 "r": self.read_if.r_channel}
        for k, ch in chans.items():
            p = pause.get(k, 0.0)
            if p > 0:
                ch.set_pause_generator(AmpPause(p, self.rng.randrange(1 << 30)))
            else:
                ch.clear_pause_generator()
                ch.pause = False

    def core_period_ps(self) -> int:
        return self.clocks.core_period_ps

    def next_seq(self) -> int:
        self._seq += 1
        return self._seq

    def allow_read(self, lo: int, size: int, label: str = "") -> None:
        self.readable.append((lo, lo + size, label))

    def allow_write(self, lo: int, size: int, label: str = "") -> None:
        self.writable.append((lo, lo + size, label))

    def error(self, msg: str) -> None:
        t = int(get_sim_time("ns"))
        self.log.error("%d ns: %s", t, msg)
        self.errors.append(f"{t} ns: {msg}")

    # Hooks of the read and write halves ---------------------------------------------------------
    def on_read_addr(self, b) -> None:
        self.reads.append(b)
        if self.policy:
            lanes = self.byte_lanes
            lo = b.start
            hi = b.end
            ok = any(lo >= r_lo - r_lo % lanes and hi <= r_hi + (-r_hi) % lanes
                     for r_lo, r_hi, _ in self.readable)
            if not ok:
                self.error(f"read burst {b.start:#x}..{b.end:#x} (id {b.axid}) outside every "
                           f"readable region")
        for f in self.read_listeners:
            f(b)

    def on_read_done(self, b) -> None:
        pass

    def on_write_addr(self, b) -> None:
        self.writes.append(b)

    def on_write_data(self, b, addr: int, data: bytes, t_ps: int) -> None:
        if self.policy:
            hi = addr + len(data)
            if not any(addr >= r_lo and hi <= r_hi for r_lo, r_hi, _ in self.writable):
                self.error(f"write of {len(data)} bytes at {addr:#x} (id {b.axid}) outside "
                           f"every writable region")
        for f in self.write_listeners:
            f(b, addr, data, t_ps)

    def on_write_done(self, b) -> None:
        for f in self.write_done_listeners:
            f(b)

    def on_reset(self) -> None:
        self.b_mon.clear()

    async def _watch_b(self):
        while True:
            rsp = await self.b_mon.recv()
            now = int(get_sim_time("ps"))
            if not self.write_if.b_sent:
                self.error(f"B handshake (bid {int(rsp.bid)}) with no B response offered")
                continue
            b = self.write_if.b_sent.popleft()
            if int(rsp.bid) != b.axid:
                self.error(f"B handshake bid {int(rsp.bid)} differs from the offered {b.axid}")
            b.t_resp = now
            for f in self.b_listeners:
                f(b)

    # Queries ------------------------------------------------------------------------------------
    def reads_in(self, lo: int, hi: int, since_ps: int = 0):
        return [b for b in self.reads if b.t_addr >= since_ps and b.overlaps(lo, hi)]

    def writes_in(self, lo: int, hi: int, since_ps: int = 0):
        return [b for b in self.writes if b.t_addr >= since_ps and b.overlaps(lo, hi)]
