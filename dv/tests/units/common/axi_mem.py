"""AXI4 subordinate memory model for the unit benches of the read and write DMA.

The model serves one AXI4 manager port of the DUT from a sparse byte memory whose background
contents are a function of the seed and the address, so expected data come from the model's
own contents and never from the DUT.

Read side (AR/R): every accepted burst gets a latency drawn from [lat_min, lat_max]; bursts
whose latency has passed return in random order across IDs, optionally with their beats
interleaved, with random gaps in RVALID. Write side (AW/W/B): random AWREADY and WREADY
backpressure, B responses in random order after a random latency, random gaps in BVALID.
Responses: any beat (read) or burst (write) that touches a poisoned byte range returns that
range's response (SLVERR or DECERR).

Protocol rules the model checks on every handshake (the specification's bus rules): INCR
bursts, LEN at most 7, full-width SIZE, no 4 KiB crossing, AxCACHE 0011, AxPROT 000, AxQOS 0,
AxLOCK 0, unique IDs among the outstanding bursts of a direction, at most OUTSTANDING bursts
outstanding (and, where the bench names address regions per port, at most the port's share),
payload stable while VALID waits for READY, WLAST on the last beat of each burst, strobes only
inside the burst and only on bytes of a stream window that the bench opened. Each violation is
recorded in ``violations``; the bench fails the test when the list is not empty.

Timing convention: signals read right after a rising clock edge hold the values sampled by
that edge; values written then take effect for the next edge.
"""

import heapq
import random

from cocotb.triggers import RisingEdge

RESP_OKAY = 0
RESP_EXOKAY = 1
RESP_SLVERR = 2
RESP_DECERR = 3
RESP_NAMES = {0: "OKAY", 1: "EXOKAY", 2: "SLVERR", 3: "DECERR"}

PAGE_BYTES = 4096
AXI_BOUNDARY = 4096
MAX_BEATS = 8
BURST_INCR = 1
CACHE_EXPECTED = 0b0011
PROT_EXPECTED = 0
QOS_EXPECTED = 0
LOCK_EXPECTED = 0
ADDR_MASK = (1 << 48) - 1
MAX_VIOLATIONS = 50


class SparseMemory:
    """Byte memory in 4 KiB pages; an untouched page holds seeded background bytes."""

    def __init__(self, seed):
        self._seed = seed
        self._pages = {}

    def background(self, addr, nbytes):
        """Background contents (as after reset of the model), independent of later writes."""
        out = bytearray()
        while nbytes > 0:
            page, off = divmod(addr, PAGE_BYTES)
            take = min(nbytes, PAGE_BYTES - off)
            out += self._background_page(page)[off:off + take]
            addr += take
            nbytes -= take
        return bytes(out)

    def _background_page(self, page):
        return random.Random((self._seed << 40) ^ (page * 0x9E3779B97F4A7C15)).randbytes(
            PAGE_BYTES)

    def _page(self, page):
        buf = self._pages.get(page)
        if buf is None:
            buf = bytearray(self._background_page(page))
            self._pages[page] = buf
        return buf

    def read(self, addr, nbytes):
        out = bytearray()
        while nbytes > 0:
            page, off = divmod(addr, PAGE_BYTES)
            take = min(nbytes, PAGE_BYTES - off)
            out += self._page(page)[off:off + take]
            addr += take
            nbytes -= take
        return bytes(out)

    def write(self, addr, data):
        pos = 0
        while pos < len(data):
            page, off = divmod(addr + pos, PAGE_BYTES)
            take = min(len(data) - pos, PAGE_BYTES - off)
            self._page(page)[off:off + take] = data[pos:pos + take]
            pos += take

    def write_byte(self, addr, value):
        page, off = divmod(addr, PAGE_BYTES)
        self._page(page)[off] = value


