"""Write side of the host memory: AW/W/B with programmed B latency and error injection."""

from collections import deque

import cocotb
from cocotb.triggers import Event, Timer
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiRamWrite
from cocotbext.axi.constants import AxiBurstType

from .burst import AmpBurst


class AmpMemWrite(AxiRamWrite):
    """cocotbext-axi AxiRamWrite with many bursts in flight and a B latency.

    Three processes: the AW receiver stamps each AW at its handshake; the W process stores the
    beats of each burst in AW order (strobed bytes only; beats overlapping an error range are not
    stored and the burst's B carries the error) and schedules its B ``wr_latency`` (+ jitter) core
    cycles after the last beat; the B server sends due B responses in order, or, with
    ``reorder``, at random among due bursts that are the oldest of their ID. The B handshake
    time is taken by the host memory's B monitor. A reset drops every burst in flight.
    """

    def __init__(self, bus, clock, reset, reset_active_level, mem, host):
        self.host = host
        self._aw = deque()
        self._aw_event = Event()
        self._pending_b = []
        self._b_wake = Event()
        self.b_sent = deque()  # bursts whose B was queued, in order, awaiting the handshake
        self._aw_cr = None
        self._b_cr = None
        super().__init__(bus, clock, reset, reset_active_level, mem=mem)

    def _handle_reset(self, state):
        super()._handle_reset(state)
        if state:
            for cr in (self._aw_cr, self._b_cr):
                if cr is not None:
                    cr.cancel()
            self._aw_cr = None
            self._b_cr = None
            self._aw.clear()
            self._pending_b.clear()
            self.b_sent.clear()
            self.host.on_reset()
        else:
            if self._aw_cr is None:
                self._aw_cr = cocotb.start_soon(self._receive_aw())
            if self._b_cr is None:
                self._b_cr = cocotb.start_soon(self._serve_b())

    async def _receive_aw(self):
        host = self.host
        while True:
            aw = await self.aw_channel.recv()
            now = int(get_sim_time("ps"))
            size = 2 ** int(aw.awsize)
            b = AmpBurst(is_write=True, axid=int(aw.awid), addr=int(aw.awaddr),
                         length=int(aw.awlen) + 1, size=size, t_addr=now, seq=host.next_seq(),
                         qos=int(getattr(aw, "awqos", 0)))
            if int(aw.awburst) != AxiBurstType.INCR:
                host.error(f"write burst type {int(aw.awburst)} at {b.addr:#x} is not INCR")
            if size > self.byte_lanes:
                host.error(f"write burst size {size} wider than the bus at {b.addr:#x}")
                b.size = self.byte_lanes
            host.on_write_addr(b)
            self._aw.append(b)
            self._aw_event.set()

    async def _process_write(self):
        host = self.host
        lanes = self.byte_lanes
        while True:
            while not self._aw:
                self._aw_event.clear()
                await self._aw_event.wait()
            b = self._aw.popleft()
            cur = b.addr
            for n in range(b.length):
                w = await self.w_channel.recv()
                now = int(get_sim_time("ps"))
                word = cur - cur % lanes
                strb = int(w.wstrb)
                data = int(w.wdata).to_bytes(lanes, "little")
                last = int(w.wlast)
                if last != (n == b.length - 1):
                    host.error(f"WLAST={last} on beat {n} of a {b.length}-beat burst at "
                               f"{b.addr:#x}")
                # Only the bytes of the beat's transfer window may carry strobes.
                lo = cur - word
                hi = (cur - cur % b.size) - word + b.size
                for i in range(lanes):
                    if strb >> i & 1 and not lo <= i < hi:
                        host.error(f"WSTRB {strb:#x} outside the transfer of beat {n} at "
                                   f"{b.addr:#x}")
                        break
                resp = host.err_map.lookup(word + lo, hi - lo, is_write=True)
                if resp:
                    b.resp = b.resp or resp
                else:
                    i = 0
                    while i < lanes:
                        if strb >> i & 1:
                            j = i
                            while j < lanes and strb >> j & 1:
                                j += 1
                            piece = data[i:j]
                            self.write(word + i, piece)
                            b.writes.append((word + i, piece))
                            host.on_write_data(b, word + i, piece, now)
                            i = j
                        else:
                            i += 1
                cur = (cur - cur % b.size) + b.size
            b.t_data = int(get_sim_time("ps"))
            lat = host.cfg.wr_latency
            if host.cfg.wr_jitter:
                lat += host.rng.randint(0, host.cfg.wr_jitter)
            b.due = b.t_data + lat * host.core_period_ps()
            host.on_write_done(b)
            self._pending_b.append(b)
            self._b_wake.set()

    def _pick(self, now):
        if not self.host.cfg.reorder:
            return self._pending_b[0]
        seen = set()
        heads = []
        for b in self._pending_b:
            if b.axid not in seen:
                seen.add(b.axid)
                heads.append(b)
        due = [b for b in heads if b.due <= now]
        if due:
            return self.host.rng.choice(due)
        return min(heads, key=lambda b: b.due)

    async def _serve_b(self):
        while True:
            if not self._pending_b:
                self._b_wake.clear()
                await self._b_wake.wait()
                continue
            now = int(get_sim_time("ps"))
            b = self._pick(now)
            if b.due > now:
                await Timer(b.due - now, unit="ps")
                continue
            self._pending_b.remove(b)
            rsp = self.b_channel._transaction_obj()
            rsp.bid = b.axid
            rsp.bresp = b.resp
            self.b_sent.append(b)
            await self.b_channel.send(rsp)
