"""Descriptor validation of the level field (formats page, descriptor validation, step 5): level 2
(best) is accepted and level 3 is rejected with INVALID_DESC / BAD_LEVEL, alone, with a later
fault (huff 3, lanes 3, prime above 32K: the level's code comes first) and behind an earlier
one (format 3 gives BAD_FORMAT). A decompress descriptor with level 3 is valid (the field is
ignored). No data access is allowed for the rejected jobs; level-best jobs between them, raw,
zlib and gzip, complete OK, byte for byte with the model and inflated by Python's zlib.
BEST_NICE and BEST_GOOD read 258 after reset."""

import os
import sys
import zlib

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest, regs  # noqa: E402
from ampmodel.codes import Err, Fmt, Huff, Level, Status  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402

REJECTED = [
    ({"level": 3}, Err.BAD_LEVEL),
    ({"level": 3, "huff": 3}, Err.BAD_LEVEL),
    ({"level": 3, "lanes": 3}, Err.BAD_LEVEL),
    ({"level": 3, "prime": 40000}, Err.BAD_LEVEL),
    ({"level": 3, "fmt": 3}, Err.BAD_FORMAT),
    ({"level": 2, "huff": 3}, Err.BAD_HUFF),
]


@pyuvm.test()
class TbCompressBestInvalid(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 600_000, "seed": 432}

    async def body(self):
        d = self.drv
        jobs = JobFactory(self)
        # The level's lengths after reset (register map): 258 each.
        await self.reg.expect(regs.BEST_NICE, regs.BEST_NICE_RESET, what="BEST_NICE reset")
        await self.reg.expect(regs.BEST_GOOD, regs.BEST_GOOD_RESET, what="BEST_GOOD reset")
        await d.enable()
        qs = await d.setup_queue(1, 5, msi=True)
        data = casegen.text(8, 1500)
        cases = []
        for i, (fault, err) in enumerate(REJECTED):
            c = jobs.compress(qs, data, Fmt.ZLIB, Level.BEST, cap=2000, access=False,
                              name=f"invalid{i}")
            c.desc = c.desc.copy(**fault)
            c.want_err = err
            cases.append(c)
            fmt = (Fmt.RAW, Fmt.ZLIB, Fmt.GZIP)[i % 3]
            cases.append(jobs.compress(qs, data, fmt, Level.BEST, huff=Huff.AUTO,
                                       name=f"valid{i}"))
        await jobs.post(qs, cases)
        await d.wait_idle([qs], timeout_cycles=300_000)
        jobs.check_all(cases)
        for c in cases:
            rec = c.entry.record
            if c.name.startswith("invalid"):
                assert (rec.status, rec.err) == (Status.INVALID_DESC, c.want_err), (
                    f"{c.name}: {Status(rec.status).name}/{Err(rec.err).name}, expected "
                    f"INVALID_DESC/{c.want_err.name}")
            else:
                assert rec.status == Status.OK, f"{c.name}: {Status(rec.status).name}"
        # A decompress job ignores the level field: level 3 on a valid stream inflates.
        plain = casegen.text(9, 800)
        stream = zlib.compress(plain, 9)
        dc = jobs.decompress(qs, stream, Fmt.ZLIB, plain=plain, name="decompress level 3")
        dc.desc = dc.desc.copy(level=3)
        await jobs.post(qs, [dc])
        await d.wait_idle([qs], timeout_cycles=100_000)
        jobs.check_all([dc])
        assert dc.entry.record.status == Status.OK, f"{Status(dc.entry.record.status).name}"
