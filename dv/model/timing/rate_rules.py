"""Rates split rules and block-close rules of the segment conveyor on the block-level timing
model (conveyor.simulate_blocks, inputs from blockrate.py) and prints the figures of the segment
unit page ("Throughput and the segment conveyor"). Model figures, not measurements.

    python3 dv/model/timing/rate_rules.py calib     the two measured runs against the model
    python3 dv/model/timing/rate_rules.py table     the chosen rule at the design point and
                                                    under every scenario; timeline, held amounts
    python3 dv/model/timing/rate_rules.py tapers    candidate zone sets on the chosen split
    python3 dv/model/timing/rate_rules.py counts    tuned weights of 4 to 8 segments
    python3 dv/model/timing/rate_rules.py lengths   the chosen rule over job lengths, primes and
                                                    lanes (quick blocks), both configurations
    python3 dv/model/timing/rate_rules.py bound     the lane-work bound of the target job
    python3 dv/model/timing/rate_rules.py search N S  random search of N-segment weights for S
                                                    seconds (quick blocks)

The chosen rule is ampmodel.segments (its tables) and ampmodel.blocks (the taper zones).
"""

import os
import random
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, ".."))

import blockrate as br  # noqa: E402
import conveyor as cv  # noqa: E402
from ampmodel import segments as segrule  # noqa: E402
from ampmodel.config import Config  # noqa: E402

KIB = 1024
N_TARGET = br.N_TARGET
P_TARGET = br.P_TARGET
SEG_MIN = segrule.SEG_MIN
WGT_ONE = segrule.WGT_ONE
TB_SERVER = 16384

# Design point: prime forwarding of 8 KiB, priming at 16 B/cycle, the table builder at its
# budget (400 cycles to the end of its result, one table per 512 cycles), round robin between
# the lanes, holding buffers of HOLD_SERVER bytes with provisional writes past them.
HOLD_SERVER = 65536
DESIGN = cv.Design(prime_rate=16, fwd_bytes=8192, table_lat_min=400, table_lat_full=400,
                   table_interval=512, hold_bytes=HOLD_SERVER, dt=1)
# The design of the measured runs: priming at 8 B/cycle, no forwarding, the builder measured
# by tb_htb_rate (818 cycles to the last header beat, 426 per table sustained), no taper.
MEASURED_DESIGN = cv.Design(prime_rate=8, fwd_bytes=0, table_lat_min=818, table_lat_full=818,
                            table_interval=426, hold_bytes=131072, fixed_lanes=True, dt=1)
FORMER = [(0, 112640, 0), (112640, 120832, 8192), (233472, 137216, 8192),
          (370688, 153600, 8192)]
MEASURED_FORMER = 24685  # tb_compress_throughput, former rule, cycles doorbell to record
MEASURED_CONVEYOR = 22873  # tb_compress_throughput, conveyor split, priming 8, no taper
MEASURED_CONVEYOR_ENDS = (12193, 13892, 15943, 18284, 18979, 19642)
# Bring-up: two 4 B/cycle lanes, 8 reads of 128 bytes outstanding (five for both feeders, four
# for one) at about 213 cycles per burst, 16 B/cycle writes, 16 KiB holding buffers.
BRINGUP = cv.Design(lanes=2, search_rate=4.0, prime_rate=8.0, rd_rate=5 * 128 / 213,
                    rd_port_cap=4 * 128 / 213, wr_rate=16.0, fwd_bytes=8192,
                    table_lat_min=400, table_lat_full=400, table_interval=512,
                    hold_bytes=16384, dt=8)


def no_taper(seg_len):
    return [seg_len]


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


def exact_blocks(segs, bounds_fn=None, n_bytes=N_TARGET, tb=TB_SERVER, server=True):
    toks = br.exact_tokens(segs, n_bytes, server=server)
    return [br.make_blocks(t, tb, bounds_fn=bounds_fn) for t in toks]


def rate(segs, dm, bounds_fn=None, n_bytes=N_TARGET, blocks=None):
    bl = blocks if blocks is not None else exact_blocks(segs, bounds_fn, n_bytes)
    return cv.simulate_blocks(segs, bl, dm, n_bytes)


def quick_rate(weights, dm, n_bytes=N_TARGET, p=P_TARGET):
    segs = form_split(n_bytes, p, weights)
    if min(s[1] for s in segs) < SEG_MIN:
        return 0.0
    return cv.simulate_blocks(segs, br.quick_blocks(segs, n=n_bytes), dm, n_bytes).rate


def chosen_segs(n_bytes=N_TARGET, lanes=4, p=P_TARGET, cfg=None):
    cfg = cfg or Config.server()
    return [tuple(s) for s in segrule.segment_plan(n_bytes, lanes, p, cfg)]


