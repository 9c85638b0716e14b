"""Environment of the table-builder unit bench: per lane a token-buffer agent (requests and
histogram reads) and an encoder agent (res, tbl and hdr beats with random backpressure), all
driven from one per-cycle loop, and the checks against the reference model.

Expected results come from ``ampmodel.blocks.plan_block`` (written from the compression
algorithm page), given each request's histogram, Huffman mode and the lane's bit position
``pos`` (0 for a request with ``req_first``, else the previous block's ``next_pos``), never from
the DUT. The protocol rules checked are those of the amp_htb_if header and the unit page:
payloads held until taken, res then 316 tbl beats then hdr beats for a dynamic block, reads only
between a taken request and its hist_done, every index read once in ascending order, one
result at a time in request order over the lanes, round-robin service, evt_block_o once per res.
The histogram of a request is served only from its handshake to its hist_done; other cycles
drive random data, so a read taken in the wrong cycle sees wrong counters.
"""

import os
import random
from collections import deque

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from ampmodel.blocks import BT_DYNAMIC, BTYPE_NAMES, plan_block
from ampmodel.codes import Huff
from ampmodel.config import Config
from ampmodel.huffman import check_code
from tb_util import Packed, SimClock, reset

HTB_SYMS = 316
HIST_RD_N = 8
HIST_W = 15
HTB_SRC_W = 17
HTB_IDX_W = 9
HDR_W = 32
NB_W = 6
NRD = (HTB_SYMS + HIST_RD_N - 1) // HIST_RD_N


def bench_config():
    name = os.environ.get("AMP_CFG", "server")
    return Config.bringup() if name == "bringup" else Config.server()


class Request:
    """One block's request as the token buffer posts it, and what came back."""

    def __init__(self, lane, hist, huff, first, name=""):
        self.lane = lane
        self.f_ll, self.f_d, self.src_bytes = hist
        if not 1 <= self.src_bytes <= 65535:
            raise ValueError("src_bytes outside 1..65535")
        if max(self.f_ll + self.f_d) >= 1 << HIST_W:
            raise ValueError("a counter wider than HIST_W")
        self.huff = huff
        self.first = first
        self.name = name
        self.plan = None  # model's result, made when the request is taken
        self.t_req = None  # cycle of the request handshake
        self.t_res = None  # cycle of the res handshake
        self.t_tbl = None  # cycle of the last tbl handshake
        self.t_end = None  # cycle the result ended
        self.t_done = None  # cycle of hist_done
        self.reads = []  # indices read, in order
        self.t_last_read = None
        self.btype = None
        self.tbl = []
        self.hdr = []  # (bits, nbits, last) per beat
        self.done = False

    def counter(self, idx):
        if idx < 286:
            return self.f_ll[idx]
        if idx < HTB_SYMS:
            return self.f_d[idx - 286]
        return 0

    def read_word(self, idx):
        v = 0
        for k in range(HIST_RD_N - 1, -1, -1):
            v = (v << HIST_W) | self.counter(idx + k)
        return v

    def __repr__(self):
        return (f"lane {self.lane} {self.name} huff {Huff(self.huff).name} first {self.first} "
                f"src {self.src_bytes}")


class Timing:
    """Backpressure and request gaps: probability per cycle, in bursts of 1..burst cycles."""

    def __init__(self, res_stall=0.0, tbl_stall=0.0, hdr_stall=0.0, req_gap=0.0, burst=1,
                 max_outstanding=2):
        self.res_stall = res_stall
        self.tbl_stall = tbl_stall
        self.hdr_stall = hdr_stall
        self.req_gap = req_gap
        self.burst = burst
        self.max_outstanding = max_outstanding


