"""Self-tests of codes, configurations, descriptor, completion and gather packing."""

import os
import random
import re

import pytest

from ampmodel.bitfields import check_layout
from ampmodel.codes import Err, Fmt, Huff, Level, Opcode, Status
from ampmodel.completion import CMPL_LAYOUT, Completion
from ampmodel.config import Config
from ampmodel.descriptor import DESC_LAYOUT, Descriptor
from ampmodel.gather import GATHER_LAYOUT, GatherEntry, pack_gather_list

PKG = os.path.join(os.path.dirname(__file__), "..", "..", "..", "rtl", "pkg", "amp_pkg.sv")


def _pkg_text():
    with open(PKG, encoding="utf-8") as f:
        return f.read()


def _enum_values(text, typename):
    m = re.search(r"typedef enum logic \[\d+:0\] \{([^{}]*)\}\s*" + typename + ";", text, re.S)
    assert m, typename
    out = {}
    for name, base, val in re.findall(r"(\w+)\s*=\s*\d+'([hd])([0-9A-Fa-f]+)", m.group(1)):
        out[name] = int(val, 16 if base == "h" else 10)
    return out


def test_status_matches_pkg():
    vals = _enum_values(_pkg_text(), "status_e")
    assert {k[3:]: v for k, v in vals.items()} == {s.name: s.value for s in Status}


def test_err_matches_pkg():
    vals = _enum_values(_pkg_text(), "err_e")
    assert {k[4:]: v for k, v in vals.items()} == {e.name: e.value for e in Err}


def test_opcode_fmt_level_huff_match_pkg():
    text = _pkg_text()
    for typename, prefix, cls in (("opcode_e", "OP_", Opcode), ("fmt_e", "FMT_", Fmt),
                                  ("level_e", "LVL_", Level), ("huff_e", "HUFF_", Huff)):
        vals = _enum_values(text, typename)
        assert {k[len(prefix):]: v for k, v in vals.items()} == {e.name: e.value for e in cls}


def _pkg_int(text, name):
    m = re.search(r"localparam int unsigned " + name + r"\s*=\s*(\d+);", text)
    assert m, name
    return int(m.group(1))


@pytest.mark.parametrize("cfg,prefix", [(Config.server(), "SRV_"), (Config.bringup(), "BU_")])
def test_config_matches_pkg(cfg, prefix):
    text = _pkg_text()
    for field in ("num_clanes", "clane_bytes", "num_ilanes", "num_queues", "axi_data_w",
                  "hash_banks", "hash_buckets", "cwin_bytes", "tokbuf_depth", "rd_outstanding",
                  "wr_outstanding", "num_counters", "trace_depth"):
        assert getattr(cfg, field) == _pkg_int(text, prefix + field.upper()), field
    assert cfg.dcache_entries == _pkg_int(text, "DCACHE_ENTRIES")


def test_layouts_tile_records():
    check_layout(DESC_LAYOUT, 64)
    check_layout(CMPL_LAYOUT, 64)
    check_layout(GATHER_LAYOUT, 16)


def test_descriptor_pack_known_bytes():
    d = Descriptor(opcode=Opcode.COMPRESS, fmt=Fmt.GZIP, level=Level.DEFAULT, huff=Huff.AUTO,
                   lanes=4, flag_first=1, flag_gather=1, job_id=0x11223344,
                   src_addr=0x40_0000_0000, dst_addr=0x40_2000_0000, src_len=524288,
                   dst_cap=589824, cmpl_addr=0x40_3000_0040, ctx_addr=0x0102030405,
                   prime=32768, gather_cnt=0xABCD)
    b = d.pack()
    assert len(b) == 64
    # word 0: opcode 1 | fmt 2<<4 | level 1<<6 | huff 2<<8 | lanes 4<<10 | first<<16 | gather<<19
    w0 = 1 | (2 << 4) | (1 << 6) | (2 << 8) | (4 << 10) | (1 << 16) | (1 << 19)
    assert b[0:4] == w0.to_bytes(4, "little")
    assert b[4:8] == bytes([0x44, 0x33, 0x22, 0x11])
    assert b[8:16] == (0x40_0000_0000).to_bytes(8, "little")
    assert b[16:24] == (0x40_2000_0000).to_bytes(8, "little")
    assert b[24:28] == (524288).to_bytes(4, "little")
    assert b[28:32] == (589824).to_bytes(4, "little")
    assert b[32:40] == (0x40_3000_0040).to_bytes(8, "little")
    assert b[40:48] == (0x0102030405).to_bytes(8, "little")
    assert b[48:52] == (32768).to_bytes(4, "little")
    assert b[52:54] == bytes([0xCD, 0xAB])
    assert b[54:64] == bytes(10)
    assert Descriptor.unpack(b) == d


