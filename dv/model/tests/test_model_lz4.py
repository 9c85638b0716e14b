"""Self-tests of the LZ4 model (ampmodel.lz4) against the lz4 package (lz4.block).

Compression (compression algorithm page, "LZ4 compression"): every block the model writes is
decompressed by ``lz4.block.decompress`` and must give the input back; the block keeps the
end rules, the minimum match and the output bound, checked by this file's own parse of the
block. Decompression (inflate lane page, "LZ4 decoder"): the model's decoder must give the
input back from the blocks of ``lz4.block.compress(..., store_size=False)`` in default and
high-compression modes and from the model's own blocks; every error kind is made by corrupting
such a block at a field that this file's parse locates, and the expected code, bit offset and
counts come from that parse and the inflate lane page's table.
"""

import random
import zlib

import casegen
import lz4.block
import pytest

from ampmodel import lz4 as L
from ampmodel.codes import FMT_CODE_LZ4, Err, Huff, Level, Lz4Err, Opcode, Status
from ampmodel.compress import expand
from ampmodel.config import Config
from ampmodel.descriptor import FORMATS_DEFLATE, FORMATS_LZ4, Descriptor

CFGS = {"server": Config.server(), "bringup": Config.bringup()}
LEVELS = (Level.FAST, Level.DEFAULT, Level.BEST)
KIB = 1024


# ---------------------------------------------------------------------------------------------
# An independent parse of an LZ4 block ("LZ4 Block Format Description").

def parse(block: bytes):
    """Sequences of a well-formed block as dicts: ``tok`` (token position), ``ll``, ``lit``
    (first literal position), ``off`` (offset position or None), ``dist``, ``ml``, ``out`` (the
    output position of the sequence's first literal), ``llen`` / ``mlen`` (positions of the
    length bytes)."""
    seqs = []
    pos = 0
    out = 0
    n = len(block)
    while True:
        s = {"tok": pos, "out": out, "llen": [], "mlen": [], "off": None, "dist": 0, "ml": 0}
        token = block[pos]
        pos += 1
        ll = token >> 4
        if ll == 15:
            while True:
                s["llen"].append(pos)
                b = block[pos]
                pos += 1
                ll += b
                if b != 255:
                    break
        s["ll"] = ll
        s["lit"] = pos
        pos += ll
        out += ll
        if pos == n:
            seqs.append(s)
            return seqs
        s["off"] = pos
        s["dist"] = block[pos] | block[pos + 1] << 8
        pos += 2
        ml = (token & 15) + 4
        if token & 15 == 15:
            while True:
                s["mlen"].append(pos)
                b = block[pos]
                pos += 1
                ml += b
                if b != 255:
                    break
        s["ml"] = ml
        out += ml
        seqs.append(s)


def check_block_rules(block: bytes, n: int, win: int) -> None:
    """End conditions, minimum match, offsets and bound of a block of an ``n``-byte input."""
    assert len(block) <= L.compress_bound(n)
    seqs = parse(block)
    last = seqs[-1]
    assert last["off"] is None
    if n == 0:
        assert block == b"\x00"
    if n < 13:
        assert len(seqs) == 1 and last["ll"] == n
    elif len(seqs) > 1:
        assert last["ll"] >= 5
        pen = seqs[-2]
        assert pen["out"] + pen["ll"] <= n - 12  # the last match starts 12 bytes before the end
    for s in seqs[:-1]:
        assert s["ml"] >= 4 and 1 <= s["dist"] <= win


# ---------------------------------------------------------------------------------------------
# Compression

def _inputs(sizes=(13, 100, 4 * KIB, 20 * KIB)):
    for kind in ("text", "binary", "runs", "incompressible", "overlaps", "mixed"):
        for n in sizes:
            yield kind, n, casegen.KINDS[kind](n * 7 + len(kind), n)
    yield "zeros", 3000, bytes(3000)
    yield "period7", 7000, b"abcdefg" * 1000


