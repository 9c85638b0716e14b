"""pyuvm environment of the write DMA unit bench: writer port agent, scoreboard, memory model.

Everything expected here comes from the stream parameters (address, capacity, bytes) and from
the memory model; nothing is read back from the DUT's internals. The rules checked are those
of the writer port interface header and of the write DMA page of the specification.
"""

import os
import random
from collections import deque

from cocotb.triggers import ClockCycles, Event, RisingEdge, Timer
from cocotb.handle import Immediate
from pyuvm import uvm_component, uvm_env

from axi_mem import RESP_DECERR, RESP_NAMES, RESP_OKAY, RESP_SLVERR, SparseMemory
from axi_mem import AxiWriteSubordinate, TimingConfig
from tb_util import Packed, SimClock, reset

ADDR_W = 48
LEN_W = 32
TAG_W = 4
STREAM_SLOTS = 4  # streams of a port open or waiting for their status (specification)
PRIO_STREAM_SLOTS = 16  # the same for a port of PRIORITY_PORTS (specification)
WQ_DEPTH = 4  # bursts granted but not started on W (specification)
MIN_AW_LATENCY = 5  # cycles from the closing data handshake to AWVALID (specification)
AW_CACHE = 0b0010
AW_PROT = 0b010
QOS_PRIORITY = 0xF
QOS_DATA = 0x0


def cfg_int(name, default):
    return int(os.environ.get(name, str(default)), 0)


