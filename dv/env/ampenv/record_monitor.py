"""Captures completion records from the host memory's write bursts."""

from collections import defaultdict

from ampmodel import Completion


class AmpRecordMonitor:
    """Watches the 64-byte record of every pending job.

    Each stored write piece is matched byte by byte to the watched records; a record is
    captured (read back from memory and unpacked with the model's ``Completion``) when all its
    64 bytes have been written since it was armed, at the time of the burst's last W beat. Bytes
    written into a queue's record region that belong to no pending record are reported (a stale
    or duplicated record).
    """

    def __init__(self, mem, sb):
        self.mem = mem
        self.sb = sb
        self.blocks = defaultdict(list)
        self.regions = []
        mem.write_done_listeners.append(self._on_burst)

    def add_region(self, lo: int, size: int, q: int) -> None:
        self.regions.append((lo, lo + size, q))

    def watch(self, entry) -> None:
        a = entry.cmpl_addr
        for blk in range(a // 64, (a + 63) // 64 + 1):
            self.blocks[blk].append(entry)

    def unwatch(self, entry) -> None:
        a = entry.cmpl_addr
        for blk in range(a // 64, (a + 63) // 64 + 1):
            lst = self.blocks.get(blk)
            if lst and entry in lst:
                lst.remove(entry)
                if not lst:
                    del self.blocks[blk]

    def clear(self) -> None:
        self.blocks.clear()

    def _in_region(self, addr: int):
        for lo, hi, q in self.regions:
            if lo <= addr < hi:
                return q
        return None

    def _on_burst(self, b) -> None:
        touched = []
        for addr, data in b.writes:
            stray = []
            for i in range(len(data)):
                a = addr + i
                hit = None
                for e in self.blocks.get(a // 64, ()):
                    if e.cmpl_addr <= a < e.cmpl_addr + 64:
                        hit = e
                        break
                if hit is None:
                    if self._in_region(a) is not None:
                        stray.append(a)
                    continue
                bit = 1 << (a - hit.cmpl_addr)
                if hit.written & bit:
                    self.sb.error(f"record byte {a - hit.cmpl_addr} of queue {hit.q} slot "
                                  f"{hit.slot} written twice")
                hit.written |= bit
                if b not in hit.record_bursts:
                    hit.record_bursts.append(b)
                if hit not in touched:
                    touched.append(hit)
            if stray:
                self.sb.error(f"{len(stray)} bytes from {stray[0]:#x} written in queue "
                              f"{self._in_region(stray[0])}'s record region belong to no pending "
                              f"record (burst at {b.addr:#x}, id {b.axid})")
        for e in touched:
            if e.written == (1 << 64) - 1:
                self.unwatch(e)
                rec = Completion.unpack(self.mem.read(e.cmpl_addr, 64))
                self.sb.record_captured(e, rec, b.t_data)
