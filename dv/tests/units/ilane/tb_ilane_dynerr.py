"""Faulty dynamic blocks (decompression semantics page, dynamic block header), every case of
dv/tests/cases/inflate_dynamic.py (HLIT/HDIST too large, code-length code oversubscribed,
incomplete or empty, 16 first, too many lengths, no end-of-block code, oversubscribed and
incomplete literal/length and distance codes and their order, patterns that are no code,
distance too far), each after no block, a stored block or a dynamic block of 3 or 5 literals,
with random backpressure; each followed by a valid dynamic job (the lane recovers). The error
code and bit offset of the writer must be the model's (stimulus check); records and written
bytes against the model."""

import zlib

import pyuvm

import casegen
import ilane_cases as C
import inflate_dynamic as D
from ampmodel.codes import Err
from ilane_base import IlaneBaseTest
from ilane_env import Job, Timing


@pyuvm.test()
class IlaneDynerrTest(IlaneBaseTest):
    def timing(self):
        return Timing.random(0.15, burst=2)

    async def body(self):
        ok = casegen.text(5, 700)
        okz = C.zstream(ok, 6, zlib.Z_DEFAULT_STRATEGY, "gzip")
        jobs = []
        for name, raw, err, off, plain in D.dynamic_fault_cases():
            j = Job(raw, "raw", name=f"fault/{name}")
            jobs.append(j)
            jobs.append(Job(okz, "gzip", plain=ok, name=f"ok_after/{name}"))
        for j in jobs:
            self.env.submit(j)
        for j, (name, raw, err, off, plain) in zip(jobs[::2], D.dynamic_fault_cases()):
            if (j.exp.err, j.exp.err_bit_offset, j.exp.output) != (Err[err], off, plain):
                self.env.violation(f"{name}: model gives {j.exp.err.name} at "
                                   f"{j.exp.err_bit_offset}, the writer {err} at {off}")
        await self.env.wait_done(self.env.budget(jobs, 3), "dynamic faults")
