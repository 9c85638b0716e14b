"""Transaction-level reference model of Amphora-CDE, written from the specification (doc/)."""

from .codes import Err, Fmt, Huff, Level, Opcode, Status
from .completion import Completion
from .config import Config
from .descriptor import Descriptor
from .gather import GatherEntry, pack_gather_list, unpack_gather_list

__all__ = [
    "Completion",
    "Config",
    "Descriptor",
    "Err",
    "Fmt",
    "GatherEntry",
    "Huff",
    "Level",
    "Opcode",
    "Status",
    "pack_gather_list",
    "unpack_gather_list",
]