class TimingConfig:
    """Latency and backpressure of the model; probabilities are per cycle."""

    def __init__(self, lat_min=2, lat_max=40, a_ready_prob=0.8, r_gap_prob=0.1,
                 w_ready_prob=0.8, b_gap_prob=0.2, b_lat_min=1, b_lat_max=30,
                 reorder=True, interleave=True):
        self.lat_min = lat_min
        self.lat_max = lat_max
        self.a_ready_prob = a_ready_prob
        self.r_gap_prob = r_gap_prob
        self.w_ready_prob = w_ready_prob
        self.b_gap_prob = b_gap_prob
        self.b_lat_min = b_lat_min
        self.b_lat_max = b_lat_max
        self.reorder = reorder
        self.interleave = interleave

    @classmethod
    def fast(cls, latency):
        """Fixed latency, no backpressure, in-order acceptance: for throughput measurements."""
        return cls(lat_min=latency, lat_max=latency, a_ready_prob=1.0, r_gap_prob=0.0,
                   w_ready_prob=1.0, b_gap_prob=0.0, b_lat_min=latency, b_lat_max=latency,
                   reorder=True, interleave=False)


class _Subordinate:
    """Shared parts of the read and write sides: clock, cycle count, checks, poison, regions."""

    def __init__(self, dut, mem, data_bytes, outstanding, seed, timing, log, name):
        self.dut = dut
        self.mem = mem
        self.data_bytes = data_bytes
        self.size = data_bytes.bit_length() - 1
        self.outstanding_limit = outstanding
        self.rng = random.Random(seed)
        self.timing = timing
        self.log = log
        self.name = name
        self.cycle = 0
        self.violations = []
        self.poison = []  # (lo, hi, resp): bytes [lo, hi)
        self.regions = []  # (lo, hi, port): address regions owned by requester ports
        self.port_limits = None  # per-port share of outstanding bursts, when regions are named
        self.outstanding = {}  # id -> burst
        self.port_outstanding = {}
        self.max_outstanding = 0
        self.cycles_at_limit = 0
        self.times_limit_reached = 0
        self.port_max_outstanding = {}
        self.port_times_at_share = {}
        self.bursts = 0
        self.bytes_moved = 0
        self.running = False
        self.require_aligned = False
        self.block_bytes = AXI_BOUNDARY  # bursts stay inside one aligned block of this size
        self.id_limit = 1 << 6
        # (LOCK, CACHE, PROT, QOS) expected for a burst of a port (None: port unknown)
        self.expected_attr = lambda port: (LOCK_EXPECTED, CACHE_EXPECTED, PROT_EXPECTED,
                                           QOS_EXPECTED)

    # -- checks -----------------------------------------------------------------------------
    def violation(self, msg):
        text = f"{self.name} cycle {self.cycle}: {msg}"
        if len(self.violations) < MAX_VIOLATIONS:
            self.log.error(text)
        self.violations.append(text)

    def check_addr_channel(self, kind, axid, addr, alen, size, burst, lock, cache, prot, qos,
                           port):
        """The address-channel rules of the specification; returns the burst's byte range."""
        db = self.data_bytes
        if burst != BURST_INCR:
            self.violation(f"{kind} id {axid} addr {addr:#x}: BURST {burst} is not INCR")
        if alen > MAX_BEATS - 1:
            self.violation(f"{kind} id {axid} addr {addr:#x}: LEN {alen} above 7")
        if size != self.size:
            self.violation(f"{kind} id {axid} addr {addr:#x}: SIZE {size}, full width is "
                           f"{self.size}")
        if self.require_aligned and addr % db:
            self.violation(f"{kind} id {axid} addr {addr:#x}: address not aligned to {db}")
        if axid >= self.id_limit:
            self.violation(f"{kind} id {axid}: ID outside 0 .. {self.id_limit - 1}")
        want = self.expected_attr(port)
        if want is not None and (lock, cache, prot, qos) != want:
            self.violation(f"{kind} id {axid} addr {addr:#x} port {port}: LOCK {lock} CACHE "
                           f"{cache:#06b} PROT {prot:#05b} QOS {qos:#x}, expected LOCK {want[0]} "
                           f"CACHE {want[1]:#06b} PROT {want[2]:#05b} QOS {want[3]:#x}")
        base = addr - addr % db
        end = base + (alen + 1) * db  # exclusive
        if base // AXI_BOUNDARY != (end - 1) // AXI_BOUNDARY:
            self.violation(f"{kind} id {axid} addr {addr:#x} len {alen}: burst crosses a 4 KiB "
                           f"boundary")
        elif base // self.block_bytes != (end - 1) // self.block_bytes:
            self.violation(f"{kind} id {axid} addr {addr:#x} len {alen}: burst crosses a "
                           f"{self.block_bytes}-byte block boundary")
        if end - 1 > ADDR_MASK:
            self.violation(f"{kind} id {axid} addr {addr:#x}: burst passes the 48-bit space")
        if axid in self.outstanding:
            self.violation(f"{kind} id {axid} addr {addr:#x}: ID already outstanding (burst "
                           f"at {self.outstanding[axid].addr:#x} not complete)")
        return base, end

    def port_of(self, addr):
        for lo, hi, port in self.regions:
            if lo <= addr < hi:
                return port
        return None

    def count_issue(self, burst):
        self.outstanding[burst.id] = burst
        self.bursts += 1
        n = len(self.outstanding)
        burst.outstanding_after = n
        if n > self.outstanding_limit:
            self.violation(f"{n} bursts outstanding, limit {self.outstanding_limit}")
        if n > self.max_outstanding:
            self.max_outstanding = n
        if n == self.outstanding_limit:
            self.times_limit_reached += 1
        port = burst.port
        if port is not None:
            k = self.port_outstanding.get(port, 0) + 1
            self.port_outstanding[port] = k
            self.port_max_outstanding[port] = max(self.port_max_outstanding.get(port, 0), k)
            if self.port_limits is not None:
                if k > self.port_limits[port]:
                    self.violation(f"port {port}: {k} bursts outstanding, share "
                                   f"{self.port_limits[port]}")
                if k == self.port_limits[port]:
                    self.port_times_at_share[port] = self.port_times_at_share.get(port, 0) + 1

    def count_retire(self, burst):
        del self.outstanding[burst.id]
        if burst.port is not None:
            self.port_outstanding[burst.port] -= 1

    def poison_resp(self, lo, hi):
        """Response for the bytes [lo, hi): the first poisoned range that overlaps, else OKAY."""
        for plo, phi, resp in self.poison:
            if plo < hi and lo < phi:
                return resp
        return RESP_OKAY

    def add_poison(self, lo, hi, resp):
        self.poison.append((lo, hi, resp))

    def clear_poison(self):
        self.poison = []

    def coverage_summary(self):
        return {
            "bursts": self.bursts,
            "max_outstanding": self.max_outstanding,
            "limit": self.outstanding_limit,
            "times_limit_reached": self.times_limit_reached,
            "cycles_at_limit": self.cycles_at_limit,
            "port_max_outstanding": dict(sorted(self.port_max_outstanding.items())),
            "port_times_at_share": dict(sorted(self.port_times_at_share.items())),
        }


