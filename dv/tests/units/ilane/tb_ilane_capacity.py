"""Output capacity: dst_cap exactly the output size (OK), one under it (OUTPUT_OVERFLOW /
OUTPUT_FULL, exactly dst_cap bytes written), zero, and values around the 16-byte beat and the
DATA_BYTES word, on stored, fixed-literal and fixed-copy output, in all formats, each followed
by a normal job; random capacities inside stored blocks; data errors just before, at and after
the capacity (stream order decides)."""

import zlib

import pyuvm

import casegen
from ampmodel.codes import Fmt
from ampmodel.inflate import inflate
import ilane_cases as C
from ilane_base import IlaneBaseTest
from ilane_env import Job, Timing


@pyuvm.test()
class IlaneCapacityTest(IlaneBaseTest):
    def timing(self):
        return Timing.random(0.2, burst=3)

    async def body(self):
        ok = casegen.text(1, 333)
        okz = C.zstream(ok, 6, zlib.Z_FIXED, "raw")
        srcs = []
        for fmt in ("raw", "zlib", "gzip"):
            d1 = casegen.text(7, 1000)
            srcs.append((f"{fmt}/fixed", fmt, C.zstream(d1, 6, zlib.Z_FIXED, fmt), d1))
            d2 = casegen.incompressible(8, 700)
            srcs.append((f"{fmt}/stored", fmt, C.zstream(d2, 0, zlib.Z_DEFAULT_STRATEGY, fmt),
                         d2))
            d3 = casegen.runs(9, 3000)
            srcs.append((f"{fmt}/runs", fmt, C.zstream(d3, 9, zlib.Z_FIXED, fmt), d3))
        jobs = []
        for name, fmt, s, plain in srcs:
            n = len(plain)
            caps = sorted({n, n - 1, n + 1, 0, 1, 15, 16, 17, 31, 32, 33, n // 2, n - 16})
            for cap in caps:
                if cap < 0:
                    continue
                jobs.append(Job(s, fmt, cap=cap, name=f"{name}/cap{cap}of{n}"))
                jobs.append(Job(okz, "raw", plain=ok, name=f"ok_after/{name}/cap{cap}"))
        # Overflows inside stored blocks at random points, under random read timing: the lane
        # ends the job while source beats are still arriving.
        d4 = casegen.incompressible(10, 1500)
        for fmt in ("raw", "zlib", "gzip"):
            s4 = C.zstream(d4, 0, zlib.Z_DEFAULT_STRATEGY, fmt)
            for _ in range(16):
                cap = self.rng.randrange(len(d4))
                jobs.append(Job(s4, fmt, cap=cap, name=f"{fmt}/stored/cap{cap}of{len(d4)}"))
        # Errors against the capacity: stream order decides (the model's result).
        errs = {name: (fmt, es) for name, fmt, es in C.error_streams()}
        for name in ("too_far/after_copy", "trunc/raw_half", "zlib/adler", "gzip/isize",
                     "stored_len/second", "lit286/after6"):
            fmt, es = errs[name]
            # The bytes produced before the error (model), to place the capacity around them.
            n = inflate(es, Fmt[fmt.upper()]).bytes_produced
            for cap in (n - 1, n, n + 1):
                jobs.append(Job(es, fmt, cap=cap, name=f"{name}/cap{cap}of{n}"))
                jobs.append(Job(okz, "raw", plain=ok, name=f"ok_after/{name}/cap{cap}"))
        # Empty output with capacity 0 is not an overflow.
        jobs.append(Job(C.zstream(b"", 6, zlib.Z_FIXED, "gzip"), "gzip", cap=0, plain=b"",
                        name="gzip/empty/cap0"))
        await self.run_jobs(jobs, "capacity", factor=3)
