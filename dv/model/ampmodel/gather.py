"""Gather list entry (amp_pkg::gather_entry_t, 16 bytes, little-endian)."""

from dataclasses import asdict, dataclass
from typing import Iterable, List, Tuple

from .bitfields import pack_fields, unpack_fields
from .codes import GATHER_ENTRY_BYTES

GATHER_LAYOUT = (
    ("addr", 0, 64),
    ("len", 64, 32),
    ("rsvd", 96, 32),
)


@dataclass
class GatherEntry:
    addr: int = 0
    len: int = 0
    rsvd: int = 0

    def pack(self) -> bytes:
        return pack_fields(GATHER_LAYOUT, asdict(self), GATHER_ENTRY_BYTES)

    @classmethod
    def unpack(cls, data: bytes) -> "GatherEntry":
        return cls(**unpack_fields(GATHER_LAYOUT, data, GATHER_ENTRY_BYTES))


def pack_gather_list(entries: Iterable[Tuple[int, int]]) -> bytes:
    """Bytes of a gather list from (address, length) pairs."""
    return b"".join(GatherEntry(a, n).pack() for a, n in entries)


def unpack_gather_list(data: bytes, count: int) -> List[GatherEntry]:
    n = GATHER_ENTRY_BYTES
    return [GatherEntry.unpack(data[i * n:(i + 1) * n]) for i in range(count)]
