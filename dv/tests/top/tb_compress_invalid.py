"""Invalid compress descriptors: one of each validation failure of the formats page (opcode,
reserved fields (bits 15:14 and 31:21 of the control word, bytes 54..63 without ``flag_dict``),
address bits 63:48 (not of cmpl_addr: the record is written there), format (codes 5 to 7,
Zstandard COMPRESS, and LZ4 COMPRESS, which this release does not build: check 4), level, huff,
lanes, prime, gather), and two faults at once (the first check in order gives the code). The
expected codes are the model's validation. No data access is allowed for them; valid
jobs between them complete OK."""

import os
import sys

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampmodel.codes import Fmt, Level, Status  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402

FAULTS = [
    {"opcode": 5},
    {"opcode": 15},
    {"rsvd_hi": 0x400},
    {"rsvd_lo": 1},
    {"rsvd_lo": 2},
    {"rsvd": 1 << 40},
    {"src_addr_hi": 1},
    {"dst_addr_hi": 0x8000},
    {"fmt": 1, "fmt_hi": 1},
    {"fmt": 3, "fmt_hi": 1},
    {"fmt": 0, "fmt_hi": 1},
    {"fmt": 3},
    {"level": 3},
    {"huff": 3},
    {"lanes": 3},
    {"lanes": 7},
    {"prime": 32769},
    {"flag_gather": 1, "gather_cnt": 0},
    {"level": 3, "prime": 40000},
    {"fmt": 2, "fmt_hi": 1, "rsvd_lo": 2},
    {"fmt": 3, "lanes": 4, "prime": 8},
]


@pyuvm.test()
class TbCompressInvalid(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 400_000, "seed": 304}

    async def body(self):
        d = self.drv
        jobs = JobFactory(self)
        await d.enable()
        qs = await d.setup_queue(3, 5, msi=True)
        data = casegen.text(4, 500)
        cases = []
        for i, f in enumerate(FAULTS):
            c = jobs.compress(qs, data, Fmt.ZLIB, Level.FAST, cap=2000, access=False,
                              name=f"invalid{i}")
            changes = dict(f)
            if "src_addr_hi" in changes:
                changes["src_addr"] = c.desc.src_addr | changes.pop("src_addr_hi") << 48
            if "dst_addr_hi" in changes:
                changes["dst_addr"] = c.desc.dst_addr | changes.pop("dst_addr_hi") << 48
            c.desc = c.desc.copy(**changes)
            cases.append(c)
            if i % 4 == 0:
                cases.append(jobs.compress(qs, data, Fmt.RAW, Level.DEFAULT, name=f"valid{i}"))
        for k in range(0, len(cases), 12):
            await jobs.post(qs, cases[k:k + 12])
            await d.wait_idle([qs], timeout_cycles=100_000)
        for c in cases:
            if c.name.startswith("invalid"):
                assert c.entry.expected.status == Status.INVALID_DESC, c.name
        jobs.check_all(cases)
