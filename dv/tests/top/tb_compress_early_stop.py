"""Early stop of an overflowing split job: a 512 KiB text-and-binary job, lanes 4 (two lanes on
bring-up), prime 8K, level fast, with dst_cap = 4 KiB, far below its stream.

The compression algorithm page ("Completion of a compress job") says the job stops once the
overflow is certain: its lanes stop, its reads drain, nothing is written at or past
dst + dst_cap, the record says OUTPUT_OVERFLOW / OUTPUT_FULL with bytes_produced = dst_cap. The
intent is that an overflowing job costs the engine about the time it takes to produce dst_cap
bytes, not the time of the whole job. Figures and bound:

- the full job cannot complete in fewer than N / (m * CLANE_BYTES) cycles, where the split
  rule cuts it into n segments (6 on server, 4 on bring-up, with prime 8K) and m = min(n,
  NUM_CLANES) lanes search its N bytes at CLANE_BYTES bytes per cycle each (16,384 cycles on
  server, 65,536 on bring-up; the primes only add work), a lower bound of the full job's
  doorbell-to-record time taken from the specification instead of a second 512 KiB run;
- the overflow is certain at the latest when one segment alone has produced dst_cap bytes: at a
  lane's rate and a compression ratio of about 0.4 on this mix that is about 1,300 cycles after
  the segments start (server), plus the drain of the reads in flight (at most the read DMA's
  outstanding bursts, 512 beats, after one memory latency) and one write latency for the last
  data and the record: about 2,400 cycles, 15 % of the bound;
- asserted: doorbell to record within a quarter of that lower bound (the "small fraction",
  with room for a rule that waits for one segment alone to pass the cap), and the job's source
  reads cover under half of its bytes (the feeders stop).

Checks besides: the record against the model (status, error, bytes_produced = dst_cap), the
guard pattern past dst + dst_cap untouched and every write inside [dst, dst + dst_cap) (the
memory policy), and a job after it on the same queue completes OK byte for byte (its lanes are
free again).
"""

import os
import sys

import pyuvm
from cocotb.triggers import Timer

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampmodel.codes import Err, Fmt, Huff, Level, Status  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402
from compress_split import segment_count  # noqa: E402

JOB_BYTES = 512 * 1024
CAP = 4096
PRIME = 8192
LANES = 4
FRACTION = 0.25


@pyuvm.test()
class TbCompressEarlyStop(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 600_000, "seed": 371, "rd_latency": 200, "wr_latency": 200}

    async def body(self):
        d = self.drv
        cfg = self.cfg
        jobs = JobFactory(self)
        await d.enable()
        qs = await d.setup_queue(0, 2, msi=False)
        data = casegen.text_binary(371, JOB_BYTES)
        big = jobs.compress(qs, data, Fmt.GZIP, Level.FAST, huff=Huff.FIXED, lanes=LANES,
                            prime=PRIME, cap=CAP, name="early stop 512 KiB")
        after = jobs.compress(qs, casegen.text(5, 6000), Fmt.ZLIB, Level.DEFAULT, lanes=1,
                              name="after")
        await jobs.post(qs, [big])
        e = big.entry
        assert (e.expected.status, e.expected.err) == (Status.OUTPUT_OVERFLOW, Err.OUTPUT_FULL)
        # Wait for the record without failing on a scoreboard mismatch first, so that the figure
        # is printed in any case; the mismatch fails the test below.
        for _ in range(400_000 // 64):
            if e.record is not None:
                break
            await Timer(64 * self.clocks.core_period_ps, unit="ps")
        assert e.record is not None, "no record of the overflowing job"
        cycles = self.clocks.core_cycles(e.t_record_ps - self.reg.accept_ps(e.doorbell))
        n = segment_count(cfg, JOB_BYTES, LANES, PRIME)
        lanes = min(n, cfg.num_clanes)
        bound = JOB_BYTES / (lanes * cfg.clane_bytes)
        src_reads = self.mem.reads_in(big.src, big.src + JOB_BYTES)
        read_bytes = sum(min(b.end, big.src + JOB_BYTES) - max(b.start, big.src)
                         for b in src_reads)
        line = (f"512 KiB over a {CAP}-byte capacity, {n} segments on {lanes} lanes: doorbell "
                f"to record {cycles:.0f} cycles = {cycles / bound:.1%} of the full job's lower "
                f"bound {bound:.0f}; "
                f"source bytes read {read_bytes} of {JOB_BYTES}")
        self.log.info("%s", line)
        print(f"[{cfg.name}] {line}", flush=True)
        self.env.fail_on_errors()
        await jobs.post(qs, [after])
        await d.wait_idle([qs], timeout_cycles=100_000)
        jobs.check_all([big, after])
        assert e.record.status == Status.OUTPUT_OVERFLOW, f"status {e.record.status}"
        assert after.entry.record.status == Status.OK
        problems = []
        if cycles > FRACTION * bound:
            problems.append(f"overflowing job took {cycles:.0f} cycles, more than "
                            f"{FRACTION:.0%} of {bound:.0f}")
        if read_bytes >= JOB_BYTES // 2:
            problems.append(f"{read_bytes} of {JOB_BYTES} source bytes read: the feeders did "
                            f"not stop")
        assert not problems, "; ".join(problems)