def test_descriptor_roundtrip_random():
    rng = random.Random(1)
    for _ in range(500):
        raw = bytes(rng.getrandbits(8) for _ in range(64))
        assert Descriptor.unpack(raw).pack() == raw


def test_completion_known_bytes_and_roundtrip():
    c = Completion(status=Status.DATA_ERR, err=Err.DIST_TOO_FAR, queue=9, job_id=0x2A,
                   bytes_consumed=100, bytes_produced=200, checksum=0xDEADBEEF,
                   desc_index=0x1234, err_bit_offset=0x1_0000_0003, start_cycle=5,
                   end_cycle=0x0102030405060708)
    b = c.pack()
    assert b[0:4] == bytes([0x07, 0x34, 0x09, 0x80])
    assert b[4:8] == bytes([0x2A, 0, 0, 0])
    assert b[8:12] == (100).to_bytes(4, "little")
    assert b[12:16] == (200).to_bytes(4, "little")
    assert b[16:20] == bytes([0xEF, 0xBE, 0xAD, 0xDE])
    assert b[20:22] == bytes([0x34, 0x12])
    assert b[22:24] == bytes(2)
    assert b[24:32] == (0x1_0000_0003).to_bytes(8, "little")
    assert b[32:40] == (5).to_bytes(8, "little")
    assert b[40:48] == (0x0102030405060708).to_bytes(8, "little")
    assert b[48:64] == bytes(16)
    u = Completion.unpack(b)
    assert u == c and u.status is Status.DATA_ERR and u.err is Err.DIST_TOO_FAR
    assert u.reserved_zero()
    rng = random.Random(2)
    for _ in range(200):
        raw = bytes(rng.getrandbits(8) for _ in range(64))
        assert Completion.unpack(raw).pack() == raw


def test_gather_pack():
    e = GatherEntry(addr=0x1122334455, len=0x1000)
    b = e.pack()
    assert b == (0x1122334455).to_bytes(8, "little") + (0x1000).to_bytes(4, "little") + bytes(4)
    assert GatherEntry.unpack(b) == e
    assert pack_gather_list([(1, 2), (3, 4)]) == GatherEntry(1, 2).pack() + GatherEntry(3, 4).pack()


def _good_compress():
    return Descriptor.compress(src_addr=0x1000, src_len=100, dst_addr=0x2000, dst_cap=200,
                               cmpl_addr=0x3000)


def _good_decompress():
    return Descriptor.decompress(src_addr=0x1000, src_len=100, dst_addr=0x2000, dst_cap=200,
                                 cmpl_addr=0x3000, ctx_addr=0x4000)


INV = Status.INVALID_DESC


