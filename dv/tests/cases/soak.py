"""Random top-level soak: rounds of mixed traffic on many queues of both QoS classes.

Each round posts, on every queue of the run, a random mix of compress jobs (every format, level
fast and default, huff fixed, dynamic and auto, lanes 0/1/2/4 with prime 0/4K/32K, lengths from
empty to split-sized), decompress jobs (Python's zlib streams at levels 0 to 9 with the default,
filtered, Huffman-only, RLE and fixed strategies, in raw, zlib and gzip form) and NOP jobs, while
the host memory answers with random latency, jitter, out-of-order return and backpressure on
every AXI channel. On top of that, chosen at random per round:

- AXI errors: SLVERR or DECERR on a range in the middle of some jobs' sources (AXI_RD_ERR) or of
  their predicted output (AXI_WR_ERR); the queue goes on (requirements, "Interfaces");
- stateful decompress: one stream split at random bytes into 2 to 6 jobs of the stateful queue
  (never aborted, no errors placed on it), whose outputs must concatenate to the plain bytes;
- a queue abort: ABORT is written on one queue while its jobs run; every record of that queue is
  the model's or ABORTED, in ring order; descriptors it did not fetch complete normally after
  ENABLE is set again (register map, "Abort");
- a reset under traffic (last round of a run): both resets pulse while jobs are in flight; the
  jobs in flight are forgotten (they must write nothing the environment does not expect), then
  the queues are set up again and a clean round must complete (integration page, resets).

Checks: the scoreboard compares every record with the model (status, error code, bit offset,
byte counts, checksum) in ring order per queue, each MSI after its record; every successful
output matches the model byte for byte, and every compress output inflates with Python's zlib;
nothing is written past a destination's capacity; the construction checks that each placed
error was hit, that an abort round aborted at least one job and that the reset hit jobs in
flight. The seed and the number of rounds come from the test (CI: a short fixed set) or from
AMP_SOAK_SEED / AMP_SOAK_ROUNDS (``make soak``, outside CI).
"""

import random
import zlib

import casegen
from ampenv import regs
from ampenv.dvq_queues import QCTRL_ABORT, check_dest, fetched_slots, now_ps, set_qos, write_qctrl
from ampmodel.codes import Err, Fmt, Huff, Level, Status
from ampmodel.completion import is_aborted
from compress_jobs import JobFactory, model_result
from inflate_jobs import StatefulStream
from inflate_streams import check_valid, zlib_stream

STRATEGIES = (zlib.Z_DEFAULT_STRATEGY, zlib.Z_FILTERED, zlib.Z_HUFFMAN_ONLY, zlib.Z_RLE,
              zlib.Z_FIXED)
FORMATS = (Fmt.RAW, Fmt.ZLIB, Fmt.GZIP)
ERR_RESP = {regs.SLVERR: Err.AXI_SLVERR, regs.DECERR: Err.AXI_DECERR}
KINDS = sorted(k for k in casegen.KINDS if k != "runs")  # "runs": outputs too short to place
WAIT_CYCLES = 1_500_000  # per round, for every queue to go idle


