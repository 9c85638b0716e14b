"""The table builder's deadlock case (table builder page, "Table credit") built at the top level
with the test memory's write backpressure: a later segment of a split job holds both of its
encoder's table halves while its output waits for segment 0, and segment 0 needs further tables
from the shared builder.

Case. Split jobs of ``lanes = 2``, level fast, zlib, one after the other: a ``huff = dynamic``
job of incompressible bytes and a ``huff = auto`` job of bytes uniform over 0 .. 223 (about 7.8
bits per byte: the model codes its blocks dynamic, so the auto path also uses table halves, and
its output is nearly as large as its input). The split rule (compression page, "Segment split")
cuts each into ``SEGS`` segments: four on server, run on the four lanes at once (840 KiB:
segments of 168 to 256 KiB), two on bring-up (64 KiB). Each segment's output is larger than the
lane's output holding buffer (128 KiB server, 16 KiB bring-up; output placement page) plus two
token-buffer halves of tokens, so with W held every lane, segment 0's included, fills its
holding buffer and its token buffer and stalls with tokens still to come; a later segment must
wait until the segments before it have ended, and segment 0 needs further tables after the wait.
Bytes of 128 values would make the auto job's output 7/8 of its input; on server segment 0's
last tokens would then fit into its token buffer, and its lane would never stall at its input.
The W channel of the memory is held from the doorbell until every lane has, in the same cycle,
its token buffer's input (``sel_tok``) and its encoder's output (``enc_wr``) stalled for
``HELD`` cycles or more, then for ``SETTLE`` more cycles, longer than a table's latency, so that
every result the builder can deliver is delivered while nothing drains; then W is let go. Write
responses come after 200 cycles (100 on bring-up) with pauses on AW and B.

Why it would hang without the credit: a lane whose encoder is stopped inside block A with
block B's table loaded has both table halves allocated. If A's last token beat has already
left its token buffer, the buffer fills block C and closes it; a token buffer that requested C
then (no credit) would get C's ``res`` beat taken by the encoder, whose ``tbl`` beats then wait
for a free half, which comes only when A's bits have left the encoder. The builder's results
leave in request order, so every other lane's results wait behind C. For segment 1 of a split
job A's bits leave only after segment 0 has ended, and segment 0 needs its next tables, which
wait behind C: no progress, and the test's cycle watchdog ends the run. With the credit (at
most two requested blocks per lane not yet released at the encoder's token port, one per table
half) C is not requested while A and B hold both halves, the builder never waits on a lane,
and segment 0's tables keep coming.

Checks: the held state was reached on every lane at once and held through ``SETTLE``
(construction), and on every lane it is the state the page's argument needs, asserted from the
counts at the lane's ports and the model's block cut of its segment: the token buffer holds two
closed blocks (``closed - drained = 2``: both halves full), every request taken has its result,
two requested blocks are not released (``U = 2``: the encoder holds both table halves or type
entries, ``res_ready`` low), and at most one closed block waits for its request (the credit);
no result beat
(``res``, ``tbl``, ``hdr``) ever waited on a lane (the page's ``res_valid |-> res_ready`` rules,
seen from the top); every job completes within ``BOUND`` cycles of the release (the test's
cycle bound); records against the model (scoreboard); outputs byte for byte against the model
and inflated by Python's zlib; each job is cut into ``SEGS`` segments, each segment's model
output is larger than the holding buffer, and the auto job's blocks are dynamic in the model.
Printed per lane at the release: the segment, tokens taken and bytes given by the encoder,
blocks whose tokens have all left the token buffer, results taken, the model's stream bits of
the tokens taken less the bits given (the bits the encoder holds) and of the last two beats,
and whether the lane is in the narrower state of the page's argument: block A's last token beat
taken from the token buffer (one result more than blocks out), block C closed with its request
withheld by the credit (one closed block more than requests) and no free half (``res_ready``
low).

Where an encoder stops inside a block is set by the data: the holding buffer fills at a fixed
output byte, and the encoder then holds a fixed amount of taken tokens (encoder page,
"Pipeline": the token skid buffer, the code and pack stages and the merged-beat skid buffer).
A later segment of the dynamic job (``TUNE``: segment 2 on server, whose lane stops at the same
output byte as segment 3's, segment 1 on bring-up) is tuned (zero bytes in its first block) so
that the end of one of its blocks falls in the last two token beats the encoder holds when it
stops (model check of the block end against the stop measured on this test's run on the
design), and the narrow state is required on that lane (a construction check: a change of the
encoder's or the placement's buffering moves the stop and needs a new ``TUNE``).
"""

