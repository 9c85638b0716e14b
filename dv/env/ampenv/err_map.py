"""Error injection: address ranges of host memory that answer SLVERR or DECERR."""

from dataclasses import dataclass

from . import regs


@dataclass
class AmpErrRange:
    lo: int  # first byte address
    hi: int  # one past the last byte address
    resp: int  # regs.SLVERR or regs.DECERR
    read: bool = True
    write: bool = True
    hits: int = 0  # beats answered with the error


class AmpErrMap:
    """Ranges that the host memory answers with an error response.

    A read beat whose bytes overlap a read range returns that response (data zero); a write
    burst with a beat overlapping a write range gets that B response, and its overlapping beats
    are not written. The first matching range wins.
    """

    def __init__(self):
        self.ranges = []

    def add(self, lo: int, size: int, resp: int, read: bool = True, write: bool = True):
        if resp not in (regs.SLVERR, regs.DECERR):
            raise ValueError("error response must be SLVERR or DECERR")
        r = AmpErrRange(lo, lo + size, resp, read, write)
        self.ranges.append(r)
        return r

    def remove(self, r: AmpErrRange) -> None:
        self.ranges.remove(r)

    def clear(self) -> None:
        self.ranges.clear()

    def lookup(self, addr: int, nbytes: int, is_write: bool):
        for r in self.ranges:
            if (r.write if is_write else r.read) and addr < r.hi and r.lo < addr + nbytes:
                r.hits += 1
                return r.resp
        return regs.OKAY
