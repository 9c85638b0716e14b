"""Environment of the match-lane unit bench: segment and byte drivers, token monitor, checks.

Expected tokens and drop counts come from the reference model (``ampmodel.compress``), which is
written from the compression algorithm page; nothing is read from the DUT's internals. The
protocol rules checked are those of the interface headers (amp_seg_if, amp_bs_if, amp_tok_if):
a presented token beat holds still until it is taken, a beat carries at most CLANE_BYTES tokens,
a beat with no token is the segment's last, and the lane never sets eob (the token buffer does).
"""

import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge
from cocotb.utils import get_sim_steps, get_sim_time

from ampmodel import compress
from ampmodel.compress_best import BestLengths
from ampmodel.config import Config

TOKEN_W = 24

# seg_cmd_t fields from the most significant down, as amp_pkg declares them.
SEG_CMD_FIELDS = (
    ("tag", 4),
    ("fmt", 2),
    ("level", 2),
    ("huff", 2),
    ("first_seg", 1),
    ("last_seg", 1),
    ("gather", 1),
    ("gather_cnt", 16),
    ("src_addr", 64),
    ("job_len", 32),
    ("seg_start", 32),
    ("seg_len", 32),
    ("prime_len", 32),
    ("dst_addr", 64),
    ("dst_cap", 32),
)
SEG_CMD_W = sum(w for _, w in SEG_CMD_FIELDS)


def pack_seg_cmd(**values):
    word = 0
    for name, width in SEG_CMD_FIELDS:
        v = int(values.get(name, 0))
        assert 0 <= v < (1 << width), name
        word = (word << width) | v
    return word


CLK_PERIOD_NS = 2


class BenchClock:
    """Clock of the DUT; turns simulation time into cycle numbers (n-th rising edge)."""

    def __init__(self, clk):
        self.clk = clk
        self.period_steps = get_sim_steps(CLK_PERIOD_NS, "ns")
        self.half = self.period_steps // 2
        self.clock = Clock(clk, CLK_PERIOD_NS, unit="ns")
        # Low first: the first rising edge comes after the bench has driven reset.
        self.clock.start(start_high=False)

    def now(self):
        return (get_sim_time("step") + self.half) // self.period_steps


async def reset(clk, rst_n, cycles=8):
    rst_n.value = 0
    for _ in range(cycles):
        await RisingEdge(clk)
    rst_n.value = 1
    await RisingEdge(clk)


def beat_sizes(prime_len, span, width):
    """Byte counts of a segment's beats on the lane's 2W-byte port (match lane page, byte
    stream), in order: ceil(prime_len / 2W) prime beats of 2W bytes (the last one the rest of
    the prime), then segment beats of W bytes (the last one the rest); one empty beat when
    span = 0. A generator: a caller that stops early never walks a long span."""
    if span == 0:
        yield 0
        return
    left = prime_len
    while left > 0:
        n = min(2 * width, left)
        yield n
        left -= n
    left = span - prime_len
    while left > 0:
        n = min(width, left)
        yield n
        left -= n


def bench_config():
    name = os.environ.get("AMP_CFG", "server")
    return Config.bringup() if name == "bringup" else Config.server()


