"""Sustained rate of one match lane at the top level: a 512 KiB compress job with lanes=1,
huff=fixed, level fast, on a text-and-binary mix, no backpressure.

The match-lane page specifies the lane at one window of CLANE_BYTES (W) bytes per cycle: 8 B per
cycle (server), 4 (bring-up). Two figures are measured and printed:

- doorbell to record: from the accept of the QTAIL write on AXI4-Lite to the last W beat of the
  record. The bound is T <= N / W + O + 2 * blocks, with the fixed overhead O derived from the
  requirements, not from results: the 4 KiB lanes=1 huff=fixed target allows 1,200 cycles at
  100-cycle memory, of which 4096 / 8 = 512 cycles are the lane's own search, so the rest of the
  path (descriptor fetch, first data, pipeline, cut-through encode, last B, record) is allowed
  688 cycles; the architecture's budget of that path holds three memory latencies (descriptor
  read, first source read, last data B), so at latency L the allowance is 688 + 3 * (L - 100).
  The descriptor and the record are 64 bytes each: a narrower bus adds 64 / DATA_BYTES - 2 beats
  to each. Per block, the token buffer spends one extra cycle on the beat split at the block
  boundary and the encoder one pipeline slot on the block header (token buffer and encoder pages,
  timing): 2 cycles per block of the model's stream.
- compress path: from the first R beat of the source to the last W beat of the destination
  stream (the environment sees both on the AXI4 port). The bound is N / W + P + 2 * blocks, with
  P the sum of the unit pages' stated latencies from an R beat to its bytes on W: read DMA R beat
  to rsp_valid 9; feeder beat FIFO 2; lane, last beat to its token beat 18; token buffer cut
  through 5; encoder token beat to accumulator 8 (server, 7 bring-up) plus 1 to the output beat;
  write DMA closing beat to the first W beat 7 and 7 more beats of the last burst; the segment
  end and trailer, one slot each, 2: 59 cycles (server).

Memory: the requirements' 200-cycle read latency (their default for throughput targets) and 200
cycles for writes in the server configuration. The requirements state no memory latency for
bring-up, and its 8 reads and 4 writes outstanding are not specified to cover 200 cycles, so
bring-up runs on the 100-cycle memory of the requirements' latency target. There the feeder's
4 B/cycle needs 4 of the 8 read credits (read DMA page, "Credits and throughput"), which only
the shared credit pool gives one port while the others are idle. The output must equal
the model's stream byte for byte and Python's zlib must inflate it to the source.
"""

import os
import sys
from collections import defaultdict, deque

import cocotb
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge
from cocotb.utils import get_sim_time

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampmodel.blocks import cut_blocks  # noqa: E402
from ampmodel.codes import Fmt, Huff, Level, Status  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402

JOB_BYTES = 512 * 1024
REQ_4K_CYCLES = 1200  # requirements: 4 KiB, lanes=1, huff=fixed, 100-cycle memory
REQ_4K_LATENCY = 100
REQ_4K_SEARCH = 4096 // 8  # the server lane's search time of the 4 KiB job
MEM_ACCESSES_IN_PATH = 3  # descriptor read, first source read, last data B
PER_BLOCK_CYCLES = 2
RECORD_BYTES = 64
SERVER_BEATS_64B = 2


class RBeatMonitor:
    """Times of the R handshakes that carry bytes of [lo, hi), per the AR log of the memory."""

    def __init__(self, dut, mem, lo, hi, lanes):
        self.dut = dut
        self.lo = lo
        self.hi = hi
        self.lanes = lanes
        self.by_id = defaultdict(deque)  # AXI keeps read order per ID
        self.first_ps = None
        self.last_ps = None
        self.beats = 0
        self.errors = []
        mem.read_listeners.append(self._on_ar)
        cocotb.start_soon(self._run())

    def _on_ar(self, b):
        self.by_id[b.axid].append([b, 0])

    async def _run(self):
        d = self.dut
        while True:
            await RisingEdge(d.core_clk_i)
            await ReadOnly()
            if not (int(d.m_axi_rvalid.value) and int(d.m_axi_rready.value)):
                continue
            rid = int(d.m_axi_rid.value)
            q = self.by_id.get(rid)
            if not q:
                self.errors.append(f"R beat with id {rid} and no burst outstanding")
                continue
            entry = q[0]
            b, n = entry
            start = b.start + n * b.size
            entry[1] += 1
            if entry[1] == b.length:
                q.popleft()
            if start < self.hi and self.lo < start + b.size:
                now = get_sim_time("ps")
                if self.first_ps is None:
                    self.first_ps = now
                self.last_ps = now
                self.beats += 1


