"""Stateful decompress jobs with one failing source beat inside a zlib or gzip header or trailer
(dv/tests/top/tb_inflate_hdr_rderr): the streams, the jobs they are split into, the beat that
is answered with an error, and the stimulus facts, all read from the reference model's parse.

A case is a stream (the whole of it, valid for Python's zlib), the job boundaries of the part of
it that is posted (``bounds``, with the ``(first, last)`` flags of each job) and one bad job
whose failing beat starts at its source byte ``start``. The source of the bad job is placed so
that source byte ``start`` begins an AXI beat (read DMA page, "Errors": the full beats before
the failing point, then the error beat); ``start`` may be negative, when the failing beat is
the source's first and holds only its first bytes. The beat carries the job's source bytes
``beat_span(start, beat, src_len)``.

``stimulus_facts`` checks what a case claims by the model's parse (``inflate_stream.inflate_job``
with a trace of every field taken): every source byte of the failing beat belongs to the named
header or trailer field, the bad job's source ends where the case says (inside the header,
after it, inside the trailer or at the stream's end), and, without the error, the model
completes the bad job with ``OK`` and saves a context record when it is not ``last`` (the
outcome that a read error must not give: decompression semantics page, "Completion record of a
decompress job" and "Stateful jobs"). It returns the model's output of the bad job and of its
source cut before the failing beat, the bounds for ``bytes_produced``.
"""

import struct
import zlib
from dataclasses import dataclass
from typing import List, Optional, Tuple

import casegen
import dict_cases as dc
from ampenv import regs
from ampmodel.codes import Fmt, Status
from ampmodel.inflate_stream import inflate_job
from inflate_dynamic import gzip_with_fields
from inflate_streams import check_valid, zlib_stream

HEADER_FIELDS = ("ID1", "ID2", "CM", "FLG", "MTIME_XFL_OS", "XLEN_lo", "XLEN_hi", "EXTRA",
                 "NAME", "COMMENT", "HCRC", "zlib_header", "DICTID")
TRAILER_FIELDS = ("adler32", "crc32", "isize")
BLOCK = "block"  # bytes holding any bit of a Deflate block


@dataclass
class HdrErrCase:
    name: str
    fmt: Fmt
    stream: bytes  # the whole stream
    plain: bytes
    bounds: List[int]  # job boundaries in the stream: job k is stream[bounds[k]:bounds[k + 1]]
    flags: List[Tuple[int, int]]  # (first, last) of each job
    bad: int  # the job with the failing beat
    start: int  # bad job's source byte at which the failing beat begins
    fields: Tuple[str, ...]  # the fields that hold every source byte of the failing beat
    ends_in: str  # the field in which the bad job's source ends ("end": the stream's end)
    resp: int  # regs.SLVERR or regs.DECERR
    dictionary: Optional[bytes] = None  # preset dictionary of the first job (flag_dict)

    @property
    def lo(self) -> int:
        return self.bounds[self.bad]

    @property
    def src_len(self) -> int:
        return self.bounds[self.bad + 1] - self.bounds[self.bad]


def beat_span(start: int, beat: int, n: int) -> Tuple[int, int]:
    """Source bytes [a, b) of a job of ``n`` bytes carried by the beat that begins at ``start``."""
    return max(0, start), min(start + beat, n)


