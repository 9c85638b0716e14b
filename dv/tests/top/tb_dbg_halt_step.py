"""Halt at a block boundary, single-block step and halt at a job boundary (register map, DBG_HALT,
DBG_STEP, DBG_STATUS and "Halt, step and debug reads").

1. DBG_HALT = BLOCK (the requirements' DBG_HALT=block_boundary, then DBG_STEP=1) on a
   one-lane huff=dynamic compress job of three token-buffer blocks (two full), written once
   its source reads have started: HALTED rises; while halted no AW or W moves on the AXI4
   port (after a settling time for bytes already handed to the write path); each DBG_STEP
   runs one block: no byte past the block boundary where the lane halted is written, at most
   4 KiB and two beats before it are still held in the write path, and that boundary advances
   by exactly one block per step (a halt with the whole output written is the idle lane before
   its record); after the steps MODE RUN lets the job finish and its output matches the model byte
   for byte (and inflates with zlib).
2. The same on a zlib decompress job of five blocks (Python zlib with full flushes: dynamic
   and empty stored blocks), with the output's block boundaries taken from the independent
   block walker.
3. DBG_HALT = JOB with a compress and a decompress job posted on two queues: neither is
   dispatched (no read of either source, no record) and HALTED is 1; each DBG_STEP dispatches
   exactly one more job, which completes, and HALTED returns; MODE RUN at the end.
"""

import os
import sys
import zlib

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest, regs  # noqa: E402
from ampenv.deflate_blocks import deflate_blocks  # noqa: E402
from ampenv.dvd_dbg import AmpDbgAgent  # noqa: E402
from ampmodel.codes import Fmt, Huff, Level, Status  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402

R = regs
QUIET_CYCLES = 1500  # cycles watched for AXI writes while halted
SETTLE_CYCLES = 200  # after HALTED, for bytes already in the write path


class Progress:
    """Bytes of one destination written so far (end of the highest write)."""

    def __init__(self, mem, dst: int, cap: int):
        self.end = 0
        self.dst = dst
        self.cap = cap
        mem.write_listeners.append(self._on_write)

    def _on_write(self, b, addr, data, t_ps):
        if self.dst <= addr < self.dst + self.cap:
            self.end = max(self.end, addr + len(data) - self.dst)


