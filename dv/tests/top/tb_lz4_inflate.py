"""LZ4 block decompression on the inflate lanes (formats page, "LZ4 and Zstandard jobs"; inflate
lane page, "LZ4 decoder"), with every stream's matches inside the lane's 32 KiB history (the
far-history cases are tb_lz4_far).

1. Valid blocks from the lz4 package (``lz4.block.compress(..., store_size=False)``), default
   and high-compression modes: random, text-like, binary, runs and overlapping-pattern inputs of
   0 to 32,768 bytes (so that no offset passes 32,768), patterns of period 1 to 15 (overlapping
   copies at offsets 1 to 15), a long literal run (20,000 random bytes: literal-length bytes of
   255) and long matches (30,000 zeros and runs: match-length bytes of 255, matches longer
   than a copy command). Every output is compared with the input and the record's checksum with
   zlib.crc32 of it; bytes consumed the whole block.
2. Every error of an LZ4 job on a hand-written block, each followed in its queue by a valid job
   (the queue goes on): offset zero, an offset before the job's first output byte, a block cut
   inside the literals, the offset and a length byte, an empty source, a block that ends after
   a match (end rule), a literal length past the lane's 24-bit counter, and output past the
   capacity. Records as the formats and inflate lane pages define them.
3. Descriptor validation of LZ4 jobs: a stateful LZ4 job (LZ4_OPTION), a dictionary
   (LZ4_OPTION), LZ4 compress (BAD_FORMAT, no encoder) and format 4 (BAD_FORMAT, no decoder).
4. LZ4 and zlib decompress jobs at once on two queues (server: both lanes produce output at
   the same time; asserted).
5. Rate, printed, not checked against the target: 32 KiB text-and-binary jobs (lz4 default
   mode), one per lane, both lanes busy, 200-cycle read latency: output bytes per cycle per lane
   from the first doorbell to the last record. The target's measurement (the 512 KiB mix, whose
   matches reach past 32 KiB) is in tb_lz4_far.
"""

import os
import random
import sys
import zlib

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
import lz4_jobs as L  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampmodel.codes import Err, Fmt, Status  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402
from inflate_jobs import max_concurrent, output_span, wait_cycles  # noqa: E402
from inflate_streams import zlib_stream  # noqa: E402

RATE_BYTES = 32 * 1024


