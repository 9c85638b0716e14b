"""Stateful decompress jobs (decompression semantics page, stateful jobs; formats page, context
record): streams split into 2 to 20 jobs of one queue, each job's record, output and the context
record it saves against the model, and the totals against one job over the whole stream.

Streams (each valid for Python's zlib): a gzip member with FEXTRA, FNAME, FCOMMENT and FHCRC and
a level-6 dynamic body cut at 19 random bytes and at bytes inside its header; a zlib level-0
stream (stored blocks) cut inside LEN/NLEN and inside payloads; a raw level-1 stream cut
between a length code and its distance code (from the model's parse, flags bit 2 and pend_len
in the saved record) and inside a dynamic header's code lengths; a fixed-code stream over two
jobs with copies that reach back into the first job's output; a zlib stream that ends inside a
job without ``last``, followed by an empty job and one of unread bytes. Two queues, one per
lane, with a stateless job first on each so that a continuing job finds a free lane while the
job before it runs: the context monitor (dv/tests/cases/inflate_jobs.py) checks that no
continuing job starts before every earlier job of its queue has its record, that the context
record in memory is the model's after every save, durable before the completion record, that
nothing is written past it and that a continuing job reads only its bytes."""

import os
import random
import sys
import zlib

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampmodel.codes import Fmt, Status  # noqa: E402
from ampmodel.inflate_stream import inflate_job, parse  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402
from inflate_dynamic import gzip_with_fields  # noqa: E402
from inflate_jobs import ContextMonitor, StatefulStream, wait_cycles  # noqa: E402
from inflate_streams import check_valid, zlib_stream  # noqa: E402


def cuts_in(fields, names, rng, k):
    """Up to ``k`` byte positions inside (or at the last byte of) the named fields."""
    spans = [(a, e) for n, a, e in fields if n in names]
    out = set()
    for a, e in rng.sample(spans, min(k, len(spans))):
        lo, hi = a // 8 + 1, max(a // 8 + 1, (e - 1) // 8)
        out.add(rng.randint(lo, hi))
    return out


