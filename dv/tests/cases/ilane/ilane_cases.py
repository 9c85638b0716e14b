"""Compressed test streams of the inflate-lane bench, built by hand or with Python's zlib.

Hand-built streams follow RFC 1951 (block formats, fixed code, section 3.2), RFC 1950 (zlib
header and Adler-32 trailer) and RFC 1952 (gzip member, header flags and HCRC); fixed blocks
are written with the reference model's bit writer. zlib streams come from Python's zlib, the
independent implementation. Every builder is a pure function of its arguments.
"""

import random
import struct
import zlib

import casegen as _casegen

from ampmodel.bitstream import DIST_CODE, FIXED_DIST, FIXED_LITLEN, LENGTH_CODE, BitWriter

WBITS = {"raw": -15, "zlib": 15, "gzip": 31}

GZ_FTEXT = 0x01
GZ_FHCRC = 0x02
GZ_FEXTRA = 0x04
GZ_FNAME = 0x08
GZ_FCOMMENT = 0x10


def zstream(data, level, strategy, fmt, wbits_log2=15, memlevel=8):
    """Python zlib stream of ``data``: level 0..9, a zlib strategy, fmt raw/zlib/gzip."""
    base = WBITS[fmt]
    wbits = (wbits_log2 if base > 0 else -wbits_log2) + (16 if fmt == "gzip" else 0)
    c = zlib.compressobj(level, zlib.DEFLATED, wbits, memlevel, strategy)
    return c.compress(data) + c.flush()


def zlib_inflate(stream, fmt):
    """Python zlib's inflate of a whole stream (independent check of the model)."""
    d = zlib.decompressobj(WBITS[fmt])
    out = d.decompress(stream) + d.flush()
    return out, d.eof


class Bits:
    """Builder of a raw Deflate bit stream: fixed blocks item by item, stored blocks, raw bits.

    Items of a fixed block: ("L", byte), ("M", length, distance), ("S", litlen symbol without
    its extra bits), ("D", distance symbol without extra bits), ("X", value, nbits) raw bits.
    """

    def __init__(self):
        self.bw = BitWriter()

    @property
    def pos(self):
        return self.bw.bit_count

    def bits(self, value, nbits):
        self.bw.bits(value, nbits)
        return self

    def fixed(self, items, final=False, eob=True):
        bw = self.bw
        bw.bits(int(final), 1)
        bw.bits(1, 2)
        self.items(items)
        if eob:
            bw.bits(*FIXED_LITLEN[256])
        return self

    def items(self, items):
        bw = self.bw
        for it in items:
            kind = it[0]
            if kind == "L":
                bw.bits(*FIXED_LITLEN[it[1]])
            elif kind == "S":
                bw.bits(*FIXED_LITLEN[it[1]])
            elif kind == "D":
                bw.bits(*FIXED_DIST[it[1]])
            elif kind == "X":
                bw.bits(it[1], it[2])
            else:
                sym, ev, eb = LENGTH_CODE[it[1]]
                bw.bits(*FIXED_LITLEN[sym])
                bw.bits(ev, eb)
                ds, dv, db = DIST_CODE[it[2]]
                bw.bits(*FIXED_DIST[ds])
                bw.bits(dv, db)
        return self

    def stored(self, data, final=False, nlen=None):
        bw = self.bw
        bw.bits(int(final), 1)
        bw.bits(0, 2)
        bw.align()
        n = len(data)
        bw.bits(n, 16)
        bw.bits((n ^ 0xFFFF) if nlen is None else nlen, 16)
        bw.raw_bytes(bytes(data))
        return self

    def block_type(self, btype, final=True):
        self.bw.bits(int(final), 1)
        self.bw.bits(btype, 2)
        return self

    def raw(self, data):
        self.bw.align()
        self.bw.raw_bytes(bytes(data))
        return self

    def value(self):
        self.bw.align()
        return self.bw.getvalue()


def lits(data):
    return [("L", b) for b in data]


def stored_stream(data, max_block=65535):
    """Raw stream of stored blocks of at most ``max_block`` bytes (one empty block for b"")."""
    b = Bits()
    if not data:
        return b.stored(b"", final=True).value()
    for i in range(0, len(data), max_block):
        b.stored(data[i:i + max_block], final=i + max_block >= len(data))
    return b.value()


def zlib_wrap(raw, plain, cinfo=7, flevel=0):
    cmf = (cinfo << 4) | 8
    flg = flevel << 6
    flg |= (31 - (cmf * 256 + flg) % 31) % 31
    return bytes([cmf, flg]) + raw + struct.pack(">I", zlib.adler32(plain))


