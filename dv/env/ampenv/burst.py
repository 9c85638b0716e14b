"""One AXI4 burst as the host memory saw it."""

from dataclasses import dataclass, field


@dataclass
class AmpBurst:
    """A read or write burst with its handshake times (picoseconds; None until seen).

    ``t_addr``: AR or AW handshake; ``t_data``: last R beat offered or last W beat taken;
    ``t_resp``: B handshake (writes). ``writes`` lists the (address, bytes) pieces a write
    burst stored, after strobes and error injection.
    """

    is_write: bool
    axid: int
    addr: int
    length: int  # beats
    size: int  # bytes per beat
    t_addr: int
    seq: int
    due: int = 0
    resp: int = 0
    qos: int = 0  # AxQOS
    t_data: int = None
    t_resp: int = None
    writes: list = field(default_factory=list)

    @property
    def start(self) -> int:
        """First byte of the burst's first beat (aligned to the beat size)."""
        return self.addr - self.addr % self.size

    @property
    def end(self) -> int:
        """One past the last byte of the burst."""
        return self.start + self.length * self.size

    def overlaps(self, lo: int, hi: int) -> bool:
        return self.start < hi and lo < self.end
