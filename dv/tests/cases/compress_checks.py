"""Checks of compressed output that the top-level compress tests share, written from the
compression algorithm page and independent of the reference model's code.

- ``unlimited_depth(freqs)``: the largest leaf depth ``DMAX`` of the two-queue Huffman tree of the
  page's "Huffman codes of a block", step 3 (before the length limit), so that a test can show
  that its data needs the length limit.
- ``dist_code(d)`` and ``length_code(n)``: RFC 1951 section 3.2.5 symbols of a match.
- ``block_histograms(tokens, tb)``: the page's block cut and symbol frequencies, for directed data
  whose model tokens a test inspects.
"""

from collections import deque
from typing import List, Sequence, Tuple

DIST_BASE = (1, 2, 3, 4, 5, 7, 9, 13, 17, 25, 33, 49, 65, 97, 129, 193, 257, 385, 513, 769, 1025,
             1537, 2049, 3073, 4097, 6145, 8193, 12289, 16385, 24577)
LEN_BASE = (3, 4, 5, 6, 7, 8, 9, 10, 11, 13, 15, 17, 19, 23, 27, 31, 35, 43, 51, 59, 67, 83, 99,
            115, 131, 163, 195, 227, 258)
STORED_MAX = 65535
EOB = 256


def dist_code(d: int) -> int:
    return max(i for i, b in enumerate(DIST_BASE) if b <= d)


def length_code(n: int) -> int:
    if n == 258:
        return 285
    return 257 + max(i for i, b in enumerate(LEN_BASE[:-1]) if b <= n)


def token_bytes(t) -> int:
    return 1 if t[0] == "L" else t[1]


def block_histograms(tokens: Sequence[tuple], tb: int) -> List[Tuple[list, list, int]]:
    """(f_ll, f_d, source bytes) of every block of a segment's tokens ("Blocks")."""
    out = []
    cur = []
    covered = 0
    blocks = []
    for t in tokens:
        n = token_bytes(t)
        if cur and (len(cur) + 1 > tb or covered + n > STORED_MAX):
            blocks.append(cur)
            cur, covered = [], 0
        cur.append(t)
        covered += n
    if cur:
        blocks.append(cur)
    for blk in blocks:
        f_ll = [0] * 286
        f_d = [0] * 30
        nbytes = 0
        for t in blk:
            if t[0] == "L":
                f_ll[t[1]] += 1
            else:
                f_ll[length_code(t[1])] += 1
                f_d[dist_code(t[2])] += 1
            nbytes += token_bytes(t)
        f_ll[EOB] += 1
        out.append((f_ll, f_d, nbytes))
    return out


def unlimited_depth(freqs: Sequence[int]) -> int:
    """``DMAX`` of the two-queue Huffman tree of ``freqs`` (0 for fewer than two symbols)."""
    leaves = sorted((f, s) for s, f in enumerate(freqs) if f > 0)
    if len(leaves) < 2:
        return 0
    a = deque((f, ("leaf", s)) for f, s in leaves)
    b = deque()
    children = {}

    def take():
        if a and (not b or a[0][0] <= b[0][0]):
            return a.popleft()
        return b.popleft()

    for k in range(len(leaves) - 1):
        x = take()
        y = take()
        node = ("node", k)
        children[node] = (x[1], y[1])
        b.append((x[0] + y[0], node))
    depth = 0
    stack = [(b[0][1], 0)]
    while stack:
        n, d = stack.pop()
        if n[0] == "leaf":
            depth = max(depth, d)
        else:
            stack += [(c, d + 1) for c in children[n]]
    return depth
