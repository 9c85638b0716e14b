"""Dynamic-Huffman blocks through the lane with random backpressure: zlib's default, filtered,
Huffman-only and RLE strategies at levels 1, 6 and 9 in raw, zlib and gzip; zlib with memLevel
1 (blocks of 128 symbols: a table fill per block) and window bits 9; hand-built table edge
cases (dv/tests/cases/inflate_dynamic.py): codes of 15 bits in both alphabets, a single one-bit
distance code, no distance code, a block of only the end-of-block code, the largest header,
repeats across the two length lists, 150 short blocks mixed with stored blocks; a dynamic block
after stored and fixed blocks (unaligned). Each followed by a fixed-code job, so a table left
over from a dynamic block would show. Records and output against the model, outputs of zlib
streams against zlib's input, and every job must complete with OK."""

import random
import zlib

import pyuvm

import casegen
import ilane_cases as C
import inflate_dynamic as D
from ampmodel.codes import Status
from ilane_base import IlaneBaseTest
from ilane_env import Job, Timing

STRATEGIES = {"default": zlib.Z_DEFAULT_STRATEGY, "filtered": zlib.Z_FILTERED,
              "huffman": zlib.Z_HUFFMAN_ONLY, "rle": zlib.Z_RLE}


def edge_cases(rng):
    out = []
    text = casegen.text(41, 2500)
    items = D.items_from_data(rng, text)
    lf, df = D.item_freqs(items)
    fib = [1, 1]
    while len(fib) < 40:
        fib.append(fib[-1] + fib[-2])
    for k, s in enumerate([s for s in range(286) if lf[s]][:40]):
        lf[s] = fib[k]
    used = [s for s in range(30) if df[s]]
    for k, s in enumerate(used):
        df[s] = fib[min(k, 39)]
    w = D.BitOut()
    blk = D.DynBlock(items, lit_lens=D.limited_lengths(lf, 15),
                     dist_lens=D.limited_lengths(df, 15)[:max(used) + 1])
    blk.write(w, final=True)
    out.append(("len15_both", w.value(), text, max(blk.lit_lens), max(blk.dist_lens)))
    one = [("L", b) for b in b"xyzxyz"] + [("M", 100, 3), ("M", 258, 6), ("M", 3, 1)]
    w = D.BitOut()
    D.DynBlock(one).write(w)
    D.DynBlock([("L", b) for b in text[:500]], dist_lens=[0]).write(w)
    D.DynBlock([], dist_lens=[0]).write(w)
    D.DynBlock(one, split_runs=True).write(w, final=True)
    out.append(("single_dist_none_eob", w.value(),
                D.plain_of(one) + text[:500] + D.plain_of(one), 0, 1))
    lit = D.random_complete_lengths(rng, 286, 286, must=(256,), deep=True)
    dist = D.random_complete_lengths(rng, 30, 30, deep=True)
    big = [("L", b) for b in text[:300]] + [("M", 258, 300), ("M", 3, 1), ("M", 77, 2)]
    w = D.BitOut()
    D.DynBlock(big, lit_lens=lit, dist_lens=dist, hclen=19).write(w, final=True)
    out.append(("largest_header", w.value(), D.plain_of(big), max(lit), max(dist)))
    lit = [0] * 259
    for s in (0x41, 0x42, 0x43, 256, 257, 258):
        lit[s] = 3
    lit[0x44] = 2
    cross = [("L", 0x41), ("L", 0x42), ("M", 4, 2), ("M", 3, 1), ("L", 0x44)]
    w = D.BitOut()
    D.DynBlock(cross, lit_lens=lit, dist_lens=[3] * 8).write(w, final=True)
    out.append(("repeat_across", w.value(), D.plain_of(cross), 3, 3))
    w = D.BitOut()
    plain = bytearray()
    for k in range(150):
        its = [("L", rng.getrandbits(8)) for _ in range(rng.randint(1, 5))]
        if plain and k % 2:
            its.append(("M", rng.randint(3, 258), rng.randint(1, min(len(plain), 32768))))
        p = D.plain_of(its, bytes(plain))
        if k % 11 == 5:
            D.stored(w, p[:4])
            p = p[:4]
        else:
            D.DynBlock(its, split_runs=k % 3 == 0).write(w)
        plain += p
    D.DynBlock([("L", 0x33)]).write(w, final=True)
    plain += b"\x33"
    out.append(("short_blocks150", w.value(), bytes(plain), 0, 0))
    for t in range(6):
        lit = D.random_complete_lengths(rng, 286, rng.randint(2, 286), must=(256,),
                                        deep=t % 2 == 0)
        dist = D.random_complete_lengths(rng, 30, rng.randint(1, 30), deep=t % 3 == 0)
        data = casegen.binary(50 + t, 1500)
        items = []
        lsyms = [s for s in range(286) if lit[s] and s != 256]
        dsyms = [s for s in range(30) if dist[s]]
        made = 0
        for _ in data:
            s = rng.choice(lsyms)
            if s < 256:
                items.append(("L", s))
                made += 1
                continue
            ln = min(D.LEN_BASE[s - 257] + rng.randrange(1 << D.LEN_EXTRA[s - 257]),
                     258 if s == 285 else 257)
            ds = rng.choice(dsyms)
            dv = D.DIST_BASE[ds] + rng.randrange(1 << D.DIST_EXTRA[ds])
            if dv <= made:
                items.append(("M", ln, dv))
                made += ln
        w = D.BitOut()
        D.DynBlock(items, lit_lens=lit, dist_lens=dist).write(w, final=True)
        out.append((f"random_tables{t}", w.value(), D.plain_of(items), max(lit), max(dist)))
    return out


