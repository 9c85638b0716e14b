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
``S[P0 .. seg_end-1]``: bytes at or past ``seg_end`` do not exist for it.

Segment split
~~~~~~~~~~~~~

The split is a pure function of the descriptor (``src_len``, ``lanes``, ``prime``) and of the
configuration (``NUM_CLANES``, ``WIN``); lane availability, timing and other jobs never change
it. A large job becomes a *conveyor* of up to ``2 * NUM_CLANES`` long contiguous segments,
issued in order to whichever lane is free; the lengths make the segments end in stream order,
spaced so that the output each one holds can drain through the write port before the next one
ends (segment unit page, *Throughput and the segment conveyor*). Constants, both
configurations: ``SEG_MIN = 32768`` (no segment is shorter) and ``WGT_SHIFT = 10`` (weights in
1/1024). Every operation is on unsigned integers; ``>>`` is a right shift.

1. Requested count: ``r = NUM_CLANES`` for ``lanes = 0`` (auto), else the ``lanes`` field
   (1, 2 or 4), clamped to ``NUM_CLANES``. A value of ``r`` without rows of its own below
   (``r = 3``) uses the rows of ``r = 2``.
2. Prime: ``p = min(prime, WIN)``. (Bring-up: ``WIN = 4096`` clamps the prime to 4 KiB.)
3. Segment count ``n``: the ``n`` of the first row ``(A, B, n)`` of ``COUNTS[r]``, in the order
   listed, with ``N >= A * SEG_MIN + B * p``; when no row holds, ``n = 1``:

   .. code-block:: text

      COUNTS[1] = ()
      COUNTS[2] = ((5, 2, 4), (4, 2, 3), (2, 1, 2))
      COUNTS[4] = ((19, 4, 8), (12, 7, 6), (11, 7, 5), (5, 2, 4), (4, 2, 3), (2, 1, 2))

   The ``B * p`` term keeps every segment at least ``SEG_MIN`` long for every prime: a
   segment's own bytes are its work minus ``p``, so a larger prime needs a longer job.
4. Primes: with ``n = 1`` the job runs whole with no prime. Otherwise every segment but the
   first has ``prime_len = p``; segment 0 has none. Because ``seg_start >= SEG_MIN >= WIN`` for
   ``k >= 1``, ``min(prime, seg_start) = p``.
5. Lengths, with the weight row ``w[n]`` (each row sums to 1024):

   .. code-block:: text

      w[2] = (512, 512)
      w[3] = (280, 330, 414)
      w[4] = (205, 236, 271, 312)
      w[5] = (186, 213, 244, 279, 102)
      w[6] = (126, 194, 217, 250, 147, 90)
      w[8] = (109, 130, 118, 197, 106, 138, 143, 83)

      T          = N + (n - 1) * p                     total work (own bytes and primes)
      work[k]    = (T * w[n][k]) >> WGT_SHIFT           for 0 <= k < n - 1
      seg_len[0] = work[0]
      seg_len[k] = work[k] - p                          for 1 <= k < n - 1
      seg_len[n-1] = N - (seg_len[0] + ... + seg_len[n-2])
      seg_start[0] = 0;  seg_start[k] = seg_start[k-1] + seg_len[k-1]

   With ``n = 1``: ``seg_len[0] = N``. For every ``N`` and ``p`` that select a row, every
   ``seg_len`` is at least ``SEG_MIN`` (for ``k >= 1``, ``T * w[n][k] >= 1024 * (SEG_MIN + p)``
   follows from the row's threshold; the last segment gets at least its weight's share
   because the others are rounded down). ``N < 2^32`` gives ``T < 2^33`` and the weights are
   below ``2^9``, so the product fits 42 bits; it is the only multiply (by a table constant),
   and no divide is used.
6. Segment 0 is the first (it carries the zlib or gzip header), segment ``n - 1`` the last (the
   final block and the trailer). Segments are issued in order ``k = 0 .. n - 1``; any free lane
   takes the next pending segment.

Example (server, ``N = 524288``, ``lanes = 4``, ``prime = 8192``): the row ``(19, 4, 8)``
needs 655,360 bytes, the row ``(12, 7, 6)`` holds (``524288 >= 393216 + 57344``),
``T = 565248``, ``seg_len = (69552, 98896, 111592, 129808, 72952, 41488)``: four segments that
start together and end in order, then two on the lanes that free up first (lanes 0 and 1).

The weights and count rows were chosen on the conveyor timing model with the block taper
("Blocks") and prime forwarding (segment unit page, *Throughput and the segment conveyor*,
which gives their figures). Prime forwarding changes which bytes are read twice, never the
bytes a lane sees, so it does not enter this page.

The hash table of a lane is logically empty at the start of each segment.

