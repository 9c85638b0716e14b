"""Self-test of the model's segment split against the compression algorithm page.

The split is computed here from the page's section "Segment split" alone: its constants
``SEG_MIN`` and ``STAGGER_SHIFT`` are read from the page's text (so a change of the rule on the
page without the model, or in the model without the page, fails here), the formula of its
steps 1 to 4 is typed again below, and the configurations' lane counts and windows are those
the page names (``WIN``: 32768 server, 4096 bring-up). The result is compared with the model's
``segment_plan`` for a grid of job lengths (around every segment-count threshold, the
requirements' 512 KiB and 4 KiB jobs, odd and random lengths), every ``lanes`` field (0 = auto,
1, 2, 4) and primes from 0 to 32 KiB, on both configurations; the page's stated properties of a
split (contiguous segments covering the job, the prime of every later segment, the work
``W + k * D`` of segment ``k < n - 1``) are checked on the page's own result.
"""

import pathlib
import random
import re

import pytest

from ampmodel.config import Config
from ampmodel.job import segment_plan

PAGE = pathlib.Path(__file__).resolve().parents[3] / "doc" / "compression.rst"
# Lanes and window of each configuration as the page and the architecture name them.
CONFIGS = {"server": (4, 32768), "bringup": (2, 4096)}


def page_constants():
    text = PAGE.read_text()
    start = text.index("Segment split\n~~~~")
    section = text[start:text.index("\nWindows\n", start)]
    found = {}
    for name in ("SEG_MIN", "STAGGER_SHIFT"):
        m = re.findall(rf"``{name} = (\d+)``", section)
        assert len(m) == 1, f"the page's segment split names {name} {len(m)} times"
        found[name] = int(m[0])
    win = re.search(r"``WIN``: compression window \(``CWIN_BYTES``: (\d+) server, (\d+) "
                    r"bring-up\)", text)
    assert win, "the page's definition of WIN was not found"
    found["WIN"] = {"server": int(win.group(1)), "bringup": int(win.group(2))}
    return found


CONST = page_constants()


def page_split(n_bytes, lanes, prime, num_clanes, win):
    """Steps 1 to 4 of the page's segment split, as (seg_start, seg_len, prime_len)."""
    seg_min = CONST["SEG_MIN"]
    r = num_clanes if lanes == 0 else min(lanes, num_clanes)
    n = next(c for c in (4, 2, 1) if c <= r and (c == 1 or n_bytes >= c * seg_min))
    if n == 1:
        return [(0, n_bytes, 0)]
    p = min(prime, win)
    d = n_bytes >> CONST["STAGGER_SHIFT"]
    t = n_bytes + (n - 1) * p - d * (n * (n - 1) // 2)
    w = t >> {2: 1, 4: 2}[n]
    lens = [w]
    for k in range(1, n - 1):
        lens.append(w + k * d - p)
    lens.append(n_bytes - sum(lens))
    out = []
    start = 0
    for k, ln in enumerate(lens):
        out.append((start, ln, p if k else 0))
        start += ln
    return out


def lengths():
    seg_min = CONST["SEG_MIN"]
    out = {0, 1, 4096, 65535, 524288, 1 << 20, (1 << 24) - 1, 3 * seg_min + 17}
    for m in (2, 4):
        out |= {m * seg_min - 1, m * seg_min, m * seg_min + 1}
    rng = random.Random(8151)
    out |= {rng.randrange(2 * seg_min, 1 << 22) for _ in range(40)}
    return sorted(out)


PRIMES = (0, 1, 257, 4095, 4096, 4097, 8192, 16384, 32767, 32768)


@pytest.mark.parametrize("name", sorted(CONFIGS))
def test_config_matches_page(name):
    cfg = getattr(Config, "server" if name == "server" else "bringup")()
    lanes, win = CONFIGS[name]
    assert CONST["WIN"][name] == win
    assert (cfg.num_clanes, cfg.cwin_bytes) == (lanes, win)


@pytest.mark.parametrize("name", sorted(CONFIGS))
def test_split_matches_page(name):
    cfg = getattr(Config, "server" if name == "server" else "bringup")()
    num_clanes, win = CONFIGS[name]
    checked = 0
    split_jobs = 0
    for n_bytes in lengths():
        for lanes in (0, 1, 2, 4):
            for prime in PRIMES:
                want = page_split(n_bytes, lanes, prime, num_clanes, win)
                got = [tuple(s) for s in segment_plan(n_bytes, cfg, lanes=lanes, prime=prime)]
                assert got == want, (f"{name}: N={n_bytes} lanes={lanes} prime={prime}: model "
                                     f"{got}, page {want}")
                checked += 1
                if len(want) == 1:
                    continue
                split_jobs += 1
                n = len(want)
                p = min(prime, win)
                d = n_bytes >> CONST["STAGGER_SHIFT"]
                assert want[0][0] == 0 and want[-1][0] + want[-1][1] == n_bytes
                for k in range(n):
                    s, ln, pl = want[k]
                    assert ln > 0, f"{name}: N={n_bytes}: segment {k} of length {ln}"
                    assert pl == (p if k else 0) and pl <= s
                    if k:
                        assert s == want[k - 1][0] + want[k - 1][1]
                    if 0 < k < n - 1:
                        assert ln + pl == want[0][1] + k * d
    assert checked > 1000 and split_jobs > 300, (checked, split_jobs)
