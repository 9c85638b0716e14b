"""Length-limited canonical Huffman codes (compression algorithm page, "Huffman codes of a block").

The code lengths are a function of the frequencies only:

1. sort the used symbols by ``(f[s], s)``;
2. fewer than two used symbols: two one-bit codes (the used one, or 0 and 1, and a partner);
3. Huffman tree by two queues (leaves in sort order, internal nodes first in first out; on
   equal weight the leaf is taken), giving ``bl_count[d]``, the leaves per depth;
4. length limit by the procedure of ITU-T T.81, Annex K, Figure K.3 on ``bl_count``;
5. lengths assigned from ``bl_count``, longest first, to the symbols in sort order;
6. canonical codes of RFC 1951, section 3.2.2.
"""

from typing import List, Sequence, Tuple


def sort_symbols(freqs: Sequence[int]) -> List[int]:
    """Used symbols (``f > 0``) in ascending order of ``(f[s], s)``."""
    return sorted((s for s, f in enumerate(freqs) if f > 0), key=lambda s: (freqs[s], s))


def tree_bl_count(freqs: Sequence[int], order: Sequence[int]) -> List[int]:
    """Leaves per depth of the two-queue Huffman tree over ``order`` (at least two symbols).

    Returns ``bl_count`` indexed by depth, ``len = DMAX + 1``.
    """
    m = len(order)
    if m < 2:
        raise ValueError("the tree needs at least two leaves")
    # Nodes 0 .. m-1 are the leaves in sort order; m .. 2m-2 the internal nodes in creation order.
    weight = [freqs[s] for s in order] + [0] * (m - 1)
    parent = [0] * (2 * m - 1)
    a = 0  # head of queue A (leaves)
    b = m  # head of queue B (internal nodes); nxt is its tail
    nxt = m

    def take() -> int:
        nonlocal a, b
        if a < m and (b >= nxt or weight[a] <= weight[b]):
            a += 1
            return a - 1
        b += 1
        return b - 1

    for _ in range(m - 1):
        x = take()
        y = take()
        weight[nxt] = weight[x] + weight[y]
        parent[x] = nxt
        parent[y] = nxt
        nxt += 1
    root = 2 * m - 2
    depth = [0] * (2 * m - 1)
    for node in range(root - 1, -1, -1):  # parents are created after their children
        depth[node] = depth[parent[node]] + 1
    dmax = max(depth[:m])
    bl_count = [0] * (dmax + 1)
    for leaf in range(m):
        bl_count[depth[leaf]] += 1
    return bl_count


def limit_bl_count(bl_count: Sequence[int], lmax: int) -> List[int]:
    """``bl_count`` limited to ``lmax`` (ITU-T T.81, Annex K, Figure K.3, without the
    reserved-code step, so the code stays complete). Returns a list of length ``lmax + 1``."""
    bc = list(bl_count) + [0] * max(0, lmax + 1 - len(bl_count))
    dmax = len(bl_count) - 1
    for i in range(dmax, lmax, -1):
        while bc[i] > 0:
            j = i - 2
            while bc[j] == 0:
                j -= 1
            if j < 1:
                raise AssertionError("length limit found no shallower leaf")
            bc[i] -= 2
            bc[i - 1] += 1
            bc[j + 1] += 2
            bc[j] -= 1
    return bc[:lmax + 1]


def code_lengths(freqs: Sequence[int], lmax: int) -> List[int]:
    """Code length of every symbol of an alphabet with frequencies ``freqs``."""
    n = len(freqs)
    lengths = [0] * n
    order = sort_symbols(freqs)
    m = len(order)
    if m == 0:
        lengths[0] = 1
        lengths[1] = 1
        return lengths
    if m == 1:
        s = order[0]
        lengths[s] = 1
        lengths[1 if s == 0 else 0] = 1
        return lengths
    bc = limit_bl_count(tree_bl_count(freqs, order), lmax)
    k = 0
    for length in range(lmax, 0, -1):
        for _ in range(bc[length]):
            lengths[order[k]] = length
            k += 1
    if k != m:
        raise AssertionError("bl_count does not add up to the used symbols")
    return lengths


def canonical_codes(lengths: Sequence[int]) -> List[int]:
    """Canonical code of every symbol (RFC 1951, section 3.2.2); 0 for unused symbols. The code's
    most significant bit is bit ``length - 1``."""
    maxlen = max(lengths) if lengths else 0
    bl_count = [0] * (maxlen + 1)
    for n in lengths:
        if n:
            bl_count[n] += 1
    next_code = [0] * (maxlen + 1)
    code = 0
    for bits in range(1, maxlen + 1):
        code = (code + bl_count[bits - 1]) << 1
        next_code[bits] = code
    codes = [0] * len(lengths)
    for s, n in enumerate(lengths):
        if n:
            codes[s] = next_code[n]
            next_code[n] += 1
    return codes


def kraft_sum(lengths: Sequence[int], lmax: int = 15) -> Tuple[int, int]:
    """Kraft sum of the used lengths as a fraction ``(numerator, 2**lmax)``; a complete code
    gives ``numerator == 2**lmax``."""
    return sum(1 << (lmax - n) for n in lengths if n), 1 << lmax


def check_code(lengths: Sequence[int], codes: Sequence[int], lmax: int) -> List[str]:
    """Problems of a code table: lengths over ``lmax``, an incomplete or oversubscribed code,
    codes that are not the canonical ones, or codes that are prefixes of each other."""
    out = []
    if any(n < 0 or n > lmax for n in lengths):
        out.append(f"a length outside 0..{lmax}")
        return out
    num, den = kraft_sum(lengths, lmax)
    if num != den:
        out.append(f"Kraft sum {num}/{den}, not 1")
    if list(codes) != canonical_codes(lengths):
        out.append("codes are not the canonical codes of the lengths")
    used = sorted((codes[s] << (lmax - n), s, n) for s, n in enumerate(lengths) if n)
    for (c0, s0, n0), (c1, s1, _) in zip(used, used[1:]):
        if c1 < c0 + (1 << (lmax - n0)):
            out.append(f"code of symbol {s0} is a prefix of, or overlaps, symbol {s1}")
            break
    return out
