"""The split matrix of the top-level tests tb_compress_split and tb_compress_split_24: compress
jobs for a set of lanes values, each with every prime (0, 8K, 32K), over the test mixes, all
formats and both levels, random lengths (some below the split minimum) and alignments, plain and
gather sources, huff=fixed; posted on two queues, checked against the model byte for byte and by
Python's zlib, and per job the model's segments against this project's own reading of the split
rule (compress_split).

A job that is meant to split draws its length from just above the length at which the split rule
(compress_split.count_steps, for the job's lanes and prime) first gives its target count and
below the next count change: min(4, NUM_CLANES) segments for every other job with lanes 0 or 4,
2 segments for the others (jobs long enough for four segments only where the configuration has
four lanes, to hold the simulated cycles). Every sixth job and every lanes=1 job is shorter than
2 * SEG_MIN, the shortest length the rule splits for any prime, and runs whole.
"""

import random

import casegen
from ampmodel.codes import Fmt, Level, Status
from compress_jobs import JobFactory
from compress_split import SEG_MIN, count_steps, split

MIXES = ("text_binary", "text", "binary", "runs", "incompressible", "mixed", "overlaps")
PRIMES = (0, 8192, 32768)
# Spread of the lengths above the target count's first length (four and two segments).
SPAN_FOUR = 12_000
SPAN_TWO = 20_000


def split_length(rng, cfg, lanes, prime, count, span):
    """A random length with ``count`` segments under the split rule: from the first length with
    that count up to ``span`` bytes more, stopping short of the next count change."""
    steps = count_steps(cfg, lanes, prime)
    for k, (first, _, n_at) in enumerate(steps):
        if n_at == count:
            last = first + span
            if k + 1 < len(steps):
                last = min(last, steps[k + 1][0] - 1)
            return rng.randint(first, last)
    raise AssertionError(f"the split rule gives no {count} segments for lanes {lanes}, "
                         f"prime {prime}: {steps}")


async def run_split_matrix(test, lanes_values, seed):
    d = test.drv
    cfg = test.cfg
    jobs = JobFactory(test)
    rng = random.Random(seed)
    await d.enable()
    queues = [await d.setup_queue(q, 4, msi=bool(q % 2)) for q in range(2)]
    cases = []
    i = 0
    for lanes in lanes_values:
        for prime in PRIMES:
            kind = MIXES[(i + seed) % len(MIXES)]
            if lanes == 1 or i % 6 == 5:
                n = rng.randint(1000, 2 * SEG_MIN - 1)  # runs whole
            elif lanes in (0, 4) and i % 2 == 0 and cfg.num_clanes >= 4:
                n = split_length(rng, cfg, lanes, prime, 4, SPAN_FOUR)
            else:
                n = split_length(rng, cfg, lanes, prime, 2, SPAN_TWO)
            data = casegen.KINDS[kind](rng.getrandbits(32), n)
            gather = None
            if i % 3 == 2:
                cuts = sorted(rng.sample(range(1, n), 5))
                gather = [b - a for a, b in zip([0] + cuts, cuts + [n])]
            fmt = (Fmt.RAW, Fmt.ZLIB, Fmt.GZIP)[i % 3]
            level = (Level.FAST, Level.DEFAULT)[(i // 3) % 2]
            c = jobs.compress(queues[i % 2], data, fmt, level, lanes=lanes, prime=prime,
                              gather=gather, src_offset=rng.randrange(64),
                              dst_offset=rng.randrange(64),
                              name=f"split{i}/{kind}{n}/lanes{lanes}/prime{prime}/"
                                   f"{fmt.name}/L{int(level)}{'/gather' if gather else ''}")
            c.queue = queues[i % 2]
            c.plan = split(cfg, n, lanes, prime)
            cases.append(c)
            i += 1
    for qs in queues:
        await jobs.post(qs, [c for c in cases if c.queue is qs])
    await d.wait_idle(queues, timeout_cycles=2_500_000)
    jobs.check_all(cases)
    problems = []
    for c in cases:
        e = c.entry
        segs = e.expected.detail.segments
        if [tuple(s) for s in segs] != c.plan:
            problems.append(f"{c.name}: model segments {segs}, split rule {c.plan}")
        if e.record.status != Status.OK:
            problems.append(f"{c.name}: status {e.record.status}")
        print(f"[{cfg.name}] {c.name}: {len(c.plan)} segments {c.plan}, "
              f"{e.record.bytes_produced} bytes out", flush=True)
    assert not problems, "; ".join(problems[:4])
    return cases
