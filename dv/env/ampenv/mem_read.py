"""Read side of the host memory: AR/R with programmed latency, reordering and error injection."""

import cocotb
from cocotb.triggers import Event, Timer
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiRamRead
from cocotbext.axi.constants import AxiBurstType

from .burst import AmpBurst


class AmpMemRead(AxiRamRead):
    """cocotbext-axi AxiRamRead with many bursts in flight, each answered after a latency.

    The AR receiver takes every AR as soon as the channel's pause generator lets it, stamps it,
    and schedules its data ``rd_latency`` (+ jitter) core cycles later; the R server sends the
    beats of due bursts in AR order, or, with ``reorder``, picks at random among due bursts that
    are the oldest of their ID (AXI4 keeps order per ID only). Beats overlapping an error range
    return that response with zero data. A reset drops every burst in flight.
    """

    def __init__(self, bus, clock, reset, reset_active_level, mem, host):
        self.host = host
        self._pending = []
        self._wake = Event()
        self._serve_cr = None
        super().__init__(bus, clock, reset, reset_active_level, mem=mem)

    def _handle_reset(self, state):
        super()._handle_reset(state)
        if state:
            if self._serve_cr is not None:
                self._serve_cr.cancel()
                self._serve_cr = None
            self._pending.clear()
        elif self._serve_cr is None:
            self._serve_cr = cocotb.start_soon(self._serve())

    async def _process_read(self):
        host = self.host
        while True:
            ar = await self.ar_channel.recv()
            now = int(get_sim_time("ps"))
            size = 2 ** int(ar.arsize)
            b = AmpBurst(is_write=False, axid=int(ar.arid), addr=int(ar.araddr),
                         length=int(ar.arlen) + 1, size=size, t_addr=now, seq=host.next_seq(),
                         qos=int(getattr(ar, "arqos", 0)))
            if int(ar.arburst) != AxiBurstType.INCR:
                host.error(f"read burst type {int(ar.arburst)} at {b.addr:#x} is not INCR")
            if size > self.byte_lanes:
                host.error(f"read burst size {size} wider than the bus at {b.addr:#x}")
                size = b.size = self.byte_lanes
            lat = host.cfg.rd_latency
            if host.cfg.rd_jitter:
                host_rng = host.rng
                lat += host_rng.randint(0, host.cfg.rd_jitter)
            b.due = now + lat * host.core_period_ps()
            host.on_read_addr(b)
            self._pending.append(b)
            self._wake.set()

    def _pick(self, now):
        """The burst to send next and the time it is due."""
        if not self.host.cfg.reorder:
            return self._pending[0]
        seen = set()
        heads = []
        for b in self._pending:
            if b.axid not in seen:
                seen.add(b.axid)
                heads.append(b)
        due = [b for b in heads if b.due <= now]
        if due:
            return self.host.rng.choice(due)
        return min(heads, key=lambda b: b.due)

    async def _serve(self):
        host = self.host
        while True:
            if not self._pending:
                self._wake.clear()
                await self._wake.wait()
                continue
            now = int(get_sim_time("ps"))
            b = self._pick(now)
            if b.due > now:
                await Timer(b.due - now, unit="ps")
                continue
            self._pending.remove(b)
            cur = b.start
            for n in range(b.length):
                word = cur - cur % self.byte_lanes
                r = self.r_channel._transaction_obj()
                r.rid = b.axid
                r.rlast = n == b.length - 1
                resp = host.err_map.lookup(cur, word + self.byte_lanes - cur, is_write=False)
                if resp:
                    data = bytes(self.byte_lanes)
                    b.resp = b.resp or resp
                else:
                    data = self.read(word, self.byte_lanes)
                r.rresp = resp
                r.rdata = int.from_bytes(data, "little")
                await self.r_channel.send(r)
                cur += b.size
            b.t_data = int(get_sim_time("ps"))
            host.on_read_done(b)
