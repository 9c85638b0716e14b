"""The reset values of BEST_NICE and BEST_GOOD, measured: the output size of the 512 KiB
text-and-binary mix (the generator of the compression throughput test, seed 401) at level best,
huff=dynamic, whole on one lane, for NICE and GOOD from 3 to SB = 2W (every value from SB up
acts as SB: compare lengths are at most SB). Printed per configuration: the size of each pair
measured. Asserted: the reset values (258: a complete scan and the lazy test at every match)
give the smallest output of the pairs measured, which is what the register map's choice rests
on. The chain walk does not depend on the lengths, so it runs once per configuration."""

import casegen
import pytest

from ampmodel import bitstream, blocks, compress_best
from ampmodel.codes import Huff
from ampmodel.compress_best import BEST_GOOD_RESET, BEST_NICE_RESET, BestLengths
from ampmodel.config import Config

MIX_BYTES = 512 * 1024
MIX_SEED = 401


def stream_size(tokens, data, cfg):
    b = blocks.plan_segment(tokens, cfg.tokbuf_depth, Huff.DYNAMIC)
    return len(bitstream.encode_segment(tokens, cfg, last=True, huff=Huff.DYNAMIC, data=data,
                                        blocks=b))


@pytest.mark.parametrize("cfg", [Config.server(), Config.bringup()], ids=lambda c: c.name)
def test_best_lengths_on_the_mix(cfg):
    data = casegen.text_binary(MIX_SEED, MIX_BYTES)
    scan = compress_best.chain_candidates(data, cfg, 0, len(data), 0)
    sb = 2 * cfg.clane_bytes
    values = sorted({3, 4, 5, 6, sb // 2 + 2, sb - 1, sb})
    pairs = {(n, sb) for n in values} | {(sb, g) for g in values} | {(n, n) for n in values}
    pairs.add((BEST_NICE_RESET, BEST_GOOD_RESET))
    sizes = {}
    for nice, good in sorted(pairs):
        toks = compress_best.select_best(scan, data, 0, len(data), BestLengths(nice, good))
        sizes[(nice, good)] = stream_size(toks, data, cfg)
    reset = sizes[(BEST_NICE_RESET, BEST_GOOD_RESET)]
    print(f"[{cfg.name}] level best, 512 KiB mix, huff=dynamic, one lane: output bytes by "
          f"(NICE, GOOD): " + ", ".join(f"({n}, {g}) {s}" for (n, g), s in sorted(sizes.items())))
    assert sizes[(sb, sb)] == reset
    assert reset == min(sizes.values()), (reset, min(sizes.items(), key=lambda kv: kv[1]))