def calib():
    r = rate(FORMER, MEASURED_DESIGN.at(max_inflight=1, gap=200, fixed_lanes=False),
             no_taper)
    print(f"former rule {[s[1] for s in FORMER]}: model {r.cycles:.0f} cycles "
          f"({r.rate:.2f} B/cycle), measured {MEASURED_FORMER} "
          f"({N_TARGET / MEASURED_FORMER:.2f})")
    for k, s in enumerate(r.segs):
        print(f"  segment {k}: search end {s.search_end - 250:.0f}, size final "
              f"{s.final - 250:.0f}, last beat {s.last_beat - 250:.0f} (after the first start)")
    segs = [(0, 93840, 0), (93840, 98896, 8192), (192736, 114904, 8192),
            (307640, 133120, 8192), (440760, 45904, 8192), (486664, 37624, 8192)]
    r = rate(segs, MEASURED_DESIGN, no_taper)
    print(f"conveyor split {[s[1] for s in segs]}: model {r.cycles:.0f} cycles "
          f"({r.rate:.2f} B/cycle), measured {MEASURED_CONVEYOR} "
          f"({N_TARGET / MEASURED_CONVEYOR:.2f}); last search to record "
          f"{r.last_search_to_record:.0f}")
    print("  search ends model " + ", ".join(f"{s.search_end:.0f}" for s in r.segs)
          + "; measured " + ", ".join(str(x) for x in MEASURED_CONVEYOR_ENDS))


SCENARIOS = [("design point", {})]
SCENARIOS += [("builder 426 per table", {"table_interval": 426})]
SCENARIOS += [("builder 600 latency", {"table_lat_min": 600, "table_lat_full": 600})]
SCENARIOS += [("builder 818 latency, 426 per table",
               {"table_lat_min": 818, "table_lat_full": 818, "table_interval": 426})]
SCENARIOS += [("builder serves the lowest segment first", {"arb_oldest": True})]
SCENARIOS += [("no prime forwarding", {"fwd_bytes": 0})]
SCENARIOS += [("priming 8 B/cycle", {"prime_rate": 8})]
SCENARIOS += [("feeder gap 200", {"gap": 200})]
SCENARIOS += [("holding 128 KiB", {"hold_bytes": 131072})]
SCENARIOS += [("holding 32 KiB", {"hold_bytes": 32768})]


def describe(r, segs, label):
    print(f"{label}: {r.cycles:.0f} cycles, {r.rate:.2f} B/cycle; last search to record "
          f"{r.last_search_to_record:.0f}; read {r.rd_bytes:.0f} B (forwarded {r.fwd_bytes:.0f});"
          f" provisional {r.pv_bytes:.0f} B; largest held per lane "
          f"{[round(h) for h in r.max_held]}; tables {r.tables}")


def table():
    segs = chosen_segs()
    print(f"chosen split of the target job: {[s[1] for s in segs]}")
    taper = exact_blocks(segs)
    flat = exact_blocks(segs, no_taper)
    for label, ch in SCENARIOS:
        r = rate(segs, DESIGN.at(**ch), blocks=taper)
        describe(r, segs, f"taper, {label}")
    r = rate(segs, DESIGN, blocks=flat)
    describe(r, segs, "no taper, design point")
    r = rate(segs, DESIGN, blocks=taper)
    print("timeline at the design point (cycles after the doorbell):")
    for (_, ln, p), s, bl in zip(segs, r.segs, taper):
        print(f"  {ln:7d} B lane {s.lane}: start {s.start:6.0f} search end {s.search_end:6.0f} "
              f"size final {s.final:6.0f} offset known {s.offset_known:6.0f} "
              f"last byte {s.last_beat:6.0f}; blocks {[b[0] for b in bl]}; "
              f"stall {s.stall:.0f}")
    print(f"  record {r.cycles:.0f}")


def tapers():
    segs = chosen_segs()
    cands = [("taper 8K, 16K, 24K, then 32K (chosen)", None),
             ("none", no_taper),
             ("8K, 16K, then 32K", lambda L: br.zone_bounds(L, (8192, 16384), 32768)),
             ("8K, then 32K", lambda L: br.zone_bounds(L, (8192,), 32768)),
             ("8K, 16K, 24K, then 48K", lambda L: br.zone_bounds(L, (8192, 16384, 24576),
                                                                  49152)),
             ("8K, 12K, 16K, then 32K", lambda L: br.zone_bounds(L, (8192, 12288, 16384),
                                                                  32768)),
             ("4K, 8K, 16K, 24K, then 32K",
              lambda L: br.zone_bounds(L, (4096, 8192, 16384, 24576), 32768)),
             ("every 16K", lambda L: br.zone_bounds(L, (), 16384)),
             ("every 32K", lambda L: br.zone_bounds(L, (), 32768)),
             ("8K, 16K, 32K only", lambda L: br.zone_bounds(L, (8192, 16384, 32768), 0))]
    for label, fn in cands:
        bl = exact_blocks(segs, fn)
        row = []
        for iv in (512, 426):
            r = rate(segs, DESIGN.at(table_interval=iv), blocks=bl)
            row.append(f"{r.rate:.2f} ({r.last_search_to_record:.0f}, stall "
                       f"{sum(s.stall for s in r.segs):.0f})")
        out = sum(sum(b[3] for b in x) for x in bl)
        print(f"{label}: blocks {sum(len(x) for x in bl)}, output {out:.0f} B; builder 512: "
              f"{row[0]}; builder 426: {row[1]}", flush=True)


