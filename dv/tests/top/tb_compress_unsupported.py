"""huff=dynamic and huff=auto compress jobs complete with UNSUPPORTED / UNSUP_HUFF without
reading the source or writing the destination (compression algorithm page): neither buffer is
open in the memory access policy, so any access is an error. Fixed jobs between them on the same
queue still complete OK in order."""

import os
import sys

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampmodel.codes import Err, Fmt, Huff, Level, Status  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402


@pyuvm.test()
class TbCompressUnsupported(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 400_000, "seed": 303}

    async def body(self):
        d = self.drv
        jobs = JobFactory(self)
        await d.enable()
        qs = await d.setup_queue(0, 4, msi=True)
        data = casegen.binary(3, 3000)
        cases = []
        for i, huff in enumerate((Huff.DYNAMIC, Huff.AUTO, Huff.DYNAMIC, Huff.AUTO)):
            cases.append(jobs.compress(qs, data, (Fmt.RAW, Fmt.ZLIB, Fmt.GZIP, Fmt.RAW)[i],
                                       Level.FAST if i % 2 else Level.DEFAULT, huff=huff,
                                       cap=8000, access=False, name=f"huff{int(huff)}/{i}"))
            cases.append(jobs.compress(qs, data[:1000 + i], Fmt.GZIP, Level.FAST,
                                       name=f"fixed{i}"))
        await jobs.post(qs, cases)
        await d.wait_idle([qs], timeout_cycles=200_000)
        for c in cases[0::2]:
            assert (c.entry.expected.status, c.entry.expected.err) == (Status.UNSUPPORTED,
                                                                       Err.UNSUP_HUFF)
        jobs.check_all(cases)