**Early end of a segment.** When a source read of the job fails, the feeder ends the lane's
byte stream early: its last beat (possibly empty) comes after ``D`` bytes with
``D < seg_end - P0``. The lane then ends the segment at the bytes it received: everything below
holds with ``seg_end`` replaced by ``P0 + D`` (but for the taper zones of "Blocks", which count
from the command's ``seg_len``), the lane's token stream ends as usual, and the token buffer and
encoder close the segment as for any other. The job completes with
``AXI_RD_ERR``; the content of its output is not defined.

Windows
-------

The lane processes the prime positions ``[P0, seg_start)`` first, in prime windows of ``2W``
(section *Priming*), then the segment's own positions in search windows of ``W``: search window
``w`` holds positions ``seg_start + w*W + i`` for ``i = 0 .. W-1`` that are below ``seg_end``.
Without a prime (``P0 = seg_start``) there are only search windows. A position ``p`` is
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

Priming
-------

Prime positions enter the hash table and produce no token, so the lane inserts them at ``2W``
positions per window instead of ``W``. The prime windows are aligned so that the last one ends
at ``seg_start`` (the first search window then starts a window, as in an unprimed segment)::

    pad = (2W - prime_len mod 2W) mod 2W      positions before P0 in prime window 0
    G   = P0 - pad                            start of prime window 0
    NP  = (prime_len + pad) / (2W)            prime windows (0 when prime_len = 0)

Prime window ``j`` (``j = 0 .. NP-1``) holds the positions ``p = G + 2W*j + i``,
``i = 0 .. 2W-1``, with ``P0 <= p < seg_end`` (in window 0 the offsets ``i < pad`` hold no
position). The windows are processed in order: prime windows ``0 .. NP-1``, then the search
windows. For each prime window, with its ``2W`` positions in place of ``W``:

1. **Bank arbitration** as for a search window: per bank the winner is the hashable position of
   the window with the smallest ``i`` whose ``bank`` is ``b``.
2. **Dropped positions** as for a search window: a hashable position whose ``idx`` differs from
   its bank winner's ``idx`` is dropped and counted in ``HASH_BANK_DROP`` (with the drops of the
   search windows; a prime window can drop up to ``2W - 1`` positions). The other hashable
   positions of the winner's bucket are not dropped and, as in a search window, not inserted.
   Prime positions take no candidates, so nothing else of the read is used.
3. **Update** as for a search window: each winner's bucket becomes slot 0 = {valid, winner's
   position, its 8 bytes}, slot 1 = the slot 0 that was read (the bucket as it stands after all
   updates of earlier windows).

The hash of a position and a slot's eight bytes use the bytes that follow the position, up to
``seg_end`` (bytes at or past ``seg_end`` read as zero): the positions at the end of the last
prime window hash and store the segment's first bytes. Every byte of ``[P0, seg_end)`` is
history for match extension (section *Candidates and match length*); priming adds no other
rule.

Consequences: a segment with ``prime_len = 0`` has no prime window and its tokens and drop count
are unchanged; the prime costs ``NP`` windows of lane time (``ceil(prime_len / 2W)``, for
example 512 windows for 8 KiB on the server configuration); the search windows of a segment do
not depend on ``prime_len`` (only the hash table they find does).

Early end in or after the prime: with ``seg_end`` replaced by ``P0 + D`` as above, the prime
windows keep their alignment (``pad`` and ``NP`` come from ``prime_len``); a prime window holds
the positions of ``[P0, P0 + D)`` only, and there are no search windows when
``D <= prime_len``.

Preset dictionary
-----------------

A job with ``flag_dict`` (formats page, *Preset dictionaries*) names a preset dictionary
``D[0 .. DL-1]``, ``DL = dict_len`` (1 to 32768). ``D`` is history before ``S[0]``: for this
page, ``S[p]`` with ``-DL <= p < 0`` is ``D[DL + p]``. The split (section *Segment split*) does
not depend on ``D``: ``n``, ``seg_start``, ``seg_len`` and the primes of the segments ``k >= 1``
are those of the same descriptor without ``flag_dict``.

- Segment 0 has ``prime_len = DL`` (whatever ``prime``): ``P0 = -DL``, its prime windows hold
  the positions of ``D`` (section *Priming*, with ``pad`` and ``NP`` from ``DL``), and its own
  positions may match into ``D`` within ``WIN`` (section *Candidates and match length*). All of
  ``D`` is primed also where ``DL > WIN`` (bring-up); positions more than ``WIN`` back are
  never usable, so only the last ``WIN`` bytes of ``D`` can give matches.