class _ReadBurst:
    __slots__ = ("id", "addr", "base", "beats", "next_beat", "ready_cycle", "port", "resps",
                 "accept_cycle", "seq", "outstanding_after", "done_cycle")

    def __init__(self, axid, addr, base, beats, port, accept_cycle, seq):
        self.id = axid
        self.addr = addr
        self.base = base
        self.beats = beats
        self.next_beat = 0
        self.ready_cycle = 0
        self.port = port
        self.resps = []
        self.accept_cycle = accept_cycle
        self.seq = seq
        self.outstanding_after = 0
        self.done_cycle = None


class AxiReadSubordinate(_Subordinate):
    """AR/R side. Start with ``start()`` after reset; ``stop()`` ends the clocked loop."""

    def __init__(self, dut, clock, mem, data_bytes, outstanding, seed, timing, log):
        super().__init__(dut, mem, data_bytes, outstanding, seed, timing, log, "axi-read")
        self.clk = clock.clk
        self.now = clock.now
        self._h = {n: getattr(dut, "m_axi_" + n) for n in (
            "arid", "araddr", "arlen", "arsize", "arburst", "arlock", "arcache", "arprot",
            "arqos", "arvalid", "arready", "rid", "rdata", "rresp", "rlast", "rvalid",
            "rready")}
        self.pending = []  # heap of (ready_cycle, seq, burst)
        self.ready = []  # bursts whose latency has passed
        self.current = None  # burst whose beats are being returned without interleaving
        self.error_beats = []  # (cycle, id, beat address, resp) of every error beat returned
        self.ar_log = []  # (cycle, id, addr, len, port) of every accepted burst
        self.latency_override = None  # callable(burst) -> latency, for directed tests
        self.ar_hook = None  # callable(burst) on every accepted AR, for bench checks
        self.rready_always = False  # the specification keeps RREADY high out of reset
        self.burst_list = []
        self._seq = 0
        self._task = None

    @staticmethod
    def drive_idle(dut):
        """Subordinate outputs idle (for the reset phase, before start())."""
        for n in ("arready", "rvalid", "rid", "rdata", "rresp", "rlast"):
            getattr(dut, "m_axi_" + n).value = 0

    def start(self):
        import cocotb
        self.running = True
        h = self._h
        h["arready"].value = 0
        h["rvalid"].value = 0
        h["rid"].value = 0
        h["rdata"].value = 0
        h["rresp"].value = 0
        h["rlast"].value = 0
        self._task = cocotb.start_soon(self._run())

    def stop(self):
        self.running = False
        if self._task is not None:
            self._task.cancel()
            self._task = None

    def idle(self):
        return not self.outstanding

    def reset_state(self):
        """The subordinate is reset with the DUT: bursts in flight and logs are dropped."""
        self.stop()
        self.outstanding = {}
        self.port_outstanding = {}
        self.pending = []
        self.ready = []
        self.current = None
        self.burst_list = []
        self.ar_log = []
        AxiReadSubordinate.drive_idle(self.dut)

    def _accept_ar(self, payload):
        axid, addr, alen, size, burst, lock, cache, prot, qos = payload
        port = self.port_of(addr)
        base, end = self.check_addr_channel("AR", axid, addr, alen, size, burst, lock, cache,
                                            prot, qos, port)
        self._seq += 1
        b = _ReadBurst(axid, addr, base, alen + 1, port, self.cycle, self._seq)
        db = self.data_bytes
        for i in range(b.beats):
            lo = base + i * db
            b.resps.append(self.poison_resp(max(lo, addr), lo + db))
        t = self.timing
        if self.latency_override is not None:
            lat = self.latency_override(b)
        else:
            lat = self.rng.randint(t.lat_min, t.lat_max)
        b.ready_cycle = self.cycle + lat
        self.count_issue(b)
        self.burst_list.append(b)
        self.ar_log.append((self.cycle, axid, addr, alen, port))
        if self.ar_hook is not None:
            self.ar_hook(b)
        heapq.heappush(self.pending, (b.ready_cycle, b.seq, b))

    def _choose(self):
        """Burst whose next beat goes out this cycle, or None."""
        t = self.timing
        if self.current is not None and not t.interleave:
            return self.current
        if not self.ready:
            return None
        if t.reorder:
            return self.ready[self.rng.randrange(len(self.ready))]
        return min(self.ready, key=lambda b: b.seq)

    async def _run(self):
        h = self._h
        t = self.timing
        rng = self.rng
        db = self.data_bytes
        arready = 0
        rvalid = 0
        shown = None  # burst whose beat is on the R channel
        ar_hold = None
        while True:
            await RisingEdge(self.clk)
            self.cycle = self.now()
            if len(self.outstanding) == self.outstanding_limit:
                self.cycles_at_limit += 1
            # Address channel: handshake at this edge, stability while waiting.
            if int(h["arvalid"].value):
                payload = (int(h["arid"].value), int(h["araddr"].value), int(h["arlen"].value),
                           int(h["arsize"].value), int(h["arburst"].value),
                           int(h["arlock"].value), int(h["arcache"].value),
                           int(h["arprot"].value), int(h["arqos"].value))
                if ar_hold is not None and payload != ar_hold:
                    self.violation(f"AR payload changed while waiting for ARREADY: {ar_hold} "
                                   f"-> {payload}")
                if arready:
                    self._accept_ar(payload)
                    ar_hold = None
                else:
                    ar_hold = payload
            elif ar_hold is not None:
                self.violation("ARVALID dropped before ARREADY")
                ar_hold = None
            # Data channel: the beat shown is taken at this edge when RREADY is high.
            rready = int(h["rready"].value)
            if self.rready_always and not rready:
                self.violation("RREADY low out of reset")
            if rvalid and rready:
                b = shown
                beat_addr = b.base + b.next_beat * db
                resp = b.resps[b.next_beat]
                if resp != RESP_OKAY:
                    self.error_beats.append((self.cycle, b.id, beat_addr, resp))
                b.next_beat += 1
                self.bytes_moved += db
                if b.next_beat == b.beats:
                    b.done_cycle = self.cycle
                    self.ready.remove(b)
                    self.count_retire(b)
                    if self.current is b:
                        self.current = None
                else:
                    self.current = b
                rvalid = 0
                shown = None
            # Bursts whose latency has passed become ready.
            while self.pending and self.pending[0][0] <= self.cycle:
                self.ready.append(heapq.heappop(self.pending)[2])
            # Next beat, unless a beat is still waiting for RREADY (it must stay).
            if not rvalid:
                b = None
                if rng.random() >= t.r_gap_prob:
                    b = self._choose()
                if b is not None:
                    beat_addr = b.base + b.next_beat * db
                    h["rid"].value = b.id
                    h["rdata"].value = int.from_bytes(self.mem.read(beat_addr, db), "little")
                    h["rresp"].value = b.resps[b.next_beat]
                    h["rlast"].value = int(b.next_beat == b.beats - 1)
                    h["rvalid"].value = 1
                    rvalid = 1
                    shown = b
                else:
                    h["rvalid"].value = 0
            new_arready = int(rng.random() < t.a_ready_prob)
            if new_arready != arready:
                h["arready"].value = new_arready
                arready = new_arready


