"""Dynamic-Huffman blocks (decompression semantics page, blocks and dynamic block header;
RFC 1951, section 3.2.7). Streams, each checked valid with Python's zlib before use:

- zlib's default strategy at levels 1, 6 and 9 in raw, zlib and gzip form;
- zlib with memLevel 1 and 2 and window bits 9 and 10 (blocks of 128 to 256 symbols, short
  distances): many dynamic blocks per job, each with its own tables;
- hand-built blocks (dv/tests/cases/inflate_dynamic.py): random complete tables, codes of 15
  bits, a single one-bit distance code, no distance code (literals only), a block of only the
  end-of-block code, the largest header (HLIT 286, HDIST 30, HCLEN 19), repeats that cross from
  the literal/length into the distance lengths, and 24 short blocks in one stream;
- a dynamic block after a stored block and after fixed blocks that end off a byte boundary.

Records and outputs against the model; every job must complete with OK and its output equal
the bytes the stream was made from. Each dynamic block costs its table build (about 900 cycles,
inflate lane page) and the top level simulates about 170 core cycles per second, so the blocks
are few and short; the inflate-lane bench runs the long and many-block cases."""

import os
import random
import sys
import zlib

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
import inflate_dynamic as D  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampmodel.codes import Fmt, Status  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402
from inflate_jobs import wait_cycles  # noqa: E402
from inflate_streams import DeflateWriter, check_valid, frame, zlib_stream  # noqa: E402


def joined(prefix: DeflateWriter, tail_plain: bytes) -> tuple:
    """``prefix`` blocks (not final), then zlib's dynamic blocks at the prefix's bit position
    (which need not be a byte boundary)."""
    body = zlib_stream(tail_plain, 6, zlib.Z_DEFAULT_STRATEGY, Fmt.RAW)
    nbits = 8 * len(body)
    value = int.from_bytes(body, "little")
    for k in range(0, nbits, 16):
        n = min(16, nbits - k)
        prefix.bits((value >> k) & ((1 << n) - 1), n)
    plain = bytes(prefix.plain) + tail_plain
    raw = prefix.finish()
    dec = zlib.decompressobj(-15)
    dec.decompress(raw)
    if dec.unused_data:
        raw = raw[:-len(dec.unused_data)]
    return raw, plain


