"""Invalid descriptors: each validation rule completes with INVALID_DESC and its error code.

Per the formats page's descriptor validation list (the model's ``Descriptor.validate`` gives
the expected status and code): bad opcodes; nonzero reserved fields (each of the three); address
bits 63:48 in src_addr, dst_addr and (DECOMPRESS) ctx_addr; an invalid format code (5, 6 or 7
with ``fmt_hi``, Zstandard COMPRESS) and the formats this release does not build (LZ4 COMPRESS,
Zstandard DECOMPRESS: check 4); for COMPRESS a bad level, huff, lanes or prime; a gather flag with
no entries; LZ4 DECOMPRESS options (stateful or with a dictionary: LZ4_OPTION, check 12);
descriptors with two faults (the first rule in order wins); DECOMPRESS ignoring the compress-only
fields; NOPs with every other field garbage (valid). Each
record is checked against the model; no job touches its source or destination (those buffers are
outside every readable and writable region of the access policy). Jobs are posted in batches on
two queues, mixed with plain NOPs.
"""

import random

import pyuvm
from ampenv import AmpBaseTest
from ampmodel import Descriptor, Err, Status
from ampmodel.codes import FMT_CODE_LZ4, Opcode


@pyuvm.test()
class TbInvalidDesc(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 300_000, "seed": 505, "rd_latency": 20, "wr_latency": 10}

    def variants(self, qs, rng):
        d = self.drv
        src = self.env.map.alloc(4096)
        dst = self.env.map.alloc(8192)

        def comp(**kw):
            return Descriptor.compress(src, 1000, dst, 8192, d.next_cmpl(qs),
                                       job_id=d.next_job_id(), **kw)

        def decomp(**kw):
            return Descriptor.decompress(src, 1000, dst, 8192, d.next_cmpl(qs),
                                         job_id=d.next_job_id(), **kw)

        v = []
        # 1. opcode
        for op in (3, 4, 7, 15):
            v.append(comp().copy(opcode=op))
            v.append(comp().copy(opcode=op, rsvd_lo=1, fmt=3, level=3))
        # 2. reserved fields
        for f, val in (("rsvd_lo", 1), ("rsvd_lo", 2), ("rsvd_hi", 1), ("rsvd_hi", 0x400),
                       ("rsvd", 1), ("rsvd", 1 << 79)):
            v.append(comp(**{f: val}))
            v.append(decomp(**{f: val}))
        # 3. address bits 63:48
        for f, bit in (("src_addr", 48), ("src_addr", 63), ("dst_addr", 50), ("ctx_addr", 48),
                       ("ctx_addr", 63)):
            for mk in (comp, decomp):
                if f == "ctx_addr" and mk is comp:
                    continue  # ctx_addr is a decompress field, not checked for COMPRESS
                x = mk()
                v.append(x.copy(**{f: getattr(x, f) | 1 << bit}))
        # 4. format: codes 5..7, Zstandard (code 4) COMPRESS, and the codes this release does not
        # build: LZ4 COMPRESS (no encoder), Zstandard DECOMPRESS (no decoder)
        for mk in (comp, decomp):
            for f in (1, 2, 3):
                v.append(mk(fmt=f, fmt_hi=1))
            v.append(mk(fmt=0, fmt_hi=1))
        v.append(comp(fmt=FMT_CODE_LZ4))
        # 12. LZ4 DECOMPRESS: stateful, or with a dictionary
        v += [decomp(fmt=FMT_CODE_LZ4, first=0), decomp(fmt=FMT_CODE_LZ4, last=0),
              decomp(fmt=FMT_CODE_LZ4, first=0, last=0),
              decomp(fmt=FMT_CODE_LZ4, flag_dict=1, dict_len=100, dict_addr=src)]
        # 5..8. compress-only fields
        v += [comp(level=3), comp(huff=3)]
        v += [comp(lanes=n) for n in (3, 5, 6, 7)]
        v += [comp(prime=32769), comp(prime=0xFFFFFFFF), comp(prime=1 << 20)]
        # 9. gather
        v.append(comp(flag_gather=1, gather_cnt=0))
        v.append(decomp(flag_gather=1, gather_cnt=0))
        # Two faults: the first rule in order wins
        x = comp()
        v += [comp(rsvd_lo=2, fmt=3, fmt_hi=1), x.copy(src_addr=x.src_addr | 1 << 55, fmt=3),
              comp(fmt=2, fmt_hi=1, level=3), comp(level=3, huff=3), comp(huff=3, lanes=7),
              comp(lanes=3, prime=40000), comp(prime=40000, flag_gather=1, gather_cnt=0),
              comp(rsvd=1 << 40).copy(dst_addr=dst | 1 << 49),
              decomp(fmt=FMT_CODE_LZ4, first=0, flag_gather=1, gather_cnt=0),
              decomp(fmt=1, fmt_hi=1, first=0)]
        # Decompress ignores level, huff, lanes and prime
        v.append(decomp(level=3, huff=3, lanes=7, prime=1 << 30, flag_gather=1, gather_cnt=0))
        v.append(decomp(level=2, huff=3, fmt=1, fmt_hi=1))
        v.append(decomp(level=3, huff=3, lanes=7, prime=5, fmt=FMT_CODE_LZ4, first=0))
        # NOPs with garbage everywhere else are valid
        for _ in range(4):
            n = d.nop(qs, irq=1)
            v.append(n.copy(fmt=3, fmt_hi=1, level=3, huff=3, lanes=7, rsvd_lo=3, rsvd_hi=0x7FF,
                            rsvd=rng.getrandbits(80), src_addr=rng.getrandbits(64),
                            dst_addr=rng.getrandbits(64), ctx_addr=rng.getrandbits(64),
                            prime=rng.getrandbits(32), src_len=rng.getrandbits(32),
                            flag_gather=1, gather_cnt=0, flag_first=1))
        return v

    async def body(self):
        d = self.drv
        rng = random.Random(self.tbcfg.seed)
        nq = self.cfg.num_queues
        await d.enable()
        queues = [await d.setup_queue(0, 5), await d.setup_queue(nq - 1, 3)]
        seen = {}
        for qs in queues:
            descs = self.variants(qs, rng)
            for x in descs:
                st, err = x.validate(self.cfg)
                if x.opcode == Opcode.NOP:
                    assert st == Status.OK, "test construction: NOP must be valid"
                else:
                    assert st == Status.INVALID_DESC, (
                        f"test construction: model finds {x} valid; only invalid descriptors "
                        f"may be posted here")
                seen[err] = seen.get(err, 0) + 1
            rng.shuffle(descs)
            i = 0
            while i < len(descs):
                k = min(rng.randint(1, 6), qs.size - 1, len(descs) - i)
                batch = descs[i:i + k]
                if rng.random() < 0.3:
                    batch.append(d.nop(qs, irq=rng.random() < 0.5))
                batch = batch[:qs.size - 1]
                await d.post(qs, batch)
                i += k
        await d.wait_idle(queues, timeout_cycles=60_000)
        for e in (Err.BAD_OPCODE, Err.RSVD_NONZERO, Err.BAD_ADDRESS, Err.BAD_FORMAT,
                  Err.BAD_LEVEL, Err.BAD_HUFF, Err.BAD_LANES, Err.BAD_PRIME, Err.BAD_GATHER,
                  Err.LZ4_OPTION):
            assert seen.get(e, 0) >= 2, f"rule {e.name} not exercised"
        self.log.info("invalid descriptors per code: %s",
                      {Err(k).name: n for k, n in sorted(seen.items())})
