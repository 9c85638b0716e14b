Compression algorithm
=====================

This page defines, bit for bit, the compressed stream the block produces for a compress job. The
match-search lane, selector, token buffer and encoder implement it; the Python reference model
(``dv/model``) is written from it. Pipelining, stalls and memory latency never change the result:
the definitions below are sequential, and the hardware must give the same tokens and bits.

Notation
--------

- ``S[0 .. N-1]``: the job's source bytes, ``N = src_len``.
- ``W``: bytes per cycle of a lane (``CLANE_BYTES``: 8 server, 4 bring-up).
- ``B``: hash banks (16 server, 4 bring-up); ``H``: buckets per lane, all banks
  (4096 server, 512 bring-up); ``HASH_W = log2(H)``; ``BANK_W = log2(B)``.
- ``WIN``: compression window (``CWIN_BYTES``: 32768 server, 4096 bring-up).
- ``TB``: token buffer half (``TOKBUF_DEPTH``: 16384 server, 4096 bring-up).

Segments
--------

A job runs as one or more segments. Segment ``k`` has the job offsets
``[seg_start, seg_end)`` with ``seg_end = seg_start + seg_len`` and a prime of ``prime_len``
bytes; the lane's first position is ``P0 = seg_start - prime_len``. The lane sees only
``S[P0 .. seg_end-1]``: bytes at or past ``seg_end`` do not exist for it. In the current release
every job runs as one segment: ``seg_start = 0``, ``seg_len = N``, ``prime_len = 0``, first and
last (the ``lanes`` and ``prime`` descriptor fields are accepted and do not change the output).

The hash table of a lane is logically empty at the start of each segment.

**Early end of a segment.** When a source read of the job fails, the feeder ends the lane's
byte stream early: its last beat (possibly empty) comes after ``D`` bytes with
``D < seg_end - P0``. The lane then ends the segment at the bytes it received: everything below
holds with ``seg_end`` replaced by ``P0 + D``, the lane's token stream ends as usual, and the
token buffer and encoder close the segment as for any other. The job completes with
``AXI_RD_ERR``; the content of its output is not defined.

Windows
-------

The lane processes positions in windows of ``W``: window ``w`` holds positions
``P0 + w*W + i`` for ``i = 0 .. W-1`` that are below ``seg_end``. A position ``p`` is
*hashable* when ``p + 3 <= seg_end``.

Hash
----

For a hashable position ``p`` with ``b0 = S[p]``, ``b1 = S[p+1]``, ``b2 = S[p+2]``::

    h12  = ((b0 << 4) ^ (b1 << 2) ^ b2 ^ (b0 >> 4)) & 0xFFF
    h    = (h12 ^ (h12 >> HASH_W)) & (H - 1)
    bank = h & (B - 1)
    idx  = h >> BANK_W

(``h12 >> HASH_W`` is zero when ``HASH_W = 12``.)

Hash table
----------

Each of the ``H`` buckets holds two slots, slot 0 (newer) and slot 1. A slot holds a valid bit,
a position ``c`` and the eight bytes ``D[0..7] = S[c .. c+7]``, where bytes at or past
``seg_end`` read as zero.

For each window, in order:

1. **Bank arbitration.** For every bank ``b``, the *winner* is the hashable position of the
   window with the smallest ``i`` whose ``bank`` is ``b``. Banks without a hashable position have
   no winner.
2. **Read.** Each winner's bucket ``(b, idx(winner))`` is read as it stands after all updates of
   earlier windows. Every hashable position whose ``bank`` is ``b`` and whose ``idx`` equals the
   winner's ``idx`` is *served*: its candidates are the two slots read. A hashable position that
   is not served is *dropped*: it has no candidates. The lane counts dropped positions
   (``HASH_BANK_DROP``).
3. **Update.** Each winner's bucket becomes: slot 0 = {valid, winner's position, its 8 bytes},
   slot 1 = the slot 0 that was read. Positions that are not winners are not inserted.

Only one position per bank reads and writes in a window, so one read-modify-write per bank per
cycle implements it; the RTL forwards in-flight updates to younger reads of the same bucket so
that step 2 always sees every earlier window's update.

Candidates and match length
---------------------------

For a served position ``p`` and a slot with position ``c``, the candidate is *usable* when the
slot is valid and ``1 <= p - c <= WIN``. Let ``R = seg_end - p`` (bytes left). Its compare
length ``L8`` is the number of leading ``j`` in ``0 .. min(8, R) - 1`` with
``D[j] == S[p + j]`` (counting stops at the first mismatch).

