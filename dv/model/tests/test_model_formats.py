"""Self-tests of the format code in the model's validation and job dispatch (formats page,
"Descriptor validation" checks 4, 12 and 13, "LZ4 and Zstandard jobs", "Error codes").

The default build of ``Descriptor.validate`` and ``job.expected_result`` is this release's:
Deflate both ways and LZ4 DECOMPRESS; LZ4 COMPRESS and every Zstandard job are BAD_FORMAT.
An LZ4 DECOMPRESS job that passes validation is predicted by the LZ4 block decoder; its
output is compared with the input of the lz4 package's block and its checksum with zlib.crc32
(independent implementations).
"""

import zlib

import lz4.block
import pytest

from ampmodel import job as J
from ampmodel import lz4 as L
from ampmodel.codes import FMT_CODE_LZ4, FMT_CODE_ZSTD, Err, Fmt, Lz4Err, Opcode, Status
from ampmodel.config import Config
from ampmodel.descriptor import (FORMATS_BUILT, FORMATS_DEFLATE, FORMATS_LZ4, FORMATS_NEXT,
                                 Descriptor)

INV = Status.INVALID_DESC
OK = (Status.OK, Err.NONE)
SRC, DST, CMPL, CTX, DICT = 0x1000, 0x10_0000, 0x20_0000, 0x30_0000, 0x40_0000


def _comp(**kw):
    return Descriptor.compress(SRC, 100, DST, 4096, CMPL, **kw)


def _decomp(**kw):
    return Descriptor.decompress(SRC, 100, DST, 4096, CMPL, ctx_addr=CTX, **kw)


def _code(code):
    return {"fmt": code & 3, "fmt_hi": code >> 2}


def test_built_formats_are_the_default():
    assert FORMATS_BUILT == FORMATS_DEFLATE | {(Opcode.DECOMPRESS, FMT_CODE_LZ4)}
    for code in range(8):
        for op, mk in ((Opcode.COMPRESS, _comp), (Opcode.DECOMPRESS, _decomp)):
            d = mk(**_code(code))
            built = code <= Fmt.GZIP or (code == FMT_CODE_LZ4 and op == Opcode.DECOMPRESS)
            want = OK if built else (INV, Err.BAD_FORMAT)
            assert d.validate() == want, (op, code)
            assert d.validate(None, FORMATS_BUILT) == want, (op, code)


def test_check_13_zstd_option_in_order():
    z = _decomp(**_code(FMT_CODE_ZSTD))
    assert z.validate(None, FORMATS_NEXT) == OK
    # Zstandard COMPRESS is an invalid code whatever the build.
    assert _comp(**_code(FMT_CODE_ZSTD)).validate(None, FORMATS_NEXT) == (INV, Err.BAD_FORMAT)
    for bad in (z.copy(flag_first=0), z.copy(flag_last=0),
                z.copy(flag_dict=1, dict_len=10, dict_addr=DICT)):
        assert bad.validate(None, FORMATS_NEXT) == (INV, Err.ZSTD_OPTION), bad
        # This release's build rejects the format first (check 4).
        assert bad.validate() == (INV, Err.BAD_FORMAT), bad
    # Earlier checks come first: gather (9), dictionary (11).
    assert z.copy(flag_first=0, flag_gather=1).validate(None, FORMATS_NEXT) == (
        INV, Err.BAD_GATHER)
    assert z.copy(flag_first=0, flag_dict=1, dict_len=10, dict_addr=DICT).validate(
        None, FORMATS_NEXT) == (INV, Err.BAD_DICT)
    # Check 13 is not applied to other formats, check 12 not to Zstandard.
    assert _decomp(fmt=Fmt.RAW, first=0).validate(None, FORMATS_NEXT) == OK
    assert z.copy(lanes=4, prime=8, huff=2).validate(None, FORMATS_NEXT) == OK


def test_lz4_option_default_build():
    d = _decomp(**_code(FMT_CODE_LZ4))
    for bad in (d.copy(flag_first=0), d.copy(flag_last=0),
                d.copy(flag_dict=1, dict_len=10, dict_addr=DICT)):
        assert bad.validate() == (INV, Err.LZ4_OPTION), bad
    # LZ4 COMPRESS is not built: BAD_FORMAT (check 4) before its options (check 12).
    c = _comp(**_code(FMT_CODE_LZ4))
    assert c.validate() == (INV, Err.BAD_FORMAT)
    assert c.copy(lanes=4).validate() == (INV, Err.BAD_FORMAT)
    assert c.copy(lanes=4).validate(None, FORMATS_LZ4) == (INV, Err.LZ4_OPTION)