@pytest.mark.parametrize("cfg_name", list(CFGS))
@pytest.mark.parametrize("level", LEVELS)
def test_compress_roundtrip(cfg_name, level):
    cfg = CFGS[cfg_name]
    for kind, n, data in _inputs():
        block = L.compress_block(data, cfg, level)
        assert lz4.block.decompress(block, uncompressed_size=n) == data, (kind, n)
        check_block_rules(block, n, cfg.cwin_bytes)
        r = L.decode_block(block)
        assert (r.status, r.output, r.bytes_consumed) == (Status.OK, data, len(block))


@pytest.mark.parametrize("level", LEVELS)
def test_compress_short_inputs(level):
    """0 to 40 bytes, repetitive and random: under 13 bytes all literals, empty the byte 00."""
    cfg = CFGS["server"]
    rng = random.Random(5)
    for n in range(41):
        for data in (b"abcd" * 11, bytes(41), rng.randbytes(41), b"ab" * 21):
            data = data[:n]
            block = L.compress_block(data, cfg, level)
            if n:
                assert lz4.block.decompress(block, uncompressed_size=n) == data
            check_block_rules(block, n, cfg.cwin_bytes)
            if n < 13:
                assert block == bytes([min(n, 15) << 4]) + data


@pytest.mark.parametrize("cfg_name", list(CFGS))
@pytest.mark.parametrize("level", LEVELS)
def test_lane_tokens_rules(cfg_name, level):
    """The lane's tokens: no match shorter than 4, none starting within 12 bytes of the end,
    none covering the last 5 bytes; the cut at N - 5 is reached on a periodic input."""
    cfg = CFGS[cfg_name]
    cut_seen = False
    for kind, n, data in _inputs((13, 14, 17, 100, 4 * KIB)):
        toks, _ = L.lz4_tokens(data, cfg, level)
        assert expand(toks) == data
        q = 0
        for t in toks:
            if t[0] == "M":
                assert 4 <= t[1] <= 258 and q <= n - 12 and q + t[1] <= n - 5, (kind, q, t)
                cut_seen |= q + t[1] == n - 5
            q += 1 if t[0] == "L" else t[1]
    assert cut_seen


def test_min_match_three_is_literal():
    """Repeats of exactly three bytes give no match (Deflate takes them)."""
    from ampmodel.compress import tokenize
    cfg = CFGS["server"]
    rng = random.Random(11)
    data = bytearray()
    for _ in range(200):
        data += b"xyz" + bytes([rng.randrange(0x30, 0x7A)])  # "xyz" then a changing byte
    data = bytes(data) + rng.randbytes(20)
    for level in LEVELS:
        deflate, _ = tokenize(data, cfg, level)
        assert any(t[0] == "M" and t[1] == 3 for t in deflate)
        toks, _ = L.lz4_tokens(data, cfg, level)
        assert all(t[0] == "L" or t[1] >= 4 for t in toks)


def test_merge_rule():
    """Adjacent matches of one distance merge, and only those."""
    m = L.merge_matches([("M", 258, 1), ("M", 258, 1), ("M", 7, 1), ("L", 65), ("M", 10, 1),
                         ("M", 5, 2), ("M", 6, 2), ("L", 66)])
    assert m == [("M", 523, 1), ("L", 65), ("M", 10, 1), ("M", 11, 2), ("L", 66)]
    # The lane's runs: some lane matches merge to more than 258 bytes, and the block decodes.
    cfg = CFGS["server"]
    for level in LEVELS:
        data = casegen.runs(1, 60000)
        merged, lane, _ = L.compress_tokens(data, cfg, level)
        assert expand(merged) == expand(lane) == data
        assert max(t[1] for t in merged if t[0] == "M") > 258
        for a, b in zip(merged, merged[1:]):
            assert not (a[0] == b[0] == "M" and a[2] == b[2])
        block = L.format_block(merged)
        assert lz4.block.decompress(block, uncompressed_size=len(data)) == data


