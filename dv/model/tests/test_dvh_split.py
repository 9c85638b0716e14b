"""Self-test of the model's segment split against the compression algorithm page.

The split is computed here from the page's section "Segment split" alone: its constants
(``SEG_MIN``, ``WGT_SHIFT``), its count table ``COUNTS`` and its weight rows ``w[n]`` are read
from the page's text (so a change of the rule on the page without the model, or in the model
without the page, fails here), the steps 1 to 5 are typed again below, and the configurations'
lane counts and windows are those the page names (``WIN``: 32768 server, 4096 bring-up). The
result is compared with the model's ``segment_plan`` for a grid of job lengths (around every
row's threshold for several primes, the requirements' 512 KiB and 4 KiB jobs, odd and random
lengths up to 2^32 - 1), every ``lanes`` field (0 = auto, 1, 2, 4) and primes from 0 to 32 KiB,
on both configurations. The rule's invariants are checked on the page's own result: segments
contiguous and covering the job, every length at least ``SEG_MIN`` when the job is split, the
prime of every later segment within its start, at most ``2 * r`` segments, and the same result
when computed again.
"""

import ast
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
    for name in ("SEG_MIN", "WGT_SHIFT"):
        m = re.findall(rf"``{name} = (\d+)``", section)
        assert len(m) == 1, f"the page's segment split names {name} {len(m)} times"
        found[name] = int(m[0])
    counts = dict(re.findall(r"^\s*COUNTS\[(\d)\] = (\(.*\))\s*$", section, re.M))
    assert sorted(counts) == ["1", "2", "4"], f"the page's count table: {sorted(counts)}"
    found["COUNTS"] = {int(r): ast.literal_eval(v) for r, v in counts.items()}
    rows = re.findall(r"^\s*w\[(\d)\] = (\(.*\))\s*$", section, re.M)
    assert rows, "the page's weight rows were not found"
    found["W"] = {int(n): ast.literal_eval(v) for n, v in rows}
    win = re.search(r"``WIN``: compression window \(``CWIN_BYTES``: (\d+) server, (\d+) "
                    r"bring-up\)", text)
    assert win, "the page's definition of WIN was not found"
    found["WIN"] = {"server": int(win.group(1)), "bringup": int(win.group(2))}
    return found


CONST = page_constants()


def page_rows(r):
    while r not in CONST["COUNTS"]:
        r -= 1
    return CONST["COUNTS"][r]


def page_split(n_bytes, lanes, prime, num_clanes, win):
    """Steps 1 to 5 of the page's segment split, as (seg_start, seg_len, prime_len)."""
    seg_min = CONST["SEG_MIN"]
    r = num_clanes if lanes == 0 else min(lanes, num_clanes)
    p = min(prime, win)
    n = next((c for a, b, c in page_rows(r) if n_bytes >= a * seg_min + b * p), 1)
    if n == 1:
        return [(0, n_bytes, 0)]
    w = CONST["W"][n]
    t = n_bytes + (n - 1) * p
    lens = []
    for k in range(n - 1):
        work = (t * w[k]) >> CONST["WGT_SHIFT"]
        lens.append(work - (p if k else 0))
    lens.append(n_bytes - sum(lens))
    out = []
    start = 0
    for k, ln in enumerate(lens):
        out.append((start, ln, p if k else 0))
        start += ln
    return out


PRIMES = (0, 1, 257, 4095, 4096, 4097, 8192, 16384, 32767, 32768)


def lengths(win):
    seg_min = CONST["SEG_MIN"]
    out = {0, 1, 4096, 65535, 524288, 1 << 20, (1 << 24) - 1, (1 << 32) - 1, 3 * seg_min + 17}
    for rows in CONST["COUNTS"].values():
        for a, b, _ in rows:
            for p in (0, 8192, win):
                t = a * seg_min + b * min(p, win)
                out |= {t - 1, t, t + 1}
    rng = random.Random(8151)
    out |= {rng.randrange(2 * seg_min, 1 << 22) for _ in range(40)}
    out |= {rng.randrange(1 << 22, 1 << 32) for _ in range(10)}
    return sorted(out)


def test_page_tables():
    shift = CONST["WGT_SHIFT"]
    for n, w in CONST["W"].items():
        assert len(w) == n and sum(w) == 1 << shift and min(w) > 0, (n, w)
    for r, rows in CONST["COUNTS"].items():
        for _, _, n in rows:
            assert 2 <= n <= 2 * r and n in CONST["W"], (r, rows)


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
    seg_min = CONST["SEG_MIN"]
    checked = 0
    split_jobs = 0
    counts = set()
    for n_bytes in lengths(win):
        for lanes in (0, 1, 2, 4):
            r = num_clanes if lanes == 0 else min(lanes, num_clanes)
            for prime in PRIMES:
                want = page_split(n_bytes, lanes, prime, num_clanes, win)
                got = [tuple(s) for s in segment_plan(n_bytes, cfg, lanes=lanes, prime=prime)]
                assert got == want, (f"{name}: N={n_bytes} lanes={lanes} prime={prime}: model "
                                     f"{got}, page {want}")
                again = [tuple(s) for s in segment_plan(n_bytes, cfg, lanes=lanes, prime=prime)]
                assert again == got, "the split is not deterministic"
                checked += 1
                n = len(want)
                counts.add(n)
                assert n <= 2 * r
                assert want[0][0] == 0 and want[-1][0] + want[-1][1] == n_bytes
                if n == 1:
                    assert want == [(0, n_bytes, 0)]
                    continue
                split_jobs += 1
                p = min(prime, win)
                for k in range(n):
                    s, ln, pl = want[k]
                    assert ln >= seg_min, f"{name}: N={n_bytes}: segment {k} of length {ln}"
                    assert pl == (p if k else 0) and pl <= s
                    if k:
                        assert s == want[k - 1][0] + want[k - 1][1]
    assert checked > 1000 and split_jobs > 300, (checked, split_jobs)
    # Every row the configuration can reach was exercised.
    reach = {c for r in range(1, num_clanes + 1) for _, _, c in page_rows(r)}
    assert reach <= counts, (reach, counts)


@pytest.mark.parametrize("name", sorted(CONFIGS))
def test_split_minimum_at_thresholds(name):
    """Every prime from 0 to WIN (steps of 61) at every row's threshold and just above: no
    segment below SEG_MIN, the row's own count chosen at its threshold when no earlier row
    holds."""
    cfg = getattr(Config, "server" if name == "server" else "bringup")()
    num_clanes, win = CONFIGS[name]
    seg_min = CONST["SEG_MIN"]
    for lanes in (2, 4):
        r = min(lanes, num_clanes)
        rows = page_rows(r)
        for i, (a, b, n) in enumerate(rows):
            for p in list(range(0, win + 1, 61)) + [win]:
                base = a * seg_min + b * p
                for n_bytes in (base, base + 1, base + 4095):
                    segs = segment_plan(n_bytes, cfg, lanes=lanes, prime=p)
                    assert min(s[1] for s in segs) >= seg_min
                    if not any(n_bytes >= a2 * seg_min + b2 * p for a2, b2, _ in rows[:i]):
                        assert len(segs) == n, (name, lanes, p, n_bytes, len(segs))
                below = segment_plan(base - 1, cfg, lanes=lanes, prime=p)
                assert len(below) != n or any(base - 1 >= a2 * seg_min + b2 * p
                                              for a2, b2, n2 in rows[:i] if n2 == n)
