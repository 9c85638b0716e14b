"""Environment of the inflate-lane unit bench: job driver, read-port and write-port models,
done monitor and scoreboard on the reference model.

Written from the specification: the decompression semantics page (what a job produces), the
formats page (descriptor, result codes), the inflate lane page (ports, job handshakes), the read
DMA and write DMA pages and the interface headers (amp_job_if, amp_done_if, amp_rd_if,
amp_wr_if). Expected results come from ``ampmodel.inflate``; nothing is read from the DUT's
internals.

One coroutine runs the whole bench cycle by cycle: right after each rising edge it applies the
handshakes of that edge and drives the bench's inputs for the next cycle; in the read-only phase
it samples the DUT's outputs and decides which handshakes the next edge completes.

Port models:
- read port (amp_rd_if.dma): commands with random ready; return beats realigned to byte 0,
  every beat full but the last (rdma page), bytes past rsp_nbytes random; programmable first-beat
  latency and random gaps; an error on a chosen beat (floor(B / DATA_BYTES) full beats, then one
  error beat); abort drops everything, holds cmd_ready and idle low for a drain time.
- write port (amp_wr_if.dma): open with random ready and at most four statuses pending; data
  with random ready, never in the open cycle; bytes past the capacity dropped and dat_full as the
  wdma page gives it; status after a programmable latency, with a programmable error.

Checks per job: the read command and the write open carry the descriptor's fields (one of each
per job, none for a job without both stream flags); handshake payloads hold still while
stalled; job_ready stays low while a job is in flight; the result comes after the write status
was taken and with the read port idle; status, error code, bit offset, byte counts, checksum and
the bytes written against the model (the fields the specification leaves open for AXI errors
and overflows are not compared; for a read error the bytes written must be a prefix of the
output decoded before the failing beat). A model result of a zlib-made stream is compared with
zlib's input. evt_out_bytes_o must add up to the bytes the write port took. A job with no
handshake on any port for HANG_CYCLES is reported as a hang and the DUT is reset, so that the
remaining jobs still run. reset_under_traffic() resets the DUT on request of a test and drops
the job in flight (the per-cycle event check is then skipped).
"""

import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge
from cocotb.utils import get_sim_steps, get_sim_time

from ampmodel import inflate_ctx
from ampmodel.codes import Err, Status
from ampmodel.decompress import ContextStore, read_record
from ampmodel.inflate import inflate
from ampmodel.inflate_stream import inflate_job
from ilane_ctxmem import INPUTS as CTX_INPUTS
from ilane_ctxmem import CtxMem
from ilane_job import Job  # noqa: F401 (tests import it from here)
from ilane_stream import Stream
from ilane_timing import Timing

CLK_PERIOD_NS = 2
RESP_SLVERR = 2
RESP_DECERR = 3
ERR_OF_RESP = {RESP_SLVERR: Err.AXI_SLVERR, RESP_DECERR: Err.AXI_DECERR}
ADDR_MASK = (1 << 48) - 1

# job_result_t fields from the most significant down (amp_pkg).
RESULT_FIELDS = (("status", 8), ("err", 8), ("err_bit_offset", 64), ("bytes_consumed", 32),
                 ("bytes_produced", 32), ("checksum", 32))


def unpack_result(word):
    out = {}
    for name, width in reversed(RESULT_FIELDS):
        out[name] = word & ((1 << width) - 1)
        word >>= width
    return out


def bench_data_bytes():
    return 16 if os.environ.get("AMP_CFG", "server") == "bringup" else 32


