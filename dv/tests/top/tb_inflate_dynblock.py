"""Dynamic-Huffman blocks in this release (decompression semantics page, blocks): a block with
BTYPE = 10 completes with UNSUPPORTED / UNSUP_DYN_BLOCK at the bit offset of the block's first
(BFINAL) bit, bytes_consumed = floor(offset / 8), and the bytes decoded before it written with
their checksum. Streams: Python zlib with the default strategy (levels 1, 6 and 9) in raw, zlib
and gzip form, whose first block is dynamic (offset 0, 16 or 80); and hand-joined streams where a
stored block, or a fixed block ending off a byte boundary, comes before a zlib dynamic block
(non-zero offsets, output before the block). Records and outputs against the model; the test
asserts that the model predicts UNSUP_DYN_BLOCK for every stream (a stimulus check)."""

import os
import random
import sys
import zlib

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampmodel.codes import Err, Fmt, Status  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402
from inflate_jobs import wait_cycles  # noqa: E402
from inflate_streams import DeflateWriter, check_valid, frame, zlib_stream  # noqa: E402


def dynamic_body(plain: bytes) -> bytes:
    """A raw zlib stream of ``plain`` whose first block is dynamic (checked by the caller)."""
    return zlib_stream(plain, 6, zlib.Z_DEFAULT_STRATEGY, Fmt.RAW)


def joined(prefix: DeflateWriter, tail_plain: bytes) -> tuple:
    """``prefix`` blocks (not final), then a dynamic block at a bit offset that need not be a
    byte boundary: the raw dynamic stream's bits appended at the prefix's bit position."""
    body = dynamic_body(tail_plain)
    nbits = 8 * len(body)
    value = int.from_bytes(body, "little")
    for k in range(0, nbits, 16):
        n = min(16, nbits - k)
        prefix.bits((value >> k) & ((1 << n) - 1), n)
    plain = bytes(prefix.plain) + tail_plain
    raw = prefix.finish()
    # The dynamic stream's own padding bits, shifted, may spill into one more byte: drop the
    # bytes after the final block (Python's zlib tells where it ended).
    dec = zlib.decompressobj(-15)
    dec.decompress(raw)
    if dec.unused_data:
        raw = raw[:-len(dec.unused_data)]
    return raw, plain


@pyuvm.test()
class TbInflateDynblock(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 600_000, "seed": 415, "rd_latency": 30, "wr_latency": 20}

    async def body(self):
        d = self.drv
        jobs = JobFactory(self)
        rng = random.Random(self.tbcfg.seed)
        await d.enable()
        qs = await d.setup_queue(5 % self.cfg.num_queues, 4, msi=True)
        cases = []
        for i, level in enumerate((1, 6, 9)):
            for fmt in (Fmt.RAW, Fmt.ZLIB, Fmt.GZIP):
                plain = casegen.text(4150 + i, 3000)
                s = zlib_stream(plain, level, zlib.Z_DEFAULT_STRATEGY, fmt)
                cases.append((f"zlib/L{level}/{fmt.name}", fmt, s, plain))
        for k, fmt in enumerate((Fmt.RAW, Fmt.ZLIB, Fmt.GZIP)):
            w = DeflateWriter()
            w.stored_block(rng.randbytes(37 + k))
            raw, plain = joined(w, casegen.text(4160 + k, 2000))
            cases.append((f"stored+dyn/{fmt.name}", fmt, frame(raw, plain, fmt), plain))
            w = DeflateWriter()
            w.fixed_block([b"fixed block first ", (12, 6), rng.randbytes(k + 1)])
            raw, plain = joined(w, casegen.text(4170 + k, 2000))
            cases.append((f"fixed+dyn/{fmt.name}", fmt, frame(raw, plain, fmt), plain))
        jc = []
        for name, fmt, s, plain in cases:
            check_valid(s, plain, fmt, name)
            jc.append(jobs.decompress(qs, s, fmt, cap=len(plain) + 64,
                                      src_offset=rng.randrange(64),
                                      dst_offset=rng.randrange(64), name=name))
        for k in range(0, len(jc), 8):
            await jobs.post(qs, jc[k:k + 8])
            await d.wait_idle([qs], timeout_cycles=wait_cycles(jc[k:k + 8]))
        jobs.check_all(jc)
        offsets = set()
        for c in jc:
            exp = c.entry.expected
            assert (exp.status, exp.err) == (Status.UNSUPPORTED, Err.UNSUP_DYN_BLOCK), (
                f"{c.name}: the stimulus does not reach a dynamic block")
            offsets.add(exp.err_bit_offset)
        assert any(o % 8 for o in offsets), "no dynamic block off a byte boundary"
        self.log.info("dynamic blocks at bit offsets %s", sorted(offsets))
