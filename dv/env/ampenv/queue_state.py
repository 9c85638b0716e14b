"""Software state of one queue ring, as the driver keeps it."""

from collections import deque
from dataclasses import dataclass, field


@dataclass
class AmpQueue:
    q: int
    ring_base: int
    log2size: int
    cmpl_base: int
    msi_addr: int
    msi_data: int
    msi_enable: bool = True
    enable: bool = True
    qclass: int = 0  # QCTRL.CLASS (1: high-priority class)
    weight: int = 0  # QCTRL.WEIGHT (WEIGHT + 1 grants per round)
    drain: bool = False  # QCTRL.DRAIN
    tail: int = 0  # software's QTAIL (index of the next free slot)
    hw_head: int = 0  # QHEAD as last read
    posted: int = 0  # descriptors posted since RING_SIZE was written
    cmpl_next: int = 0  # next record slot of the queue's record region
    pending: deque = field(default_factory=deque)  # jobs whose record is not yet captured
    msi_due: deque = field(default_factory=deque)  # jobs whose MSI is not yet seen
    done: list = field(default_factory=list)

    @property
    def size(self) -> int:
        return 1 << self.log2size

    def slot_addr(self, slot: int) -> int:
        return self.ring_base + 64 * (slot % self.size)
