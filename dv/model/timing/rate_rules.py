"""Rates split rules of the segment conveyor on the timing model (conveyor.py) and prints the
figures of the segment unit page ("Throughput and the segment conveyor"). Model figures, not
measurements.

    python3 dv/model/timing/rate_rules.py calib     the former rule against its measurement
    python3 dv/model/timing/rate_rules.py table     the chosen rule and the tuned alternatives
                                                    under every scenario, held amounts
    python3 dv/model/timing/rate_rules.py lengths   the chosen rule over job lengths and primes
    python3 dv/model/timing/rate_rules.py tune N    tunes the weights of N segments (minutes)
    python3 dv/model/timing/rate_rules.py tail      last-block delay of early-close tail sets
                                                    on the target job's tokens (a minute)

The chosen rule is ampmodel.segments (its tables); ``ALTERNATIVES`` are the weights tuned for
the other segment counts at the design point (by ``tune``), kept for the comparison.
"""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, ".."))
sys.path.insert(0, os.path.join(HERE, "..", "..", "tests", "cases"))

import conveyor as cv  # noqa: E402
from ampmodel import segments as segrule  # noqa: E402
from ampmodel.config import Config  # noqa: E402

KIB = 1024
N_TARGET = 512 * KIB
P_TARGET = 8192
SEG_MIN = segrule.SEG_MIN
WGT_ONE = segrule.WGT_ONE
# Design point: priming at twice the search rate, short last block, feeder queueing the next
# segment's reads, the target job's output ratio.
DESIGN = cv.SERVER.at(prime_rate=16, delay=600, gap=0, ratio=0.55)
BRINGUP = cv.BRINGUP.at(dt=32)
MEASURED_FORMER = 24685  # tb_compress_throughput, former rule, cycles doorbell to record

ALTERNATIVES = {
    4: (217, 249, 286, 272),
    5: (185, 212, 241, 279, 107),
    7: (101, 148, 186, 233, 150, 117, 89),
    8: (158, 141, 175, 197, 100, 93, 87, 73),
}

SCENARIOS = [("design: prime 16, delay 600, gap 0, 55 %", {})]
SCENARIOS += [(f"prime {r}", {"prime_rate": r}) for r in (8, 32)]
SCENARIOS += [(f"delay {d}", {"delay": d}) for d in (900, 1400, 2800)]
SCENARIOS += [("gap 200", {"gap": 200})]
SCENARIOS += [(f"ratio {q} %", {"ratio": q / 100}) for q in (40, 70, 100)]
SCENARIOS += [("prime 8, delay 2800, gap 200", {"prime_rate": 8, "delay": 2800, "gap": 200})]


def form_split(n_bytes, p, weights):
    """The rule's form for given weights: (seg_start, seg_len, prime_len) per segment."""
    n = len(weights)
    if n == 1:
        return [(0, n_bytes, 0)]
    t = n_bytes + (n - 1) * p
    lens = [((t * weights[k]) >> segrule.WGT_SHIFT) - (p if k else 0) for k in range(n - 1)]
    lens.append(n_bytes - sum(lens))
    out = []
    start = 0
    for k, ln in enumerate(lens):
        out.append((start, ln, p if k else 0))
        start += ln
    return out


def cycles(weights, tm, n_bytes=N_TARGET, p=P_TARGET):
    segs = form_split(n_bytes, p, weights)
    if min(s[1] for s in segs) < SEG_MIN:
        return float("inf")
    return cv.simulate(segs, tm, n_bytes).cycles


