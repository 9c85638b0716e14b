"""Decompress jobs with a preset dictionary D (formats page, "Preset dictionaries"): Python
zlib's ``compressobj(zdict=D)`` streams, raw and zlib (FDICT with DICTID), levels 0 to 9 and
every strategy, D of 1 to 32768 bytes at any alignment; a match of length 258 at distance 32768
into D (raw, and framed as zlib with FDICT); stateful streams whose first job carries D and
whose later jobs reach into D through the context record (one cut inside DICTID, one before
FLG, whose second job ends with DICT_MISSING); a zlib stream with FDICT on a job
without ``flag_dict`` (DICT_MISSING) and with another dictionary (DICT_MISMATCH), both at bit
16; zlib streams with FDICT clear on jobs with D (D not used: a plain stream decodes, a stream
whose distances need D ends in DIST_TOO_FAR); plain jobs on the same queues.

Checks: each record against the reference model (scoreboard, which reads D at ``dict_addr``),
the destination byte for byte, nothing written past it, and every OK output equal to the plain
bytes zlib compressed; for the stateful streams the context record against the model's, field
by field (``dict_len``, ``dict_id`` and the history of ``min(out_total + dict_len, 32768)``
bytes included), and the stream's output equal to the plain bytes.
"""

import os
import random
import sys
import zlib

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
import dict_cases as dc  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampmodel.codes import Err, Fmt, Status  # noqa: E402
from ampmodel.compress import expand  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402
from dict_jobs import DictJobs  # noqa: E402
from inflate_jobs import ContextMonitor, StatefulStream, wait_cycles  # noqa: E402


def zlib_frame(raw: bytes, plain: bytes, d=None) -> bytes:
    """A raw Deflate stream framed as zlib (CINFO 7, FLEVEL 2), with FDICT and DICTID when
    ``d`` is given."""
    cmf = 0x78
    flg = 2 << 6 | (0x20 if d is not None else 0)
    flg |= (31 - (cmf * 256 + flg) % 31) % 31
    hdr = bytes([cmf, flg]) + (zlib.adler32(d).to_bytes(4, "big") if d is not None else b"")
    return hdr + raw + zlib.adler32(plain).to_bytes(4, "big")