@pyuvm.test()
class TbCompressRate(AmpBaseTest):
    def settings(self):
        lat = 200 if os.environ.get("AMP_CONFIG", "server") == "server" else 100
        return {"cycle_budget": 2 * JOB_BYTES // 4 + 60_000, "seed": 311, "rd_latency": lat,
                "wr_latency": lat}

    async def body(self):
        d = self.drv
        cfg = self.cfg
        tb = self.tbcfg
        W = cfg.clane_bytes
        data_bytes = cfg.axi_data_w // 8
        jobs = JobFactory(self)
        await d.enable()
        qs = await d.setup_queue(0, 2, msi=False)
        data = casegen.text_binary(tb.seed, JOB_BYTES)
        c = jobs.compress(qs, data, Fmt.ZLIB, Level.FAST, huff=Huff.FIXED, lanes=1,
                          name="rate/text_binary")
        r_mon = RBeatMonitor(self.env.dut, self.mem, c.src, c.src + len(data),
                             data_bytes)
        w_times = []
        dst_lo, dst_hi = c.dst, c.dst + c.cap

        def on_write(b, addr, piece, t_ps):
            if dst_lo <= addr < dst_hi:
                w_times.append(t_ps)

        self.mem.write_listeners.append(on_write)
        await jobs.post(qs, [c])
        await d.wait_idle([qs], timeout_cycles=2 * JOB_BYTES // W + 40_000)
        jobs.check_all([c])
        e = c.entry
        assert e.record.status == Status.OK, f"status {e.record.status}"
        assert not r_mon.errors, r_mon.errors[0]
        assert r_mon.first_ps is not None and w_times, "no source R beat or no output W beat"

        tokens = e.expected.tokens[0]
        blocks = len(cut_blocks(tokens, cfg.tokbuf_depth))
        lane_cycles = JOB_BYTES / W
        narrow = 2 * (RECORD_BYTES // data_bytes - SERVER_BEATS_64B)
        overhead = (REQ_4K_CYCLES - REQ_4K_SEARCH
                    + MEM_ACCESSES_IN_PATH * (max(tb.rd_latency, tb.wr_latency) - REQ_4K_LATENCY)
                    + narrow)
        enc_lat = 5 + (W.bit_length() - 1)
        path_latency = 9 + 2 + 18 + 5 + enc_lat + 1 + 7 + 7 + 2
        t_total = self.clocks.core_cycles(e.t_record_ps - self.reg.accept_ps(e.doorbell))
        t_path = self.clocks.core_cycles(max(w_times) - r_mon.first_ps)
        t_src = self.clocks.core_cycles(r_mon.last_ps - r_mon.first_ps)
        bound_total = lane_cycles + overhead + PER_BLOCK_CYCLES * blocks
        bound_path = lane_cycles + path_latency + PER_BLOCK_CYCLES * blocks
        lane_rate = JOB_BYTES / max(t_total - overhead - PER_BLOCK_CYCLES * blocks, 1)
        path_rate = JOB_BYTES / max(t_path - path_latency - PER_BLOCK_CYCLES * blocks, 1)
        # Diagnosis of a miss: source bursts in flight (AR handshake to last R beat) at most.
        src_bursts = self.mem.reads_in(c.src, c.src + len(data))
        events = sorted([(b.t_addr, 1) for b in src_bursts]
                        + [(b.t_data, -1) for b in src_bursts])
        in_flight = peak = 0
        for _, step in events:
            in_flight += step
            peak = max(peak, in_flight)
        out_len = len(e.expected.output)
        lines = [
            f"512 KiB lanes=1 fixed fast, {out_len} bytes out, {blocks} blocks, memory "
            f"{tb.rd_latency}/{tb.wr_latency} cycles",
            f"doorbell to record {t_total:.0f} cycles = {JOB_BYTES / t_total:.3f} B/cycle; "
            f"bound {bound_total:.0f} (N/W {lane_cycles:.0f} + overhead {overhead} + "
            f"{PER_BLOCK_CYCLES * blocks}); lane rate net of the overhead {lane_rate:.3f} "
            f"B/cycle (spec {W})",
            f"compress path, first source R beat to last output W beat {t_path:.0f} cycles = "
            f"{JOB_BYTES / t_path:.3f} B/cycle; bound {bound_path:.0f} (pipeline "
            f"{path_latency}); net {path_rate:.3f} B/cycle",
            f"source R beats, first to last: {t_src:.0f} cycles ({r_mon.beats} beats); "
            f"{len(src_bursts)} source bursts, at most {peak} in flight",
        ]
        for line in lines:
            self.log.info("%s", line)
            print(f"[{cfg.name}] {line}", flush=True)
        problems = []
        if t_total > bound_total:
            problems.append(f"doorbell to record {t_total:.0f} cycles > {bound_total:.0f}: the "
                            f"lane runs below {W} B/cycle ({lane_rate:.3f})")
        if t_path > bound_path:
            problems.append(f"compress path {t_path:.0f} cycles > {bound_path:.0f}: the lane "
                            f"runs below {W} B/cycle ({path_rate:.3f})")
        if problems:
            problems.append(f"at most {peak} source bursts in flight over {tb.rd_latency}-cycle "
                            f"memory")
        assert not problems, "; ".join(problems)
