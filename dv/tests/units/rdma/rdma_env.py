"""pyuvm environment of the read DMA unit bench: requester port agent, scoreboard, memory model.

Expected data come from the memory model's contents and the command parameters: the bytes of
[addr, addr + len), or of the gather entries in order, packed from byte 0; an error's expected
place follows from the poisoned beats the test chose. The rules checked are those of the
requester interface header and of the read DMA page of the specification.
"""

import os
import random
import struct
from collections import deque

from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, RisingEdge, Timer
from pyuvm import uvm_component, uvm_env

from axi_mem import RESP_DECERR, RESP_NAMES, RESP_SLVERR, SparseMemory
from axi_mem import AxiReadSubordinate, TimingConfig
from tb_util import Packed, SimClock, reset

ADDR_W = 48
LEN_W = 32
TAG_W = 4
GATHER_ENTRY_BYTES = 16
AR_CACHE = 0b0011
AR_PROT = 0b000
AR_QOS = 0
PIPE_T = 14  # DMA pipeline cycles an ID is held beyond L + 8 (specification, "about")


def cfg_int(name, default):
    return int(os.environ.get(name, str(default)), 0)


def pack_gather(entries):
    """Gather list bytes (amp_pkg::gather_entry_t: address 0..7, length 8..11, reserved)."""
    return b"".join(struct.pack("<QII", a, n, r) for a, n, r in entries)


class RdCommand:
    """One command as the bench gives it, with what it expects back."""

    def __init__(self, port, addr, length, name=""):
        self.port = port
        self.addr = addr
        self.length = length
        self.skip = 0  # source bytes skipped before the first returned byte (cmd_skip)
        self.gather = False
        self.cnt = 0
        self.entries = []  # (addr, len) as written in the list
        self.name = name or f"p{port}@{addr:#x}+{length}"
        self.expected = b""
        self.err = None  # (bytes before the failing point, response) when the command fails
        self.ranges = []  # byte ranges the DMA may read for this command
        self.accept_cycle = None
        self.done_cycle = None
        self.first_beat_cycle = None
        self.got = bytearray()
        self.beats = 0
        self.result = None  # "ok", "err" or "aborted"
        self.aborted = False

    def __repr__(self):
        g = ""
        if self.gather:
            g = f" gather {self.cnt} [" + ", ".join(f"{a:#x}+{n}" for a, n in self.entries) + "]"
        e = f" expecting {RESP_NAMES[self.err[1]]} after {self.err[0]} bytes" if self.err else ""
        k = f" skip {self.skip}" if self.skip else ""
        return f"cmd {self.name} addr {self.addr:#x} len {self.length}{k}{g}{e}"


class _PortState:
    def __init__(self):
        self.queue = deque()  # commands not yet presented
        self.shown = None  # command presented on cmd_*
        self.open = deque()  # accepted commands waiting for beats, in order
        self.rsp_ready = 1
        self.force_ready = None  # None: random; 0 or 1: forced
        self.hold = None  # payload of a beat waiting for rsp_ready
        self.abort_pending = False
        self.abort_with_cmd = False
        self.draining = False
        self.abort_cycle = None
        self.bytes = 0
        self.idle_rise = []
        self.drained = None


