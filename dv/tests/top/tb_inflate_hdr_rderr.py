"""Source read errors inside zlib and gzip headers and trailers of stateful decompress jobs
(decompression semantics page, "Completion record of a decompress job": a read error is
AXI_RD_ERR with the response's code, bit offset 0, byte counts not predicted; "Stateful jobs": a
job that ends with an error saves nothing; requirements, interfaces: the queue continues).

Cases (dv/tests/cases/hdr_err_cuts.py), one read beat of the bad job answered SLVERR or DECERR,
every other beat OKAY, the source placed so that the failing beat holds only the named field's
bytes of the job's source:
- gzip member with FEXTRA (200 bytes), FNAME (91), FCOMMENT (126) and FHCRC, a 431-byte header:
  first jobs without ``last`` whose source ends in the body, with the failing beat inside
  FEXTRA, FNAME and FCOMMENT; and first jobs cut inside the header (in FCOMMENT, in FEXTRA) with
  the failing beat before the cut (in FNAME, in FEXTRA);
- zlib: a first job without ``last`` whose first beat holds only the two header bytes; a zlib
  stream with FDICT on a first job with ``flag_dict`` whose source ends after DICTID, the beat of
  DICTID failing (after D is taken into the history);
- trailers: streams over two jobs, the second holding the end of the final block and the
  trailer (part of it without ``last``: Adler-32 cut, CRC-32 with part of ISIZE; all of it with
  ``last``), the failing beat the trailer's.
The stimulus is checked on the model's parse (field layout, the fields of the failing beat, where
each job's source ends), and without the error the model completes each bad job with OK and,
when it is not ``last``, a saved context record: the outcome a read error must not give.

Each bad job must end AXI_RD_ERR with the response's code and bit offset 0 (expected values from
the specification: the scoreboard compares them, the counts are left open), its
``bytes_consumed`` not past the bytes before the failing beat and its ``bytes_produced`` not past
the model's output of those bytes, the bytes written the model's first output bytes and nothing
past them, no write into the stream's context record buffer after the previous job's record
(none at all for a first job) and the buffer's content unchanged (the guard pattern, or the
previous job's saved record); the failing beat must have been read. After each case an ordinary
stateless job on the same queue completes with the model's record and the plain bytes. The
jobs before a bad job and the context records they save are checked by the scoreboard and the
context monitor (dv/tests/cases/inflate_jobs.py).
"""

import os
import sys
import zlib

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
import hdr_err_cuts as H  # noqa: E402
from ampenv import AmpBaseTest, regs  # noqa: E402
from ampmodel.codes import Err, Fmt, Status  # noqa: E402
from compress_jobs import JobFactory, guard_pattern  # noqa: E402
from dict_jobs import DictJobs  # noqa: E402
from inflate_jobs import (  # noqa: E402
    CTX_BYTES,
    GUARD_CTX,
    ContextMonitor,
    StatefulStream,
    wait_cycles,
)
from inflate_streams import zlib_stream  # noqa: E402
from lane_watch import wait_records  # noqa: E402
from lz4_src_cuts import place_source  # noqa: E402

ALIGN = 64  # the failing beat's first byte is placed at a multiple of 64 (any beat divides it)
NEXT_BYTES = 600  # plain bytes of the ordinary job after each case