@pytest.mark.parametrize("cfg", [Config.server(), Config.bringup()])
def test_validate_single_faults(cfg):
    ok = (Status.OK, Err.NONE)
    assert _good_compress().validate(cfg) == ok
    assert _good_decompress().validate(cfg) == ok
    assert Descriptor.nop(cmpl_addr=0x3000).validate(cfg) == ok
    c = _good_compress()
    cases = [
        (c.copy(opcode=3), Err.BAD_OPCODE),
        (c.copy(opcode=15), Err.BAD_OPCODE),
        (c.copy(rsvd_hi=1), Err.RSVD_NONZERO),
        (c.copy(rsvd_lo=4), Err.RSVD_NONZERO),
        (c.copy(rsvd=1 << 79), Err.RSVD_NONZERO),
        (c.copy(src_addr=1 << 48), Err.BAD_ADDRESS),
        (c.copy(dst_addr=1 << 63), Err.BAD_ADDRESS),
        (c.copy(cmpl_addr=0xFFFF << 48), Err.BAD_ADDRESS),
        (c.copy(fmt=3), Err.BAD_FORMAT),
        (c.copy(level=3), Err.BAD_LEVEL),
        (c.copy(huff=3), Err.BAD_HUFF),
        (c.copy(lanes=3), Err.BAD_LANES),
        (c.copy(lanes=5), Err.BAD_LANES),
        (c.copy(lanes=7), Err.BAD_LANES),
        (c.copy(prime=32769), Err.BAD_PRIME),
        (c.copy(prime=0xFFFFFFFF), Err.BAD_PRIME),
        (c.copy(flag_gather=1, gather_cnt=0), Err.BAD_GATHER),
    ]
    for d, err in cases:
        assert d.validate(cfg) == (INV, err), (d, err)
    # Legal edge values.
    for d in (c.copy(prime=32768), c.copy(lanes=0), c.copy(lanes=4), c.copy(lanes=2),
              c.copy(huff=2), c.copy(level=1), c.copy(level=2), c.copy(fmt=2),
              c.copy(src_addr=(1 << 48) - 1), c.copy(flag_gather=1, gather_cnt=0, src_len=0),
              c.copy(flag_gather=1, gather_cnt=1), c.copy(ctx_addr=(1 << 48) - 1),
              c.copy(ctx_addr=1 << 48),  # ctx_addr is a decompress field
              c.copy(flag_first=1, flag_last=0), c.copy(gather_cnt=0xFFFF)):
        assert d.validate(cfg) == (Status.OK, Err.NONE), d


def test_validate_decompress_ignores_compress_fields():
    d = _good_decompress()
    for e in (d.copy(level=3), d.copy(huff=3), d.copy(lanes=7), d.copy(prime=1 << 31)):
        assert e.validate() == (Status.OK, Err.NONE)
    assert d.copy(ctx_addr=1 << 48).validate() == (INV, Err.BAD_ADDRESS)
    assert d.copy(fmt=1, fmt_hi=1).validate() == (INV, Err.BAD_FORMAT)
    assert d.copy(fmt=0, fmt_hi=1).validate() == (INV, Err.BAD_FORMAT)  # no Zstandard decoder
    assert d.copy(fmt=3, flag_first=0).validate() == (INV, Err.LZ4_OPTION)
    assert d.copy(flag_gather=1).validate() == (INV, Err.BAD_GATHER)
    assert d.copy(rsvd_lo=1).validate() == (INV, Err.RSVD_NONZERO)


def test_validate_nop_checks_opcode_only():
    n = Descriptor.nop(cmpl_addr=0x3000)
    bad = n.copy(fmt=3, level=3, huff=3, lanes=7, prime=1 << 20, rsvd=5, rsvd_hi=1, rsvd_lo=1,
                 src_addr=1 << 63, cmpl_addr=1 << 50, flag_gather=1)
    assert bad.validate() == (Status.OK, Err.NONE)


def test_validate_order():
    c = _good_compress()
    # Every later fault is masked by an earlier one.
    faults = [("opcode", 9, Err.BAD_OPCODE), ("rsvd", 1, Err.RSVD_NONZERO),
              ("src_addr", 1 << 50, Err.BAD_ADDRESS), ("fmt", 3, Err.BAD_FORMAT),
              ("level", 3, Err.BAD_LEVEL), ("huff", 3, Err.BAD_HUFF), ("lanes", 3, Err.BAD_LANES),
              ("prime", 40000, Err.BAD_PRIME), ("flag_gather", 1, Err.BAD_GATHER)]
    for k in range(len(faults)):
        d = c.copy(**{name: v for name, v, _ in faults[k:]})
        assert d.validate() == (INV, faults[k][2]), k