- A segment ``k >= 1`` is primed with the last ``min(prime, seg_start + DL)`` bytes of ``D``
  followed by ``S[0 .. seg_start-1]`` (formats page), clamped to ``p`` as without ``D``.
  Because ``seg_start >= SEG_MIN >= WIN >= p`` for ``k >= 1``, that prime is
  ``S[seg_start - p .. seg_start-1]`` exactly: no later segment's prime reaches ``D``, and
  only segment 0 reads ``D``.
- A job of zero bytes with ``D`` is one segment of ``seg_len = 0`` with the prime ``D``: it
  produces no token, and its stream is the framing, the final empty block and the trailer.
- Hashing and the slot bytes of the positions near the end of ``D`` use the bytes that follow
  them, ``S[0 ..]`` included (up to ``seg_end``), as for any prime.

The block cut, the block types and the bit stream do not depend on ``D`` except through the
tokens. ``D`` produces no output byte and is not part of the checksums of ``S`` (section
*Completion of a compress job*); its Adler-32 is the zlib header's ``DICTID`` (section
*Framing*).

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

Level best
----------

``level = best`` replaces the two-slot buckets of the sections *Hash table*, *Candidates and
match length* and *Selection* with eight-slot hash chains and two-position lazy evaluation. Every
other rule of this page (segments, windows, hashability, priming order, blocks, bit stream,
framing) holds unchanged; the rules below hold for the segments of a job with ``level = best``
and for those only. Two registers take part (register map, ``BEST_NICE`` and ``BEST_GOOD``):
the lane reads ``NICE = BEST_NICE.NICE_LEN`` and ``GOOD = BEST_GOOD.GOOD_LEN`` when it takes
the segment, and the segment uses those values throughout. Software writes them only while no
compress job at level best runs; otherwise which value a segment takes is not defined.

Chain hash
~~~~~~~~~~

The table has ``H / 4`` *chains* (1024 server, 128 bring-up) of eight slots. With ``HB_W =
HASH_W - 2`` (10 server, 7 bring-up) and ``h12`` as in *Hash*, a hashable position ``p`` has::

    hb    = (h12 ^ (h12 >> HB_W)) & (H/4 - 1)
    bank  = hb & (B - 1)
    cidx  = hb >> BANK_W

Its chain is ``(bank, cidx)``.

Chain table
~~~~~~~~~~~

Each chain holds slots ``0 .. 7`` (slot 0 the newest); a slot holds a valid bit and a position
``c``. The table is empty (every slot invalid) at the start of each segment. For each window
(prime and search alike), in order:

1. **Bank arbitration.** For every bank ``b``, the winner is the hashable position of the
   window with the smallest offset ``i`` whose ``bank`` (of ``hb``) is ``b``.
2. **Read.** Each winner's chain ``(b, cidx(winner))`` is read as it stands after all updates
   of earlier windows. A hashable position whose ``bank`` is ``b`` and whose ``cidx`` equals
   the winner's is *served*: its candidates are the eight slots read. Any other hashable
   position is *dropped* (no candidates) and counted in ``HASH_BANK_DROP``, as at the other
   levels; a prime window can drop up to ``2W - 1`` positions.
3. **Update.** Each winner's chain becomes: slot ``j + 1`` = old slot ``j`` for ``j = 0 ..
   6`` (old slot 7 is discarded), slot 0 = {valid, winner's position}. Positions that are
   not winners are not inserted. A prime window's winners are inserted the same way (a primed
   position is a candidate like any other).

Candidates
~~~~~~~~~~

For a served position ``p`` of a search window, the slots are taken in the order 0 .. 7
(newest first). Slot ``j`` with position ``c`` is *usable* when it is valid and
``1 <= p - c <= WIN``. Because positions decrease along a chain, the usable slots are always
slots ``0 .. u - 1`` for some ``u`` in ``0 .. 8``. With ``R = seg_end - p`` and
``SB = 2W`` (16 server, 8 bring-up), the *compare length* of a usable slot is

    ``LB`` = the number of leading ``j`` in ``0 .. min(SB, R) - 1`` with ``S[c + j] == S[p + j]``

(counting stops at the first mismatch; the bytes are the segment's own and its prime's; every
``c + j`` used is below ``p + j``, so no byte at or past ``seg_end`` is read).

The candidate of ``p`` is found by a scan of the usable slots in slot order, with
``NICE' = max(NICE, 3)``::

    best = none
    for j = 0 .. u - 1:
        if best is none or LB(j) > LB(best): best = j
        if LB(best) >= NICE': stop

So the longest compare length wins, the newest slot wins a tie, and the scan stops at the
first slot whose compare length reaches ``NICE'`` (with ``NICE >= SB`` it never stops early:
``LB <= SB``). The position *has a match* when a candidate exists and ``LB(best) >= 3``; write
``LB(p)``, ``d(p) = p - c`` and ``L(p)``, the length of the longest common prefix of ``S[p ..]``
and ``S[c ..]`` at most ``min(258, R)`` (the prefix may overlap ``p``). ``L(p) = LB(p)`` when
``LB(p) < min(SB, R)``.