@pyuvm.test()
class TbDictInflate(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 3_000_000, "seed": 702, "rd_latency": 40, "rd_jitter": 10,
                "wr_latency": 20, "reorder": True}

    async def body(self):
        drv = self.drv
        jobs = JobFactory(self)
        dj = DictJobs(jobs)
        rng = random.Random(self.tbcfg.seed)
        cfg = self.cfg
        await drv.enable()
        qa = await drv.setup_queue(1, 5, msi=True)
        qb = await drv.setup_queue(cfg.num_queues - 2, 4, msi=True)
        cases = []
        # zlib streams with D.
        dlens = [1, 2, 258, 1000, 4096, 9999, 20000, 32768]
        for i in range(20):
            dlen = dlens[i % len(dlens)]
            d = dc.dictionary(7000 + i, dlen, ("text", "binary", "runs")[i % 3])
            plain = dc.source_from(7100 + i, d, rng.choice([0, 1, 300, 4000, 20000]),
                                   reuse=rng.choice([0.3, 0.8]))
            fmt = (Fmt.RAW, Fmt.ZLIB)[i % 2]
            level = i % 10
            strategy = dc.strategies()[i % 5]
            stream = dc.zlib_stream(plain, d, fmt, level, strategy)
            qs = qa if i % 4 else qb
            cases.append((qs, dj.decompress(qs, stream, d, fmt, plain=plain,
                                            dict_offset=(9 * i) % 64,
                                            src_offset=(5 * i) % 64,
                                            name=f"z{fmt.name}/d{dlen}/L{level}/S{strategy}")))
            if i % 5 == 4:
                p = casegen.text(7200 + i, 3000)
                cases.append((qs, dj.decompress(qs, zlib.compress(p, 6), None, Fmt.ZLIB,
                                                plain=p, name=f"plain{i}")))
        # Distance 32768 into D, raw and zlib with FDICT.
        d32 = dc.dictionary(7300, 32768, "binary")
        toks = [("M", 258, 32768), ("L", 0x41), ("M", 200, 32768), ("M", 3, 1)]
        plain32 = expand(toks, d32)
        raw32 = dc.raw_stream(toks, cfg)
        cases.append((qa, dj.decompress(qa, raw32, d32, Fmt.RAW, plain=plain32,
                                        dict_offset=17, name="raw/dist32768")))
        cases.append((qb, dj.decompress(qb, zlib_frame(raw32, plain32, d32), d32, Fmt.ZLIB,
                                        plain=plain32, dict_offset=50, name="zlib/dist32768")))
        # DICTID errors (bit 16) and FDICT clear with D.
        dm = dc.dictionary(7400, 3000, "text")
        pm = dc.source_from(7401, dm, 5000, reuse=0.8)
        zm = dc.zlib_stream(pm, dm, Fmt.ZLIB)
        raw_m = dc.zlib_stream(pm, dm, Fmt.RAW)
        errs = [
            (dj.decompress(qa, zm, None, Fmt.ZLIB, name="dict_missing"), Err.DICT_MISSING),
            (dj.decompress(qa, zm, dm[:-1], Fmt.ZLIB, name="dict_mismatch_len"),
             Err.DICT_MISMATCH),
            (dj.decompress(qa, zm, bytes([dm[0] ^ 0x80]) + dm[1:], Fmt.ZLIB,
                           name="dict_mismatch_byte"), Err.DICT_MISMATCH),
            (dj.decompress(qa, zlib.compress(pm, 9), dm, Fmt.ZLIB, plain=pm,
                           name="fdict_clear_with_d"), Err.NONE),
            (dj.decompress(qa, zlib_frame(raw_m, pm), dm, Fmt.ZLIB,
                           name="fdict_clear_needs_d"), Err.DIST_TOO_FAR),
            (dj.decompress(qa, raw_m, None, Fmt.RAW, name="raw_without_d"), Err.DIST_TOO_FAR),
            (dj.decompress(qa, zm, dm, Fmt.ZLIB, plain=pm, name="dict_match"), Err.NONE),
        ]
        for c, _ in errs:
            cases.append((qa, c))
        await self.run_batches(jobs, dj, cases)
        wrong = []
        for c, want in errs:
            exp = c.entry.expected
            if exp.err != want or (want in (Err.DICT_MISSING, Err.DICT_MISMATCH)
                                   and exp.err_bit_offset != 16):
                wrong.append(f"{c.name}: model {exp.err.name} at {exp.err_bit_offset}")
        assert not wrong, f"test construction: {wrong}"
        # Stateful streams starting with D (first job: flag_dict; the others continue),
        # among them a zlib stream cut inside DICTID (hdr_state 11, dict_id in the record).
        mon = ContextMonitor(self)
        streams = []
        for k, (fmt, dlen, cuts) in enumerate(((Fmt.RAW, 20000, [3, 700, 5000]),
                                                (Fmt.ZLIB, 32768, [6, 2000]),
                                                (Fmt.ZLIB, 500, [4, 1000]),
                                                (Fmt.ZLIB, 700, [1]))):
            d = dc.dictionary(7500 + k, dlen, "text")
            plain = dc.source_from(7600 + k, d, 30000, reuse=0.7)
            stream = dc.zlib_stream(plain, d, fmt)
            qs = (qa, qb, qa, qb)[k]
            st = StatefulStream(jobs, qs, stream, fmt, cuts, plain=plain,
                                name=f"stateful{k}/{fmt.name}/d{dlen}/{cuts}", src_offset=k)
            addr = dj.place(d, 3 * k)
            first = st.cases[0]
            first.desc = first.desc.copy(flag_dict=1, dict_len=len(d), dict_addr=addr)
            streams.append(st)
        for st in streams:
            await jobs.post(st.qs, st.cases)
        await drv.wait_idle(None, timeout_cycles=wait_cycles(
            [c for st in streams for c in st.cases]))
        dj.check_all([c for st in streams for c in st.cases])
        mon.check()
        # The last stream's first job ends before FLG: D is not carried on, and its second job
        # ends with DICT_MISSING at bit 16 (decompression semantics page, "Preset dictionary").
        miss = streams[-1].cases[1].entry.expected
        assert (miss.err, miss.err_bit_offset) == (Err.DICT_MISSING, 16), \
            f"test construction: model {miss.err.name} at {miss.err_bit_offset}"
        bad = [st.name for st in streams[:-1] if st.outputs() != st.plain]
        assert not bad, f"stateful streams with D whose outputs differ from the plain: {bad}"
        self.log.info("stateful streams with D: %d records checked, %d saves, %d restores",
                      mon.checked, mon.saves, mon.restores)

    async def run_batches(self, jobs, dj, pairs, batch=8):
        for k in range(0, len(pairs), batch):
            part = pairs[k:k + batch]
            for qs in {id(q): q for q, _ in part}.values():
                await jobs.post(qs, [c for q, c in part if q is qs])
            await self.drv.wait_idle(None, timeout_cycles=wait_cycles([c for _, c in part]))
        dj.check_all([c for _, c in pairs])