def field_of_bytes(stream: bytes, fmt, dictionary=None) -> List[str]:
    """The field each stream byte belongs to, from the model's parse: a header or trailer field
    name, or BLOCK for a byte that holds any bit of a block; bytes after the stream's end are
    '-'."""
    trace: list = []
    inflate_job(stream, fmt, trace=trace, dictionary=dictionary)
    names = ["-"] * len(stream)
    for name, a, e in trace:
        for i in range(a // 8, -(-e // 8)):
            if name not in HEADER_FIELDS + TRAILER_FIELDS:
                names[i] = BLOCK
            elif names[i] == "-":
                names[i] = name
    return names


def spans(names: List[str], field: str) -> List[Tuple[int, int]]:
    """Maximal runs [lo, hi) of bytes of ``field``."""
    out = []
    i = 0
    while i < len(names):
        if names[i] == field:
            j = i
            while j < len(names) and names[j] == field:
                j += 1
            out.append((i, j))
            i = j
        else:
            i += 1
    return out


def gzip_member(seed: int, plain_bytes: int, extra_len: int, name_len: int,
                comment_len: int) -> Tuple[bytes, bytes]:
    """A gzip member with FTEXT, FHCRC, FEXTRA (one subfield, ``extra_len`` bytes in all),
    FNAME and FCOMMENT of text (``name_len`` and ``comment_len`` bytes before their zero) around
    a level-6 body of ``plain_bytes`` text; checked with Python's zlib."""
    plain = casegen.text(seed, plain_bytes)
    payload = casegen.text(seed + 1, extra_len - 4)
    extra = b"AP" + struct.pack("<H", len(payload)) + payload
    name = casegen.text(seed + 2, name_len).replace(b"\x00", b"_")
    comment = casegen.text(seed + 3, comment_len).replace(b"\x00", b"_")
    raw = zlib_stream(plain, 6, zlib.Z_DEFAULT_STRATEGY, Fmt.RAW)
    s = gzip_with_fields(plain, raw, extra=extra, name=name, comment=comment)
    check_valid(s, plain, Fmt.GZIP, f"gzip member {seed}")
    return s, plain


def _mid(lo: int, hi: int, beat: int, frac: float = 0.5) -> int:
    """A beat start so that [start, start + beat) lies inside [lo, hi), at ``frac`` of the
    room."""
    room = hi - lo - beat
    assert room >= 0, f"a field of {hi - lo} bytes cannot hold a beat of {beat}"
    return lo + int(room * frac)


def cases(beat: int) -> List[HdrErrCase]:
    """Every case of the test for a beat of ``beat`` bytes (server 32, bring-up 16)."""
    S, D = regs.SLVERR, regs.DECERR
    out = []
    # gzip: FEXTRA 200 bytes, FNAME 90 + 1, FCOMMENT 125 + 1, FHCRC: a header of 431 bytes.
    g, gplain = gzip_member(4470, 3000, 200, 90, 125)
    names = field_of_bytes(g, Fmt.GZIP)
    hdr = names.index(BLOCK)
    (ex,), (nm,), (cm,) = spans(names, "EXTRA"), spans(names, "NAME"), spans(names, "COMMENT")
    # The layout the member was built with (fixed part 10, XLEN 2, HCRC 2), as the model parses
    # it; NAME and COMMENT include their zero byte.
    assert (ex, nm, cm, hdr) == ((12, 212), (212, 303), (303, 429), 431), (
        f"gzip header layout {ex}, {nm}, {cm}, {hdr} bytes")
    past = hdr + 500  # a source that ends inside the body, past the header

    def gz(name, field_span, field, src_len, ends_in, resp, frac=0.5):
        out.append(HdrErrCase(f"gzip/{name}", Fmt.GZIP, g, gplain, [0, src_len], [(1, 0)], 0,
                              _mid(*field_span, beat, frac), (field,), ends_in, resp))

    gz("extra", ex, "EXTRA", past, BLOCK, S)
    gz("name", nm, "NAME", past, BLOCK, D)
    gz("comment", cm, "COMMENT", past, BLOCK, S)
    # The source cut inside the header, the failing beat before the cut.
    gz("name/cut_in_comment", nm, "NAME", (cm[0] + cm[1]) // 2, "COMMENT", D)
    gz("extra/cut_in_extra", (ex[0], (ex[0] + ex[1]) // 2), "EXTRA", (ex[0] + ex[1]) // 2 + 30,
       "EXTRA", S, frac=0.25)
    # zlib: the first beat holds only the two header bytes.
    zplain = casegen.text(4471, 2500)
    z = zlib_stream(zplain, 6, zlib.Z_DEFAULT_STRATEGY, Fmt.ZLIB)
    check_valid(z, zplain, Fmt.ZLIB, "zlib stream")
    out.append(HdrErrCase("zlib/header", Fmt.ZLIB, z, zplain, [0, 300], [(1, 0)], 0, 2 - beat,
                          ("zlib_header",), BLOCK, D))
    # zlib with FDICT: the first job ends after DICTID, whose beat fails (after D is loaded).
    d = dc.dictionary(4472, 1500, "text")
    fplain = dc.source_from(4473, d, 2000, reuse=0.6)
    f = dc.zlib_stream(fplain, d, Fmt.ZLIB)
    if dc.zlib_inflate(f, d, Fmt.ZLIB) != fplain:
        raise AssertionError("FDICT stream: zlib does not give the plain bytes")
    out.append(HdrErrCase("zlib/fdict/dictid", Fmt.ZLIB, f, fplain, [0, 6], [(1, 0)], 0, 2,
                          ("DICTID",), "DICTID", S, dictionary=d))
    # Trailers: a stream over two jobs; the second holds the end of the final block and the
    # trailer (part of it without last; all of it with last), its failing beat the trailer's.
    tg, tgplain = gzip_member(4474, 2500, 8, 4, 4)
    for fmt, s, plain, field, part, last, resp in (
            (Fmt.ZLIB, z, zplain, "adler32", 2, False, S),
            (Fmt.GZIP, tg, tgplain, "crc32", 6, False, D),
            (Fmt.ZLIB, z, zplain, "adler32", 4, True, D),
            (Fmt.GZIP, tg, tgplain, "crc32", 8, True, S)):
        names = field_of_bytes(s, fmt)
        t0 = names.index(field)
        held = ("adler32",) if fmt == Fmt.ZLIB else ("crc32", "isize")
        cut = t0 // 2
        end = t0 + part
        ends_in = "end" if last else names[end - 1]
        tag = "last" if last else "not_last"
        out.append(HdrErrCase(f"{fmt.name.lower()}/trailer/{tag}", fmt, s, plain,
                              [0, cut, end], [(1, 0), (0, int(last))], 1, t0 - cut, held,
                              ends_in, resp))
    return out


def stimulus_facts(c: HdrErrCase, beat: int):
    """Check the case against the model's parse; returns (the model's output of the bad job,
    of its source before the failing beat, the context record the job before it saves)."""
    names = field_of_bytes(c.stream, c.fmt, c.dictionary)
    a, b = beat_span(c.start, beat, c.src_len)
    assert a < b, f"{c.name}: the failing beat holds no source byte"
    held = set(names[c.lo + a:c.lo + b])
    assert held <= set(c.fields) and names[c.lo + a] == c.fields[0], (
        f"{c.name}: the failing beat holds {sorted(held)}, not only {c.fields}")
    hi = c.bounds[c.bad + 1]
    last = c.flags[c.bad][1]
    if c.ends_in == "end":
        assert hi == len(c.stream) and last, f"{c.name}: the job does not end the stream"
    else:
        assert hi < len(c.stream) and names[hi - 1] == c.ends_in, (
            f"{c.name}: the job's source ends in {names[hi - 1]}, not {c.ends_in}")
    if c.fields[0] in TRAILER_FIELDS:
        last_block = max(i for i, n in enumerate(names) if n == BLOCK)
        assert c.lo <= last_block < hi, f"{c.name}: the final block does not end in the job"
    # The model over the posted jobs, without the error.
    rec = None
    for k in range(len(c.bounds) - 1):
        first, lst = c.flags[k]
        src = c.stream[c.bounds[k]:c.bounds[k + 1]]
        dict_k = c.dictionary if k == 0 else None
        r, saved = inflate_job(src, c.fmt, first=bool(first), last=bool(lst), record=rec,
                               dictionary=dict_k)
        if k == c.bad:
            assert r.status == Status.OK, f"{c.name}: the model gives {r.status.name}"
            assert (saved is not None) == (not lst), (
                f"{c.name}: the model {'saves no' if saved is None else 'saves a'} record")
            p, _ = inflate_job(src[:a], c.fmt, first=bool(first), last=False, record=rec,
                               dictionary=dict_k)
            assert p.status == Status.OK, f"{c.name}: the prefix gives {p.status.name}"
            return r.output, p.output, rec
        assert r.status == Status.OK and saved is not None, f"{c.name}: job {k} saves nothing"
        rec = saved
    raise AssertionError(f"{c.name}: no bad job")