def gzip_header(flags=0, mtime=0, xfl=0, os_=3, extra=None, name=None, comment=None,
                hcrc=None):
    """gzip member header of RFC 1952, section 2.3.1. ``hcrc`` overrides the HCRC value."""
    h = bytearray([0x1F, 0x8B, 0x08, flags]) + struct.pack("<I", mtime) + bytes([xfl, os_])
    if flags & GZ_FEXTRA:
        extra = extra or b""
        h += struct.pack("<H", len(extra)) + extra
    if flags & GZ_FNAME:
        h += (name or b"") + b"\x00"
    if flags & GZ_FCOMMENT:
        h += (comment or b"") + b"\x00"
    if flags & GZ_FHCRC:
        v = (zlib.crc32(bytes(h)) & 0xFFFF) if hcrc is None else hcrc
        h += struct.pack("<H", v)
    return bytes(h)


def gzip_member(plain, raw=None, **hdr):
    """Hand-built gzip member: header, raw Deflate body (zlib, fixed code) and trailer."""
    if raw is None:
        raw = zstream(plain, 6, zlib.Z_FIXED, "raw")
    return gzip_header(**hdr) + raw + struct.pack("<II", zlib.crc32(plain),
                                                  len(plain) & 0xFFFFFFFF)


def gzip_field_variants(seed):
    """gzip headers with every combination of FTEXT, FHCRC, FEXTRA, FNAME, FCOMMENT."""
    rng = random.Random(seed)
    out = []
    for flags in range(32):
        extra = rng.randbytes(rng.choice((0, 1, 4, 17, 300)))
        name = bytes(rng.randint(1, 255) for _ in range(rng.choice((0, 1, 12, 70))))
        comment = bytes(rng.randint(1, 255) for _ in range(rng.choice((0, 1, 40))))
        out.append(dict(flags=flags, mtime=rng.getrandbits(32), xfl=rng.choice((0, 2, 4)),
                        os_=rng.randint(0, 255), extra=extra, name=name, comment=comment))
    return out


def overlap_stream(seed, dists, lengths):
    """Fixed blocks with copies at each distance of ``dists`` of every length of ``lengths``,
    each copy preceded by fresh literals so the pattern behind it changes."""
    rng = random.Random(seed)
    b = Bits()
    for d in dists:
        items = lits(rng.randbytes(d))
        for n in lengths:
            items.append(("M", n, d))
            items += lits(rng.randbytes(rng.randint(0, 3)))
        b.fixed(items)
    b.fixed([], final=True)
    return b.value()


def far_copy_stream(seed, lengths=(258, 3, 4, 17, 100, 257)):
    """32768 bytes of stored data, then copies at distance 32768 (and 32767), in a fixed block."""
    rng = random.Random(seed)
    hist = rng.randbytes(32768)
    b = Bits()
    b.stored(hist[:65535])
    items = []
    for n in lengths:
        items.append(("M", n, 32768))
        items.append(("M", 3, 32767))
        items += lits(rng.randbytes(2))
    b.fixed(items, final=True)
    return b.value()


