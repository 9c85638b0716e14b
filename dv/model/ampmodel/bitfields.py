"""Little-endian packing of fixed-layout records (packed SystemVerilog structs).

A record of N bytes is an integer of 8*N bits; byte i is bits [8i+7:8i]. Each field is given by
its least significant bit and its width, as in the amp_pkg struct declarations.
"""

from typing import Dict, Iterable, Tuple

Field = Tuple[str, int, int]  # (name, lsb, width)


def pack_fields(layout: Iterable[Field], values: Dict[str, int], nbytes: int) -> bytes:
    word = 0
    for name, lsb, width in layout:
        v = int(values[name])
        if v < 0 or v >> width:
            raise ValueError(f"field {name}={v:#x} does not fit in {width} bits")
        word |= v << lsb
    return word.to_bytes(nbytes, "little")


def unpack_fields(layout: Iterable[Field], data: bytes, nbytes: int) -> Dict[str, int]:
    data = bytes(data)
    if len(data) != nbytes:
        raise ValueError(f"expected {nbytes} bytes, got {len(data)}")
    word = int.from_bytes(data, "little")
    return {name: (word >> lsb) & ((1 << width) - 1) for name, lsb, width in layout}


def check_layout(layout: Iterable[Field], nbytes: int) -> None:
    """Fields tile the record exactly (used by the self-tests)."""
    covered = 0
    for _, lsb, width in layout:
        mask = ((1 << width) - 1) << lsb
        if covered & mask:
            raise AssertionError("overlapping fields")
        covered |= mask
    if covered != (1 << (8 * nbytes)) - 1:
        raise AssertionError("fields do not cover the record")