class Segment:
    """One segment as the bench gives it, and what the lane returned for it."""

    def __init__(self, src, level, seg_start=0, seg_len=None, prime_len=0, name="", tag=0,
                 lengths=BestLengths()):
        self.src = bytes(src)
        self.level = level
        self.lengths = lengths  # best_nice_i / best_good_i given with the command
        self.seg_start = seg_start
        self.seg_len = len(self.src) - seg_start if seg_len is None else seg_len
        self.prime_len = prime_len
        self.tag = tag
        self.name = name or f"seg{len(self.src)}"
        self.tokens = []  # received
        self.expected = None
        self.exp_drops = None
        self.exp_chain = 0
        self.done = False
        self.cmd_taken = False
        self.first_beat_cycle = None
        self.last_beat_cycle = None
        self.last_tok_cycle = None

    @property
    def seg_end(self):
        return self.seg_start + self.seg_len

    @property
    def p0(self):
        return self.seg_start - self.prime_len

    def lane_bytes(self):
        return self.src[self.p0:self.seg_end]

    def predict(self, cfg):
        tr = compress.SegmentTrace()
        self.expected, self.exp_drops = compress.tokenize(
            self.src, cfg, self.level, self.seg_start, self.seg_end, self.prime_len, tr,
            self.lengths)
        self.exp_chain = tr.chain_depth

    def cmd(self):
        return pack_seg_cmd(tag=self.tag, level=self.level, huff=0, first_seg=1, last_seg=1,
                            job_len=len(self.src), seg_start=self.seg_start,
                            seg_len=self.seg_len, prime_len=self.prime_len,
                            dst_cap=0xFFFFFFFF)

    def __repr__(self):
        return (f"{self.name}: len {len(self.src)} seg [{self.seg_start}, {self.seg_end}) "
                f"prime {self.prime_len} level {self.level}")


class Timing:
    """Random gaps: probability that a driver holds valid low, or the monitor ready low."""

    def __init__(self, in_gap=0.0, tok_stall=0.0, seg_gap=0.0, burst=1):
        self.in_gap = in_gap
        self.tok_stall = tok_stall
        self.seg_gap = seg_gap
        self.burst = burst  # stalls come in bursts of 1..burst cycles