class SoakRun:
    """One soak run of ``rounds`` rounds on the test ``t`` with its own random stream."""

    def __init__(self, t, seed: int, rounds: int):
        self.t = t
        self.rng = random.Random(seed)
        self.rounds = rounds
        self.jobs = JobFactory(t)
        self.split_len = (80_000, 150_000) if t.cfg.name == "server" else (40_000, 72_000)
        self.stats = {"jobs": 0, "errors": 0, "aborted": 0, "aborts": 0, "stateful": 0,
                      "resets": 0}

    # Set-up -----------------------------------------------------------------------------------
    async def setup_queues(self):
        """Up to six queues; the first is the stateful one; classes and weights at random with
        both classes present."""
        d, r, rng = self.t.drv, self.t.reg, self.rng
        nq = self.t.cfg.num_queues
        ids = rng.sample(range(nq), min(6, nq))
        queues = []
        for k, q in enumerate(ids):
            qs = await d.setup_queue(q, 5, msi=rng.random() < 0.7)
            await set_qos(r, qs, k % 2, rng.randrange(4))
            queues.append(qs)
        return queues

    # Stimulus ---------------------------------------------------------------------------------
    def compress_case(self, qs, name, errors_ok):
        rng = self.rng
        kind = rng.choice(KINDS)
        big = rng.random() < 0.08
        n = (rng.randint(*self.split_len) if big else
             rng.choice((0, rng.randint(1, 300), rng.randint(301, 6000), rng.randint(6001, 24000))))
        data = casegen.KINDS[kind](rng.getrandbits(32), n)
        fmt, level = rng.choice(FORMATS), rng.choice((Level.FAST, Level.DEFAULT))
        huff = rng.choice((Huff.FIXED, Huff.DYNAMIC, Huff.AUTO))
        lanes, prime = rng.choice((0, 1, 2, 4)), rng.choice((0, 4096, 32768))
        err = None
        if errors_ok and n >= 6000 and rng.random() < 0.25:
            err = (rng.choice(("rd", "wr")), rng.choice(sorted(ERR_RESP)))
        c = self.jobs.compress(qs, data, fmt, level, huff, src_offset=rng.randrange(64),
                               dst_offset=rng.randrange(64), lanes=lanes, prime=prime,
                               name=f"{name}/compress{n}/{kind}")
        c.err = err
        if err and err[0] == "wr":
            out = model_result(self.t.cfg, data, fmt, level, huff, lanes, prime).bytes_produced
            c.err_at = c.dst + (out // 2 & ~63) if out >= 256 else None
            if c.err_at is None:
                c.err = None
        elif err:
            c.err_at = c.src + (n // 2 & ~63)
        return c

    def inflate_case(self, qs, name, errors_ok):
        rng = self.rng
        n = rng.choice((rng.randint(0, 500), rng.randint(501, 8000), rng.randint(8001, 30000)))
        plain = casegen.KINDS[rng.choice(KINDS)](rng.getrandbits(32), n)
        fmt, lvl, strat = rng.choice(FORMATS), rng.randrange(10), rng.choice(STRATEGIES)
        s = zlib_stream(plain, lvl, strat, fmt)
        check_valid(s, plain, fmt, name)
        c = self.jobs.decompress(qs, s, fmt, plain=plain, src_offset=rng.randrange(64),
                                 dst_offset=rng.randrange(64),
                                 name=f"{name}/inflate{n}/l{lvl}s{strat}")
        c.err = None
        if errors_ok and len(s) >= 512 and n >= 512 and rng.random() < 0.25:
            c.err = (rng.choice(("rd", "wr")), rng.choice(sorted(ERR_RESP)))
            c.err_at = (c.src + (len(s) // 2 & ~63) if c.err[0] == "rd"
                        else c.dst + (n // 2 & ~63))
        return c

    def queue_mix(self, qs, tag, errors_ok):
        """Two to five jobs for one queue; None stands for a NOP."""
        out = []
        for k in range(self.rng.randint(2, 5)):
            p = self.rng.random()
            name = f"{tag}q{qs.q}.{k}"
            if p < 0.55:
                out.append(self.compress_case(qs, name, errors_ok))
            elif p < 0.85:
                out.append(self.inflate_case(qs, name, errors_ok))
            else:
                out.append(None)
        return out

    def stateful_stream(self, qs, tag):
        rng = self.rng
        plain = casegen.KINDS[rng.choice(KINDS)](rng.getrandbits(32), rng.randint(2000, 20000))
        fmt = rng.choice(FORMATS)
        s = zlib_stream(plain, rng.randrange(10), rng.choice(STRATEGIES), fmt)
        check_valid(s, plain, fmt, f"{tag} stateful")
        cuts = sorted(rng.sample(range(1, len(s)), min(len(s) - 1, rng.randint(1, 5))))
        return StatefulStream(self.jobs, qs, s, fmt, cuts, plain=plain, name=f"{tag}stateful",
                              ctx_offset=rng.randrange(64))

    async def post(self, qs, cases):
        descs = [c.desc if c is not None else self.t.drv.nop(qs, irq=1) for c in cases]
        entries = await self.t.drv.post(qs, descs)
        for c, e in zip(cases, entries):
            if c is not None:
                c.entry = e
        return entries

    # One round --------------------------------------------------------------------------------
    async def round(self, k: int, queues, reset: bool):
        t, d, rng, mem = self.t, self.t.drv, self.rng, self.t.mem
        tag = f"r{k}."
        stateful_q, others = queues[0], queues[1:]
        abort_q = rng.choice(others) if (others and not reset and rng.random() < 0.4) else None
        plan = {qs.q: self.queue_mix(qs, tag, errors_ok=qs is not abort_q) for qs in others}
        stream = self.stateful_stream(stateful_q, tag) if rng.random() < 0.6 else None
        placed = []
        for cases in plan.values():
            for c in cases:
                if c is not None and c.err:
                    c.err_range = mem.err_map.add(c.err_at, 64, c.err[1], read=c.err[0] == "rd",
                                                  write=c.err[0] == "wr")
                    placed.append(c)
        t_start = now_ps()
        if stream is not None:
            await self.post(stateful_q, stream.cases)
            self.stats["stateful"] += len(stream.cases)
        for qs in others:
            entries = await self.post(qs, plan[qs.q])
            if qs is abort_q:
                t.sb.allow_abort(entries)
        for c in placed:
            status = Status.AXI_RD_ERR if c.err[0] == "rd" else Status.AXI_WR_ERR
            self.jobs.expect_axi_error(c, status, ERR_RESP[c.err[1]])
        allc = [c for cs in plan.values() for c in cs if c is not None]
        self.stats["jobs"] += sum(len(cs) for cs in plan.values())
        if reset:
            await t.clocks.core_wait(rng.randrange(300, 6000))
            pending = t.sb.pending_count()
            await t.env.reset_under_traffic()
            self.stats["resets"] += 1
            assert pending > 0, "test construction: the reset found no job in flight"
            t.log.info("round %d: reset with %d jobs in flight", k, pending)
            mem.err_map.clear()
            return
        if abort_q is not None:
            await self.abort(abort_q, plan[abort_q.q], t_start)
        await d.wait_idle(queues, timeout_cycles=WAIT_CYCLES)
        problems = [p for c in allc for p in check_dest(self.jobs, c)]
        assert not problems, f"round {k}: {problems[:3]}"
        for c in placed:
            assert c.err_range.hits > 0, f"test construction: {c.name}'s error range not hit"
        self.stats["errors"] += len(placed)
        if stream is not None:
            assert stream.outputs() == stream.plain, f"round {k}: stateful stream output"
        mem.err_map.clear()
        t.log.info("round %d: %d jobs on %d queues, %d errors placed, aborted queue %s, "
                   "stateful jobs %s",
                   k, len(allc), len(queues), len(placed),
                   "none" if abort_q is None else abort_q.q,
                   "none" if stream is None else len(stream.cases))

    async def abort(self, qa, cases, t_start):
        """ABORT on queue ``qa`` while its jobs run; restart it once hardware clears ABORT."""
        t, d, r, rng = self.t, self.t.drv, self.t.reg, self.rng
        await t.clocks.core_wait(rng.randrange(100, 4000))
        await write_qctrl(r, qa, abort=True)
        t_end = now_ps() + 200_000 * t.tbcfg.core_period_ps
        while (await r.read_ok(regs.qreg(qa.q, regs.QCTRL))) & QCTRL_ABORT:
            assert now_ps() < t_end, f"queue {qa.q}: ABORT still 1; {d.pending_summary()}"
            d.fail_check()
            await t.clocks.core_wait(50)
        fetched = fetched_slots(t.mem, qa, t_start)
        for c in cases:
            if c is not None and c.entry.slot not in fetched:
                t.sb.may_abort.discard(id(c.entry))
        qa.enable = True
        await write_qctrl(r, qa)
        self.stats["aborts"] += 1
        await d.wait_jobs([qa], timeout_cycles=WAIT_CYCLES)
        n = sum(1 for c in cases if c is not None and is_aborted(c.entry.record))
        self.stats["aborted"] += n

    # The run ----------------------------------------------------------------------------------
    async def run(self):
        t = self.t
        await t.drv.enable()
        queues = await self.setup_queues()
        for k in range(self.rounds):
            last = k == self.rounds - 1
            await self.round(k, queues, reset=last)
            if last:
                # After the reset: set everything up again; a clean round must complete.
                await t.drv.enable()
                queues = await self.setup_queues()
                await self.round(k + 1, queues, reset=False)
        s = self.stats
        t.log.info("soak: %d rounds, %d jobs, %d stateful jobs, %d errors placed, %d aborts "
                   "(%d jobs ABORTED), %d resets; %d records, %d MSIs", self.rounds + 1,
                   s["jobs"], s["stateful"], s["errors"], s["aborts"], s["aborted"], s["resets"],
                   t.sb.records, t.sb.msis)
        if s["aborts"]:
            assert s["aborted"] > 0, "test construction: no abort round aborted a job"