@pyuvm.test()
class TbDbgHaltStep(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 3_000_000, "seed": 615, "rd_latency": 30, "wr_latency": 15}

    async def wait_halt_or_done(self, dbg, entry, timeout):
        t_end = dbg.now() + timeout * self.clocks.core_period_ps
        while True:
            if entry.record is not None:
                return "done"
            if await dbg.status() & R.DBG_STATUS_HALTED:
                return "halted"
            self.env.fail_on_errors()
            if dbg.now() > t_end:
                raise AssertionError(f"neither HALTED nor the record after {timeout} cycles")
            await self.clocks.core_wait(64)

    async def halted_quiet(self, what, fail):
        """After HALTED: settle, then no AW on the AXI4 port for QUIET_CYCLES."""
        await self.clocks.core_wait(SETTLE_CYCLES)
        n0 = len(self.mem.writes)
        await self.clocks.core_wait(QUIET_CYCLES)
        n1 = len(self.mem.writes)
        if n1 != n0:
            fail(f"{what}: {n1 - n0} write bursts while HALTED")

    async def block_steps(self, dbg, case, ends, slack, what, fail, max_steps, min_stops):
        """Halt at block boundaries of a running job and step; ``ends[i]`` is the output byte
        position after the first i blocks. Returns the boundaries seen."""
        prog = Progress(self.mem, case.dst, case.cap)
        # Halt once the job reads its source (it has been dispatched).
        src_lo, src_hi = case.src, case.src + len(case.data)
        await self.drv.wait_until(lambda: self.mem.reads_in(src_lo, src_hi), 200_000,
                                  f"{what}: first source read")
        await dbg.halt(R.HALT_BLOCK)
        await self.reg.expect(R.DBG_HALT, R.HALT_BLOCK, what="DBG_HALT")
        possible = None
        steps = 0
        halts = 0
        at_boundary = 0  # halts with output still to come
        while True:
            r = await self.wait_halt_or_done(dbg, case.entry, 400_000)
            if r == "done":
                break
            halts += 1
            await self.halted_quiet(f"{what} halt {halts}", fail)
            pos = prog.end
            if pos == ends[-1]:
                # Every byte is written: the lane has finished the job and is idle (stopped)
                # while the record is still to come.
                self.log.info("%s: halt %d with the whole output written", what, halts)
                if steps > max_steps:
                    break
                await dbg.step()
                steps += 1
                await self.clocks.core_wait(64)
                continue
            at_boundary += 1
            # Halted before block i: no byte past its start is written, and at most the write
            # path's holding (``slack``) of the blocks before it is still held.
            cand = {i for i, e in enumerate(ends)
                    if (ends[i - 1] if i else 0) - slack <= pos <= e}
            if not cand:
                fail(f"{what} halt {halts}: {pos} bytes written, at no block boundary of "
                     f"{ends}")
            possible = cand if possible is None else {i + 1 for i in possible} & cand
            if not possible:
                fail(f"{what} halt {halts}: {pos} bytes written, not one block after the "
                     f"previous halt")
                possible = cand
            self.log.info("%s: halt %d at %d bytes, boundaries %s", what, halts, pos,
                          sorted(possible))
            if steps == max_steps:
                break
            await dbg.step()
            steps += 1
            # The lane leaves the boundary: HALTED drops until the next one (an empty block may
            # pass between two polls; the boundary check above then covers it).
            for _ in range(100):
                if case.entry.record is not None or prog.end != pos:
                    break
                if not await dbg.status() & R.DBG_STATUS_HALTED:
                    break
                await self.clocks.core_wait(16)
        await dbg.halt(R.HALT_RUN)
        await self.drv.wait_until(lambda: case.entry.record is not None, 600_000,
                                  f"{what}: record after RUN")
        # One block per step: the lane stops before every block it has to run (a step that ran
        # two blocks would leave fewer stops than blocks).
        if at_boundary < min_stops:
            fail(f"{what}: stopped at {at_boundary} block boundaries, expected at least "
                 f"{min_stops} (one per block)")
        return halts, steps

    async def body(self):
        cfg = self.cfg
        d = self.drv
        jobs = JobFactory(self)
        dbg = AmpDbgAgent(self.reg, self.clocks, self.mem, cfg)
        problems = []

        def fail(msg):
            problems.append(msg)
            self.log.error("%s", msg)

        await d.enable()
        qs = await d.setup_queue(2 % cfg.num_queues, 4, msi=True)
        # Bytes the write path may still hold for a halted lane: up to 4 KiB of held output
        # (the placement's holding buffer writes whole 4 KiB pieces before the stream ends, as
        # observed on bring-up) and two beats.
        beat = cfg.axi_data_bytes
        slack = 4096 + 2 * beat

        # 1. Compress: two full token-buffer blocks and a short third (random bytes give about
        # one token per byte)
        n = 2 * cfg.tokbuf_depth + 2000
        data = casegen.incompressible(31, n)
        c = jobs.compress(qs, data, Fmt.RAW, Level.FAST, huff=Huff.DYNAMIC, lanes=1,
                          name=f"dyn{n}")
        await jobs.post(qs, [c])
        blocks = deflate_blocks(c.entry.expected.output, 0)
        ends = [0] + [-(-b.bit_end // 8) for b in blocks]
        self.log.info("compress: %d blocks, ends %s", len(blocks), ends)
        # The closing final empty block may run with the last data block.
        halts, steps = await self.block_steps(dbg, c, ends, slack, "compress", fail,
                                              max_steps=len(blocks) + 2,
                                              min_stops=len(blocks) - 1)
        await d.wait_idle([qs], timeout_cycles=200_000)
        jobs.check_all([c])
        print(f"[{cfg.name}] compress {n} B, {len(blocks)} blocks: {halts} halts, {steps} "
              f"steps", flush=True)

        # 2. Decompress, five blocks
        co = zlib.compressobj(6, zlib.DEFLATED, 15)
        plain = b""
        stream = b""
        for k in range(3):
            chunk = casegen.text(40 + k, 1500)
            plain += chunk
            stream += co.compress(chunk) + co.flush(zlib.Z_FULL_FLUSH if k < 2 else
                                                    zlib.Z_FINISH)
        iblocks = deflate_blocks(stream, int(Fmt.ZLIB))
        out_ends = [0]
        for b in iblocks:
            out_ends.append(out_ends[-1] + b.src_bytes)
        ci = jobs.decompress(qs, stream, Fmt.ZLIB, plain=plain, name="inflate5")
        await jobs.post(qs, [ci])
        halts, steps = await self.block_steps(dbg, ci, out_ends, slack, "decompress",
                                              fail, max_steps=len(iblocks) + 1,
                                              min_stops=len(iblocks))
        await d.wait_idle([qs], timeout_cycles=200_000)
        jobs.check_all([ci])
        print(f"[{cfg.name}] decompress {len(plain)} B, {len(iblocks)} blocks: {halts} halts, "
              f"{steps} steps", flush=True)

        # 3. MODE JOB: the two jobs on two queues, so that whichever is dispatched first can
        # complete (records are in order only within a queue).
        qj = await d.setup_queue(3 % cfg.num_queues, 4, msi=False)
        await dbg.halt(R.HALT_JOB)
        await dbg.wait_halted(20_000, self.env.fail_on_errors)
        cj = jobs.compress(qs, casegen.text(50, 2000), Fmt.ZLIB, Level.FAST, lanes=1,
                           name="job-mode compress")
        p2 = casegen.text(51, 1000)
        dj = jobs.decompress(qj, zlib.compress(p2, 6), Fmt.ZLIB, plain=p2,
                             name="job-mode decompress")
        t_post = dbg.now()
        await jobs.post(qs, [cj])
        await jobs.post(qj, [dj])
        await self.clocks.core_wait(QUIET_CYCLES)

        def started(case):
            return bool(self.mem.reads_in(case.src, case.src + len(case.data), t_post)) or (
                case.entry.record is not None)

        if started(cj) or started(dj):
            fail("MODE JOB: a job was dispatched while halted")
        if not await dbg.status() & R.DBG_STATUS_HALTED:
            fail("MODE JOB: HALTED is 0 with no job running")
        for k in range(2):
            await dbg.step()
            await d.wait_until(lambda: sum(c.entry.record is not None for c in (cj, dj)) > k,
                               200_000, f"a record after DBG_STEP {k + 1} in MODE JOB")
            await dbg.wait_halted(20_000, self.env.fail_on_errors)
            if k == 0:
                await self.clocks.core_wait(1000)
                if started(cj) and started(dj):
                    fail("MODE JOB: one DBG_STEP dispatched two jobs")
        await dbg.halt(R.HALT_RUN)
        await d.wait_idle([qs, qj], timeout_cycles=100_000)
        jobs.check_all([cj, dj])
        for case in (c, ci, cj, dj):
            if case.entry.record.status != Status.OK:
                fail(f"{case.name}: status {case.entry.record.status!r}")
        assert not problems, f"{len(problems)} problems; first: {problems[0]}"
