"""Errors of stateful streams (decompression semantics page, stateful jobs and completion
record): a distance beyond the stream's output in a continuing job (DIST_TOO_FAR at the distance
symbol's stream bit offset, bytes_consumed counted from the job's first byte) next to distances
into the previous job's output that are allowed; a faulty dynamic header whose field is cut by
the job boundary (the error in the job that holds the field's last bit, bytes_consumed 0 when
the field began in the earlier job); a gzip trailer mismatch in the last job, compared with the
whole stream's CRC-32; a continuing job whose record was never written (UNSUPPORTED /
UNSUP_STATEFUL, counts 0, nothing written); the stream's last job ending before the stream
(TRUNCATED at the stream's byte count). Records, outputs and context records against the model,
with the context monitor of dv/tests/cases/inflate_jobs.py."""

import os
import random
import sys
import zlib

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
import inflate_dynamic as D  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampmodel.codes import Err, Fmt, Status  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402
from inflate_jobs import ContextMonitor, StatefulStream, wait_cycles  # noqa: E402
from inflate_streams import zlib_stream  # noqa: E402


@pyuvm.test()
class TbInflateStatefulErr(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 800_000, "seed": 419, "rd_latency": 30, "wr_latency": 20}

    async def body(self):
        d = self.drv
        jobs = JobFactory(self)
        rng = random.Random(self.tbcfg.seed)
        mon = ContextMonitor(self)
        await d.enable()
        qs = await d.setup_queue(12 % self.cfg.num_queues, 6, msi=True)
        streams = []
        want = []
        # Distances across the job boundary: 3000 and 2900 allowed, 3100 beyond the stream.
        hist = rng.randbytes(3000)
        w = D.BitOut()
        D.stored(w, hist)
        D.DynBlock([("M", 20, 3000), ("M", 3, 2900), ("M", 3, 3100)]).write(w, final=True)
        far = w.where("dist2")
        s = w.value()
        streams.append(StatefulStream(jobs, qs, s, Fmt.RAW, [3005], name="far_across"))
        want.append((Err.DIST_TOO_FAR, far))
        # Faulty dynamic headers cut inside the faulty field or just after it.
        for i, (name, raw, err, off, plain) in enumerate(D.dynamic_fault_cases((3,))[::4]):
            cut = max(1, min(len(raw) - 1, off // 8 + i % 2))
            streams.append(StatefulStream(jobs, qs, raw, Fmt.RAW, [cut], name=f"cut/{name}"))
            want.append((Err[err], off))
        # gzip CRC mismatch, the trailer in the last of three jobs.
        plain = casegen.text(4191, 5000)
        g = bytearray(zlib_stream(plain, 6, zlib.Z_DEFAULT_STRATEGY, Fmt.GZIP))
        g[-8] ^= 0x10
        streams.append(StatefulStream(jobs, qs, bytes(g), Fmt.GZIP,
                                      [len(g) // 3, len(g) - 6], name="gzip_crc"))
        want.append((Err.CHECKSUM_MISMATCH, 8 * (len(g) - 8)))
        # Truncated: the last job ends before the stream.
        z = zlib_stream(plain, 6, zlib.Z_DEFAULT_STRATEGY, Fmt.ZLIB)
        t = z[:len(z) - 100]
        streams.append(StatefulStream(jobs, qs, t, Fmt.ZLIB, [len(t) // 2], name="truncated"))
        want.append((Err.TRUNCATED, 8 * len(t)))
        # A continuing job with no record written at ctx_addr (the guard pattern is read).
        streams.append(StatefulStream(jobs, qs, z[100:], Fmt.ZLIB, [], name="no_record",
                                      flags=[(0, 1)]))
        want.append((Err.UNSUP_STATEFUL, 0))
        cases = [c for st in streams for c in st.cases]
        for k in range(0, len(cases), 16):
            await jobs.post(qs, cases[k:k + 16])
            await d.wait_idle([qs], timeout_cycles=wait_cycles(cases[k:k + 16]) + 40_000)
        jobs.check_all(cases)
        mon.check()
        for st, (err, off) in zip(streams, want):
            # The first job that does not complete with OK carries the stream's error (a job
            # after it restores a record that was never saved and is refused).
            bad = [c.entry for c in st.cases if c.entry.expected.status != Status.OK]
            assert bad, f"{st.name}: the model predicts no error"
            exp = bad[0].expected
            assert (exp.err, exp.err_bit_offset) == (err, off), (
                f"{st.name}: the model gives {exp.err.name} at {exp.err_bit_offset}, the "
                f"stimulus {err.name} at {off}")
            assert bad[0].record.status in (Status.DATA_ERR, Status.UNSUPPORTED), st.name
        self.log.info("%d stateful error streams, %d jobs", len(streams), len(cases))
