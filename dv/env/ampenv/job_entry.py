"""One posted job as the scoreboard tracks it."""

from dataclasses import dataclass, field
from typing import Optional


@dataclass
class AmpJobEntry:
    """A descriptor posted to a ring, its predicted result and what the design did with it."""

    q: int
    slot: int  # ring index of the descriptor (desc_index of its record)
    desc: object  # ampmodel Descriptor
    expected: object  # ampmodel JobResult
    msi_expected: bool
    seq: int  # position in the queue's posting order
    doorbell: Optional[int] = None  # index of the doorbell write in the register agent
    record: object = None  # ampmodel Completion, once captured
    t_record_ps: Optional[int] = None  # last W beat of the record (visible in memory)
    record_bursts: list = field(default_factory=list)
    written: int = 0  # bit mask of the 64 record bytes written
    msi_burst: object = None
    t_msi_ps: Optional[int] = None

    @property
    def cmpl_addr(self) -> int:
        return self.desc.cmpl_addr

    def record_durable_ps(self) -> Optional[int]:
        """B handshake of the record's last burst, or None while any B is missing."""
        ts = [b.t_resp for b in self.record_bursts]
        if not ts or any(t is None for t in ts):
            return None
        return max(ts)
