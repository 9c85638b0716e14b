"""Performance counters against the testbench's own counts (register map, "Performance counters"
and "Performance events").

Every event kind the testbench can count itself is selected through PERF_SEL, in rounds of
NUM_COUNTERS counters (one round on server, five on bring-up). Per round: the selects are
written (the first, the last and PERF_SEL[5] read back); CLEAR; one job set on an idle block
(dbg_jobs.JobSet: a huff=fixed compress job, split over every lane with prime 1K in the rounds
that count lanes past 0, else 4,000 bytes on one lane; a zlib decompress job; two invalid
descriptors; a NOP; then a 3,000-byte huff=dynamic job on lane 0); SNAPSHOT; every shadow is
read and compared:

- CYCLES: within the core cycles between CLEAR and SNAPSHOT (bracketed by their accesses);
- RD_BURSTS, WR_BURSTS: the AR and AW handshakes the host memory logged; RD_LAT_BIN 0..3: the
  read latencies of the log (a burst within a few cycles of a bin edge may fall either side);
- JOBS_DONE and ERRORS (instance 0 and statuses 1..7): the records captured;
- per compression lane CL_BYTES_IN (the model's segment split, prime included), LIT_TOKENS,
  MATCH_TOKENS and HASH_BANK_DROP (the model's tokens and drop count); MATCH_LEN_BIN 0..7 over
  all lanes; HTB_TABLES (blocks planned by the model); an instance at the lane count counts
  nothing;
- IL_BYTES_IN / IL_BYTES_OUT: the decompress job's stream and output on one inflate lane, zero
  on the others;
- NONE and kind 22 (never counts): 0.

The requirements' example PERF_SEL[5] = HASH_BANK_DROP.lane2 (0x3A) sits at counter 5 of the
first round on server (lane 1, 0x39, on bring-up, which has two lanes). Segment k of the split
job runs on lane k and a one-lane job on lane 0 (the segment unit gives the next segment to the
idle lane with the lowest index).
"""

import os
import sys

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

from ampenv import AmpBaseTest, regs  # noqa: E402
from ampenv.dvd_dbg import AmpDbgAgent  # noqa: E402
from dbg_jobs import JobSet  # noqa: E402

R = regs


LANE_KINDS = (R.EVK_CL_BYTES_IN, R.EVK_LIT_TOKENS, R.EVK_MATCH_TOKENS, R.EVK_HASH_BANK_DROP)


def event_list(cfg):
    """Rounds of at most NUM_COUNTERS (kind, instance) selects, each with whether it runs the
    split job (it has per-lane events of lanes past 0) or the one-lane job. Server: one round
    of 48; bring-up (8 counters): five rounds, two with the split job."""
    ncl = cfg.num_clanes
    drop_example = (R.EVK_HASH_BANK_DROP, 2 if ncl > 2 else 1)
    lane_ev = [drop_example] + [(k, lane) for lane in range(ncl) for k in LANE_KINDS
                                if (k, lane) != drop_example]
    other = [(R.EVK_CYCLES, 0), (R.EVK_RD_BURSTS, 0), (R.EVK_WR_BURSTS, 0),
             (R.EVK_JOBS_DONE, 0), (R.EVK_ERRORS, 0)]
    other += [(R.EVK_ERRORS, s) for s in range(1, 8)]
    other += [(R.EVK_MATCH_LEN_BIN, k) for k in range(8)]
    other += [(R.EVK_IL_BYTES_IN, k) for k in range(cfg.num_ilanes)]
    other += [(R.EVK_IL_BYTES_OUT, k) for k in range(cfg.num_ilanes)]
    other += [(R.EVK_HTB_TABLES, 0)]
    other += [(R.EVK_RD_LAT_BIN, k) for k in range(4)]
    other += [(R.EVK_NONE, 0), (22, 5), (R.EVK_CL_BYTES_IN, ncl)]
    n = cfg.num_counters
    ev = other[:5] + lane_ev + other[5:]  # the example select at counter 5
    rounds = []
    for i in range(0, len(ev), n):
        sels = ev[i:i + n]
        split = any(s in lane_ev and s[1] > 0 for s in sels)
        rounds.append((sels, split))
    return rounds


