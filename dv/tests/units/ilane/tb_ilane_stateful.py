"""Stateful jobs through the context ports (decompression semantics page, stateful jobs;
formats page, context record), with random backpressure on all four ports and the bench's
context memory. Streams of every block kind and format are cut at random bytes into 2 to 20
jobs and at bytes chosen from the model's parse (inside zlib and gzip headers, LEN/NLEN and
stored payloads, dynamic header fields, between a length code and its distance code, inside
trailers); each job's result, output and saved record (field by field) against the model, the
restore reads only the record's bytes, a first job reads none, a last job saves none. Also: a
stream that ends inside a job without last and the jobs after it; a distance into the previous
job's output and one beyond the stream (DIST_TOO_FAR across jobs); a faulty field cut by a job
boundary; records refused by the restore checks (magic, version, fmt, phase); a read error on
the restore and a write error on the save; stateless jobs between streams, and five streams
whose jobs are interleaved (the restore after another stream's job)."""

import random
import zlib

import pyuvm

import casegen
import ilane_cases as C
import inflate_dynamic as D
from ampmodel.inflate_stream import parse
from ilane_base import IlaneBaseTest
from ilane_env import Job, Timing

RESP_SLVERR = 2
RESP_DECERR = 3


def cut_points(rng, s, fmt, njobs):
    f = parse(s, {"raw": 0, "zlib": 1, "gzip": 2}[fmt])
    pick = set()
    names = ("zlib_header", "ID2", "FLG", "MTIME_XFL_OS", "XLEN_hi", "NAME", "HCRC",
             "LEN_NLEN", "stored_byte", "HLIT_HDIST_HCLEN", "cl_len", "cl_sym", "adler32",
             "crc32", "isize")
    spans = [(a, e) for n, a, e in f if n in names]
    for a, e in rng.sample(spans, min(njobs // 2, len(spans))):
        pick.add(rng.randint(a // 8 + 1, max(a // 8 + 1, (e - 1) // 8)))
    pairs = [e for (n1, a, e), (n2, a2, e2) in zip(f, f[1:])
             if n1 == "length" and n2 == "dist" and e2 > ((e + 7) & ~7)]
    for e in rng.sample(pairs, min(2, len(pairs))):
        pick.add((e + 7) // 8)
    while len(pick) < njobs - 1:
        pick.add(rng.randint(1, len(s) - 1))
    return sorted(c for c in pick if 0 < c < len(s))[:njobs - 1]


@pyuvm.test()
class IlaneStatefulTest(IlaneBaseTest):
    def timing(self):
        return Timing.random(0.2, burst=3)

    def stream_jobs(self, s, fmt, cuts, plain, name, ctx, flags=None):
        b = [0] + list(cuts) + [len(s)]
        out = []
        for k in range(len(b) - 1):
            first, last = (int(k == 0), int(k == len(b) - 2)) if flags is None else flags[k]
            out.append(Job(s[b[k]:b[k + 1]], fmt, name=f"{name}/job{k}", first=first,
                           last=last, ctx_addr=ctx, plain=None))
        return out

    async def body(self):
        rng = random.Random(self.seed)
        env = self.env
        env.ctx.stall_p = 0.2
        env.ctx.burst = 3
        ctx_base = 0x7000_0000_0000 + rng.randrange(64)
        streams = []
        text = casegen.mixed(61, 24000)
        for i, (level, strat, fmt) in enumerate(((6, zlib.Z_DEFAULT_STRATEGY, "gzip"),
                                                (0, zlib.Z_DEFAULT_STRATEGY, "zlib"),
                                                (1, zlib.Z_DEFAULT_STRATEGY, "raw"),
                                                (6, zlib.Z_FIXED, "zlib"),
                                                (9, zlib.Z_RLE, "gzip"),
                                                (6, zlib.Z_DEFAULT_STRATEGY, "zlib"))):
            plain = text[i * 3000:i * 3000 + 6000 + 1000 * i]
            s = C.zstream(plain, level, strat, fmt, memlevel=1 + i % 8)
            streams.append((f"zlib_L{level}_{fmt}", s, fmt, plain))
        raw = D.dynamic_stream(rng, text[:9000], block_bytes=600)
        streams.append(("writer_gzip_fields", D.gzip_with_fields(text[:9000], raw), "gzip",
                        text[:9000]))
        jobs = []
        per_stream = []
        for k, (name, s, fmt, plain) in enumerate(streams):
            n = (2, 20, 5, 3, 12, 7, 9)[k]
            cuts = cut_points(rng, s, fmt, n)
            js = self.stream_jobs(s, fmt, cuts, plain, name, ctx_base + 0x10000 * k)
            js.append(Job(C.zstream(plain[:500], 6, zlib.Z_FIXED, "raw"), "raw",
                          plain=plain[:500], name=f"stateless_after/{name}"))
            per_stream.append(js)
        # The first two streams one after the other; the others interleaved job by job, so
        # that jobs of other streams (other tables and history) run between two jobs of a
        # stream and the restore must rebuild everything from the record.
        jobs += per_stream[0] + per_stream[1]
        rest = per_stream[2:]
        for k in range(max(len(js) for js in rest)):
            for js in rest:
                if k < len(js):
                    jobs.append(js[k])
        # The stream ends inside a job without last: an empty job and unread bytes after it.
        p = casegen.text(62, 2000)
        s = C.zstream(p, 6, zlib.Z_DEFAULT_STRATEGY, "zlib")
        t = s + b"unread bytes after the stream"
        jobs += self.stream_jobs(t, "zlib", [len(s) // 2, len(s) + 3, len(t)], p, "end_early",
                                 ctx_base + 0x100000)
        # Distances across jobs: into the previous job's output, and beyond the stream.
        hist = rng.randbytes(3000)
        w = D.BitOut()
        D.stored(w, hist)
        D.DynBlock([("M", 20, 3000), ("M", 3, 2900), ("M", 3, 3100)]).write(w, final=True)
        jobs += self.stream_jobs(w.value(), "raw", [3005], None, "far_across",
                                 ctx_base + 0x110000)
        # A faulty field cut by a job boundary.
        for i, (name, raw, err, off, plain) in enumerate(D.dynamic_fault_cases((3,))[::3]):
            cut = max(1, min(len(raw) - 1, off // 8 + (i % 3) - 1))
            jobs += self.stream_jobs(raw, "raw", [cut], None, f"fault_cut/{name}",
                                     ctx_base + 0x120000 + 0x10000 * i)
        # Records refused by the restore checks: a saved record then altered in memory.
        p = casegen.text(63, 3000)
        s = C.zstream(p, 6, zlib.Z_DEFAULT_STRATEGY, "gzip")
        for i, (off, val) in enumerate(((0, 0x00), (4, 7), (5, 1), (6, 10))):
            ctx = ctx_base + 0x400000 + 0x10000 * i
            js = self.stream_jobs(s, "gzip", [len(s) // 2], p, f"refused{i}", ctx)
            jobs += js
            env.submit(js[0])
            await env.wait_done(env.budget(js[:1], 3), "record to alter")
            env.ctx.write(ctx + off, bytes([val]))
            env.streams.records.pop(ctx, None)  # the model reads the altered record
            env.submit(js[1])
            await env.wait_done(env.budget(js[1:], 3), "refused record")
        jobs_left = [j for j in jobs if not j.result and j not in env.jobs]
        # A restore read error and a save write error (each ends its stream).
        ctx = ctx_base + 0x500000
        js = self.stream_jobs(s, "gzip", [len(s) // 3, 2 * len(s) // 3], p, "ctx_errors", ctx)
        js[1].ctx_wr_err = RESP_SLVERR
        js2 = self.stream_jobs(s, "gzip", [len(s) // 3], p, "ctx_rd_error", ctx + 0x10000)
        js2[1].ctx_rd_err = (1, RESP_DECERR)
        jobs_left += js[:2] + js2
        await self.run_jobs(jobs_left, "stateful", factor=4)
        env.ctx.stall_p = 0.0
