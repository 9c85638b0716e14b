"""Places in an LZ4 block where the source can be cut, from the reference model's decoder, and a
source buffer placed so that a read burst begins at a chosen byte (dv/tests/top/tb_lz4_src_err).

A cut at byte ``p`` is classified by the model's block decoder (``ampmodel.lz4.decode_block``)
on the first ``p`` bytes of the block, whose result states where the parse stands at that end
(inflate lane page, "LZ4 decoder"):

- ``token``: ``LZ4_END_RULE`` at ``8 * p``: a sequence's match ends at ``p`` and the next token
  would start there;
- ``offset``: ``OK``: the prefix is a complete block, so a literal run ends at ``p`` and the
  offset is next; the run is not empty (the prefix of ``p - 1`` bytes is cut inside it, where
  an empty run would leave a prefix that ends after a match);
- ``literals``: ``LZ4_TRUNCATED`` at the first byte of a literal run that starts at least two
  bytes before ``p`` (so the cut is inside the run, not in an offset, whose cut also gives
  ``LZ4_TRUNCATED``, one byte before ``p``).

Read bursts (read DMA page, "AXI behaviour"): a burst never crosses an ``8 * DATA_BYTES``
boundary, so with source byte ``p`` at such a boundary a burst begins there; with the source
beat-aligned and ``p`` a multiple of ``DATA_BYTES``, an error on that burst's beats delivers
exactly the ``p`` bytes before it (read DMA page, "Errors": the full beats before the failing
point, then the error beat).
"""

from ampmodel.codes import Lz4Err, Status
from ampmodel.lz4 import HISTORY_NEAR, decode_block

KINDS = ("token", "offset", "literals")


def classify(block: bytes, p: int):
    """The kind of the cut at byte ``p`` of ``block`` (one of KINDS), or None."""
    r = decode_block(block[:p], history=HISTORY_NEAR)
    if r.status == Status.OK:
        q = decode_block(block[:p - 1], history=HISTORY_NEAR)
        if p < len(block) and q.err == Lz4Err.LZ4_TRUNCATED:
            return "offset"
        return None
    if r.err == Lz4Err.LZ4_END_RULE and r.err_bit_offset == 8 * p:
        return "token"
    if r.err == Lz4Err.LZ4_TRUNCATED and p - r.err_bit_offset // 8 >= 2:
        return "literals"
    return None


def pick_cut(block: bytes, kind: str, step: int) -> int:
    """The cut of ``kind`` at a multiple of ``step`` in the middle half of the block, nearest
    its middle; fails when there is none (stimulus check)."""
    n = len(block)
    found = [p for p in range(-(-(n // 4) // step) * step, 3 * n // 4, step)
             if classify(block, p) == kind]
    assert found, f"no cut of kind {kind} at a multiple of {step} in the middle of the block"
    return min(found, key=lambda p: abs(p - n // 2))


def place_source(jobs, case, burst_bytes: int, p: int) -> None:
    """Move ``case``'s source to a fresh buffer whose byte ``p`` is at a multiple of
    ``burst_bytes`` (before the job is posted; the descriptor follows)."""
    src = jobs.map.alloc(len(case.data), align=burst_bytes, offset=(-p) % burst_bytes)
    jobs.mem.write(src, case.data)
    jobs.mem.allow_read(src, len(case.data), "job source")
    case.src = src
    case.desc = case.desc.copy(src_addr=src)
