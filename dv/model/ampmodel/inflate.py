"""Inflate of one stateless decompress job (flags first and last), as the decompression
semantics page defines it: ``inflate(src, fmt, dst_cap)``.

The result gives the output, bytes consumed, status, error code and the bit offset of the first
bad symbol or field; bit ``8*i + k`` of the source is bit ``k`` of byte ``i``. The decoding is
``inflate_stream``'s field-by-field decoder (the same one that runs stateful jobs), with its
readings of the specification listed there. Stored, fixed and dynamic blocks are decoded.
"""

from typing import Optional

from .inflate_stream import InflateResult, inflate_job

__all__ = ["InflateResult", "inflate"]


def inflate(src: bytes, fmt: int, dst_cap: Optional[int] = None,
            allow_dynamic: bool = True) -> InflateResult:
    """Predicted result of a stateless decompress job over the source bytes ``src``.

    ``allow_dynamic`` is kept for callers of the earlier release's interface; dynamic blocks
    are part of the specification and always decoded (False is refused).
    """
    if not allow_dynamic:
        raise ValueError("dynamic blocks are always decoded")
    return inflate_job(src, fmt, dst_cap)[0]