def test_length_bytes_and_format():
    assert L.length_bytes(0) == b"\x00"
    assert L.length_bytes(254) == b"\xfe"
    assert L.length_bytes(255) == b"\xff\x00"
    assert L.length_bytes(510) == b"\xff\xff\x00"
    assert L.length_bytes(600) == b"\xff\xff\x5a"
    rng = random.Random(3)
    # Literal counts and match lengths around the 15 / 255 steps, decoded by the lz4 package.
    for ll in (0, 1, 14, 15, 16, 269, 270, 271, 525, 1000):
        for ml in (4, 18, 19, 20, 273, 274, 275, 529, 3000):
            lits = rng.randbytes(max(ll, 1))[:ll]
            head = rng.randbytes(20)
            toks = [("L", b) for b in head] + [("L", b) for b in lits] + [("M", ml, 20)]
            toks += [("L", b) for b in rng.randbytes(12)]  # the end rules hold
            data = expand(toks)
            block = L.format_block(toks)
            assert lz4.block.decompress(block, uncompressed_size=len(data)) == data
            assert L.decode_block(block).output == data


def test_compress_512k_sizes(capsys):
    """512 KiB of the text-and-binary mix at every level, with the size of the lz4 package's
    default mode beside it (printed; the bound is checked, no size target)."""
    cfg = CFGS["server"]
    data = casegen.text_binary(9, 512 * KIB)
    ref = len(lz4.block.compress(data, store_size=False))
    lines = []
    for level in LEVELS:
        block = L.compress_block(data, cfg, level)
        assert lz4.block.decompress(block, uncompressed_size=len(data)) == data
        check_block_rules(block, len(data), cfg.cwin_bytes)
        lines.append(f"LZ4 model level {Level(level).name.lower()}: {len(block)} bytes "
                     f"({len(block) / ref:.3f} x lz4.block default {ref})")
    for n, kind in ((512 * KIB, "incompressible"), (512 * KIB, "runs")):
        d = casegen.KINDS[kind](1, n)
        block = L.compress_block(d, cfg, Level.FAST)
        assert lz4.block.decompress(block, uncompressed_size=n) == d
        check_block_rules(block, n, cfg.cwin_bytes)
        r = len(lz4.block.compress(d, store_size=False))
        lines.append(f"LZ4 model level fast, {kind} 512 KiB: {len(block)} bytes (lz4 {r})")
    with capsys.disabled():
        print("\n[server, text-and-binary mix 512 KiB] " + "\n".join(lines))


def _desc(opcode=Opcode.COMPRESS, **kw):
    base = dict(opcode=opcode, fmt=FMT_CODE_LZ4, src_addr=0x1000, src_len=100, dst_addr=0x2000,
                dst_cap=200, cmpl_addr=0x3000, flag_first=1, flag_last=1)
    base.update(kw)
    return Descriptor(**base)


def test_expected_compress_job():
    cfg = CFGS["bringup"]
    data = casegen.text(4, 5000)
    block = L.compress_block(data, cfg, Level.DEFAULT)
    d = _desc(level=Level.DEFAULT, src_len=len(data), dst_cap=len(block))
    r = L.expected_lz4(d, data, cfg)
    assert (r.status, r.err, r.bytes_consumed, r.bytes_produced, r.output) == (
        Status.OK, Err.NONE, len(data), len(block), block)
    assert r.checksum == zlib.crc32(data)
    r = L.expected_lz4(d.copy(dst_cap=len(block) - 1), data, cfg)
    assert (r.status, r.err, r.bytes_produced, r.checksum) == (
        Status.OUTPUT_OVERFLOW, Err.OUTPUT_FULL, len(block) - 1, None)
    assert r.output == block[:-1]


# ---------------------------------------------------------------------------------------------
# Descriptor validation, check 12