def edge_streams(rng):
    """(name, raw stream, plain) of the hand-built dynamic blocks."""
    out = []
    text = casegen.text(4180, 800)
    items = D.items_from_data(rng, text)
    # 15-bit codes.
    lf, _ = D.item_freqs(items)
    fib = [1, 1]
    while len(fib) < 40:
        fib.append(fib[-1] + fib[-2])
    for k, s in enumerate([s for s in range(286) if lf[s]][:40]):
        lf[s] = fib[k]
    w = D.BitOut()
    blk = D.DynBlock(items, lit_lens=D.limited_lengths(lf, 15))
    assert max(blk.lit_lens) == 15
    blk.write(w, final=True)
    out.append(("len15", w.value(), text))
    # Distance code of 15 bits too: one distance per count step.
    ditems = [("L", b) for b in text[:600]]
    for k in range(140):
        ditems.append(("M", 3 + k % 8, D.DIST_BASE[min(29, k // 7)] if
                       D.DIST_BASE[min(29, k // 7)] <= 600 else 1 + k))
    _, df = D.item_freqs(ditems)
    used = [s for s in range(30) if df[s]]
    for k, s in enumerate(used):
        df[s] = fib[min(k, 39)]
    w = D.BitOut()
    blk = D.DynBlock(ditems, dist_lens=D.limited_lengths(df, 15)[:max(used) + 1])
    blk.write(w, final=True)
    out.append(("dist_len15", w.value(), D.plain_of(ditems)))
    # Single distance code, no distance code, only the end of block.
    one = [("L", b) for b in b"abcabc"] + [("M", 50, 3), ("M", 258, 3)]
    w = D.BitOut()
    D.DynBlock(one).write(w)
    lits = [("L", b) for b in text[:300]]
    D.DynBlock(lits, dist_lens=[0]).write(w)
    D.DynBlock([], dist_lens=[0]).write(w)
    D.DynBlock(one, split_runs=True).write(w, final=True)
    out.append(("single_no_dist_eob_only", w.value(),
                D.plain_of(one) + text[:300] + D.plain_of(one)))
    # Largest header.
    lit = D.random_complete_lengths(rng, 286, 286, must=(256,))
    dist = D.random_complete_lengths(rng, 30, 30)
    big = [("L", b) for b in text[:400]] + [("M", 258, 100), ("M", 3, 400), ("M", 100, 1)]
    w = D.BitOut()
    D.DynBlock(big, lit_lens=lit, dist_lens=dist, hclen=19).write(w, final=True)
    out.append(("hlit286_hdist30_hclen19", w.value(), D.plain_of(big)))
    # Repeats across the literal/length and distance lengths.
    lit = [0] * 259
    for s in (0x41, 0x42, 0x43, 256, 257, 258):
        lit[s] = 3
    lit[0x44] = 2
    w = D.BitOut()
    cross = [("L", 0x41), ("L", 0x42), ("M", 4, 2), ("M", 3, 1), ("L", 0x44), ("L", 0x43)]
    D.DynBlock(cross, lit_lens=lit, dist_lens=[3] * 8).write(w, final=True)
    out.append(("repeat_across", w.value(), D.plain_of(cross)))
    # 24 short blocks of mixed kinds.
    w = D.BitOut()
    plain = bytearray()
    for k in range(24):
        its = [("L", rng.getrandbits(8)) for _ in range(rng.randint(1, 4))]
        if plain and k % 2:
            its.append(("M", rng.randint(3, 40), rng.randint(1, min(len(plain), 32768))))
        p = D.plain_of(its, bytes(plain))
        if k % 9 == 4:
            D.stored(w, p[:3])
            p = p[:3]
        else:
            D.DynBlock(its, split_runs=k % 2 == 0).write(w)
        plain += p
    D.DynBlock([("L", 0x5A)]).write(w, final=True)
    plain += b"\x5a"
    out.append(("short_blocks24", w.value(), bytes(plain)))
    return out


@pyuvm.test()
class TbInflateDynblock(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 1_500_000, "seed": 415, "rd_latency": 30, "wr_latency": 20}

    async def body(self):
        d = self.drv
        jobs = JobFactory(self)
        rng = random.Random(self.tbcfg.seed)
        await d.enable()
        nq = min(2, self.cfg.num_queues)
        queues = [await d.setup_queue((5 + k) % self.cfg.num_queues, 5, msi=True)
                  for k in range(nq)]
        cases = []
        for i, level in enumerate((1, 6, 9)):
            for fmt in (Fmt.RAW, Fmt.ZLIB, Fmt.GZIP):
                plain = casegen.text(4150 + i, 1000)
                cases.append((f"zlib/L{level}/{fmt.name}", fmt,
                              zlib_stream(plain, level, zlib.Z_DEFAULT_STRATEGY, fmt), plain))
        for memlevel, wbits in ((1, 9), (2, 10), (1, 15)):
            plain = casegen.mixed(4190 + memlevel + wbits, 700)
            for fmt in (Fmt.RAW, Fmt.GZIP)[memlevel % 2:][:1]:
                w = {Fmt.RAW: -wbits, Fmt.GZIP: 16 + wbits}[fmt]
                c = zlib.compressobj(6, zlib.DEFLATED, w, memlevel)
                cases.append((f"zlib/mem{memlevel}/w{wbits}/{fmt.name}", fmt,
                              c.compress(plain) + c.flush(), plain))
        for name, raw, plain in edge_streams(rng):
            fmt = (Fmt.RAW, Fmt.ZLIB, Fmt.GZIP)[len(cases) % 3]
            cases.append((name, fmt, D.frame(raw, plain, fmt.name.lower()), plain))
        for k, fmt in enumerate((Fmt.RAW, Fmt.ZLIB, Fmt.GZIP)):
            w = DeflateWriter()
            w.stored_block(rng.randbytes(37 + k))
            raw, plain = joined(w, casegen.text(4160 + k, 600))
            cases.append((f"stored+dyn/{fmt.name}", fmt, frame(raw, plain, fmt), plain))
            w = DeflateWriter()
            w.fixed_block([b"fixed block first ", (12, 6), rng.randbytes(k + 1)])
            raw, plain = joined(w, casegen.text(4170 + k, 600))
            cases.append((f"fixed+dyn/{fmt.name}", fmt, frame(raw, plain, fmt), plain))
        jc = []
        per_q = [[] for _ in queues]
        for i, (name, fmt, s, plain) in enumerate(cases):
            check_valid(s, plain, fmt, name)
            c = jobs.decompress(queues[i % nq], s, fmt, cap=len(plain) + 64, plain=plain,
                                src_offset=rng.randrange(64), dst_offset=rng.randrange(64),
                                name=name)
            jc.append(c)
            per_q[i % nq].append(c)
        for qs, mine in zip(queues, per_q):
            await jobs.post(qs, mine)
        await d.wait_idle(queues, timeout_cycles=wait_cycles(jc))
        jobs.check_all(jc)
        bad = [c.name for c in jc if c.entry.record.status != Status.OK]
        assert not bad, f"{len(bad)} of {len(jc)} dynamic streams not OK: {bad[:5]}"
        self.log.info("%d streams with dynamic blocks inflated", len(jc))