@pyuvm.test()
class IlaneDynamicTest(IlaneBaseTest):
    def timing(self):
        return Timing.random(0.2, burst=3)

    async def body(self):
        rng = random.Random(self.seed)
        ok = casegen.text(1, 400)
        okz = C.zstream(ok, 6, zlib.Z_FIXED, "raw")
        jobs = []
        text = casegen.mixed(20, 6000)
        for sname, strat in sorted(STRATEGIES.items()):
            for level in (1, 6, 9):
                fmt = ("raw", "zlib", "gzip")[(level + len(sname)) % 3]
                s = C.zstream(text, level, strat, fmt)
                jobs.append(Job(s, fmt, plain=text, name=f"dyn/{sname}/L{level}/{fmt}"))
                jobs.append(Job(okz, "raw", plain=ok, name=f"fixed_after/{sname}/{level}"))
        for fmt in ("raw", "zlib", "gzip"):
            s = C.zstream(text, 6, zlib.Z_DEFAULT_STRATEGY, fmt, wbits_log2=9, memlevel=1)
            jobs.append(Job(s, fmt, plain=text, name=f"dyn/mem1_w9/{fmt}"))
        for name, raw, plain, _, _ in edge_cases(rng):
            assert D.zlib_ok(raw, plain), name
            jobs.append(Job(raw, "raw", plain=plain, name=f"edge/{name}"))
            jobs.append(Job(okz, "raw", plain=ok, name=f"fixed_after/{name}"))
        dyn = C.zstream(text, 9, zlib.Z_DEFAULT_STRATEGY, "raw")
        pre = casegen.binary(3, 100)
        s = C.Bits().stored(pre).raw(dyn).value()
        jobs.append(Job(s, "raw", plain=pre + text, name="stored+dyn"))
        for k in range(1, 9):
            b = C.Bits().fixed(C.lits(pre[:k]))
            n = b.pos
            w = D.BitOut().append_stream(b.value(), n)
            w.append_stream(dyn)
            jobs.append(Job(w.value(), "raw", plain=pre[:k] + text, name=f"fixed{k}+dyn"))
        await self.run_jobs(jobs, "dynamic", factor=3)
        bad = [j.name for j in jobs if j.done and j.result and
               j.result["status"] != Status.OK]
        if bad:
            self.env.violation(f"{len(bad)} dynamic jobs not OK: {bad[:6]}")