class IlaneEnv:
    INPUTS = ("job_valid_i", "job_tag_i", "job_qid_i", "job_desc_i", "done_ready_i",
              "rd_cmd_ready_i", "rd_rsp_valid_i", "rd_rsp_data_i", "rd_rsp_nbytes_i",
              "rd_rsp_last_i", "rd_rsp_err_i", "rd_rsp_resp_i", "wr_open_ready_i",
              "wr_dat_ready_i", "wr_dat_full_i", "wr_sts_valid_i", "wr_sts_bytes_i",
              "wr_sts_overflow_i", "wr_sts_err_i", "wr_sts_resp_i") + CTX_INPUTS
    HANG_CYCLES = 2000

    def __init__(self, dut, seed, log):
        self.dut = dut
        self.W = bench_data_bytes()
        self.rng = random.Random(seed)
        self.log = log
        self.timing = Timing()
        self.violations = []
        self.max_violations = 30
        self.jobs = []
        self.job_q = deque()  # not yet presented or accepted
        self.inflight = None  # accepted, result not taken
        self.evt_total = 0
        self.wr_total = 0
        self.evt_seq = []  # (cycle, bytes) of evt_out_bytes_o, nonzero cycles
        self.wr_seq = []  # (cycle, bytes) of accepted write beats, nonzero beats
        self.cycle = 0
        self.last = {}
        self.hangs = 0
        self.reset_left = 0
        self.reset_request = False
        self.resets = 0
        self.lost = []  # jobs dropped by a reset under traffic
        self.hang_cycles = self.HANG_CYCLES
        # AMP_ILANE_TRACE=1 logs every job's start and end (to find the job of a failure).
        self.trace = bool(os.environ.get("AMP_ILANE_TRACE"))
        # Context ports: one memory for every stream's record; the model's records by address.
        self.ctx = CtxMem(self, seed)
        self.streams = ContextStore()

    # ------------------------------------------------------------------ helpers
    def violation(self, text):
        if len(self.violations) < self.max_violations:
            self.log.error(f"cycle {self.cycle}: {text}")
        self.violations.append(f"cycle {self.cycle}: {text}")

    def _stall(self, p, state):
        """Random stall in bursts: ``state`` is a one-element list of cycles left."""
        if state[0] > 0:
            state[0] -= 1
            return True
        if p and self.rng.random() < p:
            state[0] = self.rng.randint(1, self.timing.burst) - 1
            return True
        return False

    def drive(self, name, value):
        """Write an input of the DUT when its value changes (each write is a VPI call)."""
        if self.last.get(name) != value:
            getattr(self.dut, name).value = value
            self.last[name] = value

    def now(self):
        steps = get_sim_steps(CLK_PERIOD_NS, "ns")
        return (get_sim_time("step") + steps // 2) // steps

    # ------------------------------------------------------------------ jobs
    def predict(self, job):
        if not (job.first and job.last):
            self._predict_stateful(job)
            return
        exp = inflate(job.src, job.fmt, job.cap)
        if job.plain is not None and exp.status == Status.OK and exp.output != job.plain:
            self.violation(f"{job}: reference model output differs from zlib's input "
                           "(model or stimulus fault)")
        job.exp_full = exp
        if job.rd_err is not None:
            k, _ = job.rd_err
            cut = inflate(job.src[:k * self.W], job.fmt, job.cap)
            if cut.status == Status.DATA_ERR and cut.err == Err.TRUNCATED and \
                    cut.err_bit_offset == 8 * k * self.W:
                job.exp_kind = "rd_err"
                exp = cut
            else:
                job.exp_kind = "model"
                exp = cut
        elif job.wr_err is not None:
            job.exp_kind = "wr_err"
        else:
            job.exp_kind = "model"
        job.exp = exp

    def _predict_stateful(self, job):
        """A stateful job: the record comes from the model's earlier prediction at the same
        address, or from the bench's context memory."""
        if job.rd_err is not None or job.wr_err is not None:
            raise ValueError("source or output errors are not combined with stateful jobs")
        rec = None
        if not job.first:
            rec = self.streams.get(job.ctx_addr, self.ctx.read)
            job.ctx_read_limit = len(rec)
        exp, saved = inflate_job(job.src, job.fmt, job.cap, first=bool(job.first),
                                 last=bool(job.last), record=rec)
        job.exp_full = exp
        if job.ctx_rd_err is not None:
            if job.first:
                raise ValueError("a first job reads no context record")
            job.exp_kind = "ctx_rd_err"
            saved = None
        elif job.ctx_wr_err is not None:
            if saved is None:
                raise ValueError("a context write error on a job that saves nothing")
            job.exp_kind = "ctx_wr_err"
            self.streams.forget(job.ctx_addr)
            saved = None
        else:
            job.exp_kind = "model"
            if saved is not None:
                self.streams.put(job.ctx_addr, saved)
        job.exp_record = saved
        job.exp = exp

    def submit(self, job):
        r = self.rng
        job.tag = r.getrandbits(4)
        job.qid = r.getrandbits(6)
        job.job_id = r.getrandbits(32)
        job.src_addr = r.getrandbits(48)
        job.dst_addr = r.getrandbits(48)
        if job.cap is None:
            job.cap = r.choice((0x7FFFFFFF, 0xFFFFFFFF, 1 << 24))
        self.predict(job)
        self.jobs.append(job)
        self.job_q.append(job)
        return job

    # ------------------------------------------------------------------ start
    async def start(self):
        d = self.dut
        d.rst_ni.value = 0
        for name in self.INPUTS:
            self.drive(name, 0)
        self.drive("rd_idle_i", 1)
        self.drive("cr_idle_i", 1)
        Clock(d.clk_i, CLK_PERIOD_NS, unit="ns").start(start_high=False)
        for _ in range(8):
            await RisingEdge(d.clk_i)
        self.drive("rst_ni", 1)
        await RisingEdge(d.clk_i)
        self._init_state()
        self.task = cocotb.start_soon(self._run())

    def _init_state(self):
        # Job driver
        self.job_pres = None
        self.job_gap = [0]
        # Read port
        self.rd_cmds = deque()  # accepted commands: [job, beats deque, ready cycle]
        self.rd_cur = None  # beat presented (held until taken)
        self.rd_gap = [0]
        self.cmd_stall = [0]
        self.rd_drain = 0  # cycles of abort drain left
        self.rd_idle_delay = 0
        self.cmd_held = None
        self.abort_count = 0
        # Write port
        self.stream = None
        self.stream_open_cycle = None
        self.sts_q = deque()  # [stream, ready cycle, bytes, overflow, err, resp]
        self.sts_cur = None
        self.open_held = None
        self.dat_held = None
        self.open_stall = [0]
        self.wr_stall = [0]
        self.done_stall = [0]
        self.done_held = None
        self.progress = self.cycle
        self.rd_idle_now = True
        self.ctx.reset()

    # ------------------------------------------------------------------ main loop
    async def _run(self):
        d = self.dut
        clk = d.clk_i
        W = self.W
        rng = self.rng
        hs = {}
        while True:
            await RisingEdge(clk)
            self.cycle += 1
            cyc = self.cycle
            if self.reset_left:
                self._reset_cycle()
                hs = {}
                continue
            self._apply(hs, cyc)
            if self.inflight is not None and self.inflight.accept_cycle == cyc:
                self._arm_ctx_errors(self.inflight)
            if self._hung(cyc):
                continue
            if self.reset_request:
                self._reset_traffic()
                continue
            t = self.timing
            drive = self.drive
            # ---- job driver
            # The next job is presented while the lane is busy: job_ready must hold it off.
            if self.job_pres is None and self.job_q:
                if not self._stall(t.job_gap, self.job_gap):
                    self.job_pres = self.job_q[0]
                    drive("job_tag_i", self.job_pres.tag)
                    drive("job_qid_i", self.job_pres.qid)
                    drive("job_desc_i", self.job_pres.desc())
            drive("job_valid_i", int(self.job_pres is not None))
            # ---- done ready
            drive("done_ready_i", int(not self._stall(t.done_stall, self.done_stall)))
            # ---- read command ready (low while an abort drains)
            cmd_rdy = self.rd_drain == 0 and not self._stall(t.cmd_stall, self.cmd_stall)
            drive("rd_cmd_ready_i", int(cmd_rdy))
            # ---- read return beat
            if self.rd_drain > 0:
                self.rd_drain -= 1
                self.rd_cur = None
            elif self.rd_cur is None and self.rd_cmds:
                c = self.rd_cmds[0]
                if cyc >= c[2] and c[1] and not self._stall(t.rd_gap, self.rd_gap):
                    self.rd_cur = c[1][0]
            if self.rd_cur is not None:
                data, nbytes, last, err, resp = self.rd_cur
                drive("rd_rsp_data_i", data)
                drive("rd_rsp_nbytes_i", nbytes)
                drive("rd_rsp_last_i", last)
                drive("rd_rsp_err_i", err)
                drive("rd_rsp_resp_i", resp)
                drive("rd_rsp_valid_i", 1)
            else:
                drive("rd_rsp_valid_i", 0)
            idle = not self.rd_cmds and self.rd_cur is None and self.rd_drain == 0
            if idle and self.rd_idle_delay > 0:
                self.rd_idle_delay -= 1
                idle = False
            self.rd_idle_now = idle
            drive("rd_idle_i", int(idle))
            # ---- write open ready: no open stream and a free status slot
            slots = len(self.sts_q) + (self.sts_cur is not None)
            open_rdy = self.stream is None and slots < 4 and \
                not self._stall(t.wr_open_stall, self.open_stall)
            drive("wr_open_ready_i", int(open_rdy))
            # ---- write data ready (never in the open cycle), full
            s = self.stream
            dat_ok = s is not None and self.stream_open_cycle < cyc
            dat_rdy = dat_ok and not self._stall(t.wr_stall, self.wr_stall)
            drive("wr_dat_ready_i", int(dat_rdy))
            drive("wr_dat_full_i", int(s is not None and s.full))
            # ---- write status
            if self.sts_cur is None and self.sts_q and cyc >= self.sts_q[0][1]:
                self.sts_cur = self.sts_q.popleft()
            if self.sts_cur is not None:
                _, _, nb, ovf, err, resp = self.sts_cur
                drive("wr_sts_valid_i", 1)
                drive("wr_sts_bytes_i", nb)
                drive("wr_sts_overflow_i", ovf)
                drive("wr_sts_err_i", err)
                drive("wr_sts_resp_i", resp)
            else:
                drive("wr_sts_valid_i", 0)
            # ---- context ports
            self.ctx.drive(cyc)
            # ---- sample
            await ReadOnly()
            hs = self._sample()
            if any(hs[k] for k in ("job", "cmd", "rsp", "open", "dat", "sts", "done", "ccmd",
                                   "crsp", "copen", "cdat", "csts")):
                self.progress = cyc

    def _hung(self, cyc):
        """A job in flight with no handshake on any port for HANG_CYCLES: report it with the
        port state, reset the DUT and go on with the next job."""
        if self.inflight is None or cyc - self.progress < self.hang_cycles:
            return False
        job = self.inflight
        d = self.dut
        state = {n: int(getattr(d, n).value) for n in (
            "job_ready_o", "done_valid_o", "rd_cmd_valid_o", "rd_rsp_ready_o",
            "wr_open_valid_o", "wr_dat_valid_o", "wr_sts_ready_o")}
        self.violation(f"{job}: hang, no handshake for {self.hang_cycles} cycles; DUT outputs "
                       f"{state}; read beats left {sum(len(c[1]) for c in self.rd_cmds)}, "
                       f"beat presented {self.rd_cur is not None}, stream open "
                       f"{self.stream is not None}, statuses pending {len(self.sts_q)}, "
                       f"status presented {self.sts_cur is not None}, status taken "
                       f"{job.stream.sts_taken if job.stream else None}, rd idle "
                       f"{self.rd_idle_now}, aborts {self.abort_count}, "
                       f"written {len(job.stream.written) if job.stream else None} of "
                       f"{len(job.exp.output) if job.exp else 0}; DUT reset")
        job.done = True
        job.hung = True
        self.hangs += 1
        self.inflight = None
        self.reset_left = 8
        self._reset_cycle()
        return True

    def _reset_traffic(self):
        """Reset requested by the test: the job in flight is dropped (nothing predicted for
        it), the jobs not yet taken run after the reset."""
        self.reset_request = False
        job = self.inflight
        if job is not None:
            job.done = True
            job.lost = True
            self.lost.append(job)
        self.inflight = None
        self.reset_left = 8
        self.resets += 1
        self._reset_cycle()

    async def reset_under_traffic(self):
        """Reset the DUT at the next cycle, with whatever is in flight, and wait until it is out
        of reset. Returns the job that was dropped, or None."""
        n = len(self.lost)
        self.reset_request = True
        while self.reset_request or self.reset_left:
            await RisingEdge(self.dut.clk_i)
        return self.lost[n] if len(self.lost) > n else None

    def _reset_cycle(self):
        self.drive("rst_ni", 0)
        for name in self.INPUTS:
            self.drive(name, 0)
        self.drive("rd_idle_i", 1)
        self.drive("cr_idle_i", 1)
        self.reset_left -= 1
        if self.reset_left == 0:
            self.drive("rst_ni", 1)
            self._init_state()

    def _sample(self):
        d = self.dut
        hs = {}
        v = lambda s: int(getattr(d, s).value)  # noqa: E731
        # job
        jv, jr = self.last["job_valid_i"], v("job_ready_o")
        if self.inflight is not None and jr:
            self.violation(f"job_ready high while {self.inflight} is in flight")
        hs["job"] = jv and jr
        # done
        dv = v("done_valid_o")
        if dv:
            cur = (v("done_tag_o"), v("done_result_o"))
            if self.done_held is not None and cur != self.done_held:
                self.violation(f"done changed while stalled: {self.done_held} -> {cur}")
            hs["done"] = cur if self.last["done_ready_i"] else None
            self.done_held = None if self.last["done_ready_i"] else cur
        else:
            if self.done_held is not None:
                self.violation("done_valid dropped before ready")
            self.done_held = None
            hs["done"] = None
        # read command
        cv = v("rd_cmd_valid_o")
        if cv:
            cur = (v("rd_cmd_addr_o"), v("rd_cmd_len_o"), v("rd_cmd_tag_o"), v("rd_cmd_gather_o"),
                   v("rd_cmd_gather_cnt_o"))
            if self.cmd_held is not None and cur != self.cmd_held:
                self.violation(f"read command changed while stalled: {self.cmd_held} -> {cur}")
            taken = self.last["rd_cmd_ready_i"]
            hs["cmd"] = cur if taken else None
            self.cmd_held = None if taken else cur
        else:
            if self.cmd_held is not None:
                self.violation("rd cmd_valid dropped before cmd_ready")
            self.cmd_held = None
            hs["cmd"] = None
        hs["rsp"] = bool(self.rd_cur is not None and v("rd_rsp_ready_o"))
        hs["abort"] = v("rd_abort_o")
        # write open
        ov = v("wr_open_valid_o")
        if ov:
            cur = (v("wr_open_addr_o"), v("wr_open_cap_o"), v("wr_open_tag_o"))
            if self.open_held is not None and cur != self.open_held:
                self.violation(f"write open changed while stalled: {self.open_held} -> {cur}")
            taken = self.last["wr_open_ready_i"]
            hs["open"] = cur if taken else None
            self.open_held = None if taken else cur
        else:
            if self.open_held is not None:
                self.violation("open_valid dropped before open_ready")
            self.open_held = None
            hs["open"] = None
        # write data
        wv = v("wr_dat_valid_o")
        if wv:
            nb = v("wr_dat_nbytes_o")
            data = v("wr_dat_data_o")
            if nb < self.W:
                data &= (1 << (8 * nb)) - 1
            cur = (data, nb, v("wr_dat_last_o"))
            if self.dat_held is not None and cur != self.dat_held:
                self.violation(f"write beat changed while stalled: {self.dat_held} -> {cur}")
            taken = self.last["wr_dat_ready_i"]
            hs["dat"] = cur if taken else None
            self.dat_held = None if taken else cur
        else:
            if self.dat_held is not None:
                self.violation("dat_valid dropped before dat_ready")
            self.dat_held = None
            hs["dat"] = None
        hs["sts"] = bool(self.sts_cur is not None and v("wr_sts_ready_o"))
        hs["evt"] = v("evt_out_bytes_o")
        hs.update(self.ctx.sample(v, self.last))
        return hs

    def _apply(self, hs, cyc):
        """Handshakes of the edge that started cycle ``cyc``."""
        if not hs:
            return
        W = self.W
        rng = self.rng
        t = self.timing
        self.evt_total += hs["evt"]
        if hs["evt"]:
            self.evt_seq.append((cyc, hs["evt"]))
        if hs["job"]:
            job = self.job_pres
            self.job_q.popleft()
            self.job_pres = None
            self.inflight = job
            job.accept_cycle = cyc
            if self.trace:
                self.log.info(f"cycle {cyc}: start {job}")
        self.ctx.apply(hs, cyc, self.inflight)
        # read return beat taken (counts as delivered even in an abort cycle)
        if hs["rsp"]:
            beat = self.rd_cur
            self.rd_cur = None
            c = self.rd_cmds[0]
            c[1].popleft()
            if beat[2]:
                self.rd_cmds.popleft()
                self.rd_idle_delay = 1
        if hs["cmd"] is not None:
            addr, ln, tag, gather, gcnt = hs["cmd"]
            job = self.inflight
            if job is None:
                self.violation(f"read command {hs['cmd']} with no job in flight")
            else:
                if job.cmd is not None:
                    self.violation(f"{job}: second read command")
                job.cmd = hs["cmd"]
                exp = (job.src_addr, len(job.src), job.tag, job.gather, job.gather_cnt)
                if (addr, ln, tag, gather, gcnt) != exp:
                    self.violation(f"{job}: read command {hs['cmd']}, expected {exp}")
                self.rd_cmds.append([job, self._beats(job), cyc + rng.randint(*t.rd_lat)])
        if hs["abort"]:
            self.abort_count += 1
            pending = bool(self.rd_cmds) or self.rd_cur is not None
            self.rd_cmds.clear()
            self.rd_cur = None
            self.rd_drain = rng.randint(1, 24) if pending else 1
        if hs["open"] is not None:
            addr, cap, tag = hs["open"]
            job = self.inflight
            if job is None:
                self.violation(f"write open {hs['open']} with no job in flight")
            else:
                if job.stream is not None:
                    self.violation(f"{job}: second write stream")
                exp = (job.dst_addr, job.cap, job.tag)
                if (addr, cap, tag) != exp:
                    self.violation(f"{job}: write open {hs['open']}, expected {exp}")
            self.stream = Stream(job, addr, cap, tag)
            if job is not None:
                job.stream = self.stream
            self.stream_open_cycle = cyc
        if hs["dat"] is not None:
            data, nb, last = hs["dat"]
            s = self.stream
            if s is None:
                self.violation("write beat with no open stream")
            else:
                if nb > W:
                    self.violation(f"dat_nbytes {nb} > {W}")
                    nb = W
                self.wr_total += nb
                if nb:
                    self.wr_seq.append((cyc, nb))
                b = data.to_bytes(W, "little")[:nb]
                room = s.cap - len(s.written)
                s.written += b[:max(room, 0)]
                s.given += nb
                if len(s.written) >= s.cap:
                    s.full = True
                j = s.job
                if j is not None and nb:
                    if j.first_out_cycle is None:
                        j.first_out_cycle = cyc
                    j.last_out_cycle = cyc
                if last:
                    s.closed = True
                    self.stream = None
                    err = int(j is not None and j.wr_err is not None)
                    resp = j.wr_err if err else 0
                    self.sts_q.append([s, cyc + rng.randint(*t.sts_lat), len(s.written),
                                       int(s.given > s.cap), err, resp])
        if hs["sts"]:
            s = self.sts_cur[0]
            s.sts_taken = True
            self.sts_cur = None
        if hs["done"] is not None:
            tag, word = hs["done"]
            job = self.inflight
            if job is None:
                self.violation(f"done {hs['done']} with no job in flight")
            else:
                self.inflight = None
                job.done = True
                job.done_cycle = cyc
                job.result = unpack_result(word)
                if self.trace:
                    self.log.info(f"cycle {cyc}: done {job}: {job.result}")
                if tag != job.tag:
                    self.violation(f"{job}: done tag {tag}, expected {job.tag}")
                self._check_done(job)

    def _beats(self, job):
        W = self.W
        rng = self.rng
        src = job.src
        n = len(src)
        fail = job.rd_err[0] if job.rd_err is not None else None
        beats = deque()
        for k in range(0, (n + W - 1) // W):
            chunk = src[k * W:(k + 1) * W]
            if fail is not None and k >= fail:
                break
            pad = rng.randbytes(W - len(chunk))
            beats.append((int.from_bytes(chunk + pad, "little"), len(chunk),
                          int(fail is None and (k + 1) * W >= n), 0, 0))
        if fail is not None:
            beats.append((rng.getrandbits(8 * W), 0, 1, 1, job.rd_err[1]))
        elif n == 0:
            beats.append((rng.getrandbits(8 * W), 0, 1, 0, 0))
        return beats

    # ------------------------------------------------------------------ checks
    def _arm_ctx_errors(self, job):
        """Errors injected on the context ports for the job just taken."""
        if job.ctx_rd_err is not None:
            self.ctx.rd_err_next = job.ctx_rd_err
        if job.ctx_wr_err is not None:
            self.ctx.wr_err_next = job.ctx_wr_err

    def _check_ctx(self, job):
        """Context port use of a job (formats page, context record)."""
        stateful = not (job.first and job.last)
        if job.first and job.ctx_cmds:
            self.violation(f"{job}: context read by a job with first")
        if stateful and not job.first:
            if not job.ctx_cmds:
                self.violation(f"{job}: continuing job read no context record")
            for addr, ln, tag, _, _, skip in job.ctx_cmds:
                lo = addr + skip - job.ctx_addr
                if lo < 0 or lo + ln > max(job.ctx_read_limit, inflate_ctx.HEADER_BYTES):
                    self.violation(f"{job}: context read of {ln} bytes at record byte {lo}, "
                                   f"outside the {job.ctx_read_limit} bytes of the record")
                if tag != job.tag:
                    self.violation(f"{job}: context read tag {tag}, expected {job.tag}")
        want = job.exp_record
        saves = job.exp_kind == "ctx_wr_err" or want is not None
        if not saves:
            if job.ctx_streams:
                self.violation(f"{job}: context written by a job that saves nothing")
            return
        if len(job.ctx_streams) != 1:
            self.violation(f"{job}: {len(job.ctx_streams)} context write streams, expected 1")
            return
        s = job.ctx_streams[0]
        if s.addr != job.ctx_addr or s.tag != job.tag:
            self.violation(f"{job}: context stream at {s.addr:#x} tag {s.tag}, expected "
                           f"{job.ctx_addr:#x} tag {job.tag}")
        if not s.closed or not s.sts_taken:
            self.violation(f"{job}: result before the context save's status was taken")
        if want is not None:
            got = bytes(s.written)
            if len(got) != len(want):
                self.violation(f"{job}: context record of {len(got)} bytes, expected "
                               f"{len(want)}")
            diff = inflate_ctx.record_diff(want, got + bytes(max(0, len(want) - len(got))))
            if diff:
                self.violation(f"{job}: context record: {diff}")

    def _check_done(self, job):
        r = job.result
        if job.stream is not None and not job.stream.sts_taken:
            self.violation(f"{job}: result before the write status was taken")
        if not self.rd_idle_now or not self.ctx.idle_now:
            self.violation(f"{job}: result while a read port is not idle")
        self._check_ctx(job)
        if job.exp_kind == "ctx_rd_err":
            want = dict(status=Status.AXI_RD_ERR, err=ERR_OF_RESP[job.ctx_rd_err[1]],
                        err_bit_offset=0, bytes_consumed=0, bytes_produced=0)
            self._cmp(job, want, r)
            if job.stream is not None and job.stream.written:
                self.violation(f"{job}: output written after a context read error")
            return
        if job.exp_kind == "ctx_wr_err":
            want = dict(status=Status.AXI_WR_ERR, err=ERR_OF_RESP[job.ctx_wr_err],
                        err_bit_offset=0)
            self._cmp(job, want, r)
            return
        exp = job.exp
        if (exp.status, exp.err) == (Status.UNSUPPORTED, Err.UNSUP_STATEFUL):
            want = dict(status=exp.status, err=exp.err, err_bit_offset=0, bytes_consumed=0,
                        bytes_produced=0)
            self._cmp(job, want, r)
            if job.stream is not None and job.stream.written:
                self.violation(f"{job}: output written for a refused context record")
            return
        if job.stream is None:
            self.violation(f"{job}: no write stream was opened")
        elif not job.stream.closed:
            self.violation(f"{job}: write stream not closed")
        written = bytes(job.stream.written) if job.stream is not None else b""
        exp = job.exp
        if job.exp_kind == "rd_err":
            want = dict(status=Status.AXI_RD_ERR, err=ERR_OF_RESP[job.rd_err[1]],
                        err_bit_offset=0)
            self._cmp(job, want, r)
            if not exp.output.startswith(written):
                self.violation(f"{job}: written bytes are not a prefix of the output decoded "
                               f"before the failing beat ({len(written)} written)")
            return
        if job.exp_kind == "wr_err":
            want = dict(status=Status.AXI_WR_ERR, err=ERR_OF_RESP[job.wr_err], err_bit_offset=0)
            self._cmp(job, want, r)
            if written != exp.output[:len(written)] or len(written) != min(len(exp.output),
                                                                           job.cap):
                self.violation(f"{job}: written bytes differ from the model's output "
                               f"({len(written)} written, {len(exp.output)} expected)")
            return
        want = dict(status=exp.status, err=exp.err, err_bit_offset=exp.err_bit_offset,
                    bytes_produced=exp.bytes_produced)
        if exp.bytes_consumed is not None:
            want["bytes_consumed"] = exp.bytes_consumed
        if exp.checksum is not None:
            want["checksum"] = exp.checksum
        self._cmp(job, want, r)
        if written != exp.output:
            i = next((k for k in range(min(len(written), len(exp.output)))
                      if written[k] != exp.output[k]), min(len(written), len(exp.output)))
            self.violation(f"{job}: output differs at byte {i} ({len(written)} written, "
                           f"{len(exp.output)} expected): got {written[i:i + 8].hex()}, "
                           f"expected {exp.output[i:i + 8].hex()}")

    def _cmp(self, job, want, got):
        bad = []
        for k, v in want.items():
            if got[k] != int(v):
                bad.append(f"{k} {got[k]:#x} (expected {int(v):#x})")
        if bad:
            names = ""
            try:
                names = f" [got {Status(got['status']).name}/{Err(got['err']).name}]"
            except ValueError:
                pass
            self.violation(f"{job}: " + ", ".join(bad) + names)

    # ------------------------------------------------------------------ waiting
    def busy(self):
        return bool(self.job_q) or self.inflight is not None or self.ctx.busy()

    async def wait_done(self, max_cycles, what=""):
        start = self.cycle
        clk = self.dut.clk_i
        while self.busy():
            # A hung job costs the hang detection time on top of the budget.
            if self.cycle - start > max_cycles + self.hangs * (self.hang_cycles + 100):
                job = self.inflight or self.job_q[0]
                self.violation(f"time-out after {max_cycles} cycles ({what}) waiting for {job}; "
                               f"{len(self.job_q)} jobs not started")
                return False
            await RisingEdge(clk)
        for _ in range(8):
            await RisingEdge(clk)
        return True

    def budget(self, jobs, factor=1.0):
        total = sum(len(j.src) + (len(j.exp.output) if j.exp is not None else 0) for j in jobs)
        return int(2000 * len(jobs) + factor * 3 * total + 20000)

    def final_checks(self):
        v = list(self.violations)
        for job in self.jobs:
            if not job.done:
                v.append(f"{job}: not completed")
        if self.evt_seq != self.wr_seq and self.hangs == 0 and self.resets == 0:
            i = next((k for k in range(min(len(self.evt_seq), len(self.wr_seq)))
                      if self.evt_seq[k] != self.wr_seq[k]), None)
            where = "" if i is None else \
                f": first difference {self.evt_seq[i]} against beat {self.wr_seq[i]}"
            v.append("evt_out_bytes_o is not the byte count of the write beats accepted in "
                     f"the same cycle{where}")
        if self.evt_total != self.wr_total and self.resets == 0:
            v.append(f"evt_out_bytes_o counted {self.evt_total} bytes, the write port took "
                     f"{self.wr_total}")
        return v