@pyuvm.test()
class TbInflateStateful(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 1_500_000, "seed": 418, "rd_latency": 40, "wr_latency": 20}

    async def body(self):
        d = self.drv
        jobs = JobFactory(self)
        rng = random.Random(self.tbcfg.seed)
        mon = ContextMonitor(self)
        await d.enable()
        nq = min(2, self.cfg.num_queues)
        queues = [await d.setup_queue((10 + k) % self.cfg.num_queues, 6, msi=True)
                  for k in range(nq)]
        plan = []  # (queue index, stream) in posting order per queue
        # A: gzip with every header field, dynamic body, 20 jobs.
        plain = casegen.mixed(4181, 5000)
        s = gzip_with_fields(plain, zlib_stream(plain, 6, zlib.Z_DEFAULT_STRATEGY, Fmt.RAW))
        check_valid(s, plain, Fmt.GZIP, "A")
        f = parse(s, Fmt.GZIP)
        cuts = cuts_in(f, ("ID2", "FLG", "MTIME_XFL_OS", "XLEN_hi", "EXTRA", "NAME",
                           "COMMENT", "HCRC"), rng, 5)
        cuts |= set(rng.sample(range(1, len(s)), 19 - len(cuts)))
        plan.append((0, ("A/gzip", s, Fmt.GZIP, sorted(cuts)[:19], plain)))
        # B: stored blocks, cut inside LEN/NLEN and payloads.
        plain = casegen.mixed(4182, 3000)
        s = zlib_stream(plain, 0, zlib.Z_DEFAULT_STRATEGY, Fmt.ZLIB)
        check_valid(s, plain, Fmt.ZLIB, "B")
        f = parse(s, Fmt.ZLIB)
        cuts = cuts_in(f, ("LEN_NLEN",), rng, 2) | cuts_in(f, ("stored_byte",), rng, 2)
        cuts.add(1)  # inside the zlib header
        plan.append((1 % nq, ("B/stored", s, Fmt.ZLIB, sorted(cuts), plain)))
        # C: raw level 1, cut between length and distance codes and in a dynamic header.
        plain = casegen.text(4183, 4000)
        s = zlib_stream(plain, 1, zlib.Z_DEFAULT_STRATEGY, Fmt.RAW)
        check_valid(s, plain, Fmt.RAW, "C")
        f = parse(s, Fmt.RAW)
        pairs = [e for (n1, a, e), (n2, a2, e2) in zip(f, f[1:])
                 if n1 == "length" and n2 == "dist" and e2 > ((e + 7) & ~7)]
        cuts = {(e + 7) // 8 for e in rng.sample(pairs, min(3, len(pairs)))}
        cuts |= cuts_in(f, ("cl_sym", "cl_len"), rng, 2)
        plan.append((0, ("C/raw", s, Fmt.RAW, sorted(cuts), plain)))
        # D: fixed code, two jobs, copies into the first job's output.
        plain = casegen.far_repeat(4184, 3000, 1500)
        s = zlib_stream(plain, 6, zlib.Z_FIXED, Fmt.RAW)
        check_valid(s, plain, Fmt.RAW, "D")
        plan.append((1 % nq, ("D/fixed", s, Fmt.RAW, [len(s) // 2], plain)))
        # E: the stream ends inside a job without last; an empty job and unread bytes follow.
        plain = casegen.text(4185, 1500)
        s = zlib_stream(plain, 6, zlib.Z_DEFAULT_STRATEGY, Fmt.ZLIB)
        check_valid(s, plain, Fmt.ZLIB, "E")
        t = s + b"bytes after the end of the stream"
        plan.append((1 % nq, ("E/end_early", t, Fmt.ZLIB, [len(s) // 3, len(s) + 5, len(t)],
                              plain)))
        # A stateless job first on each queue.
        head = []
        for k, qs in enumerate(queues):
            p = casegen.text(4190 + k, 2500)
            head.append(jobs.decompress(qs, zlib_stream(p, 6, zlib.Z_DEFAULT_STRATEGY, Fmt.RAW),
                                        Fmt.RAW, plain=p, name=f"head{k}"))
        streams = []
        for qi, (name, s, fmt, cuts, plain) in plan:
            st = StatefulStream(jobs, queues[qi], s, fmt, cuts, plain=plain, name=name,
                                ctx_offset=rng.randrange(64))
            streams.append((qi, st))
        allc = list(head)
        for k, qs in enumerate(queues):
            mine = [head[k]] + [c for qi, st in streams if qi == k for c in st.cases]
            await jobs.post(qs, mine)
            allc += mine[1:]
        timeout = wait_cycles(allc) + 3000 * len(allc)
        await d.wait_idle(queues, timeout_cycles=timeout)
        jobs.check_all(allc)
        mon.check()
        for qi, st in streams:
            recs = [c.entry.record for c in st.cases]
            bad = [c.name for c in st.cases if c.entry.record.status != Status.OK]
            assert not bad, f"{st.name}: jobs not OK: {bad}"
            one, _ = inflate_job(st.stream, st.fmt)
            assert st.outputs() == st.plain == one.output, f"{st.name}: output differs"
            assert sum(r.bytes_consumed for r in recs) == one.bytes_consumed, st.name
            assert sum(r.bytes_produced for r in recs) == one.bytes_produced, st.name
            assert recs[-1].checksum == one.checksum, st.name
            want = zlib.adler32(st.plain) if st.fmt == Fmt.ZLIB else zlib.crc32(st.plain)
            assert one.checksum == want, st.name
            self.log.info("%s: %d jobs at bytes %s", st.name, len(st.cases), st.bounds[1:-1])
        assert mon.saves >= 25 and mon.restores >= 25, (mon.saves, mon.restores)
        self.log.info("%d stateful jobs, %d saves, %d restores checked", mon.checked,
                      mon.saves, mon.restores)
