"""Invalid preset dictionary descriptors and read errors on the dictionary (formats page,
"Descriptor validation" checks 2, 3, 10 and 11; "Preset dictionaries").

Invalid, both opcodes where the check applies, with no data access allowed: ``dict_len`` 0,
32769 and 65535 (BAD_DICT); a decompress job with ``flag_dict`` and ``flag_first`` clear
(BAD_DICT); ``flag_dict`` with gzip (DICT_GZIP, also with ``dict_len`` 0: check 10 comes
first); ``dict_addr`` with bits 63:48 set (BAD_ADDRESS); ``dict_len`` or ``dict_addr`` nonzero
without ``flag_dict`` (RSVD_NONZERO, also with address bits 63:48 set: reserved, not an
address); ``flag_dict`` with an invalid format code (5, BAD_FORMAT, check 4, before the
dictionary checks) and with LZ4 (COMPRESS: BAD_FORMAT, as this release builds no LZ4 encoder;
DECOMPRESS: LZ4_OPTION, check 12); a NOP with dictionary fields (valid). Read errors: SLVERR
and DECERR on D's read of a compress job (raw and zlib) and of a decompress job end the job with
AXI_RD_ERR and the response's code; the queue goes on. Plain jobs and valid dictionary jobs sit
between them on the same queues and complete byte for byte.

Expected values come from the model (scoreboard); the test also asserts that the model gives
each case the code it is written for.
"""

import os
import sys

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
import dict_cases as dc  # noqa: E402
from ampenv import AmpBaseTest, regs  # noqa: E402
from ampmodel.codes import FMT_CODE_LZ4, Err, Fmt, Level, Opcode, Status  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402
from dict_jobs import DictJobs  # noqa: E402
from inflate_jobs import wait_cycles  # noqa: E402

DICT_ADDR = 0x0040_7000_0040  # an address no job reads (invalid jobs never access memory)


