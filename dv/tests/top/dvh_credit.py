"""Stimulus and monitors for the table-credit tests of the top level.

``WriteGate``: a pause generator for a cocotbext-axi channel of the test memory that holds the
channel (READY low on W) while the gate is closed, so that the test decides when the design's
output may drain. ``LaneWatch``: samples every compression lane's interfaces at the top level
once per core cycle (the token buffer's segment command ``tokbuf_seg[l]`` and input
``sel_tok[l]``, the encoder's segment command ``enc_seg[l]`` and input ``blk_tok[l]``, the lane's
table-builder port ``htb_lane[l]`` and the encoder's writer port ``enc_wr[l]``) and keeps, per
lane and segment, the counts and stall run lengths the tests assert on, the lane's table credit
``U`` counted at the ports as the table builder page defines it (requests taken less blocks
released), plus every cycle in which a builder result beat waited on a lane (the table credit
says none ever does). A signal that only matters in a handshake is read only when its valid is
high, which keeps the per-cycle cost of the monitor low on long runs.
``skewed_literals``: seeded bytes of ``values`` equally likely values (224 by default: about
7.8 bits per byte), so that under ``huff = auto`` the table builder picks dynamic blocks whose
output is nearly as large as the input.
"""

import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

# seg_cmd_t (rtl/pkg), packed from its last field up: dst_cap (32), dst_addr (64),
# prime_len (32), seg_len (32), seg_start (32), job_len (32), src_addr (64), gather_cnt (16),
# gather (1), last_seg (1), first_seg (1).
SEG_START_LSB = 32 + 64 + 32 + 32
FIRST_SEG_BIT = SEG_START_LSB + 32 + 32 + 64 + 16 + 1 + 1


def skewed_literals(seed: int, n: int, values: int = 224) -> bytes:
    """``n`` bytes uniform over 0 .. values - 1 (seeded): few matches, and for 224 values about
    7.8 bits of entropy per byte, so dynamic coding stays cheaper than stored."""
    r = random.Random(seed)
    return bytes(r.randrange(values) for _ in range(n))


class WriteGate:
    """Pause generator: True (channel held) while ``closed``; counts the held cycles."""

    def __init__(self, closed: bool = True):
        self.closed = closed
        self.held = 0

    def __iter__(self):
        return self

    def __next__(self) -> bool:
        if self.closed:
            self.held += 1
        return self.closed


class LaneState:
    """One lane's counts since its encoder took its current segment command (``tok_in`` and
    ``req_seg`` since its token buffer took it) and the lane's table credit since reset."""

    def __init__(self):
        self.new_segment()
        self.tok_in = 0  # tokens the token buffer took on sel_tok (this segment)
        self.req_seg = 0  # requests taken on htb (this segment's blocks)
        self.tb_seg_start = None  # seg_start of the token buffer's segment
        self.req_total = 0  # requests taken since reset
        self.res_total = 0  # res beats taken since reset
        self.rel_total = 0  # blocks released since reset (table builder page, "Table credit")
        self.rel_pend = False  # the last tok handshake was an eob beat with cred

    def new_segment(self):
        self.seg_start = None
        self.first_seg = None
        self.tokens = 0  # tokens the encoder took on blk_tok
        self.out_bytes = 0  # bytes the encoder gave on enc_wr
        self.eobs = 0  # token beats with eob taken (blocks whose tokens all left the buffer)
        self.res = 0  # res beats taken
        self.res_dyn = 0  # of them BT_DYNAMIC
        self.in_stall = 0  # consecutive cycles with sel_tok valid and not ready
        self.out_stall = 0  # consecutive cycles with enc_wr dat_valid and not ready
        self.res_ready = 0
        self.req_valid = 0
        self.beats = []  # token counts of the last three beats taken on blk_tok

    @property
    def unreleased(self) -> int:
        """``U``: requests taken whose block is not released yet."""
        return self.req_total - self.rel_total

    @property
    def no_result(self) -> int:
        """``P``: requests taken whose ``res`` beat has not been taken."""
        return self.req_total - self.res_total

    def held(self, cycles: int) -> bool:
        """Token buffer input and encoder output both stalled for ``cycles`` cycles."""
        return self.in_stall >= cycles and self.out_stall >= cycles

    def snapshot(self) -> dict:
        d = dict(vars(self))
        d["U"] = self.unreleased
        d["P"] = self.no_result
        return d