def valid_inputs(rng):
    """(name, plain) pairs of the valid-stream part."""
    out = []
    sizes = (0, 1, 4, 12, 13, 64, 500, 4000, 16384, 32768)
    kinds = ("incompressible", "text", "binary", "runs", "overlaps", "text_binary")
    for i, n in enumerate(sizes):
        kind = kinds[i % len(kinds)]
        out.append((f"{kind}{n}", casegen.KINDS[kind](7100 + i, n)))
    for p in range(1, 16):
        pat = rng.randbytes(p)
        out.append((f"period{p}", rng.randbytes(3) + pat * (600 // p) + rng.randbytes(20)))
    out.append(("longlit20000", casegen.incompressible(7131, 20000)))
    out.append(("zeros30000", bytes(30000)))
    out.append(("runs12000", casegen.runs(7133, 12000)))
    return out


def error_cases():
    """(name, stream, expectation) of the error part: hand-written blocks."""
    abcd = b"ABCD"
    tail = L.sequence(b"EFGHI")  # a valid last sequence
    out = []
    # Offset zero in the first sequence: the offset field is bytes 5..6.
    s = L.sequence(abcd, 0) + tail
    out.append(("offset0", s, L.error_expect(L.ERR_LZ4_OFFSET_ZERO, 40, 0, 4, abcd)))
    # Offset 5 with 4 bytes produced: before the job's first output byte.
    s = L.sequence(abcd, 5) + tail
    out.append(("offset5of4", s, L.error_expect(L.ERR_LZ4_OFFSET_FAR, 40, 0, 4, abcd)))
    # A good first sequence (4 + 4 bytes), then offset 9 with 8 + 2 produced: too far.
    s1 = L.sequence(abcd, 4)
    s2 = L.sequence(b"XY", 11)
    s = s1 + s2 + tail
    out.append(("offset11of10", s, L.error_expect(L.ERR_LZ4_OFFSET_FAR, 8 * (len(s1) + 3),
                                                  len(s1), 10, abcd * 2 + b"XY")))
    # Offset 0 after a match-length byte (match of 30: nibble 15 and one byte).
    s1 = L.sequence(abcd, 4, 30)
    s = s1 + L.sequence(b"Z", 0) + tail
    out.append(("offset0afterlong", s, L.error_expect(L.ERR_LZ4_OFFSET_ZERO,
                                                      8 * (len(s1) + 2), len(s1), 35,
                                                      abcd * 8 + b"AB" + b"Z")))
    # Cut inside the literals: 5 announced, 3 present (they are written).
    s = bytes([0x50]) + b"ABC"
    out.append(("cut_literals", s, L.error_expect(L.ERR_LZ4_TRUNCATED, 8, 0, 3, b"ABC")))
    # Cut inside the offset: one byte of it.
    s = L.sequence(abcd, 4)[:6]
    out.append(("cut_offset", s, L.error_expect(L.ERR_LZ4_TRUNCATED, 40, 0, 4, abcd)))
    # Cut after a literal-length byte of 255 (the next length byte is missing).
    s = bytes([0xF0, 0xFF])
    out.append(("cut_litlen", s, L.error_expect(L.ERR_LZ4_TRUNCATED, 16, 0, 0, b"")))
    # Cut after a match-length byte of 255.
    s = bytes([0x4F]) + abcd + b"\x04\x00\xff"
    out.append(("cut_matchlen", s, L.error_expect(L.ERR_LZ4_TRUNCATED, 64, 0, 4, abcd)))
    # An empty source: no token.
    out.append(("empty_source", b"", L.error_expect(L.ERR_LZ4_TRUNCATED, 0, 0, 0, b"")))
    # The block ends after a match (the last sequence is not literals only): the output is
    # written, the error is at the end of the source.
    s = L.sequence(abcd, 4)
    out.append(("end_after_match", s, L.error_expect(L.ERR_LZ4_END_RULE, 8 * len(s), len(s),
                                                     8, abcd * 2)))
    # A literal length past 2^24 - 1: the error is at the length byte that would pass it.
    nff = (L.LEN_LIMIT - 15) // 255 + 2
    s = bytes([0xF0]) + b"\xff" * nff + b"\x00"
    acc, bad = 15, None
    for i, b in enumerate(s[1:]):
        if acc + b > L.LEN_LIMIT:
            bad = 1 + i
            break
        acc += b
    assert bad is not None
    out.append(("litlen_limit", s, L.error_expect(L.ERR_LZ4_LENGTH, 8 * bad, 0, 0, b"")))
    return out


def valid_job(rng, k):
    plain = casegen.text(7200 + k, rng.randint(40, 400))
    return plain, L.compress(plain)


@pyuvm.test()
class TbLz4Inflate(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 3_000_000, "seed": 710, "rd_latency": 20, "wr_latency": 10}

    async def run(self, jobs, queues, cases):
        per_q = {qs.q: [c for c in cases if c.queue is qs] for qs in queues}
        for qs in queues:
            if per_q[qs.q]:
                await jobs.post(qs, per_q[qs.q])
                L.set_expected(per_q[qs.q])
        await self.drv.wait_idle(queues, timeout_cycles=wait_cycles(cases, per_byte=4))
        jobs.check_all(cases)

    async def body(self):
        d = self.drv
        jobs = JobFactory(self)
        rng = random.Random(self.tbcfg.seed)
        await d.enable()
        nq = min(2, self.cfg.num_queues)
        queues = [await d.setup_queue((2 + k) % self.cfg.num_queues, 4, msi=bool(k))
                  for k in range(nq)]

        # 1. Valid blocks, both modes.
        cases = []
        for i, (name, plain) in enumerate(valid_inputs(rng)):
            for hc in (False, True):
                s = L.compress(plain, hc=hc)
                L.check_stream(s, plain, name)
                c = L.lz4_job(jobs, queues[len(cases) % nq], s, L.ok_expect(s, plain),
                              cap=len(plain) + rng.choice((0, 1, 100)),
                              src_offset=rng.randrange(64), dst_offset=rng.randrange(64),
                              name=f"{name}/{'hc' if hc else 'default'}")
                c.queue = queues[len(cases) % nq]
                cases.append(c)
        for k in range(0, len(cases), 12):
            await self.run(jobs, queues, cases[k:k + 12])
        bad = [c.name for c in cases if c.entry.record.status != Status.OK]
        assert not bad, f"{len(bad)} of {len(cases)} LZ4 blocks not OK: {bad[:5]}"
        self.log.info("%d LZ4 blocks decompressed to their input", len(cases))

        # 2. Errors, each followed by a valid job in the same queue.
        qs = queues[0]
        cases = []
        for k, (name, s, exp) in enumerate(error_cases()):
            c = L.lz4_job(jobs, qs, s, exp, cap=max(exp.produced or 0, 1) + 64, name=name)
            c.queue = qs
            cases.append(c)
            plain, vs = valid_job(rng, k)
            c = L.lz4_job(jobs, qs, vs, L.ok_expect(vs, plain), name=f"after_{name}")
            c.queue = qs
            cases.append(c)
        # Output past the capacity: the first dst_cap bytes are written.
        plain = casegen.text(7300, 3000)
        s = L.compress(plain)
        cap = 2000
        c = L.lz4_job(jobs, qs, s, L.Lz4Expect(Status.OUTPUT_OVERFLOW, Err.OUTPUT_FULL, 0, None,
                                               cap, None, plain[:cap]), cap=cap, name="overflow")
        c.queue = qs
        cases.append(c)
        plain, vs = valid_job(rng, 99)
        c = L.lz4_job(jobs, qs, vs, L.ok_expect(vs, plain), name="after_overflow")
        c.queue = qs
        cases.append(c)
        for k in range(0, len(cases), 8):
            await self.run(jobs, [qs], cases[k:k + 8])
        self.log.info("%d LZ4 error and follow-up jobs checked", len(cases))

        # 3. Validation of LZ4 jobs.
        plain, vs = valid_job(rng, 100)
        inval = [
            ("stateful", dict(first=1, last=0), Status.INVALID_DESC, L.ERR_LZ4_OPTION),
            ("not_first", dict(first=0, last=1), Status.INVALID_DESC, L.ERR_LZ4_OPTION),
        ]
        cases = []
        for name, f, st, err in inval:
            c = L.lz4_job(jobs, qs, vs, L.Lz4Expect(st, err, 0, 0, 0, 0, None), name=name, **f)
            c.queue = qs
            cases.append(c)
        dict_src = jobs._source(b"dictionary bytes", 64, 0, True)
        c = L.lz4_job(jobs, qs, vs, L.Lz4Expect(Status.INVALID_DESC, L.ERR_LZ4_OPTION, 0, 0, 0,
                                                0, None), name="dict",
                      flag_dict=1, dict_len=16, dict_addr=dict_src)
        c.queue = qs
        cases.append(c)
        c = L.lz4_job(jobs, qs, vs, L.Lz4Expect(Status.INVALID_DESC, Err.BAD_FORMAT, 0, 0, 0, 0,
                                                None), name="zstd_format")
        c.desc = c.desc.copy(fmt=0, fmt_hi=1)  # format code 4: fmt_hi (bit 13) set
        c.queue = qs
        cases.append(c)
        c = jobs.compress(qs, plain, fmt=L.FMT_LZ4, cap=1024, name="lz4_compress")
        c.lz4_expect = L.Lz4Expect(Status.INVALID_DESC, Err.BAD_FORMAT, 0, 0, 0, 0, None)
        c.queue = qs
        cases.append(c)
        c = L.lz4_job(jobs, qs, vs, L.ok_expect(vs, plain), name="after_invalid")
        c.queue = qs
        cases.append(c)
        await self.run(jobs, [qs], cases)

        # 4. LZ4 and zlib jobs at once on two queues.
        cases = []
        for k in range(2 * nq):
            q = queues[k % nq]
            plain = casegen.text_binary(7400 + k, 12000)
            if k % 2 == 0:
                s = L.compress(plain, hc=bool(k % 4))
                c = L.lz4_job(jobs, q, s, L.ok_expect(s, plain), name=f"mixed_lz4_{k}")
            else:
                s = zlib_stream(plain, 6, zlib.Z_DEFAULT_STRATEGY, Fmt.ZLIB)
                c = jobs.decompress(q, s, Fmt.ZLIB, plain=plain, name=f"mixed_zlib_{k}")
            c.queue = q
            cases.append(c)
        await self.run(jobs, queues, cases)
        for c in cases:
            assert c.entry.record.status == Status.OK, f"{c.name}: not OK"
        conc = max_concurrent([output_span(self.mem, c) for c in cases])
        self.log.info("LZ4 and zlib jobs: up to %d writing output at once", conc)
        if self.cfg.num_ilanes >= 2:
            assert conc >= 2, "no LZ4 and zlib job produced output at the same time"

        # 5. Rate with every lane busy, 200-cycle read latency (printed).
        lanes = self.cfg.num_ilanes
        self.tbcfg.rd_latency = 200
        self.tbcfg.wr_latency = 100
        cases = []
        for k in range(lanes):
            q = queues[k % nq]
            plain = casegen.text_binary(7500 + k, RATE_BYTES)
            s = L.compress(plain)
            c = L.lz4_job(jobs, q, s, L.ok_expect(s, plain), name=f"rate{k}")
            c.queue = q
            cases.append(c)
        bells = []
        for q in queues:
            mine = [c for c in cases if c.queue is q]
            if not mine:
                continue
            entries = await d.post(q, [c.desc for c in mine], doorbell=False)
            for c, e in zip(mine, entries):
                c.entry = e
            L.set_expected(mine)
        for q in queues:
            mine = [c for c in cases if c.queue is q]
            if not mine:
                continue
            k = await d.doorbell(q)
            for c in mine:
                c.entry.doorbell = k
            bells.append(k)
        await d.wait_idle(queues, timeout_cycles=wait_cycles(cases))
        jobs.check_all(cases)
        for c in cases:
            assert c.entry.record.status == Status.OK, f"{c.name}: not OK"
        t0 = min(self.reg.accept_ps(k) for k in bells)
        t1 = max(c.entry.t_record_ps for c in cases)
        cycles = self.clocks.core_cycles(t1 - t0)
        total = sum(c.entry.record.bytes_produced for c in cases)
        conc = max_concurrent([output_span(self.mem, c) for c in cases])
        msg = (f"[{self.cfg.name}] LZ4 inflate, {lanes} job(s) of {RATE_BYTES} bytes of the "
               f"text-and-binary mix (lz4 default mode), one per lane, read latency 200: "
               f"{total} bytes in {cycles:.0f} cycles, {total / cycles / lanes:.2f} output "
               f"B/cycle per lane; up to {conc} jobs writing at once (not the target's "
               f"512 KiB measurement, which is tb_lz4_far's)")
        self.log.info("%s", msg)
        print(msg, flush=True)
