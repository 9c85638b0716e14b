"""Seeded generators of compress test inputs (text-like, binary, runs, incompressible, mixed).

Every generator is a pure function of (seed, length); the same call always gives the same bytes.
"""

import random
import struct

_SYLLABLES = ("th", "er", "on", "an", "re", "he", "in", "ed", "nd", "ha", "at", "en", "es",
              "of", "or", "nt", "ea", "ti", "to", "it", "st", "io", "le", "is", "ou", "ar",
              "as", "de", "rt", "ve", "a", "e", "i", "o", "u", "s", "t", "m", "p", "c")


def text(seed: int, n: int) -> bytes:
    """English-like words with punctuation and line breaks."""
    rng = random.Random(seed)
    vocab = []
    for _ in range(400):
        w = "".join(rng.choice(_SYLLABLES) for _ in range(rng.randint(1, 4)))
        vocab.append(w.encode())
    out = bytearray()
    while len(out) < n:
        w = rng.choice(vocab[:rng.choice((20, 100, 400))])
        if rng.random() < 0.08:
            w = w.capitalize()
        out += w
        r = rng.random()
        out += b". " if r < 0.05 else b",\n" if r < 0.08 else b" "
    return bytes(out[:n])


def binary(seed: int, n: int) -> bytes:
    """Structured binary: records of little-endian integers, small counters and tags."""
    rng = random.Random(seed)
    out = bytearray()
    counter = rng.getrandbits(16)
    tags = [bytes(rng.getrandbits(8) for _ in range(4)) for _ in range(8)]
    while len(out) < n:
        kind = rng.random()
        if kind < 0.4:
            counter += rng.randint(1, 3)
            out += struct.pack("<IHH", counter, rng.getrandbits(4), 0)
        elif kind < 0.7:
            out += rng.choice(tags) + struct.pack("<f", rng.random())
        elif kind < 0.85:
            out += bytes(rng.randint(1, 24))
        else:
            out += bytes(rng.getrandbits(8) for _ in range(rng.randint(1, 12)))
    return bytes(out[:n])


def runs(seed: int, n: int) -> bytes:
    """Runs of one byte and short repeating patterns, of lengths from 1 to over 1000."""
    rng = random.Random(seed)
    out = bytearray()
    while len(out) < n:
        if rng.random() < 0.6:
            out += bytes([rng.getrandbits(8)]) * rng.choice((1, 3, 7, 40, 258, 259, 300, 1500))
        else:
            pat = bytes(rng.getrandbits(8) for _ in range(rng.randint(2, 15)))
            out += pat * rng.randint(1, 60)
    return bytes(out[:n])


def incompressible(seed: int, n: int) -> bytes:
    """Uniform random bytes."""
    return random.Random(seed).randbytes(n)


def mixed(seed: int, n: int) -> bytes:
    """Stretches of the other kinds, 1 to 8 KiB each."""
    rng = random.Random(seed)
    gens = (text, binary, runs, incompressible)
    out = bytearray()
    while len(out) < n:
        g = rng.choice(gens)
        out += g(rng.getrandbits(32), rng.randint(1024, 8192))
    return bytes(out[:n])


def far_repeat(seed: int, n: int, distance: int) -> bytes:
    """Random bytes with a copy of an earlier stretch exactly ``distance`` bytes back."""
    rng = random.Random(seed)
    out = bytearray(rng.randbytes(n))
    for start in range(distance, n - 300, 997 + distance // 4):
        ln = rng.choice((258, 259, 300, 40))
        for j in range(min(ln, n - start)):
            out[start + j] = out[start + j - distance]
    return bytes(out)


def overlaps(seed: int, n: int) -> bytes:
    """Patterns of period 1..15 repeated, separated by random bytes (overlapping copies)."""
    rng = random.Random(seed)
    out = bytearray()
    while len(out) < n:
        period = rng.randint(1, 15)
        pat = rng.randbytes(period)
        out += pat * rng.randint(2, 40) + rng.randbytes(rng.randint(1, 9))
    return bytes(out[:n])


KINDS = {
    "text": text,
    "binary": binary,
    "runs": runs,
    "incompressible": incompressible,
    "mixed": mixed,
    "overlaps": overlaps,
}


def window_edge(seed: int, win: int, tail: int = 300) -> bytes:
    """258 random bytes, zeros up to offset ``win``, the same 258 bytes again, a random tail.

    The copy at offset ``win`` is a match of 258 at distance exactly ``win``. The random bytes
    hold no zero, so the zero run ends exactly at the copy.
    """
    rng = random.Random(seed)
    rep = bytes(rng.randint(1, 255) for _ in range(258))
    return rep + bytes(win - 258) + rep + bytes(rng.randint(1, 255) for _ in range(tail))
