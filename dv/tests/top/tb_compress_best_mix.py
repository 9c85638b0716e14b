"""Level best on the 512 KiB text-and-binary mix (the generator and seed of the compression
throughput test), the throughput test's job otherwise: lanes 4 (two lanes on bring-up), prime
8K, huff=dynamic, raw, 200-cycle read and write latency, no backpressure.

Printed: doorbell to record in cycles and input bytes per cycle of the job; per segment (the
model's split) the lane it ran on and its input rate, its prime and own bytes over the cycles
from the lane taking its command to its last byte beat (``FeedWatch``); the output size against
Python's zlib at levels 6 and 9 (raw Deflate, 32 KiB window) and against the model's stream of
the same job at level default and level fast (the engine's output equals the model's byte for
byte in the tests of those levels). The record, the output byte for byte and its inflate by
zlib are checked. Asserted on the server configuration: the output is at most 105 % of zlib
level 6's size (the level's size target); bring-up's window is 4 KiB against zlib's 32 KiB,
so there the figures are printed only."""

import os
import sys
import zlib

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampmodel.codes import Fmt, Huff, Level, Status  # noqa: E402
from compress_feed_watch import FeedWatch  # noqa: E402
from compress_jobs import JobFactory, model_result  # noqa: E402

JOB_BYTES = 512 * 1024
DATA_SEED = 401  # the throughput test's bytes
LATENCY = 200
PRIME = 8192
SIZE_TARGET = 1.05  # at most 105 % of zlib level 6's output


@pyuvm.test()
class TbCompressBestMix(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 2_000_000, "seed": 433, "rd_latency": LATENCY,
                "wr_latency": LATENCY}

    def say(self, line):
        self.log.info("%s", line)
        print(f"[{self.cfg.name}] {line}", flush=True)

    async def body(self):
        d = self.drv
        cfg = self.cfg
        jobs = JobFactory(self)
        watch = FeedWatch(self.env.dut, cfg.num_clanes)
        await d.enable()
        qs = await d.setup_queue(0, 2, msi=False)
        data = casegen.text_binary(DATA_SEED, JOB_BYTES)
        c = jobs.compress(qs, data, Fmt.RAW, Level.BEST, huff=Huff.DYNAMIC, lanes=4,
                          prime=PRIME, name="best mix")
        await jobs.post(qs, [c])
        await d.wait_idle([qs], timeout_cycles=1_500_000)
        jobs.check_all([c])
        e = c.entry
        assert e.record.status == Status.OK, f"{c.name}: {e.record.status}"
        t_bell = self.reg.accept_ps(e.doorbell)
        cycles = self.clocks.core_cycles(e.t_record_ps - t_bell)
        size = e.record.bytes_produced
        segs = e.expected.detail.segments
        self.say(f"level best, 512 KiB mix, prime 8K, lanes 4 ({len(segs)} segments), "
                 f"huff=dynamic, {LATENCY}-cycle memory: doorbell to record {cycles:.0f} "
                 f"cycles = {JOB_BYTES / cycles:.3f} input B/cycle; output {size} bytes")
        fed = {f.seg_start: f for f in watch.since(t_bell)}
        parts = []
        per_lane = {}
        missing = 0
        for k, (start, length, prime) in enumerate(segs):
            f = fed.get(start)
            if f is None or f.t_last is None:
                parts.append(f"segment {k} not seen ending on a lane")
                missing += 1
                continue
            n = self.clocks.core_cycles(f.t_last - f.t_cmd)
            rate = (length + prime) / max(n, 1)
            per_lane.setdefault(f.lane, [0, 0.0])
            per_lane[f.lane][0] += length + prime
            per_lane[f.lane][1] += n
            parts.append(f"segment {k} ({length} + prime {prime} bytes) on lane {f.lane}: "
                         f"{rate:.3f} B/cycle")
        self.say("per segment, command to last byte beat: " + "; ".join(parts))
        self.say("per lane, its segments' bytes over their cycles: " + "; ".join(
            f"lane {lane} {b / max(n, 1):.3f} B/cycle"
            for lane, (b, n) in sorted(per_lane.items())))
        z6 = len(zlib.compress(data, 6, wbits=-15))
        z9 = len(zlib.compress(data, 9, wbits=-15))
        dflt = model_result(cfg, data, Fmt.RAW, Level.DEFAULT, Huff.DYNAMIC, lanes=4,
                            prime=PRIME).bytes_produced
        fast = model_result(cfg, data, Fmt.RAW, Level.FAST, Huff.DYNAMIC, lanes=4,
                            prime=PRIME).bytes_produced
        self.say(f"output size, level best {size} bytes: {100 * size / z6:.1f} % of zlib level 6 "
                 f"({z6}), {100 * size / z9:.1f} % of zlib level 9 ({z9}), "
                 f"{100 * size / dflt:.1f} % of level default ({dflt}, model), "
                 f"{100 * size / fast:.1f} % of level fast ({fast}, model); target at most "
                 f"{100 * SIZE_TARGET:.0f} % of zlib level 6 (server)")
        assert missing == 0, f"{missing} of the model's segments not seen ending on a lane"
        if cfg.name == "server":
            assert size <= SIZE_TARGET * z6, (f"level best output {size} bytes is "
                                              f"{100 * size / z6:.1f} % of zlib level 6 ({z6})")