Selection at level best (two-position lazy)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``GOOD' = max(GOOD, 3)``, the cursor ``q = seg_start``, and while ``q < seg_end``:

- If ``q`` has no match: emit ``literal(S[q])``, advance by 1.
- If ``q`` has a match, ``LB(q) < GOOD'``, and (``q + 1`` has a match with ``LB(q+1) > LB(q)``
  or ``q + 2`` has a match with ``LB(q+2) > LB(q)``): emit ``literal(S[q])`` and advance by 1;
  the test is made again at the new cursor (so a match at ``q + 2`` that is still the best one
  there is taken after two literals, and ``q + 1`` may take its own match first).
- Otherwise emit ``match(L(q), d(q))`` and advance by ``L(q)``.

"Has a match" at ``q + 1`` or ``q + 2`` implies that the position is hashable, so below
``seg_end``; positions past the segment have no match. Ties do not defer: only a strictly
larger compare length at ``q + 1`` or ``q + 2`` does, each compared with ``LB(q)`` (not with
each other). With ``GOOD >= SB`` the lazy test is never skipped. The decision at ``q`` depends
only on the matches of ``q``, ``q + 1`` and ``q + 2``.

Consequences and interactions:

- The window, the invalidation (empty at the segment start, usable within ``WIN``) and the
  early end (``seg_end = P0 + D``) are those of the other levels; ``R`` and hashability use the
  same ``seg_end``.
- Priming inserts into the chains in the prime windows' order (section *Priming*, with the
  chain table in place of the hash table): a primed position is a candidate of the segment's
  own positions like any other, and a match may reach back into the prime up to ``WIN``.
- The chain count event ``CHAIN_DEPTH`` of the lane counts, per search window, the usable
  slots (``u``) summed over its served positions (all of them are compared, whatever
  ``NICE``); prime windows and the other levels count 0.
- The reset values ``NICE = GOOD = 258`` (zlib's level-9 ``nice_length`` and
  ``max_lazy``) make the scan and the lazy test complete; values from 3 to ``SB`` change the
  output (register map, ``BEST_NICE``, for the measurement behind the reset values).

Blocks
------

The token sequence of a segment is cut into blocks greedily: a block takes tokens in order and
closes before a token that would make it hold more than ``TB`` tokens, cover more than 65535
source bytes (a literal covers 1 byte, a match ``L`` bytes), or lie in another taper zone than
the block's tokens. A segment of zero bytes has no block. The cut does not depend on ``huff``
or ``level``. Because a block covers at most 65535 source bytes, a stored block never needs
splitting: one Deflate block of any type codes one block of tokens.