@pyuvm.test()
class TbDictInvalid(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 2_000_000, "seed": 703, "rd_latency": 30, "wr_latency": 20}

    def invalid_cases(self, jobs, qs):
        """(case, code) of every invalid dictionary descriptor."""
        data = casegen.text(8, 600)
        z = dc.zlib_stream(data, b"dictionary", Fmt.ZLIB)
        out = []

        def comp(fmt=Fmt.ZLIB, **f):
            c = jobs.compress(qs, data, fmt, Level.FAST, cap=2000, access=False,
                              name=f"comp{len(out)}")
            c.desc = c.desc.copy(**f)
            return c

        def decomp(fmt=Fmt.ZLIB, **f):
            c = jobs.decompress(qs, z, fmt, cap=2000, access=False, name=f"decomp{len(out)}",
                                ctx_addr=0x0040_6000_0000)
            c.desc = c.desc.copy(**f)
            return c

        dct = {"flag_dict": 1, "dict_addr": DICT_ADDR}
        for mk in (comp, decomp):
            for n in (0, 32769, 0xFFFF):
                out.append((mk(**dct, dict_len=n), Err.BAD_DICT))
            for fmt in (Fmt.GZIP,):
                out.append((mk(fmt, **dct, dict_len=100), Err.DICT_GZIP))
                out.append((mk(fmt, **dct, dict_len=0), Err.DICT_GZIP))
            for bit in (48, 55, 63):
                out.append((mk(flag_dict=1, dict_len=100, dict_addr=DICT_ADDR | 1 << bit),
                            Err.BAD_ADDRESS))
            out.append((mk(dict_len=1), Err.RSVD_NONZERO))
            out.append((mk(dict_len=32768), Err.RSVD_NONZERO))
            out.append((mk(dict_addr=DICT_ADDR), Err.RSVD_NONZERO))
            out.append((mk(dict_addr=1 << 63), Err.RSVD_NONZERO))
            out.append((mk(Fmt.GZIP, dict_addr=1 << 50, dict_len=0), Err.RSVD_NONZERO))
            out.append((mk(rsvd_hi=1, **dct, dict_len=10), Err.RSVD_NONZERO))
            out.append((mk(fmt=1, fmt_hi=1, **dct, dict_len=10), Err.BAD_FORMAT))
            out.append((mk(fmt=1, fmt_hi=1, **dct, dict_len=0), Err.BAD_FORMAT))
        out.append((comp(fmt=FMT_CODE_LZ4, **dct, dict_len=10), Err.BAD_FORMAT))
        out.append((decomp(fmt=FMT_CODE_LZ4, **dct, dict_len=10), Err.LZ4_OPTION))
        out.append((decomp(**dct, dict_len=100, flag_first=0), Err.BAD_DICT))
        out.append((decomp(Fmt.GZIP, **dct, dict_len=100, flag_first=0), Err.DICT_GZIP))
        out.append((decomp(Fmt.RAW, **dct, dict_len=100, flag_first=0, flag_last=1),
                    Err.BAD_DICT))
        return out

    async def body(self):
        drv = self.drv
        jobs = JobFactory(self)
        dj = DictJobs(jobs)
        await drv.enable()
        nq = self.cfg.num_queues
        qa = await drv.setup_queue(nq // 2, 5, msi=True)
        qb = await drv.setup_queue(nq - 1, 4, msi=True)
        inv = self.invalid_cases(jobs, qa)
        wrong = [f"{c.name}: model {c.desc.validate(self.cfg)[1].name}, written for "
                 f"{want.name}" for c, want in inv
                 if c.desc.validate(self.cfg) != (Status.INVALID_DESC, want)]
        assert not wrong, f"test construction: {wrong}"
        # A NOP with dictionary fields is valid.
        nop = drv.nop(qa).copy(flag_dict=1, dict_len=0, dict_addr=1 << 63, fmt=Fmt.GZIP)
        d = dc.dictionary(9, 4000, "text")
        src = dc.source_from(10, d, 6000)
        good = [dj.compress(qa, src, d, Fmt.ZLIB, name="good_comp"),
                dj.decompress(qa, dc.zlib_stream(src, d, Fmt.RAW), d, Fmt.RAW, plain=src,
                              name="good_decomp"),
                jobs.compress(qa, casegen.text(11, 3000), Fmt.GZIP, name="plain_gzip")]
        cases = [c for c, _ in inv]
        for k in range(0, len(cases), 10):
            part = cases[k:k + 10] + ([good[k // 10]] if k // 10 < len(good) else [])
            await jobs.post(qa, [c for c in part])
            await drv.wait_idle([qa], timeout_cycles=wait_cycles(part))
        await drv.post(qa, [nop])
        await drv.wait_idle([qa], timeout_cycles=20_000)
        # The invalid jobs touch no memory: the access policy opens none of their buffers (nor
        # DICT_ADDR), and the host memory reports any access outside the open regions.
        dj.check_all(cases + good)
        # Read errors on D's read (compress raw and zlib, decompress), then jobs that complete.
        plan = [(Opcode.COMPRESS, Fmt.RAW, regs.SLVERR), (Opcode.COMPRESS, Fmt.ZLIB, regs.DECERR),
                (Opcode.DECOMPRESS, Fmt.RAW, regs.SLVERR),
                (Opcode.DECOMPRESS, Fmt.ZLIB, regs.DECERR)]
        for i, (op, fmt, resp) in enumerate(plan):
            d = dc.dictionary(20 + i, 9000, "text")
            src = dc.source_from(30 + i, d, 4000)
            if op == Opcode.COMPRESS:
                bad = dj.compress(qb, src, d, fmt, dict_offset=i, name=f"rderr_comp{i}")
            else:
                bad = dj.decompress(qb, dc.zlib_stream(src, d, fmt), d, fmt, dict_offset=i,
                                    name=f"rderr_decomp{i}")
            self.mem.err_map.add(bad.desc.dict_addr + 4100, 64, resp, read=True, write=False)
            after = [dj.compress(qb, src, d, fmt, name=f"after_comp{i}"),
                     jobs.compress(qb, casegen.binary(40 + i, 2500), Fmt.RAW,
                                   name=f"after_plain{i}")]
            await jobs.post(qb, [bad] + after)
            err = Err.AXI_SLVERR if resp == regs.SLVERR else Err.AXI_DECERR
            jobs.expect_axi_error(bad, Status.AXI_RD_ERR, err)
            await drv.wait_idle([qb], timeout_cycles=wait_cycles([bad] + after))
            dj.check_all(after)
            self.mem.err_map.clear()