class MlaneEnv:
    """Drives segments and bytes into amp_mlane_tb and checks the tokens and event counts."""

    def __init__(self, dut, seed, log):
        self.dut = dut
        self.cfg = bench_config()
        self.W = self.cfg.clane_bytes
        self.rng = random.Random(seed)
        self.log = log
        self.violations = []
        self.segments = deque()
        self.seg_q = deque()  # segments whose command is not yet taken
        self.byte_q = deque()  # segments whose bytes are not all given
        self.tok_q = deque()  # segments whose tokens are not all received
        self.timing = Timing()
        self.evt = {"drop": 0, "lit": 0, "match": 0, "chain": 0}
        self.exp_evt = {"drop": 0, "lit": 0, "match": 0, "chain": 0}
        self.beats_in = 0
        self.beat_log = []  # cycle of every accepted byte beat (for rate measurement)
        self.log_beats = False
        self.max_violations = 20

    def violation(self, text):
        if len(self.violations) < self.max_violations:
            self.log.error(text)
        self.violations.append(text)

    async def start(self):
        d = self.dut
        d.rst_ni.value = 0
        self.clock = BenchClock(d.clk_i)
        d.seg_valid_i.value = 0
        d.seg_cmd_i.value = 0
        d.in_valid_i.value = 0
        d.in_data_i.value = 0
        d.in_nbytes_i.value = 0
        d.in_last_i.value = 0
        d.tok_ready_i.value = 0
        d.best_nice_i.value = 0
        d.best_good_i.value = 0
        await reset(d.clk_i, d.rst_ni)
        self._start_tasks()

    def _start_tasks(self):
        self.tasks = [cocotb.start_soon(self._seg_driver()),
                      cocotb.start_soon(self._byte_driver()),
                      cocotb.start_soon(self._tok_monitor()),
                      cocotb.start_soon(self._evt_monitor())]

    async def reset_under_traffic(self, cycles=5):
        """Reset in the middle of traffic: the segments in flight are forgotten (their tokens
        and events are not predicted); the event totals restart from zero."""
        d = self.dut
        for t in self.tasks:
            t.cancel()
        lost = [s for s in self.segments if not s.done]
        for s in lost:
            self.segments.remove(s)
        self.seg_q.clear()
        self.byte_q.clear()
        self.tok_q.clear()
        d.seg_valid_i.value = 0
        d.in_valid_i.value = 0
        d.tok_ready_i.value = self.rng.getrandbits(1)
        await reset(d.clk_i, d.rst_ni, cycles)
        self.evt = {"drop": 0, "lit": 0, "match": 0, "chain": 0}
        self.exp_evt = {"drop": 0, "lit": 0, "match": 0, "chain": 0}
        self._start_tasks()
        return lost

    def submit(self, seg):
        seg.predict(self.cfg)
        self.segments.append(seg)
        self.seg_q.append(seg)
        self.byte_q.append(seg)
        self.tok_q.append(seg)
        self.exp_evt["drop"] += seg.exp_drops
        self.exp_evt["lit"] += sum(1 for t in seg.expected if t[0] == "L")
        self.exp_evt["match"] += sum(1 for t in seg.expected if t[0] == "M")
        self.exp_evt["chain"] += seg.exp_chain
        return seg

    def _gap(self, p):
        if p and self.rng.random() < p:
            return self.rng.randint(1, self.timing.burst)
        return 0

    async def _seg_driver(self):
        d = self.dut
        clk = d.clk_i
        while True:
            if not self.seg_q:
                d.seg_valid_i.value = 0
                await RisingEdge(clk)
                continue
            for _ in range(self._gap(self.timing.seg_gap)):
                d.seg_valid_i.value = 0
                await RisingEdge(clk)
            seg = self.seg_q[0]
            d.seg_valid_i.value = 1
            d.seg_cmd_i.value = seg.cmd()
            d.best_nice_i.value = seg.lengths.nice
            d.best_good_i.value = seg.lengths.good
            await self._handshake(d.seg_ready_o)
            seg.cmd_taken = True
            self.seg_q.popleft()
            d.seg_valid_i.value = 0
            d.seg_cmd_i.value = self.rng.getrandbits(SEG_CMD_W)
            # The lane takes the lengths with the command only.
            d.best_nice_i.value = self.rng.getrandbits(9)
            d.best_good_i.value = self.rng.getrandbits(9)

    def _beats(self, seg):
        data = seg.lane_bytes()
        if not data:
            return [(b"", 1)]
        out = []
        i = 0
        for n in beat_sizes(seg.prime_len, len(data), self.W):
            out.append((data[i:i + n], int(i + n >= len(data))))
            i += n
        return out

    async def _handshake(self, ready):
        """Hold the presented beat until ``ready`` is seen at a rising edge."""
        clk = self.dut.clk_i
        while True:
            await ReadOnly()
            taken = int(ready.value)
            await RisingEdge(clk)
            if taken:
                return

    async def _byte_driver(self):
        d = self.dut
        clk = d.clk_i
        W = self.W
        while True:
            if not self.byte_q:
                d.in_valid_i.value = 0
                await RisingEdge(clk)
                continue
            seg = self.byte_q[0]
            # A segment's bytes follow its command (match lane page, segment command).
            while not seg.cmd_taken:
                d.in_valid_i.value = 0
                await RisingEdge(clk)
            for chunk, last in self._beats(seg):
                for _ in range(self._gap(self.timing.in_gap)):
                    d.in_valid_i.value = 0
                    d.in_data_i.value = self.rng.getrandbits(16 * W)
                    await RisingEdge(clk)
                # Bytes past nbytes are random: the lane must ignore them.
                pad = bytes(self.rng.getrandbits(8) for _ in range(2 * W - len(chunk)))
                d.in_data_i.value = int.from_bytes(chunk + pad, "little")
                d.in_nbytes_i.value = len(chunk)
                d.in_last_i.value = last
                d.in_valid_i.value = 1
                await self._handshake(d.in_ready_o)
                now = self.clock.now()
                if seg.first_beat_cycle is None:
                    seg.first_beat_cycle = now
                seg.last_beat_cycle = now
                self.beats_in += 1
                if self.log_beats:
                    self.beat_log.append(now)
            self.byte_q.popleft()
            d.in_valid_i.value = 0
            d.in_last_i.value = 0

    async def _tok_monitor(self):
        d = self.dut
        clk = d.clk_i
        W = self.W
        held = None  # beat presented and not taken in the previous cycle
        stall_left = 0
        while True:
            await RisingEdge(clk)
            if stall_left > 0:
                ready = 0
                stall_left -= 1
            else:
                g = self._gap(self.timing.tok_stall)
                ready = 0 if g else 1
                stall_left = max(g - 1, 0)
            d.tok_ready_i.value = ready
            await ReadOnly()
            valid = int(d.tok_valid_o.value)
            beat = None
            if valid:
                beat = (int(d.tok_data_o.value), int(d.tok_count_o.value),
                        int(d.tok_last_o.value), int(d.tok_eob_o.value))
            if held is not None:
                if not valid:
                    self.violation(f"cycle {self.clock.now()}: tok_valid dropped before ready")
                elif beat != held:
                    self.violation(f"cycle {self.clock.now()}: token beat changed while "
                                   f"stalled: {held} -> {beat}")
            held = beat if valid and not ready else None
            if valid and ready:
                self._take(beat)

    def _take(self, beat):
        data, count, last, eob = beat
        now = self.clock.now()
        if eob:
            self.violation(f"cycle {now}: lane set eob")
        if count > self.W:
            self.violation(f"cycle {now}: token count {count} > {self.W}")
            count = self.W
        if count == 0 and not last:
            self.violation(f"cycle {now}: token beat with count 0 and no last")
        if not self.tok_q:
            self.violation(f"cycle {now}: token beat with no segment outstanding")
            return
        seg = self.tok_q[0]
        for k in range(count):
            word = (data >> (TOKEN_W * k)) & ((1 << TOKEN_W) - 1)
            seg.tokens.append(compress.word_token(word))
        if last:
            seg.last_tok_cycle = now
            seg.done = True
            self.tok_q.popleft()
            self._check_segment(seg)

    def _check_segment(self, seg):
        got, want = seg.tokens, seg.expected
        if got == want:
            return
        i = next((k for k in range(min(len(got), len(want))) if got[k] != want[k]),
                 min(len(got), len(want)))
        pos = seg.seg_start + sum(compress.token_bytes(t) for t in want[:i])
        self.violation(f"{seg}: tokens differ at token {i} (position {pos}): expected "
                       f"{want[i:i + 4]}, got {got[i:i + 4]} ({len(want)} expected, "
                       f"{len(got)} received)")

    async def _evt_monitor(self):
        d = self.dut
        clk = d.clk_i
        while True:
            await RisingEdge(clk)
            await ReadOnly()
            self.evt["drop"] += int(d.evt_drop_o.value)
            self.evt["lit"] += int(d.evt_lit_o.value)
            self.evt["match"] += int(d.evt_match_o.value)
            chain = int(d.evt_chain_o.value)
            if chain > 2 * self.W:
                self.violation(f"cycle {self.clock.now()}: evt_chain_o {chain} > {2 * self.W}")
            self.evt["chain"] += chain

    def busy(self):
        return bool(self.tok_q)

    async def wait_done(self, max_cycles, what=""):
        start = self.clock.now()
        while self.busy():
            if self.clock.now() - start > max_cycles:
                seg = self.tok_q[0]
                self.violation(f"time-out after {max_cycles} cycles ({what}): {seg} has "
                               f"{len(seg.tokens)} of {len(seg.expected)} tokens; "
                               f"{len(self.byte_q)} segments with bytes left")
                return False
            await RisingEdge(self.dut.clk_i)
        # Events may trail the last token by a few cycles.
        for _ in range(32):
            await RisingEdge(self.dut.clk_i)
        return True

    def final_checks(self):
        v = list(self.violations)
        for seg in self.segments:
            if not seg.done:
                v.append(f"{seg}: not completed")
        for k in ("drop", "lit", "match", "chain"):
            if self.evt[k] != self.exp_evt[k]:
                v.append(f"evt_{k}: {self.evt[k]} counted, {self.exp_evt[k]} expected")
        return v