@pyuvm.test()
class TbInflateHdrRderr(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 400_000, "seed": 447, "rd_latency": 20, "wr_latency": 10}

    async def body(self):
        d = self.drv
        jobs = JobFactory(self)
        dj = DictJobs(jobs)
        mon = ContextMonitor(self)
        beat = self.cfg.axi_data_bytes
        assert ALIGN % beat == 0, f"a beat of {beat} bytes does not divide {ALIGN}"
        await d.enable()
        qs = await d.setup_queue(9 % self.cfg.num_queues, 6, msi=True)
        allc, bad, nxt = [], [], []
        for k, hc in enumerate(H.cases(beat)):
            out, prefix, prev_rec = H.stimulus_facts(hc, beat)
            a, b = H.beat_span(hc.start, beat, hc.src_len)
            st = StatefulStream(jobs, qs, hc.stream[:hc.bounds[-1]], hc.fmt, hc.bounds[1:-1],
                                plain=hc.plain, name=hc.name, flags=hc.flags,
                                ctx_offset=(11 * k) % 64, dst_offset=k)
            if hc.dictionary is not None:
                first = st.cases[0]
                first.desc = first.desc.copy(flag_dict=1, dict_len=len(hc.dictionary),
                                             dict_addr=dj.place(hc.dictionary, 5 * k % 64))
            c = st.cases[hc.bad]
            place_source(jobs, c, ALIGN, hc.start)
            assert (c.src + hc.start) % beat == 0, f"{hc.name}: the failing beat is not aligned"
            r = self.mem.err_map.add(c.src + a, b - a, hc.resp, read=True, write=False)
            resp = "SLVERR" if hc.resp == regs.SLVERR else "DECERR"
            self.log.info("%s: stream of %d bytes, jobs %s, failing beat (%s) on source bytes "
                          "%d..%d of job %d (stream bytes %d..%d, %s), %d source bytes; the "
                          "model without the error: OK, %d bytes out, %d before the beat",
                          hc.name, len(hc.stream), hc.bounds, resp, a, b - 1, hc.bad,
                          hc.lo + a, hc.lo + b - 1, "/".join(hc.fields), hc.src_len, len(out),
                          len(prefix))
            fmt = (Fmt.ZLIB, Fmt.GZIP)[k % 2]
            plain = casegen.text(4480 + k, NEXT_BYTES)
            g = jobs.decompress(qs, zlib_stream(plain, 6, zlib.Z_DEFAULT_STRATEGY, fmt), fmt,
                                plain=plain, dst_offset=(3 * k) % 64, name=f"{hc.name}/next")
            bad.append((hc, st, c, r, a, out, prefix, prev_rec))
            nxt.append(g)
            allc += st.cases + [g]
        # Post with the doorbell held back, so that every bad job's expectation is in place
        # before any job can complete.
        entries = await d.post(qs, [c.desc for c in allc], doorbell=False)
        for c, e in zip(allc, entries):
            c.entry = e
        for hc, _, c, _, _, _, _, _ in bad:
            err = Err.AXI_SLVERR if hc.resp == regs.SLVERR else Err.AXI_DECERR
            jobs.expect_axi_error(c, Status.AXI_RD_ERR, err)
        await d.doorbell(qs)
        await wait_records(self, [qs], wait_cycles(allc))
        problems = []
        for hc, st, c, r, a, out, prefix, prev_rec in bad:
            rec = c.entry.record
            err = Err.AXI_SLVERR if hc.resp == regs.SLVERR else Err.AXI_DECERR
            self.log.info("%s: record status %#x, error %#x, bit offset %d, consumed %d, "
                          "produced %d", c.name, int(rec.status), int(rec.err),
                          int(rec.err_bit_offset), int(rec.bytes_consumed),
                          int(rec.bytes_produced))
            if (rec.status, rec.err, rec.err_bit_offset) != (Status.AXI_RD_ERR, err, 0):
                problems.append(f"{c.name}: status {int(rec.status):#x} error {int(rec.err):#x} "
                                f"bit offset {int(rec.err_bit_offset)}, expected AXI_RD_ERR "
                                f"{err.name} at bit 0 (consumed {int(rec.bytes_consumed)}, "
                                f"produced {int(rec.bytes_produced)})")
            if not r.hits:
                problems.append(f"{c.name}: the failing beat was never read")
            if rec.bytes_consumed > a:
                problems.append(f"{c.name}: {int(rec.bytes_consumed)} bytes consumed, more than "
                                f"the {a} before the failing beat")
            if rec.bytes_produced > len(prefix):
                problems.append(f"{c.name}: {int(rec.bytes_produced)} bytes produced, more than "
                                f"the {len(prefix)} the bytes before the failing beat give")
            n = min(int(rec.bytes_produced), len(out))
            if self.mem.read(c.dst, n) != out[:n]:
                problems.append(f"{c.name}: the {n} bytes written are not the model's first")
            # No context save: no write into the record buffer after the previous job's
            # record, and the buffer as that job left it.
            since = st.cases[hc.bad - 1].entry.t_record_ps if hc.bad else 0
            lo, hi = st.ctx - GUARD_CTX, st.ctx + CTX_BYTES + GUARD_CTX
            writes = self.mem.writes_in(lo, hi, since)
            if writes:
                problems.append(f"{c.name}: {len(writes)} write burst(s) into the context "
                                f"record buffer (first at {writes[0].start:#x})")
            want = guard_pattern(lo, hi - lo)
            if prev_rec is not None:
                n0 = GUARD_CTX + len(prev_rec)
                want = want[:GUARD_CTX] + prev_rec + want[n0:]
            if self.mem.read(lo, hi - lo) != want:
                problems.append(f"{c.name}: the context record buffer changed")
        for p in problems:
            self.log.error("%s", p)
        assert not problems, f"{len(problems)} problem(s); first: {problems[0]}"
        await d.wait_idle([qs], timeout_cycles=20_000)
        jobs.check_all(allc)
        mon.check()
        for g in nxt:
            assert g.entry.record.status == Status.OK, f"{g.name}: not OK"
        self.log.info("%d read-error cases, %d jobs", len(bad), len(allc))