class RdPortsAgent(uvm_component):
    """Drives the commands of every requester port and takes their return streams."""

    def setup(self, env):
        self.env = env
        dut = env.dut
        n = env.nports
        db = env.data_bytes
        self.n = n
        self.db = db
        self.cnt_w = db.bit_length()
        self.clock = env.clock
        self.rng = random.Random(env.seed ^ 0x5EED)
        self.ports = [_PortState() for _ in range(n)]
        self.cmd_valid = Packed(dut.cmd_valid_i, n, 1)
        self.cmd_addr = Packed(dut.cmd_addr_i, n, ADDR_W)
        self.cmd_len = Packed(dut.cmd_len_i, n, LEN_W)
        self.cmd_tag = Packed(dut.cmd_tag_i, n, TAG_W)
        self.cmd_gather = Packed(dut.cmd_gather_i, n, 1)
        self.cmd_cnt = Packed(dut.cmd_gather_cnt_i, n, 16)
        self.cmd_skip = Packed(dut.cmd_skip_i, n, LEN_W)
        self.rsp_ready = Packed(dut.rsp_ready_i, n, 1)
        self.abort = Packed(dut.abort_i, n, 1)
        self.rsp_data = Packed(dut.rsp_data_o, n, 8 * db)
        self.rsp_nbytes = Packed(dut.rsp_nbytes_o, n, self.cnt_w)
        self.rsp_resp = Packed(dut.rsp_resp_o, n, 2)
        self.h_cmd_ready = dut.cmd_ready_o
        self.h_rsp_valid = dut.rsp_valid_o
        self.h_rsp_last = dut.rsp_last_o
        self.h_rsp_err = dut.rsp_err_o
        self.h_idle = dut.idle_o
        self.h_evt = dut.evt_burst_o
        self.cmd_gap = 0.2
        self.ready_prob = 0.85
        self.evt_log = []  # (cycle, mask)
        self.completed = []
        self.outputs = (self.cmd_valid, self.cmd_addr, self.cmd_len, self.cmd_tag,
                        self.cmd_gather, self.cmd_cnt, self.cmd_skip, self.rsp_ready,
                        self.abort)
        for pk in self.outputs:
            pk.flush()

    def violation(self, msg):
        self.env.violation(f"requester cycle {self.clock.now()}: {msg}")

    def submit(self, cmd):
        self.env.register_ranges(cmd)
        self.ports[cmd.port].queue.append(cmd)
        return cmd

    def request_abort(self, port, with_cmd=False):
        """Pulse abort for one cycle; with_cmd: offer the next queued command in that cycle."""
        self.ports[port].abort_pending = True
        self.ports[port].abort_with_cmd = with_cmd

    def busy(self, port=None):
        ports = self.ports if port is None else [self.ports[port]]
        return any(st.queue or st.shown or st.open or st.draining or st.abort_pending
                   for st in ports)

    def delivered(self):
        return [st.bytes for st in self.ports]

    def reset_state(self):
        """Reset of the DUT: every command given so far is dropped, outputs go idle."""
        for p, st in enumerate(self.ports):
            cmds = list(st.queue) + list(st.open) + ([st.shown] if st.shown else [])
            for c in cmds:
                if c.result is None:
                    c.result = "reset"
                    self.env.release_ranges(c)
            bytes_so_far = st.bytes
            self.ports[p] = _PortState()
            self.ports[p].bytes = bytes_so_far
        for pk in (self.cmd_valid, self.abort, self.rsp_ready):
            for p in range(self.n):
                pk.set(p, 0)
        for pk in self.outputs:
            pk.flush()
        self.evt_log = []

    def _read_payload(self, p):
        data = self.rsp_data.read_port(int(self.rsp_data.handle.value), p)
        nb = self.rsp_nbytes.read_port(int(self.rsp_nbytes.handle.value), p)
        last = (int(self.h_rsp_last.value) >> p) & 1
        err = (int(self.h_rsp_err.value) >> p) & 1
        resp = self.rsp_resp.read_port(int(self.rsp_resp.handle.value), p)
        return data, nb, last, err, resp

    def _show(self, p, st, c):
        st.shown = c
        self.cmd_valid.set(p, 1)
        self.cmd_addr.set(p, c.addr)
        self.cmd_len.set(p, c.length)
        self.cmd_tag.set(p, self.rng.getrandbits(TAG_W))
        self.cmd_gather.set(p, int(c.gather))
        self.cmd_cnt.set(p, c.cnt)
        self.cmd_skip.set(p, c.skip)

    async def run(self):
        n = self.n
        rng = self.rng
        ports = self.ports
        now = self.clock.now
        clk = self.clock.clk
        model = self.env.mem_model
        while True:
            await RisingEdge(clk)
            t = now()
            c_rdy = int(self.h_cmd_ready.value)
            r_val = int(self.h_rsp_valid.value)
            idle = int(self.h_idle.value)
            evt = int(self.h_evt.value)
            if evt:
                self.evt_log.append((t, evt))
            for p in range(n):
                st = ports[p]
                rv = (r_val >> p) & 1
                cr = (c_rdy >> p) & 1
                ip = (idle >> p) & 1
                aborting = self.abort.values[p] == 1  # abort sampled at this edge
                # Abort drain: rsp_valid and cmd_ready low until idle rises.
                if st.draining:
                    if ip:
                        st.draining = False
                        st.drained = t
                        self.env.check_drained(p, t)
                    else:
                        if rv:
                            self.violation(f"port {p}: rsp_valid during the abort drain")
                        if cr:
                            self.violation(f"port {p}: cmd_ready during the abort drain")
                # Stability of a beat that waited.
                if st.hold is not None:
                    if not rv:
                        self.violation(f"port {p}: rsp_valid withdrawn before it was taken")
                    elif self._read_payload(p) != st.hold:
                        self.violation(f"port {p}: return beat changed while waiting")
                    st.hold = None
                # idle: low while a command accepted earlier is not complete.
                if ip:
                    if st.open and not st.draining:
                        self.violation(f"port {p}: idle high with {len(st.open)} commands "
                                       f"open ({st.open[0]!r})")
                    if model.port_outstanding.get(p, 0):
                        self.violation(f"port {p}: idle high with "
                                       f"{model.port_outstanding[p]} bursts outstanding")
                # Return beat.
                if rv and st.rsp_ready:
                    payload = self._read_payload(p)
                    if st.draining:
                        pass  # already flagged above
                    elif not st.open:
                        self.violation(f"port {p}: return beat with no command open")
                    else:
                        self.env.check_beat(st, st.open[0], payload, t)
                        if st.open[0].result is not None:
                            c = st.open.popleft()
                            c.done_cycle = t
                            self.completed.append(c)
                            # A failed command's bursts allocated before the cancel may still
                            # reach AR later: its ranges stay readable.
                            if c.result == "ok":
                                self.env.release_ranges(c)
                elif rv and not st.rsp_ready and not aborting:
                    st.hold = self._read_payload(p)
                # Command handshake.
                if st.shown is not None and cr:
                    c = st.shown
                    c.accept_cycle = t
                    st.open.append(c)
                    st.shown = None
                    self.cmd_valid.set(p, 0)
                # Abort at this edge: every command held by the port is dropped.
                if aborting:
                    self.abort.set(p, 0)
                    st.draining = True
                    st.abort_cycle = t
                    st.hold = None
                    for c in st.open:
                        c.aborted = True
                        c.result = "aborted"
                        c.done_cycle = t
                        self.completed.append(c)
                    self.env.aborted_cmds[p] += list(st.open)
                    st.open.clear()
                if st.abort_pending:
                    st.abort_pending = False
                    self.abort.set(p, 1)
                    if st.abort_with_cmd and st.shown is None and st.queue:
                        # Offered in the abort cycle: if taken, it is dropped with the others.
                        self._show(p, st, st.queue.popleft())
                # Next command.
                if st.shown is None and st.queue and not st.draining and \
                        self.abort.values[p] == 0 and rng.random() >= self.cmd_gap:
                    self._show(p, st, st.queue.popleft())
                if st.force_ready is not None:
                    st.rsp_ready = st.force_ready
                else:
                    st.rsp_ready = int(rng.random() < self.ready_prob)
                self.rsp_ready.set(p, st.rsp_ready)
            for pk in self.outputs:
                pk.flush()


