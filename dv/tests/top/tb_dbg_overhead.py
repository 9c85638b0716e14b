"""Throughput with every counter counting and both traces on, against all off (requirements,
targets: counters and trace enabled, under 1 % throughput loss).

Compression (server only, the job of tb_compress_throughput: 512 KiB of the text-and-binary mix,
level fast, huff=dynamic, lanes 4, prime 8K, 200-cycle memory), measured from the doorbell to
the record's last W beat, once with the debug block idle and once with every PERF_SEL set to a
counting event (kinds 1 to 21 over their instances), the job trace ring on and the event trace
enabled and armed with no trigger. Inflate (both configurations): one zlib level-6 job of
16 KiB of the mix per inflate lane, doorbells back to back, from the first doorbell to the last
record, the same two ways. Both figures and the loss are printed; on server the loss must be
under 1 % for each. Records and outputs are checked against the model as in every test.
"""

import os
import sys
import zlib

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
import compress_throughput as CT  # noqa: E402
from ampenv import AmpBaseTest, regs  # noqa: E402
from ampenv.dvd_dbg import AmpDbgAgent  # noqa: E402
from ampmodel.codes import Fmt, Huff, Level, Status  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402

R = regs
LOSS_TARGET = 0.01  # requirements: under 1 % throughput loss
INFLATE_BYTES = 16 * 1024


def all_events(n: int):
    """n (kind, instance) selects cycling over the counting kinds 1..21 and their instances."""
    out = []
    k = 0
    while len(out) < n:
        kind = 1 + k % 21
        inst = (k // 21) % 8
        out.append((kind, inst))
        k += 1
    return out


@pyuvm.test()
class TbDbgOverhead(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 1_500_000, "seed": 617, "rd_latency": CT.LATENCY,
                "wr_latency": CT.LATENCY}

    async def debug_on(self, dbg, on: bool):
        cfg = self.cfg
        if on:
            await dbg.select_all(all_events(cfg.num_counters))
            await dbg.clear()
            await dbg.jtrace_setup(self.jbase, 4, enable=True)
            await dbg.trace_setup(R.TRACE_TRIG_NONE)
        else:
            await dbg.select_all([(R.EVK_NONE, 0)] * cfg.num_counters)
            await self.reg.write_ok(R.JTRACE_CTRL, 0)
            await dbg.trace_stop()

    async def compress_run(self, jobs, qs, data):
        # A capacity above the stored size, so the factory does not run the model for it (the
        # scoreboard does, once per job).
        c = jobs.compress(qs, data, Fmt.RAW, Level.FAST, huff=Huff.DYNAMIC, lanes=4,
                          prime=8192, cap=len(data) + 8192, name="overhead compress")
        await jobs.post(qs, [c])
        await self.drv.wait_idle([qs], timeout_cycles=400_000)
        jobs.check_all([c])
        e = c.entry
        assert e.record.status == Status.OK, f"{c.name}: {e.record.status!r}"
        return self.clocks.core_cycles(e.t_record_ps - self.reg.accept_ps(e.doorbell))

    async def inflate_run(self, jobs, queues, streams):
        d = self.drv
        cases = []
        for i, (s, plain) in enumerate(streams):
            qs = queues[i % len(queues)]
            c = jobs.decompress(qs, s, Fmt.ZLIB, plain=plain, name=f"overhead inflate {i}")
            c.entry = (await d.post(qs, [c.desc], doorbell=False))[0]
            c.q = qs
            cases.append(c)
        bells = []
        for qs in queues:
            k = await d.doorbell(qs)
            bells.append(k)
            for c in cases:
                if c.q is qs:
                    c.entry.doorbell = k
        await d.wait_idle(queues, timeout_cycles=400_000)
        jobs.check_all(cases)
        t0 = min(self.reg.accept_ps(k) for k in bells)
        t1 = max(c.entry.t_record_ps for c in cases)
        return self.clocks.core_cycles(t1 - t0), sum(c.entry.record.bytes_produced
                                                     for c in cases)

    async def body(self):
        cfg = self.cfg
        d = self.drv
        jobs = JobFactory(self)
        dbg = AmpDbgAgent(self.reg, self.clocks, self.mem, cfg)
        self.jbase = self.env.map.alloc(64 * 16, align=4096)
        await d.enable()
        qs = await d.setup_queue(0, 2, msi=False)
        lines = []
        fails = []
        if cfg.name == "server":
            data = casegen.text_binary(CT.DATA_SEED, CT.JOB_BYTES)
            rates = {}
            for on in (False, True):
                await self.debug_on(dbg, on)
                cyc = await self.compress_run(jobs, qs, data)
                rates[on] = CT.JOB_BYTES / cyc
            loss = 1 - rates[True] / rates[False]
            lines.append(f"compress 512 KiB mix, lanes 4, huff=dynamic: debug off "
                         f"{rates[False]:.3f} input B/cycle, on {rates[True]:.3f}, loss "
                         f"{100 * loss:.2f} % (target under {100 * LOSS_TARGET:.0f} %)")
            if loss >= LOSS_TARGET:
                fails.append(f"compress loss {100 * loss:.2f} %")
        else:
            lines.append("compress part not run on bring-up (the target job is the server's)")
        queues = [qs] + ([await d.setup_queue(1, 2, msi=False)] if cfg.num_ilanes > 1 else [])
        streams = []
        for i in range(cfg.num_ilanes):
            plain = casegen.text_binary(6170 + i, INFLATE_BYTES)
            streams.append((zlib.compress(plain, 6), plain))
        rates = {}
        for on in (False, True):
            await self.debug_on(dbg, on)
            cyc, total = await self.inflate_run(jobs, queues, streams)
            rates[on] = total / cyc / cfg.num_ilanes
        loss = 1 - rates[True] / rates[False]
        lines.append(f"inflate {cfg.num_ilanes} x {INFLATE_BYTES} B zlib level 6: debug off "
                     f"{rates[False]:.3f} output B/cycle per lane, on {rates[True]:.3f}, loss "
                     f"{100 * loss:.2f} % (target under {100 * LOSS_TARGET:.0f} %"
                     f"{'' if cfg.name == 'server' else ', not checked on bring-up'})")
        if cfg.name == "server" and loss >= LOSS_TARGET:
            fails.append(f"inflate loss {100 * loss:.2f} %")
        await self.debug_on(dbg, False)
        for line in lines:
            self.log.info("%s", line)
            print(f"[{cfg.name}] {line}", flush=True)
        assert not fails, "; ".join(fails)
