"""Early end of a segment: the byte stream ends after D lane bytes, fewer than the command's
span (prime_len + seg_len), as when a source read of the job fails.

The compression algorithm page (Segments, early end of a segment) binds the lane to end the
segment at the bytes it received, exactly as if seg_end were P0 + D: the tokens and the drop
count are the model's for that shorter segment, the token stream ends with last as usual, and
the lane then takes the next segment normally. Each truncated segment here is followed at once
by another segment, whose tokens must be exactly the model's (no state, hash entry, history,
open match or token of the truncated segment left over): the same source in full (stale hash
entries would give matches the model does not have), the whole source at the other level,
short and longer other data, or a second truncated segment (two early ends back to back).

D takes the values 0, 1, 2, 3, W-1, W, W+1, 2W-1 .. 3W, a few hundred and a few thousand, with
and without prime (inside the prime, at its end and past it), at both levels; the command's
span exceeds D by 1 byte up to nearly 2^32. The last beat is partial, full, or empty
(nbytes 0, after full beats or alone). The bytes above nbytes of the last beat (which the lane
must ignore) are, in most cases, the source bytes that follow P0 + D, so a lane that hashes,
compares or extends a match past D with the command's span gets other tokens; otherwise they
are random. Batches run without stalls, with input gaps, with token backpressure and with
both. Checks: tokens against the model per segment, no token of a truncated segment covering
bytes at or past P0 + D, and token and drop event counts per batch. A lane that hangs (no last
token beat, or no ready for the next command or bytes) is ended by the batch's cycle budget,
which fails the test; the generator must produce cases whose last match is cut by the early
end, some of them longer than the 2W stored bytes (a match open into the history).
"""

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

import casegen
from ampmodel import compress
from ampmodel.codes import Level
from mlane_base import MlaneBaseTest
from mlane_env import Segment, Timing, beat_sizes, pack_seg_cmd

SPAN_LIMIT = 1 << 32  # the lane page: span must be below 2^32
LEN_MAX = (1 << 32) - 1
CASES_PER_BATCH = 4
TIMINGS = (
    Timing(),
    Timing(in_gap=0.25, tok_stall=0.25, seg_gap=0.3, burst=4),
    Timing(tok_stall=0.8, burst=16),
    Timing(in_gap=0.7, seg_gap=0.5, burst=16),
    Timing(in_gap=0.5, tok_stall=0.6, seg_gap=0.5, burst=10),
)