def expected_bursts(addr, written, data_bytes):
    """(AWADDR, AWLEN) of every burst of a stream: its bytes cut at each 8-word block."""
    block = 8 * data_bytes
    out = []
    lo = addr
    end = addr + written
    while lo < end:
        hi = min(end, (lo // block + 1) * block)
        base = lo - lo % data_bytes
        words = (hi - 1) // data_bytes - base // data_bytes + 1
        out.append((base, words - 1, lo, hi))
        lo = hi
    return out


def make_beats(nbytes, data_bytes, rng, mode="random", zero_prob=0.1, empty_close_prob=0.1):
    """Bytes per beat of a stream of nbytes; the last entry is the closing beat."""
    if mode == "full":
        beats = [data_bytes] * (nbytes // data_bytes)
        rem = nbytes % data_bytes
        if rem or not beats:
            beats.append(rem)
        return beats
    beats = []
    left = nbytes
    while left > 0:
        if rng.random() < zero_prob:
            beats.append(0)
            continue
        n = min(left, rng.randint(1, data_bytes))
        beats.append(n)
        left -= n
    if not beats or rng.random() < empty_close_prob:
        beats.append(0)
    return beats


class WrStream:
    """One stream as the bench gives it, and what the DUT did with it."""

    def __init__(self, port, addr, cap, data, beats, name=""):
        assert sum(beats) == len(data)
        self.port = port
        self.addr = addr
        self.cap = cap
        self.data = data
        self.beats = beats
        self.name = name or f"p{port}@{addr:#x}"
        self.written = min(len(data), cap)
        self.overflow = len(data) > cap
        self.window = None
        self.bi = 0  # next beat to give
        self.given = 0
        self.beat_cycles = []  # (cycle, bytes given so far) per accepted beat
        self.open_cycle = None
        self.close_cycle = None
        self.first_sts_cycle = None
        self.sts_cycle = None
        self.status = None
        self.done = Event()
        self.early_data = False

    def __repr__(self):
        return (f"stream {self.name} addr {self.addr:#x} cap {self.cap} bytes {len(self.data)} "
                f"beats {len(self.beats)}")


class _PortState:
    def __init__(self):
        self.queue = deque()
        self.opening = None  # stream whose open is presented
        self.cur = None  # open stream (after the open handshake)
        self.awaiting = deque()  # opened streams waiting for their status, in open order
        self.dat_shown = False
        self.full_exp = 0
        self.full_mismatch = False
        self.bytes_given = 0
        self.sts_ready = 1


class WrPortsAgent(uvm_component):
    """Drives the open and data channels of every writer port and takes the statuses."""

    def setup(self, env):
        self.env = env
        dut = env.dut
        n = env.nports
        db = env.data_bytes
        cnt_w = (db).bit_length()
        self.n = n
        self.db = db
        self.clock = env.clock
        self.rng = random.Random(env.seed ^ 0x5EED)
        self.ports = [_PortState() for _ in range(n)]
        self.open_valid = Packed(dut.open_valid_i, n, 1)
        self.open_addr = Packed(dut.open_addr_i, n, ADDR_W)
        self.open_cap = Packed(dut.open_cap_i, n, LEN_W)
        self.open_tag = Packed(dut.open_tag_i, n, TAG_W)
        self.dat_valid = Packed(dut.dat_valid_i, n, 1)
        self.dat_data = Packed(dut.dat_data_i, n, 8 * db)
        self.dat_nbytes = Packed(dut.dat_nbytes_i, n, cnt_w)
        self.dat_last = Packed(dut.dat_last_i, n, 1)
        self.sts_ready = Packed(dut.sts_ready_i, n, 1)
        self.sts_bytes = Packed(dut.sts_bytes_o, n, LEN_W)
        self.sts_resp = Packed(dut.sts_resp_o, n, 2)
        self.h_open_ready = dut.open_ready_o
        self.h_dat_ready = dut.dat_ready_o
        self.h_dat_full = dut.dat_full_o
        self.h_sts_valid = dut.sts_valid_o
        self.h_sts_overflow = dut.sts_overflow_o
        self.h_sts_err = dut.sts_err_o
        self.h_evt = dut.evt_burst_o
        self.open_gap = 0.2
        self.data_gap = 0.2
        self.sts_ready_prob = 0.8
        self.early_data_prob = 0.3
        self.evt_count = [0] * n
        self.completed = []
        self.violations = env.violations
        for pk in (self.open_valid, self.open_addr, self.open_cap, self.open_tag,
                   self.dat_valid, self.dat_data, self.dat_nbytes, self.dat_last,
                   self.sts_ready):
            pk.flush()

    def violation(self, msg):
        self.env.violation(f"writer cycle {self.clock.now()}: {msg}")

    def submit(self, stream):
        stream.window = self.env.mem_model.open_window(stream.addr, stream.addr + stream.cap,
                                                       stream.name)
        self.ports[stream.port].queue.append(stream)
        return stream

    def busy(self, port=None):
        ports = self.ports if port is None else [self.ports[port]]
        return any(st.queue or st.opening or st.cur or st.awaiting for st in ports)

    def bytes_given(self):
        return [st.bytes_given for st in self.ports]

    def reset_state(self):
        """Reset of the DUT: every stream given so far is dropped, outputs go idle."""
        for p, st in enumerate(self.ports):
            streams = list(st.queue) + list(st.awaiting) + ([st.opening] if st.opening else [])
            for s in streams:
                if s.status is None:
                    s.status = "reset"
                    s.done.set()
            given = st.bytes_given
            self.ports[p] = _PortState()
            self.ports[p].bytes_given = given
        for pk in (self.open_valid, self.dat_valid, self.sts_ready):
            for p in range(self.n):
                pk.set(p, 0)
        for pk in (self.open_valid, self.open_addr, self.open_cap, self.open_tag,
                   self.dat_valid, self.dat_data, self.dat_nbytes, self.dat_last,
                   self.sts_ready):
            pk.flush()
        self.evt_count = [0] * self.n

    async def run(self):
        n = self.n
        db = self.db
        rng = self.rng
        ports = self.ports
        now = self.clock.now
        clk = self.clock.clk
        junk = random.Random(self.env.seed ^ 0xA5)
        while True:
            await RisingEdge(clk)
            t = now()
            o_rdy = int(self.h_open_ready.value)
            d_rdy = int(self.h_dat_ready.value)
            full = int(self.h_dat_full.value)
            s_val = int(self.h_sts_valid.value)
            evt = int(self.h_evt.value)
            if evt:
                if evt & (evt - 1):
                    self.violation(f"evt_burst_o {evt:#x} has more than one bit set")
                for p in range(n):
                    if (evt >> p) & 1:
                        self.evt_count[p] += 1
            sts_raw = None
            for p in range(n):
                st = ports[p]
                f = (full >> p) & 1
                if f != st.full_exp:
                    if not st.full_mismatch:
                        self.violation(f"port {p}: dat_full {f}, expected {st.full_exp} "
                                       f"({st.cur!r})")
                    st.full_mismatch = True
                else:
                    st.full_mismatch = False
                sv = (s_val >> p) & 1
                if sv:
                    if not st.awaiting:
                        self.violation(f"port {p}: sts_valid with no stream waiting for status")
                    elif st.awaiting[0].first_sts_cycle is None:
                        s = st.awaiting[0]
                        s.first_sts_cycle = t
                        if s.close_cycle is None:
                            self.violation(f"port {p}: sts_valid before the close of {s!r}")
                full_next = st.full_exp
                open_before = st.cur is not None
                if st.opening is not None and (o_rdy >> p) & 1:
                    s = st.opening
                    if st.cur is not None:
                        self.violation(f"port {p}: open accepted while {st.cur!r} is open")
                    slots = PRIO_STREAM_SLOTS if self.env.is_priority(p) else STREAM_SLOTS
                    if len(st.awaiting) >= slots:
                        self.violation(f"port {p}: open accepted with {len(st.awaiting)} "
                                       f"streams waiting for status")
                    s.open_cycle = t
                    st.cur = s
                    st.awaiting.append(s)
                    st.opening = None
                    self.open_valid.set(p, 0)
                    if s.cap == 0:
                        full_next = 1
                if st.dat_shown and (d_rdy >> p) & 1:
                    s = st.cur
                    if not open_before or s is None:
                        self.violation(f"port {p}: data beat accepted with no open stream")
                        s = s or st.awaiting[-1]
                    nb = s.beats[s.bi]
                    last = s.bi == len(s.beats) - 1
                    before = min(s.given, s.cap)
                    s.given += nb
                    st.bytes_given += nb
                    s.beat_cycles.append((t, s.given))
                    if before < s.cap and min(s.given, s.cap) == s.cap:
                        full_next = 1
                    s.bi += 1
                    st.dat_shown = False
                    self.dat_valid.set(p, 0)
                    if last:
                        s.close_cycle = t
                        st.cur = None
                        full_next = 0
                st.full_exp = full_next
                if sv and st.sts_ready and st.awaiting:
                    if sts_raw is None:
                        sts_raw = (int(self.sts_bytes.handle.value),
                                   int(self.h_sts_overflow.value), int(self.h_sts_err.value),
                                   int(self.sts_resp.handle.value))
                    s = st.awaiting.popleft()
                    s.sts_cycle = t
                    s.status = (self.sts_bytes.read_port(sts_raw[0], p), (sts_raw[1] >> p) & 1,
                                (sts_raw[2] >> p) & 1, self.sts_resp.read_port(sts_raw[3], p))
                    self.env.check_status(s)
                    self.completed.append(s)
                    s.done.set()
                # Next open
                if st.opening is None and st.cur is None and st.queue and \
                        rng.random() >= self.open_gap:
                    s = st.queue.popleft()
                    st.opening = s
                    s.early_data = rng.random() < self.early_data_prob
                    self.open_valid.set(p, 1)
                    self.open_addr.set(p, s.addr)
                    self.open_cap.set(p, s.cap)
                    self.open_tag.set(p, rng.getrandbits(TAG_W))
                # Next data beat
                if not st.dat_shown:
                    s = st.cur
                    if s is None and st.opening is not None and st.opening.early_data:
                        s = st.opening
                    if s is not None and s.bi < len(s.beats) and rng.random() >= self.data_gap:
                        nb = s.beats[s.bi]
                        off = s.given
                        chunk = s.data[off:off + nb] + junk.randbytes(db - nb)
                        self.dat_data.set(p, int.from_bytes(chunk, "little"))
                        self.dat_nbytes.set(p, nb)
                        self.dat_last.set(p, int(s.bi == len(s.beats) - 1))
                        self.dat_valid.set(p, 1)
                        st.dat_shown = True
                st.sts_ready = int(rng.random() < self.sts_ready_prob)
                self.sts_ready.set(p, st.sts_ready)
            self.open_valid.flush()
            self.open_addr.flush()
            self.open_cap.flush()
            self.open_tag.flush()
            self.dat_valid.flush()
            self.dat_data.flush()
            self.dat_nbytes.flush()
            self.dat_last.flush()
            self.sts_ready.flush()


class WdmaEnv(uvm_env):
    """Clock, reset, memory model and writer agent of the write DMA bench."""

    def build_phase(self):
        self.agent = WrPortsAgent("agent", self)

    def configure(self, dut, seed, log):
        self.dut = dut
        self.seed = seed
        self.log = log
        self.nports = len(dut.open_valid_i)
        self.data_bytes = len(dut.m_axi_wstrb)
        self.outstanding = cfg_int("AMP_OUTSTANDING", 32)
        self.priority_mask = cfg_int("AMP_PRIORITY_PORTS", 0)
        self.violations = []
        self.mem = SparseMemory(seed)
        self.region_size = 1 << 40
        self.cursor = [self.region_base(p) for p in range(self.nports)]

    def region_base(self, port):
        return (port + 1) * self.region_size

    def violation(self, msg):
        if len(self.violations) < 50:
            self.log.error(msg)
        self.violations.append(msg)

    def is_priority(self, port):
        return bool((self.priority_mask >> port) & 1)

    async def start(self, timing=None):
        dut = self.dut
        # Reset low and every input idle before the first clock edge (state starts random).
        dut.clk_i.value = Immediate(0)
        dut.rst_ni.value = Immediate(0)
        self.clock = SimClock(dut.clk_i)
        self.agent.setup(self)
        AxiWriteSubordinate.drive_idle(dut)
        await Timer(1, "ns")
        self.clock.start()
        timing = timing or TimingConfig()
        m = AxiWriteSubordinate(dut, self.clock, self.mem, self.data_bytes, self.outstanding,
                                self.seed ^ 0x77, timing, self.log)
        m.require_aligned = True
        m.block_bytes = 8 * self.data_bytes
        m.id_limit = self.outstanding
        m.bready_always = True
        m.regions = [(self.region_base(p), self.region_base(p) + self.region_size, p)
                     for p in range(self.nports)]
        m.expected_attr = self._expected_attr
        self.mem_model = m
        await reset(dut.clk_i, dut.rst_ni)
        m.start()
        import cocotb
        self._agent_task = cocotb.start_soon(self.agent.run())

    def _expected_attr(self, port):
        if port is None:
            return None
        qos = QOS_PRIORITY if self.is_priority(port) else QOS_DATA
        return (0, AW_CACHE, AW_PROT, qos)

    def alloc(self, port, size, offset=None, rng=None):
        """Address of a new stream window of size bytes on the port: offset within an 8-word
        block (random when None), windows separated by two blocks."""
        block = 8 * self.data_bytes
        if offset is None:
            offset = (rng or random).randrange(block)
        base = self.cursor[port]
        base = (base + block - 1) // block * block + 2 * block
        addr = base + offset
        self.cursor[port] = addr + size
        return addr

    def new_stream(self, port, nbytes, cap=None, offset=None, mode="random", rng=None,
                   addr=None, name=""):
        rng = rng or random.Random(self.seed)
        cap = nbytes if cap is None else cap
        if addr is None:
            addr = self.alloc(port, max(cap, nbytes), offset, rng)
        data = rng.randbytes(nbytes)
        beats = make_beats(nbytes, self.data_bytes, rng, mode)
        return WrStream(port, addr, cap, data, beats, name)

    def submit(self, stream):
        return self.agent.submit(stream)

    async def reset_under_traffic(self, cycles=10):
        """Assert reset for some cycles while traffic runs; agent and model restart after it."""
        import cocotb
        dut = self.dut
        self._agent_task.cancel()
        dut.rst_ni.value = 0
        self.agent.reset_state()
        self.mem_model.reset_state()
        for _ in range(cycles):
            await RisingEdge(self.clock.clk)
        dut.rst_ni.value = 1
        await RisingEdge(self.clock.clk)
        self.mem_model.start()
        self._agent_task = cocotb.start_soon(self.agent.run())

    async def wait_all(self, streams, max_cycles, what="streams"):
        """Wait until every stream has its status; fail after max_cycles."""
        start = self.clock.now()
        while not all(s.status is not None for s in streams):
            if self.clock.now() - start > max_cycles:
                left = [s for s in streams if s.status is None]
                raise AssertionError(f"{what}: {len(left)} of {len(streams)} streams without "
                                     f"status after {max_cycles} cycles, first {left[0]!r} "
                                     f"(opened {left[0].open_cycle}, closed "
                                     f"{left[0].close_cycle}, bytes given {left[0].given})")
            await ClockCycles(self.clock.clk, 16)

    # -- scoreboard ---------------------------------------------------------------------------
    def check_status(self, s):
        """Status, memory contents, bursts and durability of one stream at its status."""
        m = self.mem_model
        w = s.window
        got_bytes, got_ovf, got_err, got_resp = s.status
        bad = []
        if got_bytes != s.written:
            bad.append(f"sts_bytes {got_bytes}, expected {s.written}")
        if got_ovf != int(s.overflow):
            bad.append(f"sts_overflow {got_ovf}, expected {int(s.overflow)}")
        # Error expectation: the stream's bursts with an error response, in B arrival order.
        err_bursts = sorted((b for b in w.bursts if b.resp in (RESP_SLVERR, RESP_DECERR)),
                            key=lambda b: (b.b_cycle if b.b_cycle is not None else 1 << 60))
        poisoned = any(lo < s.addr + s.written and s.addr < hi for lo, hi, _ in m.poison)
        exp_err = int(bool(err_bursts))
        if exp_err != int(poisoned):
            bad.append(f"poisoned bytes in the stream: {poisoned}, error bursts seen: "
                       f"{len(err_bursts)}")
        exp_resp = err_bursts[0].resp if err_bursts else RESP_OKAY
        if got_err != exp_err:
            bad.append(f"sts_err {got_err}, expected {exp_err}")
        if got_resp != exp_resp:
            bad.append(f"sts_resp {RESP_NAMES[got_resp]}, expected {RESP_NAMES[exp_resp]}")
        # Durable: every burst of the stream answered before sts_valid rose.
        first = s.first_sts_cycle if s.first_sts_cycle is not None else s.sts_cycle
        for b in w.bursts:
            if b.b_cycle is None or b.b_cycle >= first:
                bad.append(f"status valid at cycle {first} before the B response of burst "
                           f"{b.addr:#x} len {b.beats - 1} (B at {b.b_cycle})")
                break
        # Bursts: exactly the block cuts of [addr, addr + written).
        exp = [(a, ln) for a, ln, _, _ in expected_bursts(s.addr, s.written, self.data_bytes)]
        got = sorted((b.addr, b.beats - 1) for b in w.bursts)
        if got != exp:
            bad.append(f"bursts {[(hex(a), ln) for a, ln in got][:6]}..., expected "
                       f"{[(hex(a), ln) for a, ln in exp][:6]}... ({len(got)} vs {len(exp)})")
        # Memory: the bytes written once each, nothing else in the window.
        mem = self.mem.read(s.addr, s.written)
        if mem != s.data[:s.written]:
            k = next(i for i in range(s.written) if mem[i] != s.data[i])
            bad.append(f"memory differs from byte {k} (addr {s.addr + k:#x}): "
                       f"{mem[k]:#04x} vs {s.data[k]:#04x}")
        counts = w.counts
        once = all(c == 1 for c in counts[:s.written])
        if not once:
            k = next(i for i in range(s.written) if counts[i] != 1)
            bad.append(f"byte {k} of the stream written {counts[k]} times")
        if any(counts[s.written:]):
            k = next(i for i in range(s.written, len(counts)) if counts[i])
            bad.append(f"byte {k} at or past the bytes written ({s.written}) was written")
        self.mem_model.close_window(w)
        if bad:
            self.violation(f"{s!r}: " + "; ".join(bad))

    def final_checks(self):
        m = self.mem_model
        a = self.agent
        if a.busy():
            self.violation("writer ports still busy at the end of the test")
        if not m.idle() or m.aw_queue or m.b_pending:
            self.violation(f"memory model not idle at the end: {len(m.outstanding)} "
                           f"outstanding, {len(m.w_queue)} W beats without AW")
        aw_per_port = [0] * self.nports
        for b in m.burst_list:
            if b.port is not None:
                aw_per_port[b.port] += 1
        if aw_per_port != a.evt_count:
            self.violation(f"evt_burst_o counts {a.evt_count}, bursts per port {aw_per_port}")
        if m.empty_strobe_beats:
            self.violation(f"{m.empty_strobe_beats} W beats without any strobe")
        # One ID is kept for the priority ports: a data-port grant leaves at least one free.
        mask = self.priority_mask
        full = (1 << self.nports) - 1
        if mask not in (0, full) and self.outstanding >= 2:
            for b in m.burst_list:
                if b.port is not None and not self.is_priority(b.port) and \
                        b.outstanding_after > self.outstanding - 1:
                    self.violation(f"data port {b.port} burst {b.addr:#x} took the last ID "
                                   f"({b.outstanding_after} outstanding)")
                    break
        for v in m.violations:
            self.violations.append(v)
        return self.violations