**Taper zones.** The zones are counted back from the segment's end, so that the segment's last
blocks are short (its last block covers at most its last 8 KiB) while every earlier block is
long enough for its table and encode to end before the next block closes (segment unit page,
*Throughput and the segment conveyor*). For a token whose first byte is at offset ``q`` of the
segment (``q`` = the source bytes of the segment's tokens before it, ``0 <= q < seg_len``), let
``u = seg_len - 1 - q`` (its distance from the segment's last byte). Its zone is

.. code-block:: text

   zone(u) = 0                              for u <  8192     (the last 8 KiB)
             1                              for u < 24576     (the 16 KiB before)
             2                              for u < 49152     (the 24 KiB before)
             3 + ((u - 49152) >> 15)        otherwise         (32 KiB zones back to the start)

with ``TAPER_Z0 = 8192``, ``TAPER_Z1 = 24576``, ``TAPER_Z2 = 49152`` and ``TAPER_SHIFT = 15``
(both configurations). The zone of a segment's tokens never increases along the segment; a
block closes before the first token whose zone differs from that of the block's tokens. A match
belongs to the zone of its first byte, also when it runs into the next zone. ``seg_len`` is the
segment command's length, also for a segment that ends early on a read error (whose output is
not defined). Examples: a segment of 40,000 bytes has zones of 15,424, 16,384 and 8,192 bytes;
one of 93,840 bytes zones of 11,920, 32,768, 24,576, 16,384 and 8,192 bytes. A zone holds one
block unless it has more than ``TB`` tokens or 65535 bytes.

Count of blocks: a block closed by the ``TB`` or 65535-byte limit covers at least ``TB >=
4096`` bytes, and a segment of ``L`` bytes has at most ``(L >> 15) + 3`` zones, so it has at
most ``(L >> 12) + (L >> 15) + 3`` blocks.

Block type
~~~~~~~~~~

- ``huff = fixed``: every block is a fixed-Huffman block (``BTYPE = 01``).
- ``huff = dynamic``: every block is a dynamic-Huffman block (``BTYPE = 10``) with the codes
  that "Huffman codes of a block" constructs.
- ``huff = auto``: the block takes the type of smallest exact bit cost (below): stored when
  ``cost_stored < min(cost_fixed, cost_dynamic)``, else fixed when
  ``cost_fixed <= cost_dynamic``, else dynamic.

Symbol frequencies
~~~~~~~~~~~~~~~~~~

For a block, ``f_ll[0..285]`` counts the literal/length symbols of its tokens (a literal ``b``
is symbol ``b``; a match of length ``L`` is the length symbol of RFC 1951 section 3.2.5) plus
one end-of-block (``f_ll[256] = 1``), and ``f_d[0..29]`` counts the distance symbols of its
matches. Symbols 286, 287 (literal/length) and 30, 31 (distance) never occur.

Huffman codes of a block
~~~~~~~~~~~~~~~~~~~~~~~~

The code lengths of an alphabet with frequencies ``f[0 .. n-1]`` and length limit ``LMAX``
(15 for literal/length and distance, 7 for the code-length alphabet) are defined by these
steps. They use only the frequencies, so the hardware and the model give identical lengths.

1. **Sort.** ``U`` is the list of symbols with ``f > 0`` in ascending order of the key
   ``(f[s], s)`` (frequency, then symbol index). ``m = |U|``.
2. **Fewer than two symbols.** ``m = 0``: symbols 0 and 1 get length 1, all others 0.
   ``m = 1`` with symbol ``s``: ``s`` and ``t = (s == 0 ? 1 : 0)`` get length 1, all others
   0. (Every code is complete; a block with no match has two one-bit distance codes 0 and 1,
   a block whose matches use one distance symbol has that symbol and one other. zlib accepts
   both; see RFC 1951 section 3.2.7 on distance codes.) Steps 3 to 6 are skipped.
3. **Huffman tree (two queues).** Queue ``A`` holds the leaves in the order of ``U``; queue
   ``B`` (internal nodes, first in first out) is empty. Repeat ``m - 1`` times: take the
   smaller of the heads of ``A`` and ``B`` twice, where on equal weight the head of ``A`` (a
   leaf) is taken; the two form a new internal node, appended to ``B``, whose weight is the
   sum. The last node made is the root, at depth 0. ``bl_count[d]`` is the number of leaves
   at depth ``d``; ``DMAX`` is the largest leaf depth.
4. **Length limit.** When ``DMAX > LMAX``, ``bl_count`` is adjusted (the procedure of the JPEG
   standard, ITU-T T.81, Annex K, Figure K.3), which keeps the code complete:

   .. code-block:: text

      for i = DMAX down to LMAX + 1:
          while bl_count[i] > 0:
              j = i - 2
              while bl_count[j] == 0: j = j - 1
              bl_count[i]   -= 2
              bl_count[i-1] += 1
              bl_count[j+1] += 2
              bl_count[j]   -= 1

   ``j`` is the deepest level above ``i - 1`` that holds a leaf (a priority select over the
   levels, not a loop over symbols).
5. **Length assignment.** The symbols of ``U`` in order (least frequent first) take the
   lengths from the longest down: the first ``bl_count[LMAX']`` symbols get the longest
   length ``LMAX'`` in use, the next ``bl_count[LMAX'-1]`` the next, and so on. Symbols not
   in ``U`` get length 0. (Only ``bl_count`` of the tree is used, not the depth of each leaf.)
6. **Canonical codes.** RFC 1951 section 3.2.2: codes of each length are consecutive in
   increasing symbol order, shorter codes numerically before longer ones.

**Literal/length and distance code.** ``len_ll`` from ``f_ll`` and ``len_d`` from ``f_d``, both
with ``LMAX = 15``. ``HLIT = max(257, 1 + highest s with len_ll[s] > 0)``,
``HDIST = max(1, 1 + highest s with len_d[s] > 0)``.

**Code-length sequence.** ``C = len_ll[0 .. HLIT-1]`` followed by ``len_d[0 .. HDIST-1]``
(``HLIT + HDIST`` entries; runs cross from the one part into the other, which RFC 1951 section
3.2.7 allows). It is run-length coded into symbols 0 to 18 greedily:

.. code-block:: text

   i = 0
   while i < len(C):
       v = C[i]; r = number of entries equal to v from i on (i included)
       if v == 0:
           if r >= 11:   emit 18, extra r' - 11 in 7 bits, r' = min(r, 138); i += r'
           elif r >= 3:  emit 17, extra r - 3 in 3 bits;                    i += r
           else:         emit 0;                                            i += 1
       else:
           emit v; i += 1; r -= 1
           while r >= 3:
               r' = min(r, 6); emit 16, extra r' - 3 in 2 bits; i += r'; r -= r'

**Code-length code.** ``f_cl[0..18]`` counts the symbols emitted; ``len_cl`` is built from it
with ``LMAX = 7``. ``HCLEN`` is the smallest count ``>= 4`` such that every symbol with
``len_cl > 0`` lies within the first ``HCLEN`` entries of the order
``16 17 18 0 8 7 9 6 10 5 11 4 12 3 13 2 14 1 15``.

Block bit costs
~~~~~~~~~~~~~~~

For a block of ``Bs`` source bytes starting at bit ``pos`` (``0 .. 7``, the bit position
within the byte of the segment's stream where the block's header starts), with ``xl(s)`` the
extra bits of length symbol ``s``, ``xd(s)`` of distance symbol ``s`` and ``xc`` 2, 3, 7 for
code-length symbols 16, 17, 18 (0 for the others):

.. code-block:: text

   cost_dynamic = 3 + 5 + 5 + 4 + 3 * HCLEN
                  + sum over s in 0..18    of f_cl[s] * (len_cl[s] + xc(s))
                  + sum over s in 0..285   of f_ll[s] * (len_ll[s] + xl(s))
                  + sum over s in 0..29    of f_d[s]  * (len_d[s]  + xd(s))
   cost_fixed   = 3 + sum f_ll[s] * (fixed length of s + xl(s)) + sum f_d[s] * (5 + xd(s))
   cost_stored  = 3 + ((8 - ((pos + 3) mod 8)) mod 8) + 32 + 8 * Bs

``pos`` is 0 for the first block of a segment (every segment starts on a byte boundary: after
the zlib or gzip header, or at the destination's first byte) and is
``(pos + cost of the emitted type) mod 8`` of the previous block otherwise. The costs of every
block are computed under ``huff = dynamic`` too (they give ``pos``); under ``huff = fixed`` no
cost is needed.

Bit stream of a segment
-----------------------

Bits are packed from the least significant bit of each byte (RFC 1951, section 3.1.1): Huffman
codes from their most significant bit, extra bits and header fields from their least
significant bit. Each block starts with ``BFINAL = 0`` (1 bit) and its ``BTYPE`` (2 bits):

- **fixed** (``01``): the tokens in the fixed code of RFC 1951 section 3.2.6 (literal/length
  code, length extra bits, 5-bit distance code, distance extra bits), then end-of-block
  (symbol 256).
- **dynamic** (``10``): ``HLIT - 257`` (5 bits), ``HDIST - 1`` (5 bits), ``HCLEN - 4``
  (4 bits), ``len_cl`` of the first ``HCLEN`` symbols of the permuted order (3 bits each), the
  run-length coded sequence (each symbol in the code-length code, then its extra bits), then
  the tokens in ``len_ll`` / ``len_d`` codes with their extra bits, then end-of-block.
- **stored** (``00``): zero bits to the next byte boundary, ``LEN = Bs`` and ``NLEN = ~Bs``
  (16 bits each, least significant byte first), then the block's ``Bs`` source bytes.

After the last block:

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
  ``FLEVEL`` 1 for fast, 2 for default and 3 for best, ``FDICT`` (bit 5) 1 with
  ``flag_dict`` and 0 without, and ``FCHECK`` making ``CMF * 256 + FLG`` a multiple of 31
  (server, with ``FDICT``: ``78 7D``, ``78 BB``, ``78 F9`` for fast, default, best). With
  ``flag_dict`` the four bytes of ``DICTID``, the Adler-32 of ``D[0 .. DL-1]`` (RFC 1950
  section 2.2), most significant byte first, follow ``FLG``: the header is six bytes. After
  the last segment, the Adler-32 of ``S``, most significant byte first.
- **raw** with ``flag_dict``: nothing of ``D`` appears in the stream; the inflating side must
  be given the same ``D``. gzip with ``flag_dict`` is an invalid descriptor (``DICT_GZIP``).
- **gzip** (RFC 1952): before segment 0, the ten bytes
  ``1F 8B 08 00 00 00 00 00 XFL FF`` (no optional fields, MTIME 0, OS 255) with ``XFL`` 4 for
  fast, 0 for default and 2 for best. After the last segment, the CRC-32 of ``S`` and ``N mod 2^32``, each
  least significant byte first.

Completion of a compress job
----------------------------

- ``bytes_consumed = N``; ``bytes_produced`` = bytes written to the destination.
- ``checksum``: Adler-32 of ``S`` for zlib, CRC-32 of ``S`` for raw and gzip (never over
  ``D``).
- An AXI error on a read of ``D`` ends the job with ``AXI_RD_ERR`` as a source read error does.
- An AXI error on a source read or destination write ends the job with ``AXI_RD_ERR`` or
  ``AXI_WR_ERR`` and error ``AXI_SLVERR`` or ``AXI_DECERR``; ``bytes_produced`` is then the
  count written before the job stopped, which the model does not predict.
- ``checksum`` and the trailer of a split job are those of the whole of ``S``: the per-segment
  values are combined in segment order (CRC-32 by the GF(2) shift operator for the segment
  length, Adler-32 by the combine identity modulo 65521).
- Output longer than ``dst_cap`` (the whole job's stream, all segments together): the job stops
  early once the overflow is certain (its lanes stop and its reads drain); nothing is written
  at or past ``dst + dst_cap``; status ``OUTPUT_OVERFLOW`` with error ``OUTPUT_FULL`` and
  ``bytes_produced = dst_cap``, ``bytes_consumed = N``; ``checksum`` is not defined (the
  job may stop before it has read all of ``S``). A job of one segment writes exactly the first
  ``dst_cap`` bytes of its stream; for a split job the content below ``dst + dst_cap`` is not
  defined.

LZ4 compression
---------------

A COMPRESS job with the format code 3 (formats page, *LZ4 and Zstandard jobs*) produces one LZ4
block ("LZ4 Block Format Description", sections "Compressed block format" and "End of block
conditions"): no frame, no size prefix. Validation (check 12) leaves ``lanes`` 0 or 1, ``prime``
0, ``huff`` 0 and no dictionary, so the job runs whole as one segment (``seg_start = 0``,
``seg_end = N``, ``prime_len = 0``) on one lane, and ``huff`` selects nothing: there are no
Deflate blocks, no Huffman codes and no bit stream. Everything of the sections *Windows* to
*Level best* holds at each level (fast greedy, default one-position lazy, best), with the changes
below and no other; ``MINM = 4`` and ``R = N - p`` (bytes left from ``p``).

Matches
~~~~~~~

The search is unchanged: hashes, bank arbitration, drops, the hash and chain tables, the usable
candidates, the compare lengths ``L8`` (levels fast and default) and ``LB`` (level best) over
``min(8, R)`` and ``min(SB, R)`` bytes, and the choice of the candidate. Then:

1. **Minimum match.** A position ``p`` *has a match* when the chosen candidate's compare length
   is at least ``MINM = 4`` (``L8 >= 4``; at level best ``LB >= 4``) **and** ``R >= 12``. A
   compare length of 3 is not a match. At level best the scan's stop value is
   ``NICE' = max(NICE, 4)`` and the lazy bound ``GOOD' = max(GOOD, 4)``, so that a scan never
   stops on a compare length of 3.
2. **Length limit.** The length limit is ``min(258, R - 5)`` in place of ``min(258, R)``:

   - levels fast and default: ``L(p) = min(L8(p), R - 5)`` when ``L8(p) < 8``; otherwise the
     longest common prefix of ``S[p ..]`` and ``S[p - d ..]``, at most ``min(258, R - 5)``;
   - level best: ``L(p) = min(LB(p), R - 5)`` when ``LB(p) < min(SB, R)``; otherwise the longest
     common prefix, at most ``min(258, R - 5)``.

   A position with a match has ``R >= 12``, so ``R - 5 >= 7 >= MINM``: the limit shortens a
   match, never below 4 bytes, and never removes one.
3. **Selection.** The selection loops of the sections *Selection* and *Selection at level best*
   run unchanged with "has a match" of rule 1 and the lengths of rule 2. The lazy tests compare
   the compare lengths ``L8`` and ``LB`` as for Deflate, never the limited lengths, and a position
   with ``R < 12`` has no match there either (it neither is taken nor defers the match at
   ``q``).

Near the end of the job, position by position (``N >= 13``):

- ``p <= N - 12`` (``R >= 12``): matches as elsewhere; a match taken at ``p`` covers
  ``[p, p + L)`` with ``p + L <= N - 5``. Where the search found a longer one the match is cut at
  ``N - 5`` (it ends at byte ``N - 6``).
- ``N - 11 <= p <= N - 1``: no match; the cursor emits a literal at each such position that no
  earlier match covers (a match covers at most up to ``N - 6``).
- Hence the last match starts at or before ``N - 12`` (end condition 3), and the bytes
  ``N - 5 .. N - 1`` are always literals (end condition 2).

Short inputs: with ``N <= 12`` the only position with ``R >= 12`` is ``p = 0`` (for ``N = 12``),
which has no usable candidate (the table is empty at the segment start), so an input under 13
bytes is all literals. ``N = 0`` gives no token.

The match selector in the lane (match lane page, *Selector*) follows these rules with two
per-position flags from the record's ``rem``: ``R >= 12`` joins the "has a match" flag that the
take and lazy decisions use, and the length limit uses ``R - 5``. A taken match is *open* when
its stored-byte compare length ``LS`` is ``SB`` and ``R - 5 > SB``; otherwise its length is known,
``min(LS, R - 5)``. An open match ends at its first mismatch or at the offset where
``min(258, R - 5)`` ends it, so it ends at or before ``N - 5``, in the job's last window at the
latest; that window is never one that the match's stored bytes cover (an open match has more
than ``SB + 5`` bytes left at its start). The token stream keeps its format
(lengths 4 .. 258, distances 1 .. ``WIN``). An early end after a source read error ends the job
with ``AXI_RD_ERR``; its output is not defined.

Sequence formatter
~~~~~~~~~~~~~~~~~~

The encoder turns the token sequence of the job into the block in two steps.

1. **Merge.** The tokens are taken in order. A match token that directly follows a match token
   (no literal between them) with the same distance ``d`` is merged into it: the two become one
   match of distance ``d`` whose length is the sum of theirs, and the result is merged again
   with a next match of distance ``d`` that directly follows, and so on. Matches with different
   distances, or with a literal between them, are not merged. The merged match starts where
   its first part starts, covers exactly the bytes of its parts (a copy of ``L1`` bytes at
   distance ``d`` followed by one of ``L2`` bytes at distance ``d`` is the copy of ``L1 + L2``
   bytes at ``d``) and ends where its last part ends, so the end rules still hold. It is how a
   repeat longer than 258 bytes becomes one LZ4 match: the lane finds at most 258 bytes per match
   and the next match of the run may take the same distance. (A match that ends before 258
   bytes and before the length limit ends at a mismatch, so a match of the same distance cannot
   follow it; in practice the merged parts are 258 bytes long but for the last.) A merged length
   is not bounded by 258.
2. **Sequences.** Each match with the literals directly before it (possibly none) is one
   sequence; the literals after the last match (all the tokens when there is no match, none for
   ``N = 0``) form the last sequence. With ``LL`` the sequence's literal count and ``ML`` its
   match length, a sequence is written as:

   - the token ``(min(LL, 15) << 4) | min(ML - 4, 15)`` (last sequence: ``min(LL, 15) << 4``);
   - when ``LL >= 15``, the literal-length bytes of ``LL - 15``;
   - the ``LL`` literal bytes;
   - except in the last sequence: the offset ``d`` in two bytes, least significant first, and,
     when ``ML >= 19``, the match-length bytes of ``ML - 19``.

   The length bytes of a value ``v``: one byte 255 for every whole 255 in ``v`` (while the
   value left is 255 or more, the byte 255 and 255 less), then the value left (0 .. 254), so
   ``v = 255`` gives ``FF 00`` and ``v = 0`` gives ``00``. The hardware keeps a down-counter
   with a compare against 255; no divide is used.

Consequences: the last sequence has only literals, at least five when ``N >= 5`` (every match
ends at or before ``N - 5``) and all ``N`` bytes when ``N < 13``; empty input is the single byte
``00`` (a last sequence without literals). Offsets are 1 .. ``WIN`` (at most 32768), never 0.

Output size and completion
~~~~~~~~~~~~~~~~~~~~~~~~~~

The block is never longer than ``N + floor(N / 255) + 16`` bytes. A match sequence's token,
offset and match-length bytes take at most ``ML - 1`` bytes (3 for ``ML`` 4 .. 18, at most
``4 + floor((ML - 19) / 255)`` above), so each match saves at least one byte against its
``ML`` source bytes. The literal-length bytes of a sequence are ``1 + floor((LL - 15) / 255)``
when ``LL >= 15`` (else none), in all at most ``floor(N / 255)`` plus one per sequence, and
there is one sequence per match plus the last one. So the block takes at most
``N - M + floor(N / 255) + M + 1 + 1 = N + floor(N / 255) + 2`` bytes for ``M`` matches (the last
``1`` is the last sequence's token).

- ``bytes_consumed = N``; ``bytes_produced`` = the block's length; ``checksum`` the CRC-32 of
  ``S``.
- Output longer than ``dst_cap``: as for Deflate (section *Completion of a compress job*, one
  segment): exactly the first ``dst_cap`` bytes of the block are written, status
  ``OUTPUT_OVERFLOW`` with ``OUTPUT_FULL``, ``bytes_produced = dst_cap``,
  ``bytes_consumed = N``, ``checksum`` not defined.
- Source read and destination write errors as for Deflate.

The model (``dv/model/ampmodel/lz4.py``) implements this section and the block decoder of the
inflate lane page (*LZ4 decoder*); its self-tests (``dv/model/tests/test_model_lz4.py``) check
the blocks with the ``lz4`` package's decoder.