def counts():
    for n, w in sorted(segrule.WEIGHTS.items()):
        if n < 4:
            continue
        segs = form_split(N_TARGET, P_TARGET, w)
        if min(s[1] for s in segs) < SEG_MIN:
            print(f"n={n} {w}: a segment below SEG_MIN at the target job")
            continue
        r = rate(segs, DESIGN)
        print(f"n={n} {w}: {r.rate:.2f} B/cycle, last search to record "
              f"{r.last_search_to_record:.0f}; thresholds (A, B) {thresholds(w, 32768)}",
              flush=True)


def lengths():
    for name, cfg, dm in (("server", Config.server(), DESIGN.at(dt=4)),
                          ("bring-up", Config.bringup(), BRINGUP)):
        for lanes in ((4, 2, 1) if cfg.num_clanes == 4 else (2, 1)):
            for prime in (0, 8192, 32768):
                row = []
                for kib in (64, 128, 256, 512, 1024):
                    n_bytes = kib * KIB
                    segs = chosen_segs(n_bytes, lanes, prime, cfg)
                    bl = br.quick_blocks(segs, tb=cfg.tokbuf_depth, n=n_bytes,
                                         server=cfg.num_clanes == 4)
                    r = cv.simulate_blocks(segs, bl, dm.at(lanes=min(lanes, dm.lanes)),
                                           n_bytes)
                    row.append(f"{kib}K:{len(segs)}:{r.rate:.2f}")
                print(f"{name} lanes {lanes} prime {prime}: " + "  ".join(row), flush=True)


def bound():
    """Lower bound of the target job's cycles: the lanes' work (search at 8 B/cycle, primes at
    16 B/cycle) spread evenly over four lanes, the first data and the shortest tail."""
    for n in (4, 5, 6, 7, 8):
        work = N_TARGET / DESIGN.search_rate + (n - 1) * P_TARGET / DESIGN.prime_rate
        first = DESIGN.first_start + DESIGN.rd_latency
        tail = (DESIGN.table_lat_full + DESIGN.encode_fixed + 0.45 * 8192 /
                DESIGN.encode_rate + DESIGN.wr_tail + DESIGN.record)
        c = first + work / DESIGN.lanes + tail
        print(f"n={n}: lane work {work:.0f} lane-cycles ({work / DESIGN.lanes:.0f} per lane), "
              f"first data {first}, tail {tail:.0f}: at least {c:.0f} cycles, at most "
              f"{N_TARGET / c:.2f} B/cycle")


def search(n, seconds, seed=1):
    rng = random.Random(seed * 31 + n)
    dm = DESIGN.at(dt=8)
    cache = {}

    def f(w):
        w = tuple(w)
        if w not in cache:
            cache[w] = quick_rate(w, dm) if min(w) > 0 else 0.0
        return cache[w]

    def randw():
        while True:
            x = [rng.random() + 0.2 for _ in range(n)]
            w = [int(WGT_ONE * v / sum(x)) for v in x]
            w[-1] = WGT_ONE - sum(w[:-1])
            if f(w) > 0:
                return w

    best_all = (0.0, None)
    t0 = time.time()
    while time.time() - t0 < seconds:
        w = randw() if best_all[1] is None or rng.random() < 0.3 else list(best_all[1])
        best, stale = f(w), 0
        while stale < 150 and time.time() - t0 < seconds:
            c = list(w)
            for _ in range(rng.choice((1, 1, 2, 3))):
                i, j = rng.sample(range(n), 2)
                s = rng.choice((1, 2, 4, 8, 16, 32, 64))
                c[i] += s
                c[j] -= s
            v = f(c)
            if v > best + 1e-4:
                best, w, stale = v, c, 0
            else:
                stale += 1
        if best > best_all[0]:
            best_all = (best, w)
            print(f"{time.time() - t0:.0f} s: {w} {best:.3f}", flush=True)
    w = best_all[1]
    r = rate(form_split(N_TARGET, P_TARGET, w), DESIGN)
    print(f"n={n}: {w}: quick {best_all[0]:.3f}, exact {r.rate:.3f} B/cycle; thresholds "
          f"{thresholds(w, 32768)}")


def main(argv):
    what = argv[1] if len(argv) > 1 else "table"
    if what == "calib":
        calib()
    elif what == "table":
        table()
    elif what == "tapers":
        tapers()
    elif what == "counts":
        counts()
    elif what == "lengths":
        lengths()
    elif what == "bound":
        bound()
    elif what == "search":
        search(int(argv[2]), float(argv[3]))
    else:
        raise SystemExit(__doc__)


if __name__ == "__main__":
    main(sys.argv)