def test_validation_lz4():
    ok = (Status.OK, Err.NONE)
    inv = Status.INVALID_DESC
    c = _desc()
    dd = _desc(Opcode.DECOMPRESS)
    assert c.validate(None, FORMATS_LZ4) == ok
    assert dd.validate(None, FORMATS_LZ4) == ok
    assert c.copy(lanes=1).validate(None, FORMATS_LZ4) == ok
    # The format is BAD_FORMAT in a build without LZ4 (the default set).
    assert c.validate() == (inv, Err.BAD_FORMAT)
    assert dd.validate(None, FORMATS_DEFLATE) == (inv, Err.BAD_FORMAT)
    for bad in (c.copy(lanes=2), c.copy(lanes=4), c.copy(prime=1), c.copy(huff=Huff.DYNAMIC),
                c.copy(huff=Huff.AUTO), c.copy(flag_first=0), c.copy(flag_last=0),
                c.copy(flag_dict=1, dict_len=10, dict_addr=0x5000), dd.copy(flag_last=0),
                dd.copy(flag_dict=1, dict_len=10, dict_addr=0x5000)):
        assert bad.validate(None, FORMATS_LZ4) == (inv, Lz4Err.LZ4_OPTION), bad
    # Decompress ignores the compress options; earlier checks come first.
    assert dd.copy(lanes=4, prime=8, huff=2).validate(None, FORMATS_LZ4) == ok
    assert dd.copy(flag_first=0, flag_dict=1, dict_len=10).validate(None, FORMATS_LZ4) == (
        inv, Err.BAD_DICT)
    assert c.copy(lanes=3).validate(None, FORMATS_LZ4) == (inv, Err.BAD_LANES)
    assert c.copy(rsvd_lo=1).validate(None, FORMATS_LZ4) == (inv, Err.RSVD_NONZERO)
    # fmt_hi is bit 13: code 4 is decompress only, codes 5..7 invalid.
    assert c.copy(fmt=0, fmt_hi=1).pack()[1] == 0x20
    assert c.copy(fmt=0, fmt_hi=1).validate(None, FORMATS_LZ4) == (inv, Err.BAD_FORMAT)
    assert dd.copy(fmt=1, fmt_hi=1).validate(None, FORMATS_LZ4) == (inv, Err.BAD_FORMAT)
    assert Descriptor.unpack(c.pack()) == c
    r = L.expected_lz4(c.copy(lanes=2), b"x", CFGS["server"])
    assert (r.status, r.err) == (inv, Lz4Err.LZ4_OPTION)


# ---------------------------------------------------------------------------------------------
# Decompression of the lz4 package's blocks

def _far_input(seed: int, n: int) -> bytes:
    """Random bytes with copies from 32,769 to 65,535 bytes back and runs of period 1 to 15."""
    rng = random.Random(seed)
    out = bytearray(rng.randbytes(70000))
    while len(out) < n:
        r = rng.random()
        if r < 0.4:
            d = rng.choice((32769, 40000, 65535, rng.randint(32769, 65535)))
            ln = rng.choice((4, 19, 300, 5000))
            for _ in range(ln):
                out.append(out[-d])
        elif r < 0.7:
            period = rng.randint(1, 15)
            out += rng.randbytes(period) * rng.randint(2, 400)
        else:
            out += rng.randbytes(rng.randint(1, 3000))
    return bytes(out[:n])


def _package_blocks():
    for kind in ("text_binary", "overlaps", "runs", "incompressible"):
        for n in (1, 12, 13, 300, 64 * KIB):
            d = casegen.KINDS[kind](n + 1, n)
            yield kind, d
    yield "far", _far_input(1, 200 * KIB)
    yield "far_long", _far_input(2, 512 * KIB)
    yield "zeros", bytes(512 * KIB)


MODES = {"default": {}, "hc9": {"mode": "high_compression", "compression": 9},
         "hc12": {"mode": "high_compression", "compression": 12}}


@pytest.mark.parametrize("mode", list(MODES))
def test_decode_package_blocks(mode):
    far_seen = overlap_seen = long_seen = 0
    for kind, d in _package_blocks():
        block = lz4.block.compress(d, store_size=False, **MODES[mode])
        r = L.decode_block(block, len(d))
        assert (r.status, r.err, r.err_bit_offset) == (Status.OK, Err.NONE, 0), kind
        assert r.output == d and r.bytes_produced == len(d)
        assert r.bytes_consumed == len(block) and r.checksum == zlib.crc32(d)
        seqs = parse(block)
        dists = [s["dist"] for s in seqs[:-1]]
        far_seen += any(x > 32768 for x in dists)
        overlap_seen += any(s["dist"] < s["ml"] and s["dist"] <= 15 for s in seqs[:-1])
        long_seen += any(s["ml"] > 258 or s["ll"] > 270 for s in seqs)
        # Without far history an offset past 32 KiB that stays in the output is UNSUPPORTED at
        # the first such offset.
        far = [s for s in seqs[:-1] if s["dist"] > 32768]
        r = L.decode_block(block, len(d), L.HISTORY_NEAR)
        if far:
            f = far[0]
            assert (r.status, r.err, r.err_bit_offset, r.bytes_consumed) == (
                Status.UNSUPPORTED, Lz4Err.LZ4_OFFSET_FAR, 8 * f["off"], f["tok"])
            assert r.output == d[:f["out"] + f["ll"]]
        else:
            assert r.status == Status.OK and r.output == d
    assert far_seen and overlap_seen and long_seen