class TruncatedSegment(Segment):
    """A segment whose byte stream ends after ``sent`` lane bytes (``sent`` < span).

    The command carries the full ``seg_len``; the lane gets ``src[P0 .. P0 + sent - 1]``.
    ``empty_last``: the last data beat is full and a beat with nbytes 0 and last follows it
    (``sent`` at the end of a beat of the stream's format); otherwise the last data beat
    carries last. The beats are those of the full span (2W-byte prime beats, then W-byte
    segment beats), cut at ``sent``.
    """

    def __init__(self, src, level, sent, seg_start, seg_len, prime_len, empty_last=False,
                 true_pad=True, name="", tag=0):
        super().__init__(src, level, seg_start=seg_start, seg_len=seg_len,
                         prime_len=prime_len, name=name, tag=tag)
        assert 0 <= sent < self.prime_len + self.seg_len < SPAN_LIMIT, name
        assert self.seg_end <= LEN_MAX, name
        assert self.p0 + sent <= len(self.src), name
        self.sent = sent
        self.empty_last = empty_last
        self.true_pad = true_pad  # bytes above nbytes of the last beat: the source's next ones

    @property
    def end(self):
        """Where the lane ends the segment: P0 + D."""
        return self.p0 + self.sent

    def lane_bytes(self):
        return self.src[self.p0:self.end]

    def beats(self, width):
        data = self.lane_bytes()
        out = []
        i = 0
        for n in beat_sizes(self.prime_len, self.prime_len + self.seg_len, width):
            if i >= len(data):
                break
            out.append((data[i:i + n], 0))
            i += n
        if self.empty_last:
            assert data and at_beat_end(self.prime_len, len(data), width), self.name
        if self.empty_last or not out:
            out.append((b"", 1))
        else:
            out[-1] = (out[-1][0], 1)
        return out

    def pad(self, chunk, width, rng):
        """Bytes above nbytes of a beat: for the last beat, the source bytes past P0 + D when
        ``true_pad`` (random past the end of the source), else random."""
        n = width - len(chunk)
        if not self.true_pad:
            return bytes(rng.getrandbits(8) for _ in range(n))
        nxt = self.src[self.end:self.end + n]
        return nxt + bytes(rng.getrandbits(8) for _ in range(n - len(nxt)))

    def covered(self):
        """Source bytes the received tokens cover."""
        return sum(compress.token_bytes(t) for t in self.tokens)

    def predict(self, cfg):
        end = self.end
        if end >= self.seg_start:
            self.expected, self.exp_drops = compress.tokenize(
                self.src, cfg, self.level, self.seg_start, end, self.prime_len)
        else:
            # The stream ends inside the prime: no token; the prime positions below P0 + D
            # still go through the hash table, on the prime-window grid of the command's
            # prime_len (compression page, "Priming"), and those dropped are counted. The
            # model's segment of the command with its end at P0 + D is exactly that.
            self.expected, self.exp_drops = compress.tokenize(
                self.src, cfg, self.level, self.seg_start, end, self.prime_len)

    def cmd(self):
        return pack_seg_cmd(tag=self.tag, level=self.level, huff=0, first_seg=1, last_seg=1,
                            job_len=self.seg_end, seg_start=self.seg_start,
                            seg_len=self.seg_len, prime_len=self.prime_len,
                            dst_cap=0xFFFFFFFF)

    def __repr__(self):
        return (f"{self.name}: len {len(self.src)} command seg [{self.seg_start}, "
                f"{self.seg_end}) prime {self.prime_len} level {self.level}, stream ends "
                f"after D = {self.sent} bytes (seg_end -> {self.end})"
                f"{', empty last beat' if self.empty_last else ''}")


def at_beat_end(prime_len, sent, width):
    """Whether ``sent`` lane bytes end a beat of the stream's format."""
    if sent <= prime_len:
        return sent % (2 * width) == 0 or sent == prime_len
    return (sent - prime_len) % width == 0


def source(kind, seed, n):
    if kind == "zeros":
        return bytes(n)
    return casegen.KINDS[kind](seed, n)


KINDS = ("zeros", "runs", "text", "overlaps", "incompressible", "binary", "mixed")


