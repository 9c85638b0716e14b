"""No valid compress descriptor completes with UNSUPPORTED.

The specification of this release leaves nothing of compression unsupported: huff=dynamic and
huff=auto are built (compression algorithm page, "Block type"), every lanes value is served
(a count above NUM_CLANES is clamped, "Segment split" step 1) and every prime up to 32 KiB
(clamped to the window, step 3); UNSUP_MULTILANE is a reserved code (formats page). The test
posts, on one queue, compress jobs with every huff mode, every lanes value and the largest
prime, in every format, including the values a configuration clamps (lanes=4 and prime=32K on
bring-up's two lanes and 4 KiB window), some long enough to split, with fixed jobs between them,
and checks that every one completes OK: each record against the model (scoreboard, which would
report an UNSUPPORTED status as a mismatch), the outputs byte for byte and by Python's zlib, and
per job that the status is not UNSUPPORTED.
"""

import os
import sys

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampmodel.codes import Fmt, Huff, Level, Status  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402


@pyuvm.test()
class TbCompressUnsupported(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 1_000_000, "seed": 303}

    async def body(self):
        d = self.drv
        jobs = JobFactory(self)
        await d.enable()
        qs = await d.setup_queue(0, 5, msi=True)
        small = casegen.binary(3, 3000)
        large = casegen.text_binary(4, 70_000)
        cases = []
        i = 0
        for huff in (Huff.DYNAMIC, Huff.AUTO, Huff.FIXED):
            for lanes in (0, 1, 2, 4):
                fmt = (Fmt.RAW, Fmt.ZLIB, Fmt.GZIP)[i % 3]
                data = large if lanes in (0, 4) and huff != Huff.FIXED else small
                cases.append(jobs.compress(qs, data, fmt, Level.FAST if i % 2 else Level.DEFAULT,
                                           huff=huff, lanes=lanes, prime=32768,
                                           name=f"huff{int(huff)}/lanes{lanes}/{len(data)}"))
                i += 1
        for k in range(0, len(cases), 6):
            await jobs.post(qs, cases[k:k + 6])
            await d.wait_idle([qs], timeout_cycles=400_000)
        jobs.check_all(cases)
        bad = [c.name for c in cases if c.entry.record.status == Status.UNSUPPORTED]
        assert not bad, f"UNSUPPORTED for {bad}"
        for c in cases:
            assert c.entry.record.status == Status.OK, f"{c.name}: {c.entry.record.status}"