def test_decode_model_blocks():
    for name, cfg in CFGS.items():
        for level in LEVELS:
            d = casegen.mixed(level + 7, 64 * KIB)
            block = L.compress_block(d, cfg, level)
            r = L.decode_block(block, len(d), L.HISTORY_NEAR)
            assert (r.status, r.output, r.bytes_consumed) == (Status.OK, d, len(block)), name


# ---------------------------------------------------------------------------------------------
# Decoder errors

def _sample():
    d = casegen.text_binary(21, 20000)
    block = lz4.block.compress(d, store_size=False)
    return d, block, parse(block)


def _expect(r, status, err, bit, consumed, produced_output):
    assert (r.status, r.err, r.err_bit_offset, r.bytes_consumed) == (status, err, bit, consumed)
    assert r.output == produced_output and r.bytes_produced == len(produced_output)
    assert r.checksum == zlib.crc32(produced_output)


def test_error_empty_and_offsets():
    d, block, seqs = _sample()
    _expect(L.decode_block(b""), Status.DATA_ERR, Lz4Err.LZ4_TRUNCATED, 0, 0, b"")
    # A sequence in the middle with a match: its offset made 0, then one past the output.
    s = next(x for x in seqs[len(seqs) // 2:] if x["off"] is not None)
    before = d[:s["out"] + s["ll"]]
    for dist, err in ((0, Lz4Err.LZ4_OFFSET_ZERO), (len(before) + 1, Lz4Err.LZ4_OFFSET_FAR),
                      (65535, Lz4Err.LZ4_OFFSET_FAR)):
        if dist == 65535 and len(before) >= 65535:
            continue
        bad = bytearray(block)
        bad[s["off"]:s["off"] + 2] = dist.to_bytes(2, "little")
        _expect(L.decode_block(bytes(bad)), Status.DATA_ERR, err, 8 * s["off"], s["tok"], before)
    # The offset equal to the output so far reaches its first byte: valid.
    bad = bytearray(block)
    bad[s["off"]:s["off"] + 2] = len(before).to_bytes(2, "little")
    assert L.decode_block(bytes(bad)).status == Status.OK
    # The first sequence: an offset above the literals before it.
    f = seqs[0]
    bad = bytearray(block)
    bad[f["off"]:f["off"] + 2] = (f["ll"] + 1).to_bytes(2, "little")
    _expect(L.decode_block(bytes(bad)), Status.DATA_ERR, Lz4Err.LZ4_OFFSET_FAR, 8 * f["off"], 0,
            d[:f["ll"]])


def test_error_truncated_and_end_rule():
    d, block, seqs = _sample()
    mid = [x for x in seqs[1:-1] if x["ll"] >= 2]
    s = mid[0]
    before_seq = d[:s["out"]]
    # Cut inside the literal run: the literals present are written.
    cut = s["lit"] + 1
    _expect(L.decode_block(block[:cut]), Status.DATA_ERR, Lz4Err.LZ4_TRUNCATED, 8 * s["lit"],
            s["tok"], d[:s["out"] + 1])
    # Cut after the token (no literal present): at the run's first byte.
    if not s["llen"]:
        _expect(L.decode_block(block[:s["tok"] + 1]), Status.DATA_ERR, Lz4Err.LZ4_TRUNCATED,
                8 * s["lit"], s["tok"], before_seq)
    # Cut inside the offset.
    _expect(L.decode_block(block[:s["off"] + 1]), Status.DATA_ERR, Lz4Err.LZ4_TRUNCATED,
            8 * s["off"], s["tok"], d[:s["out"] + s["ll"]])
    # Cut exactly after the literals: the block ends there (a last sequence without a match).
    r = L.decode_block(block[:s["off"]])
    assert (r.status, r.bytes_consumed, r.output) == (Status.OK, s["off"], d[:s["out"] + s["ll"]])
    # Cut where a length byte must follow.
    ls = next(x for x in seqs if x["llen"])
    _expect(L.decode_block(block[:ls["llen"][0]]), Status.DATA_ERR, Lz4Err.LZ4_TRUNCATED,
            8 * ls["llen"][0], ls["tok"], d[:ls["out"]])
    ms = next(x for x in seqs if x["mlen"])
    _expect(L.decode_block(block[:ms["mlen"][0]]), Status.DATA_ERR, Lz4Err.LZ4_TRUNCATED,
            8 * ms["mlen"][0], ms["tok"], d[:ms["out"] + ms["ll"]])
    # Cut right after a match, where the next token would be: the end rule.
    nxt = seqs[seqs.index(s) + 1]["tok"]
    _expect(L.decode_block(block[:nxt]), Status.DATA_ERR, Lz4Err.LZ4_END_RULE, 8 * nxt, nxt,
            d[:s["out"] + s["ll"] + s["ml"]])
    # A last sequence whose token has a match nibble is accepted.
    last = seqs[-1]
    bad = bytearray(block)
    bad[last["tok"]] |= 0x07
    assert L.decode_block(bytes(bad)).output == d


def _length_overflow_byte(start: int) -> int:
    """Index of the 255-byte at which a length starting at ``start`` passes 2^24 - 1."""
    acc, k = start, 0
    while acc + 255 <= (1 << 24) - 1:
        acc += 255
        k += 1
    return k


def test_error_length():
    k = _length_overflow_byte(15)
    src = b"\xf0" + b"\xff" * (k + 2)
    _expect(L.decode_block(src), Status.DATA_ERR, Lz4Err.LZ4_LENGTH, 8 * (1 + k), 0, b"")
    # The longest literal run that fits: 15 + 255 * k, then the last byte 0 -> truncated there.
    src = b"\xf0" + b"\xff" * k + b"\x00"
    r = L.decode_block(src)
    assert (r.err, r.err_bit_offset) == (Lz4Err.LZ4_TRUNCATED, 8 * (2 + k))
    k = _length_overflow_byte(19)
    src = b"\x5f" + b"abcde" + b"\x01\x00" + b"\xff" * (k + 2)
    _expect(L.decode_block(src), Status.DATA_ERR, Lz4Err.LZ4_LENGTH, 8 * (8 + k), 0, b"abcde")


def test_error_output_overflow():
    d, block, _ = _sample()
    for cap in (0, 1, 1000, len(d) - 1):
        r = L.decode_block(block, cap)
        assert (r.status, r.err, r.err_bit_offset, r.bytes_produced) == (
            Status.OUTPUT_OVERFLOW, Err.OUTPUT_FULL, 0, cap)
        assert r.output == d[:cap] and r.bytes_consumed is None and r.checksum is None
    assert L.decode_block(block, len(d)).status == Status.OK
    r = L.expected_lz4(_desc(Opcode.DECOMPRESS, src_len=len(block), dst_cap=100), block,
                       CFGS["server"])
    assert (r.status, r.output) == (Status.OUTPUT_OVERFLOW, d[:100])


def test_best_registers_floor_at_four():
    """Level best: NICE and GOOD below 4 act as 4 (NICE' = max(NICE, 4), GOOD' = max(GOOD,
    4)), so a scan never stops on a compare length of 3; the blocks still decode."""
    from ampmodel.compress_best import BestLengths
    for name, cfg in CFGS.items():
        data = casegen.mixed(17, 16 * KIB)
        four, _ = L.lz4_tokens(data, cfg, Level.BEST, BestLengths(nice=4, good=4))
        for nice, good in ((0, 0), (3, 3), (3, 4), (4, 3)):
            toks, _ = L.lz4_tokens(data, cfg, Level.BEST, BestLengths(nice=nice, good=good))
            assert toks == four, (name, nice, good)
        other, _ = L.lz4_tokens(data, cfg, Level.BEST, BestLengths(nice=5, good=5))
        assert other != four  # the registers do take part
        block = L.format_block(L.merge_matches(four))
        assert lz4.block.decompress(block, uncompressed_size=len(data)) == data
