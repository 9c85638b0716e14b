"""Corner cases of the dynamic Huffman codes (requirements: histograms that push a code past 15
bits, or leave a single distance code), huff=dynamic, lanes=1 unless stated:

- distance codes with Fibonacci counts (casegen.fibonacci_distances, built by this test): the
  two-queue Huffman tree of the compression algorithm page (step 3) is 16 deep, so the page's
  length limit (step 4) must bring the distance code to 15 bits. The histogram has to reach one
  block whole, and the block taper ("Blocks": zones of 8, 16 and 24 KiB counted back from the
  segment's end, then 32 KiB zones) cuts a segment of the 32,348 Fibonacci bytes alone into
  three blocks. So the job is the Fibonacci bytes followed by a run of TAPER_Z2 (49,152) zero
  bytes, the three last zones together: with ``seg_len = F + TAPER_Z2`` the Fibonacci bytes
  ``q < F`` are exactly the first 32 KiB zone (``u = seg_len - 1 - q >= TAPER_Z2``, and
  ``F <= 32,768`` is asserted), and the run fills zones 2, 1 and 0 with blocks of its own. The
  test cuts the model's tokens with the model's block cut (``cut_blocks``), asserts that the
  first block covers exactly the Fibonacci bytes (server), computes its unlimited depth with
  its own tree (compress_checks) and asserts it is above 15 in the server configuration, then
  that the distance code the design sent in its first block (read back from the output by the
  independent block walker) is 15 bits at most and uses 15. The bring-up token buffer holds
  4,096 tokens a block, fewer than the 4,180 that the shortest histogram 16 deep needs (the
  Fibonacci sum), so there the same data runs and the depths are printed, not asserted;
- matches at one distance only (a single distance code): the block sends that code and one other
  of one bit each (step 2 of the page);
- no match (random bytes): two one-bit distance codes 0 and 1;
- a single literal (a one-byte job) and a run of one byte split over two lanes with prime 8K,
  whose second segment starts in primed history (its first token is already a match);
Checks on every job: the record against the model (scoreboard), the output byte for byte against
the model's stream, Python's zlib inflates it, every transmitted code length at most 15, and the
distance code lengths of each data block as the page gives them for these histograms.
"""

import os
import sys

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampenv.deflate_blocks import deflate_blocks  # noqa: E402
from ampmodel.codes import Fmt, Huff, Level, Status  # noqa: E402
from ampmodel.blocks import TAPER_SHIFT, TAPER_Z2, cut_blocks, histograms  # noqa: E402
from compress_checks import dist_code, unlimited_depth  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402

MAX_CODE_LEN = 15
BT_DYNAMIC = 2


