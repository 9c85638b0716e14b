"""Preset dictionary inputs of the model self-tests and the top-level tests (formats page,
"Preset dictionaries"): dictionaries with sources that reuse their bytes, the match at the
window's distance into D, and raw Deflate streams made of chosen tokens.

Every builder is a pure function of its arguments (seeded ``random.Random``), so a failing case
can be rebuilt from its name.
"""

import random
import zlib
from typing import List, Sequence, Tuple

import casegen
from ampmodel import bitstream, compress
from ampmodel.codes import Huff

WBITS = {0: -15, 1: 15}  # raw, zlib


def dictionary(seed: int, n: int, kind: str = "text") -> bytes:
    """A dictionary of ``n`` bytes of one of casegen's kinds."""
    return casegen.KINDS[kind](seed, n)


def source_from(seed: int, d: bytes, n: int, reuse: float = 0.5) -> bytes:
    """``n`` source bytes in which runs copied from anywhere in ``d`` (lengths 3 to 300) take
    about ``reuse`` of the bytes and casegen text the rest, so that matches reach into D at
    every distance D allows."""
    rng = random.Random(seed)
    filler = casegen.text(seed ^ 0x5EED, n + 64)
    out = bytearray()
    while len(out) < n:
        if d and rng.random() < reuse:
            ln = rng.randint(3, 300)
            at = rng.randrange(len(d))
            out += d[at:at + ln]
        else:
            ln = rng.randint(1, 60)
            at = rng.randrange(len(filler) - ln)
            out += filler[at:at + ln]
    return bytes(out[:n])


def unique_head(seed: int, dlen: int, cfg, tail: int = 258) -> Tuple[bytes, bytes]:
    """(D, S) with ``S`` starting with ``D[0:tail]`` and no position of D but its first in the
    hash bucket of D's position 0, so that S's first position finds D's first byte at distance
    ``dlen`` (a match of ``tail`` bytes when ``tail <= 258``). D's position 0 wins its bank in
    the first prime window (the smallest offset there), and the positions of S's first window
    are served from the same read."""
    if dlen < 8:
        raise ValueError("a dictionary of at least 8 bytes")
    rng = random.Random(seed)
    d = bytearray(rng.getrandbits(8) for _ in range(dlen))
    for _ in range(256):
        h0 = compress.hash3(d[0], d[1], d[2], cfg)
        buf = bytes(d) + bytes(d[:2])
        bad = [p for p in range(1, dlen)
               if compress.hash3(buf[p], buf[p + 1], buf[p + 2], cfg) == h0]
        if not bad:
            break
        for p in bad:
            d[p if p >= 3 else p + 2] = rng.getrandbits(8)
    else:
        raise AssertionError("no dictionary with a unique first bucket found")
    src = bytes(d[:tail]) + casegen.text(seed + 1, 200)
    return bytes(d), src


def raw_stream(tokens: Sequence[tuple], cfg) -> bytes:
    """A raw Deflate stream of one fixed-Huffman block of ``tokens`` and the final empty
    block, by the model's bit writer (tokens may reach into a dictionary)."""
    return bitstream.encode_segment(list(tokens), cfg, last=True, huff=Huff.FIXED)


def zlib_stream(plain: bytes, d: bytes, fmt: int, level: int = 6, strategy: int = 0,
                memlevel: int = 8) -> bytes:
    """Python zlib's compress of ``plain`` with the preset dictionary ``d``: raw (fmt 0) or
    zlib with FDICT and DICTID (fmt 1)."""
    c = zlib.compressobj(level, zlib.DEFLATED, WBITS[fmt], memlevel, strategy, zdict=d)
    return c.compress(plain) + c.flush()


def zlib_inflate(stream: bytes, d: bytes, fmt: int) -> bytes:
    """Python zlib's inflate with the preset dictionary ``d`` (raw: set at the start; zlib:
    given when the stream asks for it)."""
    o = zlib.decompressobj(WBITS[fmt], zdict=d)
    out = o.decompress(stream) + o.flush()
    if not o.eof:
        raise zlib.error("stream did not end")
    return out


def strategies() -> List[int]:
    return [zlib.Z_DEFAULT_STRATEGY, zlib.Z_FILTERED, zlib.Z_HUFFMAN_ONLY, zlib.Z_RLE,
            zlib.Z_FIXED]