class StreamWindow:
    """A write stream's window [lo, hi) as the bench opened it, with what the DUT wrote."""

    def __init__(self, lo, hi, name):
        self.lo = lo
        self.hi = hi
        self.name = name
        self.counts = bytearray(max(hi - lo, 0))
        self.bursts = []  # write bursts that wrote a byte of this window
        self.first_w_cycle = None
        self.last_w_cycle = None

    def written_bytes(self):
        return sum(1 for c in self.counts if c)


class _WriteBurst:
    __slots__ = ("id", "addr", "base", "beats", "beats_seen", "port", "resp", "aw_cycle",
                 "b_ready_cycle", "b_cycle", "windows", "last_w_cycle", "seq",
                 "outstanding_after")

    def __init__(self, axid, addr, base, beats, port, aw_cycle, seq):
        self.id = axid
        self.addr = addr
        self.base = base
        self.beats = beats
        self.beats_seen = 0
        self.port = port
        self.resp = RESP_OKAY
        self.aw_cycle = aw_cycle
        self.b_ready_cycle = None
        self.b_cycle = None
        self.windows = []
        self.last_w_cycle = None
        self.seq = seq
        self.outstanding_after = 0


class AxiWriteSubordinate(_Subordinate):
    """AW/W/B side. W beats may arrive before their AW; they are matched in AW order."""

    def __init__(self, dut, clock, mem, data_bytes, outstanding, seed, timing, log):
        super().__init__(dut, mem, data_bytes, outstanding, seed, timing, log, "axi-write")
        self.clk = clock.clk
        self.now = clock.now
        self.bready_always = False  # the specification keeps BREADY high out of reset
        self.burst_list = []
        self._h = {n: getattr(dut, "m_axi_" + n) for n in (
            "awid", "awaddr", "awlen", "awsize", "awburst", "awlock", "awcache", "awprot",
            "awqos", "awvalid", "awready", "wdata", "wstrb", "wlast", "wvalid", "wready",
            "bid", "bresp", "bvalid", "bready")}
        self.windows = []
        self.aw_queue = []  # bursts waiting for W beats, in AW order
        self.w_queue = []  # W beats waiting for their AW: (cycle, data, strb, last)
        self.b_pending = []  # bursts complete in W, waiting for their B latency
        self.aw_log = []  # (cycle, id, addr, len, port)
        self.b_log = []  # (cycle, id, resp)
        self.w_beats = 0
        self.bytes_written = 0
        self.empty_strobe_beats = 0
        self._seq = 0
        self._task = None

    @staticmethod
    def drive_idle(dut):
        """Subordinate outputs idle (for the reset phase, before start())."""
        for n in ("awready", "wready", "bvalid", "bid", "bresp"):
            getattr(dut, "m_axi_" + n).value = 0

    def start(self):
        import cocotb
        self.running = True
        h = self._h
        h["awready"].value = 0
        h["wready"].value = 0
        h["bvalid"].value = 0
        h["bid"].value = 0
        h["bresp"].value = 0
        self._task = cocotb.start_soon(self._run())

    def stop(self):
        self.running = False
        if self._task is not None:
            self._task.cancel()
            self._task = None

    def idle(self):
        return not self.outstanding and not self.w_queue

    def reset_state(self):
        """The subordinate is reset with the DUT: bursts in flight, windows and logs dropped."""
        self.stop()
        self.outstanding = {}
        self.port_outstanding = {}
        self.aw_queue = []
        self.w_queue = []
        self.b_pending = []
        self.windows = []
        self.burst_list = []
        self.aw_log = []
        AxiWriteSubordinate.drive_idle(self.dut)

    def open_window(self, lo, hi, name):
        w = StreamWindow(lo, hi, name)
        self.windows.append(w)
        return w

    def close_window(self, w):
        self.windows.remove(w)

    def _window_of(self, addr):
        for w in self.windows:
            if w.lo <= addr < w.hi:
                return w
        return None

    def _accept_aw(self, payload):
        axid, addr, alen, size, burst, lock, cache, prot, qos = payload
        port = self.port_of(addr)
        base, end = self.check_addr_channel("AW", axid, addr, alen, size, burst, lock, cache,
                                            prot, qos, port)
        self._seq += 1
        b = _WriteBurst(axid, addr, base, alen + 1, port, self.cycle, self._seq)
        self.count_issue(b)
        self.burst_list.append(b)
        self.aw_log.append((self.cycle, axid, addr, alen, b.port))
        self.aw_queue.append(b)

    def _apply_w(self, b, cycle, data, strb, last):
        db = self.data_bytes
        i = b.beats_seen
        beat_base = b.base + i * db
        is_last = i == b.beats - 1
        if bool(last) != is_last:
            self.violation(f"AW id {b.id} addr {b.addr:#x}: WLAST {last} on beat {i} of "
                           f"{b.beats}")
        if strb == 0:
            self.empty_strobe_beats += 1
        lane = 0
        s = strb
        resp = b.resp
        while s:
            if s & 1:
                a = beat_base + lane
                if a < b.addr:
                    self.violation(f"AW id {b.id} addr {b.addr:#x}: strobe on byte {a:#x} "
                                   f"below the burst address")
                w = self._window_of(a)
                if w is None:
                    self.violation(f"write of byte {a:#x} outside every open stream window "
                                   f"(AW id {b.id} addr {b.addr:#x} beat {i})")
                else:
                    w.counts[a - w.lo] += 1
                    if w.first_w_cycle is None:
                        w.first_w_cycle = cycle
                    w.last_w_cycle = cycle
                    if b not in w.bursts:
                        w.bursts.append(b)
                        b.windows.append(w)
                self.mem.write_byte(a, (data >> (8 * lane)) & 0xFF)
                self.bytes_written += 1
                if resp == RESP_OKAY:
                    resp = self.poison_resp(a, a + 1)
            s >>= 1
            lane += 1
        b.resp = resp
        b.beats_seen += 1
        b.last_w_cycle = cycle
        if b.beats_seen == b.beats:
            self.aw_queue.pop(0)
            t = self.timing
            b.b_ready_cycle = self.cycle + self.rng.randint(t.b_lat_min, t.b_lat_max)
            self.b_pending.append(b)

    async def _run(self):
        h = self._h
        t = self.timing
        rng = self.rng
        awready = 0
        wready = 0
        bvalid = 0
        shown = None
        aw_hold = None
        w_hold = None
        while True:
            await RisingEdge(self.clk)
            self.cycle = self.now()
            if len(self.outstanding) == self.outstanding_limit:
                self.cycles_at_limit += 1
            if int(h["awvalid"].value):
                payload = (int(h["awid"].value), int(h["awaddr"].value), int(h["awlen"].value),
                           int(h["awsize"].value), int(h["awburst"].value),
                           int(h["awlock"].value), int(h["awcache"].value),
                           int(h["awprot"].value), int(h["awqos"].value))
                if aw_hold is not None and payload != aw_hold:
                    self.violation(f"AW payload changed while waiting for AWREADY: {aw_hold} "
                                   f"-> {payload}")
                if awready:
                    self._accept_aw(payload)
                    aw_hold = None
                else:
                    aw_hold = payload
            elif aw_hold is not None:
                self.violation("AWVALID dropped before AWREADY")
                aw_hold = None
            if int(h["wvalid"].value):
                strb = int(h["wstrb"].value)
                data = int(h["wdata"].value)
                last = int(h["wlast"].value)
                if w_hold is not None:
                    hd, hs, hl = w_hold
                    if hs != strb or hl != last or not _same_strobed(hd, data, strb,
                                                                    self.data_bytes):
                        self.violation("W payload changed while waiting for WREADY")
                if wready:
                    self.w_beats += 1
                    self.w_queue.append((self.cycle, data, strb, last))
                    w_hold = None
                else:
                    w_hold = (data, strb, last)
            elif w_hold is not None:
                self.violation("WVALID dropped before WREADY")
                w_hold = None
            while self.w_queue and self.aw_queue:
                cyc, data, strb, last = self.w_queue.pop(0)
                self._apply_w(self.aw_queue[0], cyc, data, strb, last)
            bready = int(h["bready"].value)
            if self.bready_always and not bready:
                self.violation("BREADY low out of reset")
            if bvalid and bready:
                b = shown
                b.b_cycle = self.cycle
                self.b_log.append((self.cycle, b.id, b.resp))
                self.count_retire(b)
                self.b_pending.remove(b)
                bvalid = 0
                shown = None
            if not bvalid:
                ready = [b for b in self.b_pending if b.b_ready_cycle <= self.cycle]
                if ready and rng.random() >= t.b_gap_prob:
                    b = ready[rng.randrange(len(ready))] if t.reorder else min(
                        ready, key=lambda x: x.seq)
                    h["bid"].value = b.id
                    h["bresp"].value = b.resp
                    h["bvalid"].value = 1
                    bvalid = 1
                    shown = b
                else:
                    h["bvalid"].value = 0
            new_awready = int(rng.random() < t.a_ready_prob)
            if new_awready != awready:
                h["awready"].value = new_awready
                awready = new_awready
            new_wready = int(rng.random() < t.w_ready_prob)
            if new_wready != wready:
                h["wready"].value = new_wready
                wready = new_wready


def _same_strobed(a, b, strb, data_bytes):
    mask = 0
    for lane in range(data_bytes):
        if (strb >> lane) & 1:
            mask |= 0xFF << (8 * lane)
    return (a & mask) == (b & mask)
