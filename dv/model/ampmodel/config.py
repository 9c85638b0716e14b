"""Configurations of Amphora-CDE (amp_pkg SRV_* and BU_* constants)."""

from dataclasses import dataclass


@dataclass(frozen=True)
class Config:
    """Top-level parameters of one configuration."""

    num_clanes: int
    clane_bytes: int
    num_ilanes: int
    num_queues: int
    axi_data_w: int
    hash_banks: int
    hash_buckets: int
    cwin_bytes: int
    tokbuf_depth: int
    rd_outstanding: int
    wr_outstanding: int
    num_counters: int
    trace_depth: int
    dcache_entries: int = 16
    name: str = "custom"

    @staticmethod
    def server() -> "Config":
        """Server configuration (amp_top parameter defaults)."""
        return Config(
            num_clanes=4,
            clane_bytes=8,
            num_ilanes=2,
            num_queues=64,
            axi_data_w=256,
            hash_banks=16,
            hash_buckets=4096,
            cwin_bytes=32768,
            tokbuf_depth=16384,
            rd_outstanding=64,
            wr_outstanding=32,
            num_counters=48,
            trace_depth=512,
            name="server",
        )

    @staticmethod
    def bringup() -> "Config":
        """Bring-up configuration (rtl/top/amp_bringup.f)."""
        return Config(
            num_clanes=2,
            clane_bytes=4,
            num_ilanes=1,
            num_queues=4,
            axi_data_w=128,
            hash_banks=4,
            hash_buckets=512,
            cwin_bytes=4096,
            tokbuf_depth=4096,
            rd_outstanding=8,
            wr_outstanding=4,
            num_counters=8,
            trace_depth=256,
            name="bringup",
        )

    @property
    def hash_w(self) -> int:
        """log2 of the bucket count (HASH_W)."""
        return self.hash_buckets.bit_length() - 1

    @property
    def bank_w(self) -> int:
        """log2 of the bank count (BANK_W)."""
        return self.hash_banks.bit_length() - 1

    @property
    def cwin_log2(self) -> int:
        """log2 of the compression window."""
        return self.cwin_bytes.bit_length() - 1

    @property
    def axi_data_bytes(self) -> int:
        return self.axi_data_w // 8

    def __post_init__(self) -> None:
        for name in ("hash_banks", "hash_buckets", "cwin_bytes", "clane_bytes"):
            v = getattr(self, name)
            if v <= 0 or v & (v - 1):
                raise ValueError(f"{name}={v} is not a power of two")
        if self.hash_buckets > 4096:
            raise ValueError("hash_buckets above 4096 exceed the 12-bit hash")
        if self.hash_banks > self.hash_buckets:
            raise ValueError("more banks than buckets")
        if not 256 <= self.cwin_bytes <= 32768:
            raise ValueError("cwin_bytes outside 256..32768")
