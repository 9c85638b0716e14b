"""Self-tests of the Zstandard model (ampmodel.zstd): streams from the `zstandard` package at
negative levels and levels 1 to 19, with and without checksum and content size, windows up to
8 MiB, several frames and skippable frames per job; the reach of every block type, literals
mode and sequence mode; XXH64 against the package's frame checksums; hand-made frames for
each error code with the code and bit offset of the formats page ("Zstandard errors and
offsets"); check 13 of descriptor validation."""

import os
import random
import struct

import pytest
import zstandard

from ampmodel.codes import Err, Opcode, Status, ZstdErr
from ampmodel.descriptor import FORMATS_NEXT, Descriptor
from ampmodel.xxh64 import xxh64
from ampmodel.zstd import Stats, zstd_job

CAP = 1 << 22
MAGIC = struct.pack("<I", 0xFD2FB528)


def text(n, seed, alpha=b"abcdefghijklmnop"):
    rng = random.Random(seed)
    words = [bytes(rng.choice(alpha) for _ in range(rng.randint(1, 9))) for _ in range(300)]
    out = bytearray()
    while len(out) < n:
        out += rng.choice(words) + (b" " if rng.random() < 0.8 else bytes([rng.randrange(256)]))
    return bytes(out[:n])


def chunks(n, seed):
    rng = random.Random(seed)
    parts = [rng.randbytes(40) for _ in range(300)]
    out = bytearray(b"".join(parts))
    while len(out) < n:
        out += rng.choice(parts)
        if rng.random() < 0.5:
            out += b"q"
    return bytes(out[:n])


def runs(n, seed):
    rng = random.Random(seed)
    out = bytearray()
    while len(out) < n:
        out += bytes([rng.randrange(4)]) * rng.randint(1, 60)
    return bytes(out[:n])


def comp(data, level, checksum=True, content_size=True, window_log=None):
    """A frame of ``data``; with ``window_log``, through the streaming compressor, which does
    not know the size and so keeps the window (``compress`` narrows it to the data)."""
    if window_log is not None:
        params = zstandard.ZstdCompressionParameters.from_level(
            level, window_log=window_log, write_checksum=checksum,
            write_content_size=content_size)
        c = zstandard.ZstdCompressor(compression_params=params).compressobj()
        return c.compress(data) + c.flush()
    else:
        c = zstandard.ZstdCompressor(level=level, write_checksum=checksum,
                                     write_content_size=content_size)
    return c.compress(data)


def skippable(payload, nibble=0):
    return struct.pack("<II", 0x184D2A50 + nibble, len(payload)) + payload


def pkg_decode(src):
    """The package's output for a job's source, frame by frame; ValueError where it stops
    inside a frame, zstandard.ZstdError where it rejects one."""
    out = b""
    rest = src
    while rest:
        d = zstandard.ZstdDecompressor().decompressobj()
        out += d.decompress(rest)
        if not d.eof:
            raise ValueError("the package ends inside a frame")
        rest = d.unused_data
    return out


def check_ok(src, data, stats=None):
    assert pkg_decode(src) == data
    r = zstd_job(src, CAP, stats)
    assert (r.status, r.err, r.err_bit_offset) == (Status.OK, Err.NONE, 0), r
    assert r.output == data
    assert r.bytes_produced == len(data)
    assert r.bytes_consumed == len(src)
    assert r.checksum == xxh64(data) & 0xFFFFFFFF
    return r


# -- XXH64 ------------------------------------------------------------------------------------
@pytest.mark.parametrize("n", [0, 1, 3, 4, 5, 7, 8, 9, 31, 32, 33, 63, 64, 65, 100, 1000, 4099])
def test_xxh64_against_frame_checksum(n):
    data = random.Random(n).randbytes(n)
    frame = comp(data, 1, checksum=True)
    assert xxh64(data) & 0xFFFFFFFF == struct.unpack("<I", frame[-4:])[0]


# -- valid streams ----------------------------------------------------------------------------
LEVELS = [-7, -3, -1] + list(range(1, 20))


@pytest.mark.parametrize("level", LEVELS)
def test_levels(level):
    for i, n in enumerate((0, 1, 17, 1000, 40000)):
        data = text(n, level * 10 + i)
        for checksum in (False, True):
            for content_size in (False, True):
                check_ok(comp(data, level, checksum, content_size), data)


