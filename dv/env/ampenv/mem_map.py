"""Address plan of the host memory used by the top-level tests (48-bit addresses)."""


class AmpMemMap:
    """Fixed regions per queue, above 4 GiB so that every *_HI register is exercised.

    ring(q): 2 MiB per queue (2^15 descriptors of 64 bytes); records(q): 1 MiB per queue
    (16384 records); msi(q): a 4-byte word, 4-byte but not 64-byte aligned; data: a simple
    bump allocator for job buffers. ``ring_offset`` shifts every ring by a multiple of 64 bytes
    so that rings need not start on a 4 KiB boundary.
    """

    RING_BASE = 0x0012_3400_0000
    RING_STRIDE = 0x0020_0000
    CMPL_BASE = 0x0020_0000_0000
    CMPL_STRIDE = 0x0010_0000
    CMPL_SLOTS = CMPL_STRIDE // 64
    MSI_BASE = 0x0030_0000_0000
    MSI_STRIDE = 0x100
    MSI_OFFSET = 0x14
    DATA_BASE = 0x0040_0000_0000
    DATA_END = 0x0080_0000_0000

    def __init__(self, ring_offset: int = 0):
        if ring_offset % 64:
            raise ValueError("rings are 64-byte aligned")
        self.ring_offset = ring_offset
        self._data_next = self.DATA_BASE

    def ring(self, q: int) -> int:
        return self.RING_BASE + q * self.RING_STRIDE + self.ring_offset

    def records(self, q: int) -> int:
        return self.CMPL_BASE + q * self.CMPL_STRIDE

    def msi(self, q: int) -> int:
        return self.MSI_BASE + q * self.MSI_STRIDE + self.MSI_OFFSET

    def alloc(self, size: int, align: int = 64, offset: int = 0) -> int:
        """A fresh buffer of ``size`` bytes at ``offset`` past an ``align`` boundary."""
        a = -(-self._data_next // align) * align + offset
        self._data_next = a + max(size, 1)
        if self._data_next > self.DATA_END:
            raise MemoryError("test data region exhausted")
        return a