def test_error_codes_defined_once():
    # Lz4Err is a view of Err: the same value for every name, no code of its own.
    for e in Lz4Err:
        assert Err[e.name].value == e.value
    values = [e.value for e in Err]
    assert len(values) == len(set(values))
    assert Err.ZSTD_OPTION == 0x0D
    zstd = [e for e in Err if e.name.startswith("ZSTD_") and e is not Err.ZSTD_OPTION]
    assert [e.value for e in zstd] == list(range(0x60, 0x6C))


def _mem(base, data):
    def read_mem(addr, n):
        assert base <= addr and addr + n <= base + len(data), (addr, n)
        return bytes(data[addr - base:addr - base + n])
    return read_mem


@pytest.mark.parametrize("cfg", [Config.server(), Config.bringup()])
@pytest.mark.parametrize("n", [0, 1, 13, 500, 4000, 32768])
def test_expected_result_routes_lz4_decompress(cfg, n):
    plain = bytes((i * 7 + (i >> 5)) & 0xFF for i in range(n // 2)) + b"text " * (n // 5 + 1)
    plain = plain[:n]
    blk = lz4.block.compress(plain, store_size=False)
    assert lz4.block.decompress(blk, uncompressed_size=max(n, 1)) == plain
    d = Descriptor.decompress(SRC, len(blk), DST, n + 64, CMPL, **_code(FMT_CODE_LZ4))
    r = J.expected_result(d, _mem(SRC, blk), cfg)
    assert (r.status, r.err, r.err_bit_offset) == (Status.OK, Err.NONE, 0)
    assert (r.bytes_consumed, r.bytes_produced) == (len(blk), n)
    assert r.checksum == zlib.crc32(plain)
    assert r.output == plain


def test_expected_result_lz4_errors_and_history():
    cfg = Config.server()
    # Offset zero in the first sequence: token, 4 literals, offset at bytes 5..6.
    blk = bytes([0x40]) + b"ABCD" + (0).to_bytes(2, "little") + bytes([0x50]) + b"EFGHI"
    d = Descriptor.decompress(SRC, len(blk), DST, 64, CMPL, **_code(FMT_CODE_LZ4))
    r = J.expected_result(d, _mem(SRC, blk), cfg)
    assert (r.status, r.err, r.err_bit_offset, r.bytes_consumed, r.bytes_produced) == (
        Status.DATA_ERR, Err.LZ4_OFFSET_ZERO, 40, 0, 4)
    assert r.output == b"ABCD" and r.checksum == zlib.crc32(b"ABCD")
    # An offset above 32,768 inside the output: UNSUPPORTED in this release (no far history),
    # the data with far history (history=65535).
    lits = bytes((i * 37 + 11) & 0xFF for i in range(40000))
    far = (bytes([0xF4]) + L.length_bytes(len(lits) - 15) + lits + (40000).to_bytes(2, "little")
           + bytes([0x50]) + b"VWXYZ")
    d = Descriptor.decompress(SRC, len(far), DST, 50000, CMPL, **_code(FMT_CODE_LZ4))
    r = J.expected_result(d, _mem(SRC, far), cfg)
    off_bit = 8 * (1 + len(L.length_bytes(len(lits) - 15)) + len(lits))
    assert (r.status, r.err, r.err_bit_offset, r.bytes_consumed) == (
        Status.UNSUPPORTED, Err.LZ4_OFFSET_FAR, off_bit, 0)
    r = J.expected_result(d, _mem(SRC, far), cfg, history=L.OFFSET_MAX)
    want = lits + lits[:8] + b"VWXYZ"
    assert lz4.block.decompress(far, uncompressed_size=len(want)) == want
    assert (r.status, r.output, r.checksum) == (Status.OK, want, zlib.crc32(want))
    # Validation first: a stateful LZ4 job is LZ4_OPTION without a source read.
    r = J.expected_result(d.copy(flag_first=0), _mem(0, b""), cfg)
    assert (r.status, r.err) == (INV, Err.LZ4_OPTION)