class LaneState:
    def __init__(self):
        self.pending = deque()  # not yet presented
        self.presented = None  # on req_* now
        self.gap = 0
        self.hist_q = deque()  # taken, histogram not done
        self.result_q = deque()  # taken, result not ended
        self.read_idx = None  # index read in the previous cycle
        self.pos = 0
        self.stall = {"res": 0, "tbl": 0, "hdr": 0}
        self.held = {}  # channel -> payload presented and not taken in the previous cycle
        self.passed = 0  # other lanes' requests taken while this one waits


class HtbEnv:
    """Drives amp_htb_tb and checks every result against the model."""

    def __init__(self, dut, seed, log):
        self.dut = dut
        self.cfg = bench_config()
        self.n = int(os.environ.get("AMP_HTB_LANES", self.cfg.num_clanes))
        self.rng = random.Random(seed)
        self.log = log
        self.timing = Timing()
        self.violations = []
        self.max_violations = 20
        self.lanes = [LaneState() for _ in range(self.n)]
        self.requests = []  # every submitted request
        self.completed = []  # in completion order
        self.accept_order = []  # lanes in request-handshake order
        self.order_q = deque()  # taken requests whose result has not ended, over all lanes
        self.res_count = 0
        self.evt_count = 0
        self.in_reset = False
        self.cycle = 0
        self.lost = 0

    # Signals ------------------------------------------------------------------------------------
    def _bind(self):
        d = self.dut
        n = self.n
        self.p_req_valid = Packed(d.req_valid_i, n, 1)
        self.p_req_huff = Packed(d.req_huff_i, n, 2)
        self.p_req_first = Packed(d.req_first_i, n, 1)
        self.p_req_src = Packed(d.req_src_bytes_i, n, HTB_SRC_W)
        self.p_hist = Packed(d.hist_rd_data_i, n, HIST_RD_N * HIST_W)
        self.p_res_ready = Packed(d.res_ready_i, n, 1)
        self.p_tbl_ready = Packed(d.tbl_ready_i, n, 1)
        self.p_hdr_ready = Packed(d.hdr_ready_i, n, 1)
        self.inputs = [self.p_req_valid, self.p_req_huff, self.p_req_first, self.p_req_src,
                       self.p_hist, self.p_res_ready, self.p_tbl_ready, self.p_hdr_ready]
        self.o = {name: Packed(getattr(d, name), n, w) for name, w in (
            ("req_ready_o", 1), ("hist_rd_en_o", 1), ("hist_rd_idx_o", HTB_IDX_W),
            ("hist_done_o", 1), ("res_valid_o", 1), ("res_btype_o", 2), ("tbl_valid_o", 1),
            ("tbl_sym_o", HTB_IDX_W), ("tbl_code_o", 15), ("tbl_len_o", 4), ("hdr_valid_o", 1),
            ("hdr_bits_o", HDR_W), ("hdr_nbits_o", NB_W), ("hdr_last_o", 1))}

    def violation(self, text):
        text = f"cycle {self.cycle}: {text}"
        if len(self.violations) < self.max_violations:
            self.log.error(text)
        self.violations.append(text)

    async def start(self):
        d = self.dut
        self.clock = SimClock(d.clk_i)
        self._bind()
        d.rst_ni.value = 0
        for p in self.inputs:
            p.flush()
        self.clock.start()
        await reset(d.clk_i, d.rst_ni)
        self.task = cocotb.start_soon(self._loop())

    # Stimulus -----------------------------------------------------------------------------------
    def submit(self, lane, hist, huff=Huff.DYNAMIC, first=None, name=""):
        """Queue a request on ``lane``; ``first`` defaults to a random choice (True for the
        lane's first request)."""
        st = self.lanes[lane]
        if first is None:
            first = not any(r.lane == lane for r in self.requests) or self.rng.random() < 0.2
        r = Request(lane, hist, huff, first, name)
        self.requests.append(r)
        st.pending.append(r)
        return r

    def idle(self):
        return all(not s.pending and s.presented is None and not s.result_q and not s.hist_q
                   for s in self.lanes)

    async def wait_idle(self, budget, what):
        start = self.cycle
        while not self.idle():
            await RisingEdge(self.dut.clk_i)
            if self.cycle - start > budget:
                left = sum(len(s.pending) + len(s.result_q) for s in self.lanes)
                self.violation(f"{what}: {left} requests not done within {budget} cycles")
                raise AssertionError(self.violations[-1])
        await RisingEdge(self.dut.clk_i)

    async def reset_under_traffic(self, cycles=4):
        """Assert reset for ``cycles`` cycles now; requests in flight are forgotten and the
        lanes start again with a first block."""
        self.in_reset = True
        for _ in range(cycles):
            await RisingEdge(self.dut.clk_i)
        self.in_reset = False
        await RisingEdge(self.dut.clk_i)

    # Per-cycle loop -----------------------------------------------------------------------------
    def _gap(self, p):
        if p and self.rng.random() < p:
            return self.rng.randint(1, self.timing.burst)
        return 0

    def _ready(self, st, ch, p):
        if st.stall[ch] > 0:
            st.stall[ch] -= 1
            return 0
        g = self._gap(p)
        if g:
            st.stall[ch] = g - 1
            return 0
        return 1

    def _drive(self):
        t = self.timing
        rst = self.in_reset
        self.dut.rst_ni.value = 0 if rst else 1
        for lane, st in enumerate(self.lanes):
            # Histogram data for the read of the previous cycle, random otherwise.
            if st.read_idx is not None and st.hist_q:
                self.p_hist.set(lane, st.hist_q[0].read_word(st.read_idx))
            else:
                self.p_hist.set(lane, self.rng.getrandbits(HIST_RD_N * HIST_W))
            st.read_idx = None
            # Request
            if st.presented is None and st.pending and not rst:
                if st.gap > 0:
                    st.gap -= 1
                elif len(st.result_q) < t.max_outstanding:
                    st.presented = st.pending.popleft()
            r = st.presented
            if r is not None:
                self.p_req_valid.set(lane, 1)
                self.p_req_huff.set(lane, r.huff)
                self.p_req_first.set(lane, int(r.first))
                self.p_req_src.set(lane, r.src_bytes)
            else:
                self.p_req_valid.set(lane, 0)
                self.p_req_huff.set(lane, self.rng.getrandbits(2))
                self.p_req_first.set(lane, self.rng.getrandbits(1))
                self.p_req_src.set(lane, self.rng.getrandbits(HTB_SRC_W))
            self.p_res_ready.set(lane, self._ready(st, "res", t.res_stall))
            self.p_tbl_ready.set(lane, self._ready(st, "tbl", t.tbl_stall))
            self.p_hdr_ready.set(lane, self._ready(st, "hdr", t.hdr_stall))
        for p in self.inputs:
            p.flush()

    def _forget(self):
        """Reset: every request in flight is lost (its result is not predicted)."""
        for st in self.lanes:
            lost = list(st.result_q)
            if st.presented is not None:
                lost.append(st.presented)
            for r in lost:
                if r in self.requests:
                    self.requests.remove(r)
            self.lost += len(lost)
            st.presented = None
            st.hist_q.clear()
            st.result_q.clear()
            st.read_idx = None
            st.held = {}
            st.passed = 0
            for r in st.pending:
                r.first = True
                break
        self.order_q.clear()
        self.evt_count = self.res_count

    async def _loop(self):
        clk = self.dut.clk_i
        while True:
            await RisingEdge(clk)
            self.cycle = self.clock.now()
            if self.in_reset:
                self._forget()
            self._drive()
            await ReadOnly()
            self._sample()

    def _sample(self):
        o = {k: p.read() for k, p in self.o.items()}
        if self.in_reset:
            return
        evt = int(self.dut.evt_block_o.value)
        self.evt_count += evt
        fired = [bool(o["req_ready_o"][l]) and self.lanes[l].presented is not None
                 for l in range(self.n)]
        for lane, st in enumerate(self.lanes):
            self._sample_lane(lane, st, o, fired)

    def _sample_lane(self, lane, st, o, fired):
        # Request handshake
        if fired[lane]:
            r = st.presented
            st.presented = None
            st.gap = self._gap(self.timing.req_gap)
            pos = 0 if r.first else st.pos
            r.plan = plan_block(r.f_ll, r.f_d, r.src_bytes, r.huff, pos)
            st.pos = r.plan.next_pos
            r.t_req = self.cycle
            st.hist_q.append(r)
            st.result_q.append(r)
            self.order_q.append(r)
            self.accept_order.append(lane)
            if st.passed > self.n - 1:
                self.violation(f"lane {lane} waited for {st.passed} other requests")
            st.passed = 0
        elif st.presented is not None:
            st.passed += sum(fired)
        # Histogram reads and hist_done
        if o["hist_rd_en_o"][lane]:
            idx = o["hist_rd_idx_o"][lane]
            if not st.hist_q:
                self.violation(f"lane {lane}: histogram read {idx} with no request open")
            else:
                h = st.hist_q[0]
                want = HIST_RD_N * len(h.reads)
                if idx != want:
                    self.violation(f"lane {lane}: read index {idx}, expected {want}")
                h.reads.append(idx)
                h.t_last_read = self.cycle
                st.read_idx = idx
        if o["hist_done_o"][lane]:
            if not st.hist_q:
                self.violation(f"lane {lane}: hist_done with no request open")
            else:
                h = st.hist_q.popleft()
                h.t_done = self.cycle
                if len(h.reads) != NRD:
                    self.violation(f"lane {lane}: hist_done after {len(h.reads)} reads")
                if h.reads and self.cycle < h.t_last_read + 2:
                    self.violation(f"lane {lane}: hist_done {self.cycle - h.t_last_read} "
                                   f"cycles after the last read, before its data was taken")
        # Results
        self._result(lane, st, o)

    def _hold(self, st, ch, valid, ready, payload, lane):
        held = st.held.get(ch)
        if held is not None:
            if not valid:
                self.violation(f"lane {lane}: {ch}_valid dropped before ready")
            elif payload != held:
                self.violation(f"lane {lane}: {ch} payload changed while stalled: {held} -> "
                               f"{payload}")
        st.held[ch] = payload if valid and not ready else None

    def _result(self, lane, st, o):
        rv, tv, hv = o["res_valid_o"][lane], o["tbl_valid_o"][lane], o["hdr_valid_o"][lane]
        rr = self.p_res_ready.values[lane]
        tr = self.p_tbl_ready.values[lane]
        hr = self.p_hdr_ready.values[lane]
        self._hold(st, "res", rv, rr, (o["res_btype_o"][lane],), lane)
        self._hold(st, "tbl", tv, tr, (o["tbl_sym_o"][lane], o["tbl_code_o"][lane],
                                       o["tbl_len_o"][lane]), lane)
        self._hold(st, "hdr", hv, hr, (o["hdr_bits_o"][lane], o["hdr_nbits_o"][lane],
                                       o["hdr_last_o"][lane]), lane)
        if not (rv or tv or hv):
            return
        if not st.result_q:
            self.violation(f"lane {lane}: result beat with no request taken")
            return
        r = st.result_q[0]
        if self.order_q and self.order_q[0] is not r:
            self.violation(f"lane {lane}: result before the older request of lane "
                           f"{self.order_q[0].lane}")
        if rv:
            if r.btype is not None:
                self.violation(f"lane {lane}: a second res beat for {r}")
            if rr:
                r.btype = o["res_btype_o"][lane]
                r.t_res = self.cycle
                self.res_count += 1
                if r.btype != BT_DYNAMIC:
                    self._end(lane, st, r)
        if tv:
            if r.btype != BT_DYNAMIC or len(r.tbl) >= HTB_SYMS:
                self.violation(f"lane {lane}: tbl beat out of order (type {r.btype}, "
                               f"{len(r.tbl)} beats)")
            elif tr:
                r.tbl.append((o["tbl_sym_o"][lane], o["tbl_code_o"][lane],
                              o["tbl_len_o"][lane]))
                if len(r.tbl) == HTB_SYMS:
                    r.t_tbl = self.cycle
        if hv:
            if r.btype != BT_DYNAMIC or len(r.tbl) < HTB_SYMS:
                self.violation(f"lane {lane}: hdr beat before the table")
            elif hr:
                r.hdr.append((o["hdr_bits_o"][lane], o["hdr_nbits_o"][lane],
                              o["hdr_last_o"][lane]))
                if o["hdr_last_o"][lane]:
                    self._end(lane, st, r)

    def _end(self, lane, st, r):
        r.t_end = self.cycle
        r.done = True
        st.result_q.popleft()
        if self.order_q and self.order_q[0] is r:
            self.order_q.popleft()
        self.completed.append(r)
        for e in self.compare(r):
            self.violation(f"{r}: {e}")

    # Comparison with the model -----------------------------------------------------------------
    def compare(self, r):
        p = r.plan
        errs = []
        if r.btype != p.btype:
            errs.append(f"block type {BTYPE_NAMES.get(r.btype, r.btype)}, model "
                        f"{BTYPE_NAMES[p.btype]} (costs stored {p.cost_stored} fixed "
                        f"{p.cost_fixed} dynamic {p.cost_dynamic}, pos {p.pos})")
            return errs
        if r.btype != BT_DYNAMIC:
            return errs
        syms = [t[0] for t in r.tbl]
        if syms != list(range(HTB_SYMS)):
            errs.append("tbl symbols not 0..315 in order")
        lens = [t[2] for t in r.tbl]
        codes = [t[1] for t in r.tbl]
        for name, sl, lmax in (("literal/length", slice(0, 286), 15),
                               ("distance", slice(286, 316), 15)):
            bad = check_code(lens[sl], codes[sl], lmax)
            if bad:
                errs.append(f"{name} table not valid: {bad}")
        want = p.table
        got = list(zip(codes, lens))
        if got != want:
            diff = [s for s in range(HTB_SYMS) if got[s] != want[s]]
            errs.append(f"table differs from the model at {len(diff)} symbols, first "
                        f"{diff[0]}: (code, len) {got[diff[0]]}, model {want[diff[0]]}")
        bits = 0
        nbits = 0
        for k, (b, nb, last) in enumerate(r.hdr):
            if not 1 <= nb <= HDR_W:
                errs.append(f"hdr beat {k}: nbits {nb}")
            if b >> nb:
                errs.append(f"hdr beat {k}: bits above nbits")
            if not last and nb != HDR_W:
                errs.append(f"hdr beat {k}: {nb} bits before the last beat")
            bits |= (b & ((1 << nb) - 1)) << nbits
            nbits += nb
        if (bits, nbits) != (p.hdr_bits, p.hdr_nbits):
            first = next((k for k in range(max(nbits, p.hdr_nbits))
                          if (bits >> k) & 1 != (p.hdr_bits >> k) & 1), None)
            errs.append(f"header {nbits} bits, model {p.hdr_nbits} (HLIT {p.hlit} HDIST "
                        f"{p.hdist} HCLEN {p.hclen}); first differing bit {first}")
        return errs

    def final_checks(self):
        v = list(self.violations)
        notdone = [r for r in self.requests if not r.done]
        if notdone:
            v.append(f"{len(notdone)} requests without a result, first {notdone[0]}")
        if self.evt_count != self.res_count:
            v.append(f"evt_block_o pulsed {self.evt_count} times for {self.res_count} res beats")
        return v
