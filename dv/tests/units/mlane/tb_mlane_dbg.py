"""Debug read ports, smoke test (the checking test of HASH and CHIST is at the top level).

Per the match lane page ("Debug reads") and the register map ("Halt, step and debug reads"):
after reset no bucket is live; an index out of range and any read while the lane has a segment
get rsp_err; after a segment shorter than the window, each bucket written in it is live with
slot 0 = the lane position of its last winner and slot 1 = the winner before (valid only then),
from the model's tokenization trace and hash; CHIST index i holds lane bytes 8i .. 8i+7 (lane
position q at history byte q mod (HWORDS * W)). One response per request, two cycles after it.
"""

import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge

import casegen
from ampmodel import compress
from ampmodel.codes import Level
from mlane_base import MlaneBaseTest
from mlane_env import Segment

KMAX = 32  # history words of slack (match lane page, "History RAM and bypass")
RSP_CYCLES = 2


class DbgPort:
    """Flat ports of one amp_dbgrd_if of the bench wrapper (prefix hash_ or chist_)."""

    def __init__(self, dut, prefix):
        self.clk = dut.clk_i
        self.valid = getattr(dut, f"{prefix}_req_valid_i")
        self.ready = getattr(dut, f"{prefix}_req_ready_o")
        self.addr = getattr(dut, f"{prefix}_req_addr_i")
        self.rsp_valid = getattr(dut, f"{prefix}_rsp_valid_o")
        self.rsp_data = getattr(dut, f"{prefix}_rsp_data_o")
        self.rsp_err = getattr(dut, f"{prefix}_rsp_err_o")
        self.valid.value = 0
        self.addr.value = 0

    async def read(self, index, errors, what):
        """One request (called in a cycle's write phase); returns (err, data). Checks that the
        response comes RSP_CYCLES cycles after the cycle the request is taken in, once."""
        self.addr.value = index
        self.valid.value = 1
        while True:
            await ReadOnly()
            taken = int(self.ready.value) == 1
            if int(self.rsp_valid.value):
                errors.append(f"{what}: rsp_valid with no request in flight")
            await RisingEdge(self.clk)
            if taken:
                break
        self.valid.value = 0
        result = None
        for cyc in range(1, 8):
            await ReadOnly()
            if int(self.rsp_valid.value):
                if result is not None:
                    errors.append(f"{what}: second rsp_valid pulse")
                elif cyc != RSP_CYCLES:
                    errors.append(f"{what}: response {cyc} cycles after the request")
                if result is None:
                    result = (int(self.rsp_err.value), int(self.rsp_data.value))
            await RisingEdge(self.clk)
        if result is None:
            errors.append(f"{what}: no response")
            return 1, 0
        return result


@pyuvm.test()
class MlaneDbgTest(MlaneBaseTest):
    async def body(self):
        env = self.env
        cfg = self.cfg
        w = self.W
        hashp = DbgPort(env.dut, "hash")
        chist = DbgPort(env.dut, "chist")
        errs = []
        h_buckets = cfg.hash_buckets
        hwords = cfg.cwin_bytes // w + KMAX
        ch_ents = hwords * w // 8
        pos_mask = (1 << (cfg.cwin_log2 + 2)) - 1

        # After reset: nothing live; indices out of range refused.
        for h in (0, 1, h_buckets // 2 + 3, h_buckets - 1):
            err, data = await hashp.read(h, errs, f"HASH {h} after reset")
            if err or data >> 63:
                errs.append(f"HASH {h} after reset: err {err} data {data:#x}, expected live 0")
        for h in (h_buckets, h_buckets + 7):
            err, data = await hashp.read(h, errs, f"HASH {h}")
            if not err or data:
                errs.append(f"HASH {h} out of range: err {err} data {data:#x}")
        err, data = await chist.read(ch_ents, errs, "CHIST out of range")
        if not err or data:
            errs.append(f"CHIST {ch_ents} out of range: err {err} data {data:#x}")

        # One segment shorter than the window (no epoch clear): predicted buckets and history.
        n = min(3000, cfg.cwin_bytes // 2)
        src = casegen.text(5, n)
        seg = Segment(src, Level.FAST, name="dbg")
        env.submit(seg)
        # A read while the lane has the segment is refused.
        while not seg.cmd_taken:
            await RisingEdge(env.dut.clk_i)
        await RisingEdge(env.dut.clk_i)
        err, _ = await hashp.read(0, errs, "HASH while busy")
        if not err:
            errs.append("HASH read while the lane had a segment: no rsp_err")
        err, _ = await chist.read(0, errs, "CHIST while busy")
        if not err:
            errs.append("CHIST read while the lane had a segment: no rsp_err")
        await env.wait_done(20 * n, "dbg segment")
        for _ in range(4):
            await RisingEdge(env.dut.clk_i)

        trace = compress.SegmentTrace()
        compress.tokenize(src, cfg, Level.FAST, 0, n, 0, trace)
        buckets = {}
        for p in trace.winners:
            h = compress.hash3(src[p], src[p + 1], src[p + 2], cfg)
            buckets[h] = (p, buckets[h][0] if h in buckets else None)
        picks = sorted(buckets)[:: max(1, len(buckets) // 24)]
        unwritten = [h for h in range(h_buckets) if h not in buckets][:4]
        for h in picks + unwritten:
            err, data = await hashp.read(h, errs, f"HASH {h}")
            if err:
                errs.append(f"HASH {h}: rsp_err while idle")
                continue
            live, v1 = data >> 63 & 1, data >> 62 & 1
            s1, s0 = data >> 32 & 0x3FFFFFFF, data & 0xFFFFFFFF
            if h not in buckets:
                if live:
                    errs.append(f"HASH {h}: live, never written in the segment")
                continue
            p_last, p_prev = buckets[h]
            exp_v1 = int(p_prev is not None)
            if not live or s0 != p_last & pos_mask or v1 != exp_v1 or \
                    (exp_v1 and s1 != p_prev & pos_mask):
                errs.append(f"HASH {h}: data {data:#018x}, expected live 1 slot 0 {p_last:#x} "
                            f"slot 1 valid {exp_v1} slot 1 {p_prev}")
        for i in sorted({0, 1, 2, 3, 5, (n // 8) // 2, n // 8 - 1}):
            err, data = await chist.read(i, errs, f"CHIST {i}")
            exp = int.from_bytes(src[8 * i:8 * i + 8], "little")
            if err or data != exp:
                errs.append(f"CHIST {i}: err {err} data {data:#018x}, expected {exp:#018x}")
        self.record(f"debug reads: {len(picks) + len(unwritten) + 7} HASH and "
                    f"{7 + 2} CHIST requests, {len(errs)} mismatches")
        for e in errs:
            env.violation(e)