The position's match, if any, uses the usable candidate with the larger ``L8``; on equal
``L8`` slot 0 is used. The position *has a match* when that ``L8 >= 3``. Its distance is
``d = p - c``. Its length ``L`` is ``L8`` when ``L8 < 8``; when ``L8 = 8`` it is the length of
the longest common prefix of ``S[p ..]`` and ``S[c ..]``, at most ``min(258, R)`` (the prefix may
overlap ``p``, as LZ77 copies do). Write ``L8(p)``, ``L(p)`` and ``d(p)`` for the match of ``p``.

Selection
---------

Tokens cover the segment's own bytes ``[seg_start, seg_end)``; positions of the prime enter the
hash table and produce no token. With the cursor ``q = seg_start`` and while ``q < seg_end``:

- **level fast (greedy).** If ``q`` has a match: emit ``match(L(q), d(q))`` and advance ``q`` by
  ``L(q)``. Otherwise emit ``literal(S[q])`` and advance by 1.
- **level default (one-position lazy).** If ``q`` has no match: emit ``literal(S[q])``, advance
  by 1. If ``q`` has a match and ``q + 1 < seg_end`` and ``q + 1`` has a match with
  ``L8(q+1) > L8(q)``: emit ``literal(S[q])`` and advance by 1 (the test is made again at the new
  cursor). Otherwise emit ``match(L(q), d(q))`` and advance by ``L(q)``.

The decision at ``q`` depends only on the matches of ``q`` and ``q + 1``, so the hardware can
evaluate every start offset of a window in parallel and carry only the cursor and the open
(still extending) match between cycles.

Blocks
------

The token sequence of a segment is cut into blocks greedily: a block takes tokens in order and
closes before a token that would make it hold more than ``TB`` tokens or cover more than
65535 source bytes (a literal covers 1 byte, a match ``L`` bytes). A segment of zero bytes has no
block. With ``huff = fixed`` every block is a fixed-Huffman block.

Bit stream of a segment
-----------------------

Bits are packed from the least significant bit of each byte (RFC 1951, section 3.1.1): Huffman
codes from their most significant bit, extra bits and header fields from their least
significant bit. For each block: ``BFINAL = 0`` (1 bit), ``BTYPE = 01`` (2 bits), the tokens in
the fixed code of RFC 1951 section 3.2.6 (literal/length code, length extra bits, 5-bit
distance code, distance extra bits), then end-of-block (symbol 256). After the last block:

- a segment that is not the job's last: ``BFINAL = 0``, ``BTYPE = 00``, zero bits to the next
  byte boundary, then the bytes ``00 00 FF FF`` (an empty stored block), so that segment
  outputs concatenate;
- the job's last segment: ``BFINAL = 1``, ``BTYPE = 01``, end-of-block, zero bits to the next
  byte boundary (an empty final fixed block).

A job of zero bytes therefore produces the two bytes ``03 00`` of raw Deflate.

Framing
-------

- **raw:** the segment streams only.
- **zlib** (RFC 1950): before segment 0, ``CMF = (CINFO << 4) | 8`` with
  ``CINFO = log2(WIN) - 8`` (7 server, 4 bring-up), and ``FLG = (FLEVEL << 6) | FCHECK`` with
  ``FLEVEL`` 1 for fast and 2 for default, ``FDICT = 0`` and ``FCHECK`` making
  ``CMF * 256 + FLG`` a multiple of 31. After the last segment, the Adler-32 of ``S``, most
  significant byte first.
- **gzip** (RFC 1952): before segment 0, the ten bytes
  ``1F 8B 08 00 00 00 00 00 XFL FF`` (no optional fields, MTIME 0, OS 255) with ``XFL`` 4 for
  fast and 0 for default. After the last segment, the CRC-32 of ``S`` and ``N mod 2^32``, each
  least significant byte first.

Completion of a compress job
----------------------------

- ``bytes_consumed = N``; ``bytes_produced`` = bytes written to the destination.
- ``checksum``: Adler-32 of ``S`` for zlib, CRC-32 of ``S`` for raw and gzip.
- Output longer than ``dst_cap``: exactly ``dst_cap`` bytes are written, nothing beyond;
  status ``OUTPUT_OVERFLOW`` with error ``OUTPUT_FULL`` and ``bytes_produced = dst_cap``.
- An AXI error on a source read or destination write ends the job with ``AXI_RD_ERR`` or
  ``AXI_WR_ERR`` and error ``AXI_SLVERR`` or ``AXI_DECERR``; ``bytes_produced`` is then the
  count written before the job stopped, which the model does not predict.
- ``huff = dynamic`` and ``huff = auto`` complete with ``UNSUPPORTED`` / ``UNSUP_HUFF`` in the
  current release, without reading the source or writing the destination.