class LaneWatch:
    def __init__(self, dut, lanes: int):
        self.clk = dut.core_clk_i
        self.lanes = lanes
        try:
            self.sig = [dict(
                ti_v=dut.sel_tok[l].valid, ti_r=dut.sel_tok[l].ready, ti_n=dut.sel_tok[l].count,
                to_v=dut.blk_tok[l].valid, to_r=dut.blk_tok[l].ready,
                to_n=dut.blk_tok[l].count, to_eob=dut.blk_tok[l].eob,
                to_cred=dut.blk_tok[l].cred,
                req_v=dut.htb_lane[l].req_valid, req_r=dut.htb_lane[l].req_ready,
                res_v=dut.htb_lane[l].res_valid, res_r=dut.htb_lane[l].res_ready,
                res_bt=dut.htb_lane[l].res_btype,
                tbl_v=dut.htb_lane[l].tbl_valid, tbl_r=dut.htb_lane[l].tbl_ready,
                hdr_v=dut.htb_lane[l].hdr_valid, hdr_r=dut.htb_lane[l].hdr_ready,
                wr_v=dut.enc_wr[l].dat_valid, wr_r=dut.enc_wr[l].dat_ready,
                wr_n=dut.enc_wr[l].dat_nbytes,
                seg_v=dut.enc_seg[l].valid, seg_r=dut.enc_seg[l].ready, seg=dut.enc_seg[l].cmd,
                tseg_v=dut.tokbuf_seg[l].valid, tseg_r=dut.tokbuf_seg[l].ready,
                tseg=dut.tokbuf_seg[l].cmd,
            ) for l in range(lanes)]
        except (AttributeError, IndexError) as exc:
            raise AssertionError(f"cannot reach the lane interfaces at the top level: {exc}")
        self.st = [LaneState() for _ in range(lanes)]
        self.waits = []  # (cycle, lane, channel) of result beats that waited on a lane
        self.cycle = 0
        self.res_total = [0] * lanes
        cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await RisingEdge(self.clk)
            await ReadOnly()
            self.cycle += 1
            for l, s in enumerate(self.sig):
                self._lane(l, s, self.st[l])

    def _lane(self, l, s, st):
        def v(k):
            return int(s[k].value)

        if v("tseg_v") and v("tseg_r"):
            cmd = s["tseg"].value.to_unsigned()
            st.tb_seg_start = (cmd >> SEG_START_LSB) & 0xFFFFFFFF
            st.tok_in = 0
            st.req_seg = 0
        if v("seg_v") and v("seg_r"):
            cmd = s["seg"].value.to_unsigned()
            st.new_segment()
            st.seg_start = (cmd >> SEG_START_LSB) & 0xFFFFFFFF
            st.first_seg = (cmd >> FIRST_SEG_BIT) & 1
        if v("ti_v"):
            if v("ti_r"):
                st.tok_in += v("ti_n")
                st.in_stall = 0
            else:
                st.in_stall += 1
        else:
            st.in_stall = 0
        if v("wr_v"):
            if v("wr_r"):
                st.out_bytes += v("wr_n")
                st.out_stall = 0
            else:
                st.out_stall += 1
        else:
            st.out_stall = 0
        if v("to_v") and v("to_r"):
            st.tokens += v("to_n")
            eob = v("to_eob")
            st.eobs += eob
            st.beats = (st.beats + [v("to_n")])[-3:]
            # Release: the first tok handshake after the handshake of an eob beat with cred.
            if st.rel_pend:
                st.rel_total += 1
            st.rel_pend = bool(eob and v("to_cred"))
        st.req_valid = v("req_v")
        if st.req_valid and v("req_r"):
            st.req_total += 1
            st.req_seg += 1
        res_v = v("res_v")
        st.res_ready = v("res_r")
        if res_v and st.res_ready:
            st.res += 1
            st.res_total += 1
            self.res_total[l] += 1
            if v("res_bt") == 2:
                st.res_dyn += 1
        if len(self.waits) < 100:
            if res_v and not st.res_ready:
                self.waits.append((self.cycle, l, "res"))
            for ch in ("tbl", "hdr"):
                if v(f"{ch}_v") and not v(f"{ch}_r"):
                    self.waits.append((self.cycle, l, ch))

    def all_held(self, cycles: int) -> bool:
        return all(st.held(cycles) for st in self.st)


def closed_blocks(detail, k: int, ntok: int) -> int:
    """Blocks of segment ``k`` (the model's cut) whose last token is among its first ``ntok``."""
    n = 0
    end = 0
    for blk in detail.blocks[k]:
        end += len(blk.tokens)
        if end > ntok:
            break
        n += 1
    return n


def token_bits(detail, k: int, ntok: int) -> int:
    """Stream bits of segment ``k`` as the model codes it (dynamic blocks only) up to its first
    ``ntok`` tokens: the headers of the blocks begun, the codes and extra bits of those tokens and
    the end-of-block codes of the blocks whose last token is among them."""
    from ampmodel.symbols import DIST_CODE, LENGTH_CODE

    bits = 0
    left = ntok
    for blk in detail.blocks[k]:
        if left <= 0:
            break
        plan = blk.plan
        if plan is None or plan.btype != 2:
            raise ValueError("token_bits handles dynamic blocks only")
        bits += 3 + plan.hdr_nbits
        for t in blk.tokens[:left]:
            if t[0] == "L":
                bits += plan.len_ll[t[1]]
            else:
                lsym, _, lx = LENGTH_CODE[t[1]]
                dsym, _, dx = DIST_CODE[t[2]]
                bits += plan.len_ll[lsym] + lx + plan.len_d[dsym] + dx
        if left >= len(blk.tokens):
            bits += plan.len_ll[256]
        left -= len(blk.tokens)
    return bits


def block_ends(detail, k: int, header_bits: int = 0):
    """(tokens, stream bits) at the end of every block of segment ``k`` as the model codes it
    (dynamic blocks only: 3 header bits, the header, the tokens' codes and extra bits, the
    end-of-block code); ``header_bits`` for a zlib or gzip header in front of segment 0."""
    from ampmodel.symbols import DIST_CODE, LENGTH_CODE

    out = []
    bits = header_bits
    toks = 0
    for blk in detail.blocks[k]:
        plan = blk.plan
        if plan is None or plan.btype != 2:
            raise ValueError("block_ends handles dynamic blocks only")
        bits += 3 + plan.hdr_nbits
        for t in blk.tokens:
            if t[0] == "L":
                bits += plan.len_ll[t[1]]
            else:
                lsym, _, lx = LENGTH_CODE[t[1]]
                dsym, _, dx = DIST_CODE[t[2]]
                bits += plan.len_ll[lsym] + lx + plan.len_d[dsym] + dx
        bits += plan.len_ll[256]
        toks += len(blk.tokens)
        out.append((toks, bits))
    return out
