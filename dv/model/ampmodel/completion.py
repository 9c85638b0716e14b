"""Completion record (amp_pkg::cmpl_t, 64 bytes, little-endian)."""

from dataclasses import asdict, dataclass

from .bitfields import pack_fields, unpack_fields
from .codes import CMPL_BYTES, Err, Status

# (name, lsb, width) of every field of cmpl_t, reserved ones included.
CMPL_LAYOUT = (
    ("status", 0, 8),
    ("err", 8, 8),
    ("queue", 16, 8),
    ("rsvd_hdr", 24, 7),
    ("done", 31, 1),
    ("job_id", 32, 32),
    ("bytes_consumed", 64, 32),
    ("bytes_produced", 96, 32),
    ("checksum", 128, 32),
    ("desc_index", 160, 16),
    ("rsvd_22", 176, 16),
    ("err_bit_offset", 192, 64),
    ("start_cycle", 256, 64),
    ("end_cycle", 320, 64),
    ("rsvd_hi", 384, 128),
)


@dataclass
class Completion:
    """One 64-byte completion record; every field of amp_pkg::cmpl_t."""

    status: int = Status.OK
    err: int = Err.NONE
    queue: int = 0
    rsvd_hdr: int = 0
    done: int = 1
    job_id: int = 0
    bytes_consumed: int = 0
    bytes_produced: int = 0
    checksum: int = 0
    desc_index: int = 0
    rsvd_22: int = 0
    err_bit_offset: int = 0
    start_cycle: int = 0
    end_cycle: int = 0
    rsvd_hi: int = 0

    def pack(self) -> bytes:
        return pack_fields(CMPL_LAYOUT, asdict(self), CMPL_BYTES)

    @classmethod
    def unpack(cls, data: bytes) -> "Completion":
        c = cls(**unpack_fields(CMPL_LAYOUT, data, CMPL_BYTES))
        try:
            c.status = Status(c.status)
        except ValueError:
            pass
        try:
            c.err = Err(c.err)
        except ValueError:
            pass
        return c

    def reserved_zero(self) -> bool:
        """Reserved fields read as zero and done is set, as in every written record."""
        return self.done == 1 and not (self.rsvd_hdr or self.rsvd_22 or self.rsvd_hi)


def is_aborted(rec: Completion) -> bool:
    """The record of a job cancelled by a queue abort (register map, "Abort"): status ABORTED
    with error code ABORTED. Its byte counts and checksum are not defined."""
    return int(rec.status) == Status.ABORTED and int(rec.err) == Err.ABORTED