def error_streams():
    """(name, fmt, stream) of every data error and unsupported case, and of bytes after the
    end of the stream."""
    plain = _casegen.text(3, 2000)
    z = zstream(plain, 6, zlib.Z_FIXED, "zlib")
    g = zstream(plain, 6, zlib.Z_FIXED, "gzip")
    r = zstream(plain, 6, zlib.Z_FIXED, "raw")
    six = lits(b"abcdef")
    out = []

    def add(name, fmt, s):
        out.append((name, fmt, s))

    # Block type 11 at the first block, after a stored block, after a fixed block (unaligned).
    add("btype11/first", "raw", Bits().block_type(3).value())
    add("btype11/nonfinal", "raw", Bits().block_type(3, final=False).value())
    add("btype11/after_stored", "raw", Bits().stored(b"hi").block_type(3).value())
    for k in range(1, 9):
        add(f"btype11/after_fixed{k}", "raw",
            Bits().fixed(lits(b"xyzw"[:k % 4] + b"q" * k)).block_type(3).value())
    add("btype11/zlib", "zlib", zlib_wrap(Bits().block_type(3).value(), b""))
    # Stored LEN / NLEN mismatches, at several alignments.
    add("stored_len/first", "raw", Bits().stored(b"x" * 5, final=True, nlen=0xFFFE).value())
    add("stored_len/zero", "raw", Bits().stored(b"", final=True, nlen=0x0000).value())
    for k in range(1, 6):
        b = Bits().fixed(lits(b"u" * k)).stored(b"abc", final=True, nlen=0x1234)
        add(f"stored_len/after_fixed{k}", "raw", b.value())
    add("stored_len/second", "raw", Bits().stored(b"12345").stored(b"67", True, 0).value())
    # Literal/length symbols 286, 287; distance symbols 30, 31.
    for sym in (286, 287):
        add(f"lit{sym}/first", "raw", Bits().fixed([("S", sym)], final=True).value())
        add(f"lit{sym}/after6", "raw", Bits().fixed(six + [("S", sym)], final=True).value())
    for dsym in (30, 31):
        add(f"dist{dsym}", "raw", Bits().fixed(six + [("S", 257), ("D", dsym)],
                                                  final=True).value())
        add(f"dist{dsym}/len_extra", "raw",
            Bits().fixed(six + [("S", 270), ("X", 3, 2), ("D", dsym)], final=True).value())
    # Distances beyond the bytes produced; the largest legal ones are not errors.
    add("too_far/7of6", "raw", Bits().fixed(six + [("M", 3, 7)], final=True).value())
    add("too_far/first", "raw", Bits().fixed([("M", 3, 1)], final=True).value())
    add("not_too_far/6of6", "raw", Bits().fixed(six + [("M", 10, 6)], final=True).value())
    add("too_far/after_copy", "raw",
        Bits().fixed(six + [("M", 10, 6), ("M", 3, 17)], final=True).value())
    add("not_too_far/16of16", "raw",
        Bits().fixed(six + [("M", 10, 6), ("M", 3, 16)], final=True).value())
    hist = _casegen.incompressible(8, 32767)
    add("too_far/32768of32767", "raw",
        Bits().stored(hist).fixed([("M", 258, 32768)], final=True).value())
    add("not_too_far/32767of32767", "raw",
        Bits().stored(hist).fixed([("M", 258, 32767)], final=True).value())
    add("too_far/stored_then_gap", "raw",
        Bits().stored(b"0123").fixed([("M", 5, 4), ("M", 3, 10)], final=True).value())
    # zlib header faults.
    add("zlib/cm7", "zlib", bytes([0x77, 0x85]) + z[2:])
    add("zlib/cinfo8", "zlib", bytes([0x88, 0x1C]) + z[2:])
    add("zlib/fcheck", "zlib", bytes([z[0], z[1] ^ 1]) + z[2:])
    add("zlib/one_byte_bad", "zlib", b"\x79")
    add("zlib/one_byte_good", "zlib", b"\x78")
    add("zlib/fdict", "zlib", bytes([0x78, 0xBB]) + b"\x00\x00\x00\x01" + z[2:])
    add("zlib/adler", "zlib", z[:-1] + bytes([z[-1] ^ 0x40]))
    add("zlib/adler_msb", "zlib", z[:-4] + bytes([z[-4] ^ 0x80]) + z[-3:])
    # gzip header faults.
    add("gzip/id1", "gzip", b"\x1e" + g[1:])
    add("gzip/id2", "gzip", g[:1] + b"\x8a" + g[2:])
    add("gzip/cm", "gzip", g[:2] + b"\x07" + g[3:])
    for bit in (5, 6, 7):
        add(f"gzip/flg_bit{bit}", "gzip", g[:3] + bytes([1 << bit]) + g[4:])
    hcrc_hdr = gzip_header(flags=GZ_FHCRC | GZ_FNAME, name=b"file.txt")
    bad = hcrc_hdr[:-2] + bytes([hcrc_hdr[-2] ^ 4, hcrc_hdr[-1]])
    add("gzip/hcrc", "gzip", bad + r + struct.pack("<II", zlib.crc32(plain), len(plain)))
    add("gzip/crc", "gzip", g[:-8] + bytes([g[-8] ^ 1]) + g[-7:])
    add("gzip/isize", "gzip", g[:-1] + bytes([g[-1] ^ 1]))
    add("gzip/crc_and_isize", "gzip", g[:-8] + bytes([g[-8] ^ 1]) + g[-7:-1] +
        bytes([g[-1] ^ 1]))
    add("gzip/crc_isize_cut", "gzip", g[:-8] + bytes([g[-8] ^ 1]) + g[-7:-2])
    # Truncation.
    add("trunc/empty_raw", "raw", b"")
    add("trunc/empty_zlib", "zlib", b"")
    add("trunc/empty_gzip", "gzip", b"")
    add("trunc/raw_half", "raw", r[:len(r) // 2])
    add("trunc/zlib_trailer", "zlib", z[:-2])
    add("trunc/gzip_header", "gzip", g[:7])
    add("trunc/stored_payload", "raw", Bits().stored(b"abcdefgh", final=True).value()[:9])
    add("trunc/nonfinal_end", "raw", Bits().fixed(six).value())
    # Bytes after the end of the stream are not read into the output.
    add("trailing/gzip", "gzip", g + b"\x00garbage")
    add("trailing/raw", "raw", r + bytes(100))
    add("trailing/zlib", "zlib", z + b"\xff" * 33)
    return out