@pyuvm.test()
class TbCompressHuffCorner(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 1_500_000, "seed": 351, "rd_latency": 40, "wr_latency": 30}

    async def body(self):
        d = self.drv
        cfg = self.cfg
        jobs = JobFactory(self)
        await d.enable()
        qs = await d.setup_queue(0, 4, msi=True)
        fib_src = casegen.fibonacci_distances(1, cfg)
        # The Fibonacci bytes form the segment's first taper zone of 32 KiB; the zero run after
        # them is the last three zones (docstring).
        assert len(fib_src) <= 1 << TAPER_SHIFT, (
            f"test construction: {len(fib_src)} Fibonacci bytes exceed one 32 KiB taper zone")
        fib = fib_src + bytes(TAPER_Z2)
        cases = [
            jobs.compress(qs, fib, Fmt.RAW, Level.FAST, huff=Huff.DYNAMIC, lanes=1,
                          name="fibonacci distances"),
            jobs.compress(qs, casegen.single_distance(2, cfg, 12000), Fmt.ZLIB, Level.FAST,
                          huff=Huff.DYNAMIC, lanes=1, name="single distance"),
            jobs.compress(qs, casegen.incompressible(3, 5000), Fmt.GZIP, Level.DEFAULT,
                          huff=Huff.DYNAMIC, lanes=1, name="no match"),
            jobs.compress(qs, b"\x5a", Fmt.RAW, Level.FAST, huff=Huff.DYNAMIC, lanes=1,
                          name="single literal"),
            # 80,000 bytes: two segments on both configurations (the split's two-segment row
            # needs 2 * SEG_MIN + p bytes: 73,728 on server, 69,632 on bring-up).
            jobs.compress(qs, b"\x41" * 80000, Fmt.ZLIB, Level.FAST, huff=Huff.DYNAMIC,
                          lanes=2, prime=8192, name="one-byte run, split"),
        ]
        await jobs.post(qs, cases)
        await d.wait_idle([qs], timeout_cycles=1_000_000)
        jobs.check_all(cases)
        problems = []
        # The histogram of the Fibonacci job needs the length limit (model tokens, own tree).
        fib_case = cases[0]
        toks = fib_case.entry.expected.tokens[0]
        hists = [histograms(b) for b in cut_blocks(toks, cfg.tokbuf_depth, len(fib))]
        depths = [unlimited_depth(f_d) for _, f_d, _ in hists]
        covered = [n for _, _, n in hists]
        print(f"[{cfg.name}] fibonacci distances: {len(fib_src)} + {TAPER_Z2} bytes, "
              f"{len(toks)} tokens, model blocks covering {covered} bytes, unlimited "
              f"distance-code depth per block {depths}", flush=True)
        if cfg.name == "server":
            assert covered[0] == len(fib_src), (
                f"test construction: the first block covers {covered[0]} bytes, not the "
                f"{len(fib_src)} Fibonacci bytes (model block cut)")
            assert depths[0] > MAX_CODE_LEN, (
                f"the test data does not push the distance code past {MAX_CODE_LEN} bits: "
                f"unlimited depths {depths}")
        for c in cases:
            e = c.entry
            if e.record.status != Status.OK:
                problems.append(f"{c.name}: status {e.record.status}")
                continue
            out = self.mem.read(c.dst, e.record.bytes_produced)
            blocks = [b for b in deflate_blocks(out, int(c.desc.fmt)) if b.btype == BT_DYNAMIC]
            if not blocks:
                problems.append(f"{c.name}: no dynamic block in the output")
            for k, b in enumerate(blocks):
                longest = max(b.len_ll + b.len_d)
                if longest > MAX_CODE_LEN:
                    problems.append(f"{c.name} block {k}: a code of {longest} bits")
                used = sorted(set(b.dist_codes))
                sent = [s for s, n in enumerate(b.len_d) if n]
                if len(used) <= 1:
                    s = used[0] if used else 0
                    want = sorted({s, 1 if s == 0 else 0})
                    if sent != want or any(b.len_d[x] != 1 for x in sent):
                        problems.append(f"{c.name} block {k}: distance codes used {used}, sent "
                                        f"lengths {b.len_d}, expected one-bit codes {want}")
                print(f"[{cfg.name}] {c.name} block {k}: HLIT {b.hlit} HDIST {b.hdist} HCLEN "
                      f"{b.hclen}, longest literal/length code {max(b.len_ll)}, distance "
                      f"{max(b.len_d)}, distance codes used {used[:6]}"
                      f"{'...' if len(used) > 6 else ''}", flush=True)
        if cfg.name == "server":
            fb = [b for b in deflate_blocks(self.mem.read(fib_case.dst,
                                                          fib_case.entry.record.bytes_produced),
                                            0) if b.btype == BT_DYNAMIC]
            if fb and max(fb[0].len_d) != MAX_CODE_LEN:
                problems.append(f"fibonacci distances: longest distance code {max(fb[0].len_d)}, "
                                f"expected the limit {MAX_CODE_LEN}")
        single = cases[1].entry.expected.tokens[0]
        dcodes = {dist_code(t[2]) for t in single if t[0] == "M"}
        assert len(dcodes) == 1, f"single-distance data uses distance codes {dcodes} (model)"
        run2 = cases[4].entry.expected.tokens
        assert len(run2) == 2 and run2[1] and run2[1][0][0] == "M", (
            "the split run's second segment does not start with a match (model)")
        assert not problems, f"{len(problems)} problems; " + "; ".join(problems[:4])