@pyuvm.test()
class MlaneTruncateTest(MlaneBaseTest):
    def gap(self, k):
        """Bytes by which the command's span exceeds D, by case number."""
        rng = self.rng
        choice = k % 5
        if choice == 0:
            return 1
        if choice == 1:
            return rng.randint(2, 3 * self.W)
        if choice == 2:
            return rng.randint(100, 5000)
        if choice == 3:
            return 100000
        return rng.randint(1, 64)

    def case(self, level, prime, sent, k, empty_last=None, gap=None, seg_len=None):
        """A truncated segment and the normal segment that follows it."""
        rng = self.rng
        W = self.W
        kind = KINDS[k % len(KINDS)]
        offset = rng.choice((0, 0, rng.randint(1, 3 * W)))  # P0 inside the job
        extra = rng.randint(0, 1200)
        src = source(kind, rng.getrandbits(32), offset + max(sent, prime) + extra + 1)
        seg_start = offset + prime
        if seg_len is None:
            span = sent + (self.gap(k) if gap is None else gap)
            seg_len = max(span - prime, 0)
        if empty_last is None:
            empty_last = sent > 0 and at_beat_end(prime, sent, W) and rng.random() < 0.5
        name = f"trunc{k}/{kind}/L{level}/P{prime}/D{sent}"
        trunc = TruncatedSegment(src, level, sent, seg_start, seg_len, prime,
                                 empty_last=empty_last, true_pad=rng.random() < 0.75,
                                 name=name, tag=k & 15)
        # The next segment: the same source in full (stale entries of the truncated segment
        # would give matches the model does not have), other data, or a second early end. The
        # pick and the span's excess over D (gap, by k % 5) vary independently.
        pick = (k + k // 5) % 5
        if pick == 0:
            after = Segment(src, level, seg_start=seg_start, prime_len=prime,
                            name=f"after{k}/same")
        elif pick == 1:
            after = Segment(src, 1 - level, name=f"after{k}/same_whole")
        elif pick == 2:
            n = rng.randint(0, 3 * W + 2)
            after = Segment(source(KINDS[(k + 3) % len(KINDS)], k, n), level,
                            name=f"after{k}/short{n}")
        elif pick == 3:
            n = rng.randint(100, 900)
            after = Segment(source(KINDS[(k + 1) % len(KINDS)], k, n), rng.randint(0, 1),
                            name=f"after{k}/n{n}")
        else:
            # A second early end right after the first: the same bytes again, cut elsewhere.
            d2 = rng.randint(0, len(src) - 1)
            after = TruncatedSegment(src, 1 - level, d2, 0, d2 + rng.randint(1, 3 * W), 0,
                                     true_pad=rng.random() < 0.75, name=f"after{k}/trunc{d2}")
        after.tag = (k + 1) & 15
        return trunc, after

    def cases(self):
        W = self.W
        rng = self.rng
        win = self.cfg.cwin_bytes
        ds = [0, 1, 2, 3, W - 1, W, W + 1, 2 * W - 1, 2 * W, 2 * W + 1, 3 * W, 257,
              rng.randint(280, 400), 2048, rng.randint(2000, 5000)]
        primes = [1, 3, W + 3, 700, win]
        out = []
        k = 0
        for level in (Level.FAST, Level.DEFAULT):
            for i, d in enumerate(ds):
                # Without prime; a multiple of W ends both with a full and an empty last beat.
                if d > 0 and d % W == 0:
                    out.append(self.case(level, 0, d, k, empty_last=False))
                    k += 1
                    out.append(self.case(level, 0, d, k, empty_last=True))
                else:
                    out.append(self.case(level, 0, d, k))
                k += 1
                # With prime, D past the prime's end by d.
                p = primes[(i + level) % len(primes)]
                if p == win and d >= 2 * W:
                    p = 700  # keeps the run time down; the full window is primed for small d
                out.append(self.case(level, p, p + d, k))
                k += 1
            # Inside the prime and at its end.
            for p in (W + 3, 700):
                for d in (0, 1, p - 3, p - 1, p, p + 1, p + 2, p + 3, p + W):
                    out.append(self.case(level, p, d, k))
                    k += 1
            # seg_len 0: the whole span is prime; the stream ends inside it.
            for d in (0, 5, 2 * W):
                out.append(self.case(level, 2 * W + 5, d, k, seg_len=0))
                k += 1
            # A command span close to 2^32.
            for d in (rng.randint(100, 900), 3):
                prime = rng.choice((0, 40))
                out.append(self.case(level, prime, prime + d, k,
                                     seg_len=LEN_MAX - 4 * W - prime))
                k += 1
        rng.shuffle(out)
        return out

    def budget(self, segs):
        """Cycle watchdog of a batch: four times the expected time at the batch's stall rates,
        plus a clearing pass and the pipeline latency per segment."""
        t = self.env.timing
        mean_burst = (t.burst + 1) / 2
        slow = 2 + (t.in_gap + t.tok_stall) * mean_burst + t.seg_gap * mean_burst
        beats = sum(len(s.lane_bytes()) // self.W + 2 for s in segs)
        clear = self.cfg.hash_buckets // self.cfg.hash_banks + 1
        return int(4 * slow * beats + (100 + clear) * len(segs) + 2000)

    async def byte_driver(self):
        """The environment's byte driver, with the beats and the bytes above nbytes of a
        truncated segment its own (an empty last beat after full beats is not a beat pattern
        of a normal segment)."""
        env = self.env
        d = env.dut
        clk = d.clk_i
        W = self.W
        while True:
            if not env.byte_q:
                d.in_valid_i.value = 0
                await RisingEdge(clk)
                continue
            seg = env.byte_q[0]
            while not seg.cmd_taken:
                d.in_valid_i.value = 0
                await RisingEdge(clk)
            trunc = isinstance(seg, TruncatedSegment)
            beats = seg.beats(W) if trunc else env._beats(seg)
            for chunk, last in beats:
                for _ in range(env._gap(env.timing.in_gap)):
                    d.in_valid_i.value = 0
                    d.in_data_i.value = env.rng.getrandbits(16 * W)
                    await RisingEdge(clk)
                if trunc and last:
                    pad = seg.pad(chunk, 2 * W, env.rng)
                else:
                    pad = bytes(env.rng.getrandbits(8) for _ in range(2 * W - len(chunk)))
                d.in_data_i.value = int.from_bytes(chunk + pad, "little")
                d.in_nbytes_i.value = len(chunk)
                d.in_last_i.value = last
                d.in_valid_i.value = 1
                await env._handshake(d.in_ready_o)
                now = env.clock.now()
                if seg.first_beat_cycle is None:
                    seg.first_beat_cycle = now
                seg.last_beat_cycle = now
                env.beats_in += 1
            env.byte_q.popleft()
            d.in_valid_i.value = 0
            d.in_last_i.value = 0

    async def body(self):
        env = self.env
        W = self.W
        # Nothing is submitted yet, so the environment's byte driver is idle: replace it.
        env.tasks[1].cancel()
        env.tasks[1] = cocotb.start_soon(self.byte_driver())
        cases = self.cases()
        # Predicted up front, so the generator checks below hold even when a batch hangs.
        for pair in cases:
            for s in pair:
                s.predict(self.cfg)
        done = 0
        for b in range(0, len(cases), CASES_PER_BATCH):
            batch = cases[b:b + CASES_PER_BATCH]
            env.timing = TIMINGS[(b // CASES_PER_BATCH) % len(TIMINGS)]
            got0 = dict(env.evt)
            want0 = dict(env.exp_evt)
            segs = [s for pair in batch for s in pair]
            for s in segs:
                env.submit(s)
            if not await env.wait_done(self.budget(segs), f"truncate batch {b // 4}"):
                break
            for s in segs:
                if isinstance(s, TruncatedSegment):
                    want = max(s.end - s.seg_start, 0)
                    if s.covered() > want:
                        env.violation(f"{s!r}: tokens cover {s.covered()} bytes, past D "
                                      f"({want} bytes of the segment received)")
            for key in ("drop", "lit", "match"):
                got = env.evt[key] - got0[key]
                want = env.exp_evt[key] - want0[key]
                if got != want:
                    env.violation(f"evt_{key}: {got} counted, model {want}, over the batch "
                                  f"{[repr(t) for t, _ in batch]}")
            done += len(batch)
            # Idle gap between batches of random length (the next command may also come
            # right after the last token, as inside a batch).
            for _ in range(self.rng.randint(0, 20)):
                await RisingEdge(env.dut.clk_i)
        env.timing = Timing()
        truncs = [t for t, _ in cases] + [a for _, a in cases if isinstance(a, TruncatedSegment)]
        cut_list = [t for t in truncs if t.expected and t.expected[-1][0] == "M"
                    and t.end >= t.seg_start and t.expected[-1][1] < 258
                    and t.src[t.end:t.end + 1] == t.src[t.end - t.expected[-1][2]:
                                                        t.end - t.expected[-1][2] + 1]]
        cut = len(cut_list)
        cut_open = sum(1 for t in cut_list if t.expected[-1][1] > 2 * W)
        self.record(f"{len(truncs)} truncated segments ({done} of {len(cases)} pairs run), D from "
                    f"{min(t.sent for t in truncs)} to {max(t.sent for t in truncs)}, "
                    f"{sum(t.empty_last for t in truncs)} with an empty last beat, "
                    f"{sum(t.end < t.seg_start for t in truncs)} ending inside the prime, "
                    f"{cut} whose last match is cut by the early end ({cut_open} of them longer "
                    f"than {2 * W} bytes), {sum(t.true_pad for t in truncs)} with the source's "
                    f"next bytes above nbytes")
        assert cut > 0, "no truncated segment ends inside a match: the generator is wrong"
        assert cut_open > 0, ("no truncated segment ends inside a match longer than the stored "
                              "bytes: the generator is wrong")