import os
import sys

import pyuvm
from cocotb.triggers import ClockCycles

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampenv.dvq_queues import now_ps  # noqa: E402
from ampmodel.codes import Fmt, Huff, Level, Status  # noqa: E402
from compress_jobs import JobFactory, model_btypes  # noqa: E402
from compress_split import segment_count  # noqa: E402
from ampmodel.job import segment_plan  # noqa: E402
from dvh_credit import (LaneWatch, WriteGate, block_ends, closed_blocks,  # noqa: E402
                        skewed_literals, token_bits)

HOLD = {"server": 128 * 1024, "bringup": 16 * 1024}  # output holding buffer per lane
# Job lengths: each segment's output exceeds the holding buffer and two token-buffer halves of
# tokens, with about half a server block to spare on segment 0 (the model's block cut against
# the measured stop: 8,166 to 8,220 tokens past the second block after the one the encoder
# stops in, both jobs, both configurations), so that every lane stalls at its input; no
# longer, since the time from the release to the record grows with the segments' tails.
# Segments per job under the split rule with lanes = 2.
LEN = {"server": (840 * 1024, 840 * 1024), "bringup": (64 * 1024, 64 * 1024)}
SEGS = {"server": 4, "bringup": 2}
HELD = 256  # cycles both stalls must have lasted on every lane
SETTLE = 3000  # further held cycles, above a table's latency under huff=auto (about 1,220)
# Cycles from the release to each round's record: about four times the longest round's need
# measured on this test's runs (the auto job: server 56,353 cycles, bring-up 26,230).
BOUND = {"server": 200_000, "bringup": 100_000}
# Cycles from the doorbell to the held state on every lane: about four times the need measured
# on this test's runs (server 24,767 and 25,407 cycles, bring-up 11,359 in both rounds).
REACH = {"server": 100_000, "bringup": 50_000}
# Zero bytes put at every STEP-th of the first K bytes of the dynamic job's segment SEG: they
# shorten its first block's code, which moves the end of block BLK of that segment in its output
# to where the encoder stops when the holding buffer fills. Chosen with the model (block ends of
# segment SEG for a range of K) against the stop measured on this test's run with K = 0 (the
# printed lines of the later segments' lanes): the encoder had given STOP_BYTES past the
# holding buffer and held STOP_HI bits of taken tokens, the last two token beats from STOP_LO
# up. Bring-up, segment 1: 16,400 bytes given, 679 bits held, beats of 4 tokens from 615 and
# 647; K = 209 puts the end of block 4 at 647 bits. Server: segments 2 and 3 stopped at 131,104
# bytes given (1,461 and 1,426 bits held, the last two beats of 8 tokens from 1,333 and 1,298),
# segment 1 at 131,488 (its stop is not used); K = 750 puts the end of block 8 of segment 2 at
# 1,391 bits.
TUNE = {  # (SEG, K, STEP, BLK, STOP_BYTES, STOP_LO, STOP_HI)
    "server": (2, 750, 8, 8, 32, 1298, 1426),
    "bringup": (1, 209, 4, 4, 16, 615, 679),
}


