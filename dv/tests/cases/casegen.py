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


def text_binary(seed: int, n: int) -> bytes:
    """The requirements' text-and-binary mix: alternating stretches of text-like and structured
    binary data, 1 to 8 KiB each."""
    rng = random.Random(seed)
    out = bytearray()
    gens = (text, binary)
    k = 0
    while len(out) < n:
        out += gens[k % 2](rng.getrandbits(32), rng.randint(1024, 8192))
        k += 1
    return bytes(out[:n])


KINDS["text_binary"] = text_binary

# Lowest distance of each distance code (RFC 1951, section 3.2.5).
DIST_CODE_BASE = (1, 2, 3, 4, 5, 7, 9, 13, 17, 25, 33, 49, 65, 97, 129, 193, 257, 385, 513, 769,
                  1025, 1537, 2049, 3073, 4097, 6145, 8193, 12289, 16385, 24577)


def _bank(b0: int, b1: int, b2: int, hash_w: int, banks: int) -> int:
    """Hash bank of a position (compression algorithm page, "Hash")."""
    h12 = ((b0 << 4) ^ (b1 << 2) ^ b2 ^ (b0 >> 4)) & 0xFFF
    return (h12 ^ (h12 >> hash_w)) & (banks - 1)


def _spread_bytes(rng, out: bytearray, n: int, window: int, hash_w: int, banks: int,
                  seen: set) -> None:
    """Append ``n`` random bytes chosen so that no three bytes repeat and the positions of each
    window of ``window`` bytes (job offsets from 0) fall into different hash banks, where a
    choice allows it. ``seen`` collects the three-byte strings of the stream."""
    for _ in range(n):
        p = len(out) - 2
        c = rng.getrandbits(8)
        if p >= 0:
            w0 = p - p % window
            used = {_bank(out[q], out[q + 1], out[q + 2], hash_w, banks)
                    for q in range(max(w0, 0), p)}
            for _ in range(256):
                if _bank(out[p], out[p + 1], c, hash_w, banks) not in used and \
                        bytes((out[p], out[p + 1], c)) not in seen:
                    break
                c = rng.getrandbits(8)
            seen.add(bytes((out[p], out[p + 1], c)))
        out.append(c)


def distance_stretches(seed: int, cfg, stretches, period_break: int = 7) -> bytes:
    """Matches at chosen distances: ``stretches`` lists ``(distance, count)`` in order of falling
    distance, each distance a multiple of 8 that ``period_break`` does not divide (so that every
    copy sits at the same offset within its window as its source, and the fresh bytes move
    within the period).

    The stream starts with random bytes of the first distance, then runs one stretch per entry:
    each byte copies the byte one distance back, except one fresh byte (a literal) every
    ``period_break`` bytes, so the stretch gives ``count`` matches of ``period_break - 1`` bytes
    at exactly its distance. A stretch copies the bytes before it, which repeat only at larger
    distances, so the nearest earlier position with the same three bytes is exactly one distance
    back. Fresh bytes never repeat an earlier three-byte string (so they start no other match)
    and keep the positions of each window of the configuration (``CLANE_BYTES``) in hash banks
    of their own (so none is dropped); tests check the outcome on the model's tokens.
    """
    rng = random.Random(seed)
    window = cfg.clane_bytes
    out = bytearray()
    seen = set()
    for (d, _), (d2, _) in zip(stretches, stretches[1:]):
        assert d2 < d, "stretches must come in order of falling distance"
    for d, _ in stretches:
        assert d % 8 == 0 and d % period_break, f"distance {d}"
    _spread_bytes(rng, out, stretches[0][0], window, cfg.hash_w, cfg.hash_banks, seen)
    for d, count in stretches:
        for _ in range(count):
            for _ in range(period_break - 1):
                out.append(out[-d])
                seen.add(bytes(out[-3:]))
            out.append(_break_byte(rng, out, d, window, cfg.hash_w, cfg.hash_banks, seen))
            seen.add(bytes(out[-3:]))
    return bytes(out)