def thresholds(weights, cwin):
    """Smallest (A, B) such that N >= A * SEG_MIN + B * p gives every segment at least SEG_MIN
    for every p in [0, cwin] (floor rounding included): for k >= 1 the segment needs
    T * w_k >= 1024 * (SEG_MIN + p), segment 0 T * w_0 >= 1024 * SEG_MIN, T = N + (n - 1) p."""
    n = len(weights)
    w_min = min(weights[1:])
    b = max(0, -(-(WGT_ONE - (n - 1) * w_min) // w_min))

    def need(p):
        ks = [-(-(WGT_ONE * SEG_MIN) // weights[0])]
        ks += [-(-(WGT_ONE * (SEG_MIN + p)) // w) for w in weights[1:]]
        return max(ks) - (n - 1) * p - b * p

    a = -(-max(need(0), need(cwin)) // SEG_MIN)
    return a, b


def tune(n, tm, n_bytes=N_TARGET, p=P_TARGET, start=None):
    """Descent over moves of 48 .. 1 weight units between any two segments, at dt 16 then 4."""
    w = list(start) if start else [WGT_ONE // n] * n
    w[-1] = WGT_ONE - sum(w[:-1])
    for dt in (16, 4):
        t = tm.at(dt=dt)
        best = cycles(w, t, n_bytes, p)
        for step in (48, 24, 12, 6, 3, 1):
            improved = True
            while improved:
                improved = False
                for i in range(n):
                    for j in range(n):
                        if i == j or w[j] - step <= 0:
                            continue
                        c = list(w)
                        c[i] += step
                        c[j] -= step
                        v = cycles(c, t, n_bytes, p)
                        if v < best - 0.5:
                            best, w, improved = v, c, True
    return tuple(w), cycles(w, tm.at(dt=1), n_bytes, p)


def calib():
    old = [(0, 112640, 0), (112640, 120832, 8192), (233472, 137216, 8192),
           (370688, 153600, 8192)]
    tm = cv.SERVER.at(prime_rate=8, delay=2800, max_inflight=1, gap=200,
                      ratio=289828 / N_TARGET, dt=1)
    r = cv.simulate(old, tm)
    print(f"calibration, former rule {[s[1] for s in old]}: model {r.cycles:.0f} cycles "
          f"({r.rate:.2f} B/cycle), measured {MEASURED_FORMER} ({N_TARGET / MEASURED_FORMER:.2f})")
    for k, s in enumerate(r.segs):
        print(f"  segment {k}: search end {s.search_end - 250:.0f}, size final "
              f"{s.final - 250:.0f}, last beat {s.last_beat - 250:.0f} (after the first start)")


def chosen_server():
    return segrule.WEIGHTS[segrule.segment_count(N_TARGET, 4, P_TARGET, Config.server())]


def table():
    rules = {f"n={len(w)}": w for w in ALTERNATIVES.values()}
    rules["chosen"] = chosen_server()
    names = sorted(rules, key=lambda s: (s == "chosen", s))
    print(f"server, 512 KiB, p = 8 KiB, input B/cycle (chosen: {rules['chosen']})")
    print("scenario".ljust(42) + "".join(f"{nm:>8}" for nm in names))
    for label, ch in SCENARIOS:
        tm = DESIGN.at(dt=1, **ch)
        row = "".join(f"{N_TARGET / cycles(rules[nm], tm):8.2f}" for nm in names)
        print(label.ljust(42) + row, flush=True)
    for label, ch in (("design", {}), ("ratio 100 %", {"ratio": 1.0}),
                      ("delay 1400", {"delay": 1400})):
        r = cv.simulate(form_split(N_TARGET, P_TARGET, rules["chosen"]), DESIGN.at(dt=1, **ch))
        print(f"chosen, {label}: largest held bytes per lane {[round(h) for h in r.max_held]}")
    print("timeline of the chosen rule at the design point (cycles after the doorbell):")
    segs = form_split(N_TARGET, P_TARGET, rules["chosen"])
    r = cv.simulate(segs, DESIGN.at(dt=1))
    for (_, ln, _), s in zip(segs, r.segs):
        print(f"  {ln:7d} B lane {s.lane}: start {s.start:6.0f} search end {s.search_end:6.0f} "
              f"size final {s.final:6.0f} offset known {s.offset_known:6.0f} "
              f"last beat {s.last_beat:6.0f}")
    print(f"  record {r.cycles:.0f}")


def lengths():
    for name, cfg, tm in (("server", Config.server(), DESIGN.at(dt=4)),
                          ("bring-up", Config.bringup(), BRINGUP)):
        for lanes in (4, 2) if cfg.num_clanes == 4 else (2,):
            for prime in (0, 8192, 32768):
                row = []
                for kib in (64, 128, 256, 512, 1024, 2048, 4096):
                    n_bytes = kib * KIB
                    segs = [tuple(s) for s in segrule.segment_plan(n_bytes, lanes, prime, cfg)]
                    t = tm.at(lanes=min(lanes, tm.lanes))
                    r = cv.simulate(segs, t, n_bytes)
                    row.append(f"{kib}K:{len(segs)}:{r.rate:.2f}")
                print(f"{name} lanes {lanes} prime {prime}: " + "  ".join(row), flush=True)


def main(argv):
    what = argv[1] if len(argv) > 1 else "table"
    if what == "calib":
        calib()
    elif what == "table":
        table()
    elif what == "lengths":
        lengths()
    elif what == "tail":
        tail_rating()
    elif what == "tune":
        n = int(argv[2])
        w, c = tune(n, DESIGN, start=ALTERNATIVES.get(n))
        print(f"n={n}: {w}: {c:.0f} cycles, {N_TARGET / c:.2f} B/cycle; "
              f"thresholds (A, B) {thresholds(w, 32768)}")
    else:
        raise SystemExit(__doc__)



# Zones counted back from the segment's end over the whole segment (segments up to 1.5 MiB).
EVERY_24K = tuple(24576 * k for k in range(64, 0, -1)) + (8192,)
EVERY_16K = tuple(16384 * k for k in range(96, 0, -1))


def tail_rating(tails=((49152, 24576, 8192), (), (61440, 43008, 27648, 13312),
                       (81920, 61440, 43008, 27648, 13312), (24576, 12288, 4096),
                       (32768, 14336), EVERY_24K, EVERY_16K)):
    """Last-block delay (last encode end after the natural search end, search stalls included)
    and block bits of the target job's segments (chosen split, the model's tokens, huff =
    dynamic) per tail set, and the conveyor's figure with these per-segment delays."""
    import casegen
    from ampmodel import blocks as blk
    from ampmodel import compress
    from ampmodel.codes import Huff, Level
    cfg = Config.server()
    data = casegen.text_binary(401, N_TARGET)
    segs = segrule.segment_plan(N_TARGET, 4, P_TARGET, cfg)
    toks = [compress.tokenize(data, cfg, Level.FAST, s.seg_start, s.seg_end, s.prime_len)[0]
            for s in segs]
    for tail in tails:
        delays, sizes, stalls, size = [], [], [], 0
        for s, t in zip(segs, toks):
            bl = []
            for b in blk.cut_blocks(t, cfg.tokbuf_depth, tail):
                f_ll, f_d, nbytes = blk.histograms(b)
                used = sum(1 for f in f_ll + f_d if f)
                bl.append((len(b), nbytes, used))
                size += blk.plan_block(f_ll, f_d, nbytes, Huff.DYNAMIC, 0).cost_dynamic
            _, table_end, enc, stall = cv.block_pipeline(bl)
            delays.append(round(enc - s.seg_len / 8))
            sizes.append(round(table_end - s.seg_len / 8))
            stalls.append(round(stall))
        segl = [tuple(x) for x in segs]
        r = cv.simulate(segl, DESIGN.at(dt=1), delays=delays)
        q = cv.simulate(segl, DESIGN.at(dt=1), delays=delays, size_delays=sizes)
        name = {EVERY_24K: "every 24576 and 8192", EVERY_16K: "every 16384"}.get(tail, tail)
        print(f"TAIL {name}: last-block delay per segment {delays}, search stall {stalls}, "
              f"output {size // 8} bytes (block bits only); conveyor {r.cycles:.0f} cycles, "
              f"{r.rate:.2f} B/cycle; {q.rate:.2f} B/cycle with the size final at the last "
              f"table ({sizes})", flush=True)


if __name__ == "__main__":
    main(sys.argv)
