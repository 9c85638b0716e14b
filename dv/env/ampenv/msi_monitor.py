"""Captures MSI writes: writes to a queue's MSI address."""


class AmpMsiMonitor:
    """Reports every write burst that stores bytes in a queue's 4-byte MSI window.

    The scoreboard checks the data, the byte coverage and the ordering after the record's B
    response. Windows are registered for every configured queue, whether its MSI is enabled or
    not, so that an MSI that should not be sent is seen.
    """

    def __init__(self, mem, sb):
        self.sb = sb
        self.windows = {}
        mem.write_done_listeners.append(self._on_burst)

    def watch(self, q: int, addr: int) -> None:
        self.windows[q] = addr

    def clear(self) -> None:
        self.windows.clear()

    def _on_burst(self, b) -> None:
        for q, w in self.windows.items():
            got = {}
            for addr, data in b.writes:
                for i, v in enumerate(data):
                    if w <= addr + i < w + 4:
                        got[addr + i - w] = v
            if got:
                self.sb.msi_seen(q, b, got)