def fibonacci_distances(seed: int, cfg, codes: int = 17, period_break: int = 7) -> bytes:
    """Matches whose distance codes occur with Fibonacci counts, for the 15-bit length limit.

    ``codes`` distance codes 7, 8, ... (distances 16, 24, 32, 40, ...: the lowest multiple of 8
    of each code's range that ``period_break`` does not divide) get the counts 1597, 987, ...,
    2, 1, 1 (the least frequent symbol has count 1 and each next one the sum of the two before),
    so that an unlimited Huffman code of the block's distances is ``codes - 1`` bits deep: past
    15 bits from 17 codes on (``distance_stretches`` builds the bytes). About 32 KiB and 11,500
    tokens for 17 codes: one block of the server configuration.
    """
    fib = [1, 1]
    while len(fib) < codes:
        fib.append(fib[-1] + fib[-2])
    dists = []
    for c in range(codes):
        d = 8 * (-(-DIST_CODE_BASE[7 + c] // 8))
        while d % period_break == 0:
            d += 8
        dists.append(d)
    assert all(DIST_CODE_BASE[7 + c] <= d < DIST_CODE_BASE[8 + c] for c, d in enumerate(dists))
    stretches = [(dists[c], fib[codes - 1 - c]) for c in reversed(range(codes))]
    return distance_stretches(seed, cfg, stretches, period_break)


def _break_byte(rng, out: bytearray, d: int, window: int, hash_w: int, banks: int,
                seen: set) -> int:
    """A byte for position ``len(out)`` that differs from the byte ``d`` back, starts no
    three-byte string seen before in any of the three positions whose hash it enters, and where
    a choice allows it keeps those positions in banks of their own within their windows (the
    bytes after it are taken as copies from ``d`` back)."""
    b = len(out)
    ext = bytearray(out) + bytearray(3 * window)
    best = None
    for _ in range(256):
        v = rng.getrandbits(8)
        if v == out[b - d]:
            continue
        ext[b] = v
        for k in range(b + 1, len(ext)):
            ext[k] = ext[k - d]
        new = [bytes(ext[q:q + 3]) for q in (b - 2, b - 1, b)]
        if any(t in seen for t in new) or len(set(new)) < 3:
            continue
        clash = 0
        for q in (b - 2, b - 1, b):
            w0 = q - q % window
            mine = _bank(ext[q], ext[q + 1], ext[q + 2], hash_w, banks)
            clash += sum(1 for r in range(w0, w0 + window)
                         if r != q and _bank(ext[r], ext[r + 1], ext[r + 2], hash_w, banks) == mine)
        if best is None or clash < best[0]:
            best = (clash, v)
        if clash == 0:
            break
    assert best is not None, "no fresh byte found"
    return best[1]


def single_distance(seed: int, cfg, n: int, distance: int = 104) -> bytes:
    """About ``n`` bytes of matches at one distance only (one distance code), each followed by
    one literal (``distance_stretches``)."""
    return distance_stretches(seed, cfg, [(distance, max(1, (n - distance) // 7))])


def edge_match(seed: int, n: int, at: int, distance: int, filler: str = "random") -> bytes:
    """``n`` bytes where position ``at`` starts a copy of the 258 bytes at ``at - distance``.

    The 258 bytes hold no zero and the bytes between the two copies are zero, so the zero run
    ends exactly where the copy starts and no other position shares a hash bucket with the first
    copy's positions by way of the run; the bytes before the first copy and after the second are
    ``filler`` (random, or text).
    """
    assert at >= distance >= 258 and at + 258 <= n
    rng = random.Random(seed)
    rep = bytes(rng.randint(1, 255) for _ in range(258))
    head = at - distance
    gen = incompressible if filler == "random" else text
    before = gen(rng.getrandbits(32), head)
    after = gen(rng.getrandbits(32), n - at - 258)
    # A break byte after the second copy so that the match stops at 258 even if the tail
    # happened to continue the first copy's successor.
    out = bytearray(before + rep + bytes(distance - 258) + rep + after)
    if at + 258 < n and out[at + 258] == out[at + 258 - distance]:
        out[at + 258] ^= 0xFF
    return bytes(out)