class RdmaEnv(uvm_env):
    """Clock, reset, memory model and requester agent of the read DMA bench."""

    def build_phase(self):
        self.agent = RdPortsAgent("agent", self)

    def configure(self, dut, seed, log):
        self.dut = dut
        self.seed = seed
        self.log = log
        self.nports = len(dut.cmd_valid_i)
        self.data_bytes = len(dut.m_axi_rdata) // 8
        self.outstanding = cfg_int("AMP_OUTSTANDING", 64)
        bursts = cfg_int("AMP_PORT_BURSTS", 0)
        self.port_bursts = [(bursts >> (8 * p)) & 0xFF for p in range(self.nports)]
        # PORT_BURSTS_V is each port's cap; PORT_MIN_V its reserved minimum (default: the cap,
        # a fixed share). The shared pool is what the minimums leave of OUTSTANDING.
        mins = cfg_int("AMP_PORT_MIN", bursts)
        self.port_min = [(mins >> (8 * p)) & 0xFF for p in range(self.nports)]
        self.pool = max(0, self.outstanding - sum(self.port_min))
        self.violations = []
        self.mem = SparseMemory(seed)
        self.region_size = 1 << 40
        self.cursor = [self.region_base(p) for p in range(self.nports)]
        self.port_ranges = [[] for _ in range(self.nports)]
        self.aborted_cmds = [[] for _ in range(self.nports)]
        self.all_cmds = []
        self.rng = random.Random(seed ^ 0xC0DE)

    def region_base(self, port):
        return (port + 1) * self.region_size

    def violation(self, msg):
        if len(self.violations) < 50:
            self.log.error(msg)
        self.violations.append(msg)

    async def start(self, timing=None):
        dut = self.dut
        # Reset low and every input idle before the first clock edge (state starts random).
        dut.clk_i.value = Immediate(0)
        dut.rst_ni.value = Immediate(0)
        self.clock = SimClock(dut.clk_i)
        self.agent.setup(self)
        AxiReadSubordinate.drive_idle(dut)
        await Timer(1, "ns")
        self.clock.start()
        timing = timing or TimingConfig()
        m = AxiReadSubordinate(dut, self.clock, self.mem, self.data_bytes, self.outstanding,
                               self.seed ^ 0x77, timing, self.log)
        m.require_aligned = True
        m.id_limit = self.outstanding
        m.rready_always = True
        m.regions = [(self.region_base(p), self.region_base(p) + self.region_size, p)
                     for p in range(self.nports)]
        m.port_limits = self.port_bursts
        m.expected_attr = lambda port: (0, AR_CACHE, AR_PROT, AR_QOS)
        m.block_bytes = 8 * self.data_bytes
        m.ar_hook = self._check_ar
        self.mem_model = m
        await reset(dut.clk_i, dut.rst_ni)
        m.start()
        import cocotb
        self._agent_task = cocotb.start_soon(self.agent.run())

    # -- address plan -------------------------------------------------------------------------
    def alloc(self, port, size, align=None, rng=None):
        """A fresh address range of size bytes on the port (ranges never overlap)."""
        rng = rng or self.rng
        base = self.cursor[port] + rng.randint(0, 3) * 4096 + rng.randrange(4096)
        if align is not None:
            base = base - base % self.data_bytes + align
        self.cursor[port] = base + size + 64
        return base

    def jump(self, port, offset):
        """Move the port's allocation cursor (e.g. to just below a 4 GiB boundary)."""
        self.cursor[port] = self.region_base(port) + offset

    # -- commands ------------------------------------------------------------------------------
    def plain(self, port, length, addr=None, align=None, rng=None, name="", skip=0):
        """Plain command; with ``skip`` the stream is the bytes ``addr + skip`` onwards."""
        if addr is None:
            addr = self.alloc(port, length + skip, align, rng)
        c = RdCommand(port, addr, length, name)
        c.skip = skip
        lo = addr + skip
        c.ranges = [(lo, lo + length)] if length else []
        c.expected = self.mem.read(lo, length) if length else b""
        self._expect_error_plain(c)
        return c

    def gather(self, port, entries, length=None, list_addr=None, rng=None, name="",
               raw_entries=None, skip=0):
        """Gather command over entries [(addr, len)]; length defaults to their sum less the
        skip (the stream is the concatenation of the entries from byte ``skip`` on)."""
        rng = rng or self.rng
        raw = raw_entries if raw_entries is not None else [(a, n, 0) for a, n in entries]
        total = sum(n for _, n, _ in raw)
        length = total - skip if length is None else length
        cnt = len(raw)
        if list_addr is None:
            list_addr = self.alloc(port, GATHER_ENTRY_BYTES * max(cnt, 1) + 16, rng=rng)
            list_addr -= list_addr % 16
        self.mem.write(list_addr, pack_gather(raw))
        c = RdCommand(port, list_addr, length, name)
        c.gather = True
        c.skip = skip
        c.cnt = cnt
        c.entries = [(a, n) for a, n, _ in raw]
        self._expect_gather(c, raw)
        return c

    def _first_poison(self, lo, hi):
        """First poisoned beat (in address order) touching [lo, hi): (beat address, resp)."""
        db = self.data_bytes
        best = None
        for plo, phi, resp in self.mem_model.poison:
            if plo < hi and lo < phi:
                a = max(plo, lo)
                a -= a % db
                if best is None or a < best[0]:
                    best = (a, resp)
        return best

    def _expect_error_plain(self, c):
        if not c.length:
            return
        lo = c.addr + c.skip
        hit = self._first_poison(lo, lo + c.length)
        if hit is not None:
            c.err = (max(hit[0] - lo, 0), hit[1])

    def _expect_gather(self, c, raw):
        """Expected stream, error and readable ranges of a gather command (specification)."""
        length = c.length
        if length == 0:
            c.expected = b""
            c.ranges = []
            return
        if c.addr % 16:
            c.err = (0, RESP_SLVERR)
            c.ranges = []
            return
        out = bytearray()
        ranges = []
        list_lo = c.addr
        list_hi = c.addr + GATHER_ENTRY_BYTES * c.cnt
        if c.cnt:
            ranges.append((list_lo, list_hi))
        err = None
        skip_left = c.skip
        for k, (a, n, _) in enumerate(raw):
            if len(out) >= length:
                break
            e_lo = c.addr + GATHER_ENTRY_BYTES * k
            hit = self._first_poison(e_lo, e_lo + GATHER_ENTRY_BYTES)
            if hit is not None:
                # The entry cannot be walked: no data of it or of later entries is read.
                err = (len(out), hit[1])
                break
            if n == 0:
                continue
            if a >> 48:
                err = (len(out), RESP_DECERR)
                break
            if skip_left >= n:
                skip_left -= n  # wholly inside the skip: its data is not read
                continue
            a += skip_left
            n -= skip_left
            skip_left = 0
            take = min(n, length - len(out))
            hit = self._first_poison(a, a + take)
            ranges.append((a, a + take))
            if hit is not None:
                pre = max(hit[0] - a, 0)
                out += self.mem.read(a, pre) if pre else b""
                err = (len(out), hit[1])
                # The walker may have issued later entries before the error came back.
                done = len(out) - pre + take
                for a2, n2, _ in raw[k + 1:]:
                    if done >= length:
                        break
                    if n2 and not a2 >> 48:
                        t2 = min(n2, length - done)
                        ranges.append((a2, a2 + t2))
                        done += t2
                break
            out += self.mem.read(a, take)
        if err is None and len(out) < length:
            err = (len(out), RESP_SLVERR)
        c.expected = bytes(out[:length])
        c.err = err
        c.ranges = ranges

    def submit(self, cmd):
        return self.agent.submit(cmd)

    def register_ranges(self, c):
        self.all_cmds.append(c)
        for lo, hi in c.ranges:
            self.port_ranges[c.port].append((lo, hi, c))

    def release_ranges(self, c):
        self.port_ranges[c.port] = [r for r in self.port_ranges[c.port] if r[2] is not c]

    def _check_ar(self, b):
        """Every AR burst reads beats that hold bytes of a command of its port, and the bursts
        outstanding (AR handshake to rlast, a lower bound of the credits held) never use more
        of the shared pool than it has: the sum over the ports of their bursts above their
        minimum is at most POOL."""
        db = self.data_bytes
        if b.port is None:
            self.violation(f"AR {b.addr:#x} outside every port's region")
            return
        out = self.mem_model.port_outstanding
        shared = sum(max(0, out.get(p, 0) - self.port_min[p]) for p in range(self.nports))
        self.pool_max = max(getattr(self, "pool_max", 0), shared)
        if shared > self.pool:
            self.violation(f"AR of port {b.port}: bursts outstanding per port "
                           f"{[out.get(p, 0) for p in range(self.nports)]} use {shared} shared "
                           f"credits above the minimums {self.port_min}, pool {self.pool}")
        first = (b.base, b.base + db)
        last = (b.base + (b.beats - 1) * db, b.base + b.beats * db)
        rs = self.port_ranges[b.port]
        ok_first = any(lo < first[1] and first[0] < hi for lo, hi, _ in rs)
        ok_last = any(lo < last[1] and last[0] < hi for lo, hi, _ in rs)
        if not (ok_first and ok_last):
            near = [c for c in self.all_cmds if c.port == b.port and
                    any(lo < b.base + b.beats * db and b.base < hi for lo, hi in c.ranges)]
            self.violation(f"port {b.port}: AR {b.addr:#x} len {b.beats - 1} reads beats "
                           f"holding no byte of a pending command (commands over it: "
                           f"{[(c, c.result, c.done_cycle) for c in near]})")

    async def reset_under_traffic(self, cycles=10):
        """Assert reset for some cycles while traffic runs; agent and model restart after it."""
        import cocotb
        dut = self.dut
        self._agent_task.cancel()
        dut.rst_ni.value = 0
        self.agent.reset_state()
        self.mem_model.reset_state()
        for c in self.aborted_cmds:
            c.clear()
        for _ in range(cycles):
            await RisingEdge(self.clock.clk)
        dut.rst_ni.value = 1
        await RisingEdge(self.clock.clk)
        self.mem_model.start()
        self._agent_task = cocotb.start_soon(self.agent.run())

    async def wait_all(self, cmds, max_cycles, what="commands"):
        start = self.clock.now()
        while not all(c.result is not None for c in cmds):
            if self.clock.now() - start > max_cycles:
                left = [c for c in cmds if c.result is None]
                c = left[0]
                raise AssertionError(f"{what}: {len(left)} of {len(cmds)} commands not "
                                     f"complete after {max_cycles} cycles, first {c!r} "
                                     f"(accepted {c.accept_cycle}, {len(c.got)} bytes back)")
            await ClockCycles(self.clock.clk, 16)

    async def wait_idle(self, max_cycles):
        start = self.clock.now()
        while self.agent.busy() or not self.mem_model.idle():
            if self.clock.now() - start > max_cycles:
                raise AssertionError(f"not idle after {max_cycles} cycles: "
                                     f"{len(self.mem_model.outstanding)} bursts outstanding")
            await ClockCycles(self.clock.clk, 16)

    # -- scoreboard ---------------------------------------------------------------------------
    def check_beat(self, st, c, payload, t):
        data, nb, last, err, resp = payload
        db = self.data_bytes
        st.bytes += nb
        if c.first_beat_cycle is None:
            c.first_beat_cycle = t
        c.beats += 1
        where = f"{c!r} beat {c.beats - 1}"
        if c.err is None:
            off = len(c.got)
            remain = c.length - off
            if err or resp:
                self.violation(f"{where}: rsp_err {err} rsp_resp {RESP_NAMES[resp]} on a "
                               f"command without error")
            if c.length == 0:
                if nb != 0 or not last:
                    self.violation(f"{where}: zero-length command returned nbytes {nb} last "
                                   f"{last}, expected one beat nbytes 0 last 1")
                c.result = "ok"
                return
            exp_nb = min(db, remain)
            exp_last = int(remain <= db)
            if nb != exp_nb or last != exp_last:
                self.violation(f"{where}: nbytes {nb} last {last}, expected {exp_nb} "
                               f"{exp_last} ({remain} bytes left)")
            nb = min(nb, max(remain, 0))
            got = (data & ((1 << (8 * nb)) - 1)).to_bytes(nb, "little") if nb else b""
            if got != c.expected[off:off + nb]:
                k = next(i for i in range(nb) if got[i] != c.expected[off + i])
                self.violation(f"{where}: data byte {off + k} is {got[k]:#04x}, memory holds "
                               f"{c.expected[off + k]:#04x}")
            c.got += got
            if last or len(c.got) >= c.length:
                c.result = "ok"
            return
        # A failing command: floor(B / DATA_BYTES) full beats, then one error beat.
        before, exp_resp = c.err
        full = before // db
        off = len(c.got)
        if c.beats <= full:
            if err or last or nb != db:
                self.violation(f"{where}: expected full data beat {c.beats} of {full} before "
                               f"the error (B = {before}), got nbytes {nb} last {last} err {err}")
            got = data.to_bytes(db, "little")
            if not err and got != c.expected[off:off + db]:
                self.violation(f"{where}: data differs before the error")
            c.got += got
            if err or last:
                c.result = "err" if err else "ok"
            return
        if not err or not last or nb != 0 or resp != exp_resp:
            self.violation(f"{where}: expected the error beat (err 1 last 1 nbytes 0 resp "
                           f"{RESP_NAMES[exp_resp]}) after {full} full beats, got err {err} "
                           f"last {last} nbytes {nb} resp {RESP_NAMES[resp]}")
        c.result = "err"

    def check_drained(self, p, t):
        """When idle rises after an abort, every burst of the port has returned its rlast."""
        for b in self.mem_model.burst_list:
            if b.port == p and b.accept_cycle < t and (b.done_cycle is None or
                                                       b.done_cycle >= t):
                self.violation(f"port {p}: idle at cycle {t} after abort while burst "
                               f"{b.addr:#x} id {b.id} has not returned its last beat")
                break
        for c in self.aborted_cmds[p]:
            self.release_ranges(c)
        self.aborted_cmds[p] = []

    def final_checks(self):
        m = self.mem_model
        a = self.agent
        if a.busy():
            self.violation("requester ports still busy at the end of the test")
        if not m.idle():
            self.violation(f"memory model not idle at the end: {len(m.outstanding)} bursts "
                           f"outstanding")
        idle = int(self.dut.idle_o.value)
        if idle != (1 << self.nports) - 1:
            self.violation(f"idle_o {idle:#x} at the end of the test, all ports idle")
        exp = {}
        for cyc, _, _, _, port in m.ar_log:
            exp[cyc + 1] = exp.get(cyc + 1, 0) | (1 << port if port is not None else 0)
        got = {cyc: mask for cyc, mask in a.evt_log}
        if got != exp:
            diff = sorted(set(got.items()) ^ set(exp.items()))[:4]
            self.violation(f"evt_burst_o differs from the AR handshakes one cycle earlier: "
                           f"{diff} ({len(got)} pulses, {len(m.ar_log)} bursts)")
        for v in m.violations:
            self.violations.append(v)
        return self.violations