@pytest.mark.parametrize("level,n", [(3, 512 << 10), (19, 200 << 10), (-1, 512 << 10),
                                     (1, 300 << 10)])
def test_large(level, n):
    data = text(n // 2, n) + chunks(n - n // 2, n)
    check_ok(comp(data, level, True, level != 1), data)


@pytest.mark.parametrize("wlog", [10, 17, 20, 23])
def test_windows(wlog):
    data = chunks(300 << 10, wlog)
    src = comp(data, 5, True, False, window_log=wlog)
    wd = src[5]
    assert 10 + (wd >> 3) == wlog  # a window descriptor naming 2^wlog
    check_ok(src, data)


def test_window_above_8mib():
    data = text(5000, 1)
    src = comp(data, 3, True, False, window_log=24)
    r = zstd_job(src, CAP)
    assert (r.status, r.err, r.err_bit_offset) == (Status.DATA_ERR, ZstdErr.ZSTD_WINDOW, 40)
    assert (r.bytes_consumed, r.bytes_produced) == (0, 0)


def test_frames_and_skippable():
    parts = [text(3000, 1), b"", runs(70000, 2), chunks(150000, 3)]
    src = skippable(b"leading", 0)
    data = b""
    for i, p in enumerate(parts):
        src += comp(p, (1, 3, 19, -2)[i], i % 2 == 0, i < 2)
        src += skippable(os.urandom(i * 7), 15 - i)
        data += p
    st = Stats()
    check_ok(src, data, st)
    assert st.counts["frame"] == 4 and st.counts["skippable_frame"] == 5
    assert check_ok(skippable(b"x" * 9), b"").bytes_consumed == 17


# -- reach ------------------------------------------------------------------------------------
def hand_frame(blocks, fcs=None):
    """A frame of the given blocks (type, content, Block_Size): with ``fcs``, single segment
    with a 1-byte content size (Window_Size and Block_Maximum_Size ``fcs``); else a window
    descriptor of 1 KiB and no content size. Either way the first block header is byte 6."""
    out = MAGIC + (bytes([0x20, fcs]) if fcs is not None else bytes([0x00, 0x00]))
    for i, (btype, content, size) in enumerate(blocks):
        last = 1 if i == len(blocks) - 1 else 0
        out += (last | btype << 1 | size << 3).to_bytes(3, "little") + content
    return out


def seq_block(lits=b"abcd", modes=0x54, syms=(4, 2, 1), stream=b"\x04", seq_hdr=b"\x01",
              lit_hdr=None):
    """A compressed block's content: raw literals, sequences with the given modes, tables
    (RLE symbols or descriptions, in LL, OF, ML order) and bitstream."""
    if lit_hdr is None:
        lit_hdr = bytes([len(lits) << 3])
    body = lit_hdr + lits + seq_hdr + bytes([modes]) + bytes(syms) + stream
    return (2, body, len(body))


# Lay-out of hand_frame([seq_block()]): magic 0..3, FHD 4, FCS 5, block header 6..8, literals
# header 9, literals 10..13, sequences header 14, modes 15, RLE symbols 16..18, bitstream 19.
B_HDR, B_LIT, B_MODES, B_SYMS, B_STREAM = 6, 9, 15, 16, 19


def test_hand_made_modes():
    """Sequence modes RLE and repeat and RLE literals, which the package's streams at the
    levels above do not reach; each frame is cross-checked with the package's decoder."""
    st = Stats()
    frames = [
        # "abcd", then 4 bytes at offset 1; second block repeats all three tables.
        hand_frame([seq_block(), seq_block(modes=0xFC, syms=())]),
        # RLE literals (5 x 'x'), no sequences.
        hand_frame([(2, bytes([1 | 5 << 3]) + b"x" + b"\x00", 3)], 5),
        # Raw block, RLE block.
        hand_frame([(0, b"hello", 5), (1, b"z", 9)], 14),
    ]
    for f in frames:
        check_ok(f, pkg_decode(f), st)
    assert frames and st.counts["seq_ml_repeat"] == 1 and st.counts["lit_rle"] == 1


def fixed_matches(n, seed):
    """Matches of one length: a random byte, then one of 50 chunks of 40 bytes."""
    rng = random.Random(seed)
    parts = [rng.randbytes(40) for _ in range(50)]
    out = bytearray(b"".join(parts))
    while len(out) < n:
        out += bytes([rng.randrange(256)]) + rng.choice(parts)
    return bytes(out[:n])


def permuted_chunks(seed):
    """3,200 random chunks of 40 bytes, then each once more in a random order after a "q":
    the later blocks' literals are the "q"s alone (an RLE literals section at level 19)."""
    rng = random.Random(seed)
    parts = [rng.randbytes(40) for _ in range(3200)]
    order = list(range(len(parts)))
    rng.shuffle(order)
    return b"".join(parts) + b"".join(b"q" + parts[i] for i in order)


REACH = ["block_raw", "block_rle", "block_compressed", "lit_raw", "lit_rle", "lit_huffman",
         "lit_treeless", "lit_1_stream", "lit_4_streams", "huf_direct", "huf_fse",
         "no_sequences", "window_descriptor", "single_segment", "checksum", "no_content_size",
         "content_size", "repeat_0", "repeat_1", "repeat_2", "repeat_3"]
REACH += [f"seq_{k}_{m}" for k in ("ll", "of", "ml") for m in ("predefined", "rle", "fse",
                                                                "repeat")]
# The package's choices of modes depend on the data: the corpus below was picked
# (generators, seeds and levels) so that its streams reach every entry of REACH.


def test_reach_every_mode():
    """Every block type, literals mode, Huffman description, sequence mode and repeat offset
    case is reached, counted by the model's decoder."""
    pkg = Stats()
    rng = random.Random(21)
    corpus = [(runs(300000, 1), 1, False), (text(200000, 2), 3, False),
              (chunks(400000, 4), 7, True), (chunks(400000, 3), 19, False),
              ((b"a" * 13 + b"b") * 3000, -3, False), ((b"a" * 13 + b"b") * 3000, 1, False),
              (b"\0" * 300000, 3, False), (os.urandom(3000), 3, False),
              (text(300, 4, b"ab"), 1, True), (b"hello hello hello", 3, True),
              (fixed_matches(5000, 4), 3, True),
              (bytes(rng.randrange(32) for _ in range(1000)), 3, True),
              (permuted_chunks(3), 19, True)]
    for data, level, content_size in corpus:
        check_ok(comp(data, level, True, content_size), data, pkg)
    print("reach, package streams:", sorted(pkg.counts.items()))
    missing = [w for w in REACH if pkg.counts.get(w, 0) == 0]
    assert not missing, missing
    # The same modes in hand-made frames (RLE literals, RLE and repeated tables of all
    # three kinds), cross-checked with the package's decoder.
    hand = Stats()
    for f in (hand_frame([seq_block(), seq_block(modes=0xFC, syms=())]),
              hand_frame([(2, bytes([1 | 5 << 3]) + b"x" + b"\x00", 3)], 5)):
        check_ok(f, pkg_decode(f), hand)
    print("reach, hand-made frames:", sorted(hand.counts.items()))
    assert all(hand.counts.get(w, 0) > 0 for w in ("lit_rle", "seq_ll_rle", "seq_of_rle",
                                                   "seq_ml_rle", "seq_ll_repeat",
                                                   "seq_of_repeat", "seq_ml_repeat"))


# -- errors -----------------------------------------------------------------------------------
def err(src, code, offset, pkg_rejects=True):
    """The model's error and offset; with ``pkg_rejects``, the package rejects the source
    too (not so for this design's own limits, such as a window above 8 MiB)."""
    r = zstd_job(src, CAP)
    assert (r.status, r.err, r.err_bit_offset) == (Status.DATA_ERR, code, offset), r
    if pkg_rejects:
        with pytest.raises((zstandard.ZstdError, ValueError)):
            pkg_decode(src)
    return r


def good_hand():
    return hand_frame([seq_block()])


def test_good_hand_frame():
    assert zstd_job(good_hand(), CAP).output == b"abcddddd"


def test_err_magic():
    err(b"\x28\xb5\x2f\xfe" + b"\0" * 8, ZstdErr.ZSTD_MAGIC, 0)
    one = comp(b"abc", 1)
    r = err(one + b"\x00\x01\x02\x03", ZstdErr.ZSTD_MAGIC, 8 * len(one))
    assert (r.bytes_consumed, r.output) == (len(one), b"abc")


def test_err_reserved():
    f = bytearray(good_hand())
    f[4] |= 0x08
    err(bytes(f), ZstdErr.ZSTD_RESERVED, 8 * 4 + 3)
    f = bytearray(good_hand())
    f[B_HDR] |= 0x06  # Block_Type 3
    err(bytes(f), ZstdErr.ZSTD_RESERVED, 8 * B_HDR + 1)
    err(hand_frame([seq_block(modes=0x55)]), ZstdErr.ZSTD_RESERVED, 8 * B_MODES)


def test_err_dict_id():
    f = MAGIC + bytes([0x01, 0x00, 0x07]) + good_hand()[6:]
    err(f, ZstdErr.ZSTD_DICT_ID, 8 * 6)
    ok = MAGIC + bytes([0x01, 0x00, 0x00]) + good_hand()[6:]  # a zero ID is no ID
    assert zstd_job(ok, CAP).output == b"abcddddd"


def test_err_window_single_segment():
    f = MAGIC + bytes([0xA0]) + struct.pack("<I", (8 << 20) + 1) + bytes(3)
    err(f, ZstdErr.ZSTD_WINDOW, 8 * 5, pkg_rejects=False)


def test_err_block_size():
    f = hand_frame([(0, b"123456789", 9)], 9)
    assert zstd_job(f, CAP).status == Status.OK
    err(hand_frame([(0, b"123456789", 9)], 8), ZstdErr.ZSTD_BLOCK_SIZE, 8 * B_HDR + 3)
    # literals Regenerated_Size above the maximum (a 2-byte raw header, 200 literals)
    lh = (0 | 3 << 2 | 2000 << 4).to_bytes(3, "little")  # a 3-byte raw header, window 1 KiB
    err(hand_frame([seq_block(lit_hdr=lh)]), ZstdErr.ZSTD_BLOCK_SIZE, 8 * B_LIT + 4)
    # bytes after an empty sequences section
    err(hand_frame([(2, bytes([2 << 3]) + b"ab" + b"\x00\x00", 5)]), ZstdErr.ZSTD_BLOCK_SIZE,
        8 * B_HDR + 3)
    # block output above Block_Maximum_Size (1 KiB): match length code 47 (2051 + 11 bits),
    # read after the offset's 2 bits
    stream = (1 << 13 | 0 << 11 | 5).to_bytes(2, "little")
    err(hand_frame([seq_block(syms=(4, 2, 47), stream=stream)]), ZstdErr.ZSTD_BLOCK_SIZE,
        8 * B_HDR + 3)


def test_err_fse():
    err(hand_frame([seq_block(modes=0x94, syms=(0x0F, 2, 1))]), ZstdErr.ZSTD_FSE, 8 * B_SYMS)
    err(hand_frame([seq_block(modes=0xD4, syms=(2, 1))]), ZstdErr.ZSTD_FSE, 8 * B_MODES + 6)
    err(hand_frame([seq_block(syms=(36, 2, 1))]), ZstdErr.ZSTD_FSE, 8 * B_SYMS)
    # A description whose probabilities do not reach the total before the last symbol:
    # accuracy log 5, then all-zero bits (repeat flags of zero runs) until the section ends.
    err(hand_frame([seq_block(modes=0x94, syms=(0x00, 0x00, 2, 1))]), ZstdErr.ZSTD_FSE,
        8 * B_SYMS)


def test_err_huffman():
    lh = (3 | 4 << 4 | 2 << 14).to_bytes(3, "little")  # treeless, no earlier table
    err(hand_frame([seq_block(lits=b"\x80\x01", lit_hdr=lh)]), ZstdErr.ZSTD_HUFFMAN,
        8 * B_LIT)
    lh = (2 | 4 << 4 | 3 << 14).to_bytes(3, "little")  # direct weights of 12
    err(hand_frame([seq_block(lits=b"\x81\xcc\x80", lit_hdr=lh)]), ZstdErr.ZSTD_HUFFMAN,
        8 * (B_LIT + 3))
    # weights 2, 2, 1: their sum 5 is 3 short of 8, which no single weight gives
    lh = (2 | 4 << 4 | 4 << 14).to_bytes(3, "little")
    err(hand_frame([seq_block(lits=b"\x82\x22\x10\x80", lit_hdr=lh)]), ZstdErr.ZSTD_HUFFMAN,
        8 * (B_LIT + 3))


def test_err_four_streams_too_short():
    lh = (2 | 1 << 2 | 5 << 4 | 12 << 14).to_bytes(3, "little")  # 4 streams, 5 literals
    lits = b"\x80\x10" + bytes([1, 0, 1, 0, 1, 0]) + b"\x80\x80\x80\x80"
    err(hand_frame([seq_block(lits=lits, lit_hdr=lh)]), ZstdErr.ZSTD_HUFFMAN, 8 * B_LIT)


def test_err_bitstream():
    err(hand_frame([seq_block(stream=b"\x00")]), ZstdErr.ZSTD_BITSTREAM, 8 * B_STREAM)
    err(hand_frame([seq_block(stream=b"\x08")]), ZstdErr.ZSTD_BITSTREAM, 8 * B_STREAM)  # 1 left
    err(hand_frame([seq_block(stream=b"\x02")]), ZstdErr.ZSTD_BITSTREAM, 8 * B_STREAM)  # short


def test_err_offset():
    # offset code 3: Offset_Value 8 + v, offset 5 + v, past the 4 bytes of output
    err(hand_frame([seq_block(syms=(4, 3, 1), stream=b"\x08")]), ZstdErr.ZSTD_OFFSET,
        8 * B_STREAM)
    # literals length 0 and Offset_Value 3: Repeated_Offset1 - 1 = 0
    err(hand_frame([seq_block(syms=(0, 1, 1), stream=b"\x03")]), ZstdErr.ZSTD_OFFSET,
        8 * B_STREAM)
    # past the 1 KiB window but within the output (two raw blocks of 1,100 bytes in all):
    # offset code 10 gives offset 1021 + v; 1024 (the window) is accepted, 1025 is not.
    for v, ok in ((3, True), (4, False)):
        body = b"\x00\x01\x54" + bytes([0, 10, 1]) + (1 << 10 | v).to_bytes(2, "little")
        f = MAGIC + bytes([0x00, 0x00])
        f += (1000 << 3).to_bytes(3, "little") + bytes(range(200)) * 5
        f += (100 << 3).to_bytes(3, "little") + bytes(range(100))
        f += (1 | 2 << 1 | len(body) << 3).to_bytes(3, "little") + body
        if ok:
            check_ok(f, pkg_decode(f))
        else:
            # The package's decoder keeps more than the window and decodes it: the window
            # limit is this design's (formats page), so only the model is checked here.
            err(f, ZstdErr.ZSTD_OFFSET, 8 * (len(f) - 2), pkg_rejects=False)


def test_err_lit_count():
    err(hand_frame([seq_block(syms=(5, 2, 1))]), ZstdErr.ZSTD_LIT_COUNT, 8 * B_STREAM)


def test_err_content_size():
    f = MAGIC + bytes([0x40, 0x00]) + (10).to_bytes(2, "little")
    f += (1 | 10 << 3).to_bytes(3, "little") + b"0123456789"
    err(f, ZstdErr.ZSTD_CONTENT_SIZE, 8 * 6)
    data = text(50000, 9)
    src = bytearray(comp(data, 3, True, True))
    assert src[4] >> 5 == 3  # single segment, a 2-byte content size (less 256) at byte 5
    src[5:7] = struct.pack("<H", len(data) + 1 - 256)
    r = err(bytes(src), ZstdErr.ZSTD_CONTENT_SIZE, 8 * 5)
    assert r.bytes_produced == len(data) and r.output == data


def test_err_checksum():
    data = text(70000, 5)
    src = bytearray(comp(data, 3, True, True))
    src[-1] ^= 0x40
    r = err(bytes(src), ZstdErr.ZSTD_CHECKSUM, 8 * (len(src) - 4))
    assert r.bytes_consumed == len(src) - 4 and r.output == data


def test_err_truncated():
    src = comp(text(70000, 6), 3, True, True)
    for n in (0, 1, 4, 5, 8, 9, 200, len(src) - 1):
        r = zstd_job(src[:n], CAP)
        assert (r.status, r.err, r.err_bit_offset) == (Status.DATA_ERR, Err.TRUNCATED, 8 * n)
    err(src[:len(src) // 2], Err.TRUNCATED, 8 * (len(src) // 2))
    assert zstd_job(skippable(b"abc")[:-1], CAP).err == Err.TRUNCATED


def test_output_full():
    data = text(20000, 7)
    r = zstd_job(comp(data, 3), 12345)
    assert (r.status, r.err, r.err_bit_offset) == (Status.OUTPUT_OVERFLOW, Err.OUTPUT_FULL, 0)
    assert r.output == data[:12345] and r.bytes_produced == 12345


@pytest.mark.parametrize("seed,level", [(3, 3), (4, 19), (5, -1), (6, 1)])
def test_mutations_agree_with_package(seed, level):
    """Random byte changes of package streams: the model never crashes; it completes with OK
    exactly where the package decodes the bytes, with the same output (but for this design's
    own limits, ZSTD_WINDOW and ZSTD_OFFSET past the window, which the package need not
    share)."""
    rng = random.Random(seed)
    data = text(20000, seed) + runs(10000, seed) + chunks(20000, seed)
    base = comp(data, level, True, True)
    codes = {}
    for _ in range(150):
        src = bytearray(base)
        for _ in range(rng.randint(1, 3)):
            src[rng.randrange(len(src))] = rng.randrange(256)
        src = bytes(src)
        r = zstd_job(src, CAP)
        codes[r.err.name] = codes.get(r.err.name, 0) + 1
        try:
            pkg_out = pkg_decode(src)
        except (zstandard.ZstdError, ValueError):
            pkg_out = None
        if r.status == Status.OK:
            assert pkg_out == r.output
        else:
            assert r.status == Status.DATA_ERR
            assert 0 <= r.err_bit_offset <= 8 * len(src)
            if r.err not in (ZstdErr.ZSTD_WINDOW, ZstdErr.ZSTD_OFFSET):
                assert pkg_out is None, r
    print("mutation results:", sorted(codes.items()))


def test_every_cut_is_truncated():
    first = comp(text(1500, 12), 3, True, True)
    src = first + comp(runs(1500, 12), 1, True, False)
    for n in range(1, len(src)):
        if n == len(first):
            assert zstd_job(src[:n], CAP).status == Status.OK  # a cut between frames
            continue
        r = zstd_job(src[:n], CAP)
        assert (r.status, r.err, r.err_bit_offset) == (Status.DATA_ERR, Err.TRUNCATED, 8 * n), n


# -- descriptor check 13 ----------------------------------------------------------------------
def test_descriptor_check_13():
    """Checks 4 and 13 of the formats page for a build with the Zstandard decoder
    (``FORMATS_NEXT``); this release's build (the default) rejects every Zstandard job at check
    4."""
    d = Descriptor.decompress(0x1000, 10, 0x2000, 100, 0x3000).copy(fmt_hi=1)
    inv = Status.INVALID_DESC
    nxt = FORMATS_NEXT
    assert d.validate() == (inv, Err.BAD_FORMAT)
    assert d.validate(None, nxt) == (Status.OK, Err.NONE)
    assert d.copy(flag_first=0).validate(None, nxt) == (inv, ZstdErr.ZSTD_OPTION)
    assert d.copy(flag_last=0).validate(None, nxt) == (inv, ZstdErr.ZSTD_OPTION)
    assert d.copy(flag_dict=1, dict_len=16, dict_addr=0x4000).validate(None, nxt) == (
        inv, ZstdErr.ZSTD_OPTION)
    assert d.copy(flag_dict=1, dict_len=0, dict_addr=0x4000).validate(None, nxt) == (
        inv, Err.BAD_DICT)
    assert d.copy(opcode=Opcode.COMPRESS).validate(None, nxt) == (inv, Err.BAD_FORMAT)
    for fmt in (1, 2, 3):
        assert d.copy(fmt=fmt).validate(None, nxt) == (inv, Err.BAD_FORMAT)
    assert d.copy(rsvd_lo=3).validate(None, nxt) == (inv, Err.RSVD_NONZERO)
    assert d.copy(src_addr=1 << 48).validate(None, nxt) == (inv, Err.BAD_ADDRESS)
    assert d.copy(ctx_addr=1 << 48).validate(None, nxt) == (inv, Err.BAD_ADDRESS)
    assert d.copy(flag_gather=1, gather_cnt=0).validate(None, nxt) == (inv, Err.BAD_GATHER)
    assert d.copy(opcode=7).validate(None, nxt) == (inv, Err.BAD_OPCODE)
    nop = Descriptor.nop(cmpl_addr=0x3000).copy(fmt_hi=1)
    assert nop.validate(None, nxt) == (Status.OK, Err.NONE)