@pyuvm.test()
class TbDbgCounters(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 3_000_000, "seed": 611, "rd_latency": 40, "rd_jitter": 8,
                "wr_latency": 20}

    async def body(self):
        cfg = self.cfg
        d = self.drv
        dbg = AmpDbgAgent(self.reg, self.clocks, self.mem, cfg)
        await self.reg.expect(R.PERF_INFO, cfg.num_counters | cfg.trace_depth << 8,
                              what="PERF_INFO")
        await d.enable()
        qs = await d.setup_queue(1 % cfg.num_queues, 4, msi=True)
        rounds = event_list(cfg)
        assert rounds[0][0][5] == (R.EVK_HASH_BANK_DROP, 2 if cfg.num_clanes > 2 else 1)
        problems = []
        checked = 0
        for rnd, (sels, split) in enumerate(rounds):
            await dbg.select_all(sels)
            for n in sorted({0, len(sels) - 1}):
                await self.reg.expect(R.perf_sel(n), R.evt_sel(*sels[n]), what=f"PERF_SEL[{n}]")
            if rnd == 0:
                await self.reg.expect(R.perf_sel(5), 0x3A if cfg.num_clanes > 2 else 0x39,
                                      what="PERF_SEL[5] = HASH_BANK_DROP.lane2/1")
            t_clear = await dbg.clear()
            js = JobSet(self, qs, seed=700 + rnd, split=split)
            await js.run(timeout_cycles=1_500_000)
            t_snap = await dbg.snapshot()
            got = [await dbg.read_shadow(n) for n in range(len(sels))]
            exp = js.expected(t_clear[1], t_snap[0])
            cyc_lo, cyc_hi = dbg.cycles_between(t_clear, t_snap)
            il_in, il_out = js.inflate_totals()
            cycles = None
            for n, (kind, inst) in enumerate(sels):
                name = f"round {rnd} counter {n} kind {kind} instance {inst}"
                v = got[n]
                checked += 1
                if kind == R.EVK_CYCLES:
                    cycles = v
                    ok = cyc_lo <= v <= cyc_hi
                    want = f"{cyc_lo}..{cyc_hi}"
                elif kind in (R.EVK_NONE, 22):
                    ok, want = v == 0, "0"
                elif kind in (R.EVK_STALL_FEED, R.EVK_STALL_WR):
                    ok, want = v <= cyc_hi, f"<= {cyc_hi}"
                elif kind in (R.EVK_IL_BYTES_IN, R.EVK_IL_BYTES_OUT):
                    total = il_in if kind == R.EVK_IL_BYTES_IN else il_out
                    ok, want = v in (0, total), f"0 or {total}"
                else:
                    lo, hi = exp[(kind, inst)]
                    ok = lo <= v <= hi
                    want = f"{lo}" if lo == hi else f"{lo}..{hi}"
                line = f"{name}: {v}, expected {want}"
                self.log.info("%s", line)
                if not ok:
                    problems.append(line)
            # The decompress job ran on exactly one inflate lane.
            for kind, total in ((R.EVK_IL_BYTES_IN, il_in), (R.EVK_IL_BYTES_OUT, il_out)):
                vals = [got[n] for n, s in enumerate(sels) if s[0] == kind]
                if vals and sum(vals) != total:
                    problems.append(f"round {rnd}: kind {kind} over the inflate lanes {vals}, "
                                    f"expected one lane with {total}")
            if cycles is not None:
                for n, (kind, inst) in enumerate(sels):
                    if kind in (R.EVK_STALL_FEED, R.EVK_STALL_WR) and got[n] > cycles:
                        problems.append(f"round {rnd}: stall kind {kind} {got[n]} > CYCLES "
                                        f"{cycles}")
        print(f"[{cfg.name}] {checked} counter values in {len(rounds)} rounds, "
              f"{len(problems)} wrong", flush=True)
        for p in problems[:30]:
            self.log.error("%s", p)
        assert not problems, f"{len(problems)} counter mismatches; first: {problems[0]}"