@pyuvm.test()
class TbCompressTableCreditHold(AmpBaseTest):
    def settings(self):
        wr = 200 if os.environ.get("AMP_CONFIG", "server") == "server" else 100
        return {"cycle_budget": 3_000_000, "seed": 5113, "rd_latency": 60, "wr_latency": wr,
                "wr_jitter": 20, "pause": {"aw": 0.05, "w": 0.0, "b": 0.1, "ar": 0.0,
                                           "r": 0.0}}

    async def body(self):
        d = self.drv
        cfg = self.cfg
        name = cfg.name
        jobs = JobFactory(self)
        gate = WriteGate(closed=False)
        self.mem.write_if.w_channel.set_pause_generator(gate)
        watch = LaneWatch(self.env.dut, cfg.num_clanes)
        await d.enable()
        nq = cfg.num_queues
        qa = await d.setup_queue(2 % nq, 3, msi=True)
        qb = await d.setup_queue(3 % nq, 3, msi=False)
        n_dyn, n_auto = LEN[name]
        # The tuned segment's bytes come from their own seed, so that its blocks (and the
        # tuning) do not depend on where the split rule puts its start.
        tune = TUNE[name]
        tseg = segment_plan(n_dyn, cfg, lanes=2)[tune[0]]
        t_start = tseg[0]
        t_end = t_start + tseg[1]
        inc = casegen.KINDS["incompressible"]
        dyn = bytearray(inc(5113, t_start) + inc(5115, t_end - t_start) +
                        inc(5117, n_dyn - t_end))
        for i in range(tune[1]):
            dyn[t_start + i * tune[2]] = 0
        specs = ((qa, bytes(dyn), Huff.DYNAMIC, "dynamic"),
                 (qb, skewed_literals(5114, n_auto), Huff.AUTO, "auto"))
        cases = []
        for qs, data, huff, label in specs:
            c = jobs.compress(qs, data, Fmt.ZLIB, Level.FAST, huff, lanes=2,
                              cap=len(data) + len(data) // 8 + 4096, name=f"split {label}")
            cases.append(c)
        rounds = [[c] for c in cases]
        missed = []
        for rnd, group in enumerate(rounds):
            gate.closed = True
            for c in group:
                (c.entry,) = await d.post(self._queue_of(c, specs), [c.desc])
                self._check_plan(c)
            t0 = now_ps()
            await d.wait_until(lambda: watch.all_held(HELD), REACH[name],
                               f"round {rnd}: every lane's token buffer input and encoder "
                               f"output stalled for {HELD} cycles with W held")
            await ClockCycles(self.env.dut.core_clk_i, SETTLE)
            # Both stalls unbroken through the settle cycles (the monitor samples each edge
            # after this coroutine resumes, so it has counted SETTLE - 1 of them here).
            assert watch.all_held(SETTLE - 1), (
                f"round {rnd}: a lane left the held state during the {SETTLE} settle cycles: "
                f"{[st.snapshot() for st in watch.st]}")
            held = (now_ps() - t0) // self.clocks.core_period_ps
            narrow = []
            detail = group[0].entry.expected.detail
            starts = [seg[0] for seg in detail.segments]
            # Checked after the jobs have completed (like the narrow state below), so that a
            # design that hangs in this state ends on the cycle bound after the release.
            missed += self._check_state(rnd, watch, detail, starts)
            for l, st in enumerate(watch.st):
                closed = (closed_blocks(detail, starts.index(st.tb_seg_start), st.tok_in)
                          if st.tb_seg_start in starts else -1)
                window = (st.res - st.eobs == 1 and not st.res_ready
                          and closed - st.req_seg == 1)
                held_bits = "-"
                if st.seg_start in starts and group[0].desc.huff == Huff.DYNAMIC:
                    k = starts.index(st.seg_start)
                    tb = token_bits(detail, k, st.tokens)
                    b1 = token_bits(detail, k, st.tokens - sum(st.beats[-1:]))
                    b2 = token_bits(detail, k, st.tokens - sum(st.beats[-2:]))
                    given = 8 * st.out_bytes
                    held_bits = (f"{tb - given} (last two beats from {b2 - given}, last beat "
                                 f"from {b1 - given}; beats {st.beats})")
                if window:
                    narrow.append(st.seg_start)
                line = (f"round {rnd} lane {l}: segment at {st.seg_start} "
                        f"(first {st.first_seg}), {st.tok_in} tokens into the token buffer "
                        f"({closed} blocks closed, {st.req_seg} requested), {st.tokens} tokens "
                        f"taken and {st.out_bytes} bytes given by the encoder, "
                        f"{st.eobs} blocks out of the token buffer, {st.res} results taken "
                        f"({st.res_dyn} dynamic), U {st.unreleased}, res_ready {st.res_ready}, "
                        f"req_valid {st.req_valid}, model bits held {held_bits}, "
                        f"page's narrow state {'yes' if window else 'no'}")
                self.log.info("%s", line)
                print(f"[{name}] {line}", flush=True)
            if rnd == 0 and t_start not in narrow:
                # Checked after the jobs have completed, so that their checks still run.
                missed.append(f"test construction: the lane of the dynamic job's segment "
                              f"{tune[0]} (at {t_start}) did not stop in the page's narrow "
                              f"state: "
                              f"{[st.snapshot() for st in watch.st]}")
            gate.closed = False
            t1 = now_ps()
            await d.wait_jobs([self._queue_of(c, specs) for c in group],
                              timeout_cycles=BOUND[name])
            for c in group:
                cyc = (c.entry.t_record_ps - t1) // self.clocks.core_period_ps
                line = (f"round {rnd} {c.name}: W held {held} cycles ({gate.held} W-channel "
                        f"cycles so far), record {cyc} cycles after the release, "
                        f"{c.entry.record.bytes_produced} bytes")
                self.log.info("%s", line)
                print(f"[{name}] {line}", flush=True)
        await d.wait_idle([qa, qb], timeout_cycles=20_000)
        assert not watch.waits, (f"a builder result beat waited on a lane (cycle, lane, "
                                 f"channel): {watch.waits[:10]}")
        jobs.check_all(cases)
        for c in cases:
            assert c.entry.record.status == Status.OK, f"{c.name}: {c.entry.record.status}"
        assert not missed, "; ".join(missed)

    @staticmethod
    def _check_state(rnd, watch, detail, starts):
        """The held state on every lane, from the counts at the lane's ports and the model's
        block cut of its segment: the token buffer holds two closed blocks (its input stalls
        because both halves are full), the encoder's output is stalled, every request taken has
        had its result, and two requested blocks are not released (``U = 2``: both table halves
        or type entries of the encoder are held and no result port is ready). Returns the
        failures."""
        errs = []
        for l, st in enumerate(watch.st):
            snap = st.snapshot()
            if st.tb_seg_start not in starts or st.tb_seg_start != st.seg_start:
                errs.append(f"round {rnd} lane {l}: its token buffer and encoder do not run one "
                            f"of the job's segments: {snap}")
                continue
            k = starts.index(st.tb_seg_start)
            closed = closed_blocks(detail, k, st.tok_in)
            if closed - st.eobs != 2:
                errs.append(f"round {rnd} lane {l}: {closed} blocks closed in the token buffer "
                            f"and {st.eobs} drained: both halves are not full: {snap}")
            if not (st.unreleased == 2 and st.no_result == 0 and not st.res_ready):
                errs.append(f"round {rnd} lane {l}: expected two requested blocks unreleased, "
                            f"every result taken and res_ready low: U {st.unreleased}, P "
                            f"{st.no_result}, res_ready {st.res_ready}: {snap}")
            if closed - st.req_seg not in (0, 1):
                errs.append(f"round {rnd} lane {l}: {closed} blocks closed and {st.req_seg} "
                            f"requested: {snap}")
        return errs

    @staticmethod
    def _queue_of(case, specs):
        return specs[0][0] if case.name.endswith("dynamic") else specs[1][0]

    def _check_plan(self, c):
        exp = c.entry.expected
        segs = len(exp.detail.segments)
        want = SEGS[self.cfg.name]
        assert segs == want == segment_count(self.cfg, len(c.data), 2), (
            f"test construction: {c.name} is cut into {segs} segments, expected {want}")
        for k, s in enumerate(exp.detail.seg_streams):
            assert len(s) > HOLD[self.cfg.name], (
                f"test construction: {c.name} segment {k}'s output of {len(s)} bytes fits the "
                f"holding buffer")
        seg, _, _, blk, stop_bytes, stop_lo, stop_hi = TUNE[self.cfg.name]
        if c.desc.huff == Huff.DYNAMIC:
            toks, bits = block_ends(exp.detail, seg)[blk - 1]
            lo, hi = ((HOLD[self.cfg.name] + stop_bytes) * 8 + b for b in (stop_lo, stop_hi))
            assert lo < bits <= hi, (
                f"test construction: block {blk} of segment {seg} ends at bit {bits} "
                f"(token {toks}), outside the encoder's stop window {lo} .. {hi}")
        if c.desc.huff == Huff.AUTO:
            bt = model_btypes(exp)
            assert bt.count(2) >= 4, f"test construction: {c.name} has block types {bt}"
