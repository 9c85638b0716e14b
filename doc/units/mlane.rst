Match-search lane and selector (``amp_mlane``)
==============================================

The match-search lane turns the bytes of one segment into the segment's literal and match
tokens, exactly as the compression algorithm page defines them (hash, bank winner, read, serve
and drop, bucket update, candidate validity, compare length, extension, greedy and one-position
lazy selection, and at level best the eight-slot chains and two-position lazy selection). It takes ``W = CLANE_BYTES`` bytes per cycle and gives up to ``W`` tokens per
cycle, and it primes (inserts the prime positions, no lookup) at ``2W`` bytes per cycle.
Stalls, bubbles and backpressure never change a token.

This page is the unit's specification: the external behaviour (sections *Parameters* to
*Timing*) binds the RTL and is what the unit testbench checks; the later sections describe the
microarchitecture.

Parameters
----------

================  =======  ============  =====================================================
parameter         server   bring-up      legal values (checked at elaboration)
================  =======  ============  =====================================================
``CLANE_BYTES``   8        4             4 or 8 (``W``)
``HASH_BANKS``    16       4             power of two, 2 .. 16 (``B``)
``HASH_BUCKETS``  4096     512           power of two, ``4*B`` .. 4096 (``H``)
``CWIN_BYTES``    32768    4096          power of two, 1024 .. 32768 (``WIN``)
================  =======  ============  =====================================================

Ports
-----

All signals are synchronous to ``clk_i``.

==================  ======  ==================  ===============================================
signal              dir     width / type        function
==================  ======  ==================  ===============================================
``clk_i``           in      1                   core clock
``rst_ni``          in      1                   synchronous reset, active low
``seg``             --      ``amp_seg_if.dst``  segment command (``level``, ``seg_len`` and
                                                ``prime_len`` are used)
``bytes_in``        --      ``amp_bs_if.dst``   ``2 * CLANE_BYTES`` wide: the prime bytes
                                                in beats of ``2W``, then the segment bytes
                                                in beats of ``W``
``tok``             --      ``amp_tok_if.src``  ``N_TOK = CLANE_BYTES``: the segment's tokens
``evt_drop_o``      out     8                   hashable positions dropped (``HASH_BANK_DROP``),
                                                prime and search windows
``evt_lit_o``       out     8                   literal tokens in the ``tok`` beat taken this
                                                cycle
``evt_match_o``     out     8                   match tokens in the ``tok`` beat taken this
                                                cycle
``evt_chain_o``     out     8                   level best: usable chain slots of the served
                                                positions of a search window (``CHAIN_DEPTH``)
``best_nice_i``     in      9                   ``BEST_NICE.NICE_LEN``, taken with the command
``best_good_i``     in      9                   ``BEST_GOOD.GOOD_LEN``, taken with the command
``dbg_hash``        --      ``amp_dbgrd_if      debug reads of the hash table (register map
                            .unit``             target HASH)
``dbg_chist``       --      ``amp_dbgrd_if      debug reads of the history RAM (register map
                            .unit``             target CHIST)
==================  ======  ==================  ===============================================

Behaviour
---------

Segment command
~~~~~~~~~~~~~~~

- One command per segment, before its bytes. The lane takes a command (``seg.ready`` high)
  only when it is idle: the previous segment's last token beat has been taken. ``seg.ready``
  is high from the first cycle after reset.
- Lane positions are counted from ``P0 = seg_start - prime_len``; the lane sees at most
  ``span = prime_len + seg_len`` bytes (fewer after an early end of the byte stream). It uses
  ``prime_len`` and ``seg_len`` only: tokens carry distances, never positions.
- ``level = LVL_FAST`` selects greedy selection, ``LVL_DEFAULT`` one-position lazy
  evaluation, ``LVL_BEST`` the chains and two-position lazy evaluation of the compression
  algorithm page's *Level best* (the queue manager never passes the value 3; the lane treats
  it as ``LVL_DEFAULT``). ``best_nice_i`` and ``best_good_i`` are registered with the command
  and used for that segment only (at level best; the other levels ignore them).

Byte stream
~~~~~~~~~~~

The port is ``2W`` bytes wide. With ``NP = ceil(prime_len / 2W)`` prime beats:

- Beats ``0 .. NP-1`` are *prime beats*: beat ``k`` carries the bytes of lane positions
  ``P0 + 2W*k ..`` in bytes ``0 .. nbytes-1``, ``nbytes = 2W`` except beat ``NP-1``, which
  carries the rest of the prime, ``prime_len - 2W*(NP-1)`` bytes (1 .. ``2W``). The lane tells
  prime beats from segment beats by counting beats; no beat carries prime and segment bytes.
- The beats after them are *segment beats*: segment beat ``y`` carries the bytes of positions
  ``seg_start + y*W ..`` in bytes ``0 .. nbytes-1`` (bytes ``W .. 2W-1`` are ignored);
  ``nbytes = W`` except in the last beat, which has ``last`` set and ``nbytes`` 0 .. ``W``.
- A segment with ``span = 0`` is one beat with ``nbytes = 0`` and ``last``. A segment with
  ``seg_len = 0`` and a prime ends with its last prime beat (``last`` set, full count) or with
  an empty beat after it.
- The stream has ``D`` bytes in all, ``D <= span``. ``D < span`` is an *early end* (the feeder
  ends the stream after a failed source read; compression algorithm page, *Early end of a
  segment*). The last beat may then come at any point, full, partial or with ``nbytes = 0``
  (after full beats or alone, ``D = 0``); it may end the stream inside the prime (a prime beat
  with ``last`` and 0 .. its full count of bytes). The lane ends the segment at ``P0 + D``:
  tokens, hashability, compare lengths, match length limits and drop counts are those of the
  same segment with ``seg_end = P0 + D``, the token stream ends with ``last`` as for any
  segment, and the next segment starts with nothing of this one left over (see *Early end*).
  Assertions check that no beat takes the total past ``span``, that a beat reaching ``span``
  has ``last``, and that every beat without ``last`` has its full count.
- Data bytes above ``nbytes`` are ignored.

Token stream
~~~~~~~~~~~~

- The tokens of ``[seg_start, seg_end)`` in order (``seg_end = P0 + D`` after an early end;
  none when ``P0 + D <= seg_start``), as the compression algorithm page defines them, in slots
  ``0 .. count-1`` of each beat, ``count`` 1 .. ``W``. Beats with ``count = 0`` are sent only
  as the last beat of a segment whose last window produced no token (always the case for
  ``seg_len = 0``). ``last`` is set on the beat after which the segment has no more tokens;
  ``eob`` is always 0.
- Every match has length 3 .. 258 and distance 1 .. ``CWIN_BYTES``; ``token_t`` holds
  ``length - 3`` and ``distance - 1``.

Events
~~~~~~

- ``evt_drop_o``: one cycle after a window moves from the arbitration stage to the read stage,
  the number of its hashable positions that are dropped (0 .. ``W`` for a search window,
  0 .. ``2W`` for a prime window), else 0 (registered).
- ``evt_lit_o`` / ``evt_match_o``: the number of literals / matches of the ``tok`` beat that is
  taken (``valid && ready``) in this cycle, else 0.
- ``evt_chain_o``: at level best, in the cycle after each pass of a search window is loaded into ``C2``,
  the number of usable slots the pass compared (0 .. ``2W``; the four passes of a window sum
  to the algorithm page's ``CHAIN_DEPTH`` count of the window), else 0 (registered). Always 0
  at the other levels and in prime windows.

Debug reads
~~~~~~~~~~~

The two debug read ports follow the ``amp_dbgrd_if`` contract (one request outstanding, one
``rsp_valid`` pulse per accepted request, in order) and the register map's section "Halt, step
and debug reads".

- ``req_ready`` is high unless a request is in flight. An accepted request is answered in the
  second cycle after the one in which it is taken (``rsp_valid`` two cycles after
  ``req_valid && req_ready``); a new request can be taken in the cycle of that response.
- A request is served only when the lane has no segment (``seg.ready`` high in the cycle it is
  taken) and its index is in range; otherwise the response has ``rsp_err`` set, ``rsp_data``
  0, and no RAM is accessed.
- ``dbg_hash``: index ``h``, the bucket index (0 .. ``H - 1``; bank ``h mod B``, row
  ``h div B``). Data bit 63 the bucket's ``live`` bit, bit 62 slot 1's valid bit, bits 61:32
  slot 1's position, bits 31:0 slot 0's position (each the lane position modulo
  ``2^POS_W``, zero-extended; lane position ``p - G`` of source position ``p``, with
  ``G = P0 - pad`` of the compression algorithm page's *Priming*, ``G = P0`` without a prime),
  read from the copy that ``newest`` names. The bits are the
  stored ones: slot 0's position and slot 1's fields mean nothing while ``live`` is 0, and
  ``live`` is cleared when a segment starts.
- ``dbg_chist``: index ``i``, the 8 bytes at history RAM byte address ``8i`` .. ``8i + 7``
  (byte ``8i`` in bits 7:0); 0 .. ``HWORDS * W / 8 - 1`` (4,127 server, 527 bring-up). Lane
  position ``q = p - G`` of the last segment is at byte address ``q mod (HWORDS * W)``: word
  ``y`` of the RAM holds lane positions ``y*W .. y*W + W - 1`` modulo ``HWORDS * W`` (the
  ``pad`` bytes before ``P0`` are zero).

The reads use the RAM wrappers' debug read inputs, which take the RAM's own port (a read
address multiplexer in front of the single port or the read port): the hash read goes to one
copy of one bank, the history read to all four banks (``8 / W`` words are used). They never
meet a user access, as the lane's RAMs are accessed only while it has a segment; the request
cycle and the next are both earlier than the first RAM access of a segment taken in the same
cycle. The ``newest`` and ``live`` bits are read in the request cycle, the RAM data in the
next; the response register takes the selected fields, so no RAM output reaches the port
without a register.

Timing
------

- Throughput: one window per cycle while ``bytes_in`` has data and ``tok`` is ready, on any
  data (the selector never waits; see *Stored bytes and the selector loop*): ``W`` bytes per
  cycle in search windows, ``2W`` bytes per cycle in prime windows (``NP`` cycles for the
  prime, 64 cycles per KiB on the server configuration, 128 on bring-up). At level best one
  window every four cycles (*Level best: chain passes*), on any data: ``W / 4`` bytes per
  cycle in search windows (2 server, 1 bring-up), ``W / 2`` in prime windows (4 server,
  2 bring-up). Measured by the unit bench's ``tb_mlane_best_rate`` (middle half of each input,
  no gaps): 2.000 B/cycle server and 1.000 bring-up on each of its eight inputs, primes at
  4.000 and 2.000.
- Latency: search window ``y`` needs the next ``LAW = 2`` words (beats of ``W``) or the
  segment's last beat; a prime window needs the next ``2W`` bytes (the next prime beat, or the
  first two segment beats after the last prime beat). Without stalls, when the later of those
  beats is taken in cycle ``c``, the token beat of search window ``y`` can be taken in cycle
  ``c + 18`` (or one cycle after the previous window's beat, whichever is later). The change
  from the last prime window to the first search window costs one cycle. At level best the
  token beat of window ``y`` can be taken in cycle ``c + 24`` at the earliest (three more
  passes, and ``PR`` waits for the last pass of window ``y + 1``); derived from the stage
  table, not measured.
- After the last token beat of a segment the lane is idle in the next cycle. ``bytes_in.ready``
  can rise in the third cycle after the one in which the command is taken.

Microarchitecture
-----------------

Notation: ``W`` bytes per cycle, ``B`` banks, ``NBKT = H/B`` buckets per bank, ``WIN`` window,
``SB = 2W`` bytes stored per candidate (16 server, 8 bring-up), ``LAW = SB/W = 2`` look-ahead
windows, ``NPOS = 2W`` offsets of a record. Positions are lane-local (0 at ``G = P0 - pad``,
see *Priming datapath*) unless called global. "Word ``y``" is lane positions
``y*W .. y*W+W-1``; a search window is one word (``P_y = y*W``), a prime window two words
(``y``, ``y+1`` with ``y`` even). Windows are numbered by their first word.

Pipeline
~~~~~~~~

Records move through the stages below, one window (prime or search) per record. The table
gives the cycle in
which each stage register holds window ``y``, without stalls, when the beat that completes
window ``y``'s look-ahead is taken in cycle ``c``, and the work of the logic that feeds it.

=========  ======  ========================================================================
register   cycle   work
=========  ======  ========================================================================
``ASM``    c+1     look-ahead buffer of ``LAW + 4`` words; prime beats through the funnel;
                   the beat's word or word pair is written to the history RAM in cycle ``c``
``HS``     c+2     per offset (``NPOS``) the hash, bank and bucket index, hashability
                   (``p + 3 <= seg_end``, ``p >= P0``), from the record's ``3W`` bytes
``AR``     c+3     bank arbitration: per bank the lowest hashable position of the bank
                   (one-hot), its position and bucket index
``RA``     c+4     hash RAM read issued at the end of ``c+3`` from ``AR`` (address = winner's
                   bucket index, copy = newest-copy bit); forwarding selects; served and
                   dropped positions
``RD``     c+5     RAM data, forwarding multiplexer: the bucket as the sequential definition
                   sees it, with its live bit; the new bucket, written at the end of ``c+5``
``CS``     c+6     per served position its bank's bucket
``C1``     c+7     per candidate: distance ``d = p - c`` modulo ``2^POS_W``, usable (live
                   bucket and ``d <= WIN``; slot 1 also valid, slot 0 usable and at most
                   ``WIN`` after it), ``SB`` byte equalities, distance
``C2``     c+8     per candidate ``LS`` (leading equal bytes limited to ``min(SB, R)``) and
                   ``L8 = min(LS, 8)``; best candidate (larger ``L8``, slot 0 on a tie); has a
                   match; the best candidate's ``L8``, ``LS`` and distance
``PR``     c+9     waits for the next window's position-0 match (lazy evaluation of the last
                   position), or for ``last``
``T0``     c+10    per position: take, advance, open (taken, ``LS = SB``, ``R > SB``), token
                   word; fields of a match opening there and its history word index; the
                   short-distance table of window ``y + 1``
``T1``     c+11    chains from start offsets ``W/2 .. W-1``; history bank and first row
``T2``     c+12    chains from start offsets ``0 .. W/2-1``; history second row
``T3``     c+13    per start offset: exit and the fields of the match it opens
``SEL``    c+14    input skid buffer; the selector works in this cycle (the loop)
``P1``     c+15    output skid buffer: the window's token group (up to ``W + 1`` tokens)
``P2``     c+16    slot of each token (prefix count)
``CP``     c+17    compaction into slots ``0 .. W``
``OUT``    c+18    merge with the one-token carry; the ``tok`` beat
=========  ======  ========================================================================

``ASM`` to ``C2`` move as one shift register under one enable, ``fe_en = !C2.valid || PR
takes C2``; bubbles are not squeezed out, so the hash RAM read-modify-write always sees the
same stage distance between windows (see *Forwarding*). ``PR`` to ``T3`` move under a second
enable, ``!T3.valid || ready of the selector's input skid buffer``; ``P2`` to ``OUT`` under a
third, from ``tok.ready``. Each enable is its stage group's own downstream condition, so a
stage stalls only its upstream. The two skid buffers (``amp_skid_buffer``, registered ready)
keep the selector's decision, which depends on history RAM data, off every other enable.

Hashing and bank arbitration
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``HS`` computes ``h12``, ``h``, ``bank`` and ``idx`` for the ``NPOS = 2W`` offsets from the
record's ``3W`` bytes (positions at or past ``seg_end`` read as zero); offsets ``W .. 2W-1``
are hashable only in a prime window, and offsets before ``P0`` (``lead``, the first record
only) never. ``AR`` computes, per bank, the request vector ``hashable[i] && bank[i] == b`` and
its lowest set bit: a one-hot grant (checked by an assertion) that selects the winner's bucket
index and offset with an ``NPOS``:1 multiplexer. This multiplexer is the only steering into the RAMs: each bank's address, copy
select and write data come from its own winner, never from a per-position crossbar. ``RA``
marks a hashable position served when its index equals its bank winner's index; the others are
dropped and counted on ``evt_drop_o``. ``CS`` gives each served position its bank's bucket
(``B``:1 multiplexer per position, after the RAM); a dropped or non-hashable position gets no
candidate. Only offsets ``0 .. W-1`` go on to ``CS``; a prime record's compare results are
never used (the selector emits nothing for it).

Priming datapath
~~~~~~~~~~~~~~~~

Priming inserts ``2W`` positions per cycle with the port use of a search window: one winner
per bank, whose bucket is read at ``AR`` from the newest copy and written at ``RD`` to the
other copy. So a prime cycle needs no more RAM ports than a search cycle, and the forwarding,
invalidation and copy rules below hold for prime and search records alike (records keep their
order and stage distance; a prime record's positions all lie in one epoch, as ``2W`` divides
``WIN``). Lookups need ``W`` served positions per window; inserts are limited by banks, not by
positions, which is why priming can run at twice the rate: a prime window inserts at most
``B`` positions (expected for uniformly random banks on 16 banks: 10.3 of 16 positions per
prime window, against 6.5 of 8 per search window), and the others are dropped or share the
winner's bucket.

- Alignment. The controller computes ``pad = (-prime_len) mod 2W`` and
  ``NP = ceil(prime_len / 2W)``; lane positions count from ``G = P0 - pad``, so prime windows
  are the lane's words ``2j, 2j+1`` and the first search window (at ``seg_start``) is word
  ``2 NP``. The feeder's prime beats start at ``P0``; a byte funnel in the assembler shifts
  them by ``pad`` bytes: pair byte ``m`` is beat byte ``m - pad``, or byte ``2W - pad + m`` of
  the previous prime beat (the carry register) for ``m < pad``. The shift is a per-segment
  constant (a registered ``2W``:1 byte select), one beat in gives one pair out, and the last
  prime beat, which holds ``2W - pad`` bytes, leaves the carry empty. Segment beats are aligned
  already and bypass the funnel.
- Assembler. The look-ahead buffer holds ``LAW + 4 = 6`` words. A prime beat needs room for two
  words (``cnt <= 4``), a segment beat for one (``cnt <= 5``), both from registers only. A prime
  record is presented with words ``y .. y+3`` (its two words and the ``2W`` bytes its last
  offsets hash and store), a search record with ``y .. y+2``, as before; the first is removed by
  a shift of two words, the second of one. The record keeps its ``3W`` bytes; the fourth word
  goes beside it (``xb``) through ``HS`` and ``AR`` to ``RA``, where the winners' stored bytes
  are selected from the ``4W`` bytes. The counters step by ``2W`` positions (``gpos``, ``rem``)
  and two words (``wy``) per prime record.
- History. A prime beat writes its word pair in one cycle: words ``a`` and ``a + 1`` (``a``
  even) are in two different history banks at the same row, so the write port is ``2W`` bytes
  wide with no change to the RAMs (each bank still takes at most one write per cycle).
- Credit. A prime record takes one credit like a search record. Every prime record is older
  than every search record, so while the selector is at a search window all the records in
  flight behind it are search records of one word, and the history slack argument below holds
  unchanged.
- Early end. A last beat inside the prime (``last`` on one of the first ``NP`` beats) may carry
  fewer bytes. The exact byte count of *Early end* becomes ``full words * W + pad + nbytes``
  (the carry's ``pad`` bytes precede the beat's bytes), and an empty prime beat is a pure end
  marker only when ``pad = 0`` (otherwise the carry still holds ``pad`` bytes of the beat
  before). A last prime beat with more than ``2W - pad`` bytes leaves bytes in the carry; the
  assembler then adds one more pair from the carry alone (flush) before it presents the
  segment's last record. Only an early end can produce it.
- Cost: ``W`` more hash units and ``2W``-wide arbitration per bank (``HS``, ``AR``), the
  ``NPOS``:1 multiplexers of the winner's index and of its ``SB`` stored bytes (twice as many
  inputs), the ``xb`` word in three stage registers, two more buffer words, the ``2W``-byte
  carry register and the funnel, and the second write word of the history port.

Hash table RAMs
~~~~~~~~~~~~~~~

A bucket is two slots. A slot holds a valid bit, a position ``c`` (the lane position modulo
``2^POS_W``, ``POS_W = log2(WIN) + 2``: 17 bits server, 14 bring-up) and the ``SB = 2W`` bytes
that start there (zero past ``seg_end``), less byte 2 where it is implied. At level fast and
default slot 0 is written valid (it is valid whenever the bucket is live, see *Invalidation*);
at level best the second to fourth buckets of a chain take their slot 0 from the previous
bucket's slot 1, valid or not (*Level best: chain passes*). Byte 2 is not stored when
``HASH_W >= 10`` (server): a served position and every candidate of its bucket have the same
bucket index ``h`` (at level best the same chain hash ``hb`` of ``HASH_W - 2 >= 8`` bits), and
a hash of at least 8 bits fixes byte 2 once bytes 0 and 1 are equal (``h12[11:8]`` depends on
bytes 0 and 1 only, so the hash and bytes 0 and 1 give ``h12[7:0]`` and with it byte 2). The
compare then counts byte 2 as equal: when byte 0 or 1 differs the count has stopped before it.
Bring-up (``HASH_W = 9``, chain hash 7 bits) stores byte 2. The lane keeps the
architecture's two-slot bucket with ``2W`` bytes instead of eight so that the selector loop is
free of RAM data (see *Stored bytes and the selector loop*).

==============================  ====================  ====================
per lane                        server                bring-up
==============================  ====================  ====================
slot 0: valid, position, bytes  1 + 17 + 120 = 138    1 + 14 + 64 = 79 bits
slot 1: valid, position, bytes  1 + 17 + 120 = 138    1 + 14 + 64 = 79
bucket                          276 bits              158 bits
RAMs (``amp_ram_1p``)           32 x 256 x 276        8 x 128 x 158
hash table RAM bits             2,260,992 (2.26 Mb)   161,792 (0.16 Mb)
flops per bucket                3 (newest, live,      3
                                epoch parity)
flops                           12,288                1,536
==============================  ====================  ====================

The slot 0 valid bit (8,192 bits server, 1,024 bring-up) and bring-up's byte 2 (16,384 bits)
came with level best; the table is otherwise shared by all levels (*Level best: chain
passes*). Before this layout a slot held a valid bit, a 32-bit global position and all ``2W`` bytes
(322-bit buckets server, 194 bring-up: 2.64 Mbit and 0.20 Mbit per lane, with 4,096 and 512
newest-copy flops and a clearing pass of ``H/B`` cycles). The cut is 385,024 bits per lane
server (15 %) and 54,272 bring-up (27 %), for 8,192 and 1,024 more flops and no clearing
pass; the three pipeline registers of the 32-bit lowest-usable position per position
(``AR``, ``RD``, ``CS``: 768 flops server, 384 bring-up) are gone. Each logical bank is two
single-port copies (``amp_ram_1p``, ``NBKT`` x bucket, copy 0 and copy 1) and, per bucket in
flops, ``newest`` (the copy holding its latest value), ``live`` and the epoch parity of its
last write.

The position needs ``log2(WIN) + 2`` bits and no more: with the epoch rule below a live slot 0
is less than ``3*WIN + 6W`` positions old, so its distance modulo ``2^POS_W`` is exact; with
``log2(WIN) + 1`` bits a slot 0 at distance ``2*WIN + d`` would read as ``d``. The bytes need
``2W`` (less the implied byte): a match opening at offset 0 of window ``y`` must have its
length known, without history data, through the end of window ``y + 1`` (see *Stored bytes
and the selector loop*); the history read it issues serves window ``y + 2`` onwards. Fewer
bytes would put history RAM data into the selector's decision of the same cycle.

Port use per cycle and bank (one enabled cycle of the front):

- Read (window at ``AR``, when the bank has a winner): copy ``rc = newest[idx_r]``, address
  ``idx_r``.
- Write (window at ``RD``, when the bank had a winner): copy ``wc = !rc`` when the bank is read
  in the same cycle, else copy 0; address ``idx_u``; data the new bucket. ``newest[idx_u]``
  becomes ``wc``.

So each physical copy has at most one access per cycle, and a read and a write of a bank in
the same cycle always use different copies (both checked by assertions). The write can go to
either copy because it writes the whole bucket; the copy it leaves holds an older value that
``newest`` no longer names. Nothing runs at double speed. RAM accesses happen only in enabled
cycles; a RAM's read data holds while the front is stalled.

Forwarding
~~~~~~~~~~

The read of window ``y`` (issued at ``AR``) sees the writes issued in earlier enabled cycles:
those of windows up to ``y - 3``. The write of ``y - 2`` is issued in the same cycle (the read
copy returns the value before it), and ``y - 1`` writes one enabled cycle later. ``RD``
therefore takes, per bank, the first match of:

1. window ``y - 1``'s new bucket (in ``RD``) when it wrote the same bucket;
2. window ``y - 2``'s new bucket (held one more cycle in a write-back register) when it wrote
   the same bucket;
3. the RAM data.

The index compares are made at ``AR`` (``y`` against ``y - 1`` and ``y - 2``, both still in
flight) and registered, so ``RD`` is a three-way multiplexer. A bubble in a stage has no
winners and forwards nothing. With this, the bucket that window ``y``'s served positions see is
the bucket "as it stands after all updates of earlier windows", as the algorithm page defines.
Two updates of one bank between its read and its use (``y - 1`` and ``y - 2``) are both
covered; in a window only the winner updates a bank.

Invalidation
~~~~~~~~~~~~

The algorithm page's table is empty at the start of each segment and a candidate is usable at
distances 1 .. ``WIN``. The lane keeps this without a clearing pass of the RAMs, with the
per-bucket flops:

- Every ``live`` bit is cleared in the cycle the segment starts (the pipeline is empty then);
  reset clears them too, so the RAMs' unknown contents after reset are never used. Positions
  are lane positions, 0 at ``G``, counted modulo ``2^32`` in the window records.
- A write makes its bucket live and stores the epoch parity of the written window,
  ``E = floor(p / WIN) mod 2``. Windows reach ``RD`` in position order and ``WIN`` is a
  multiple of ``2W``, so the epoch of the written window steps by at most one per window. When
  it steps to ``E``, every bucket whose last write has the parity of ``E`` (written in
  ``E - 2`` or earlier, already cleared then) and that is not written in that cycle loses
  ``live``: each later window is more than ``WIN`` past all of its positions, so none of them
  is usable any more.
- The read at ``AR`` takes the winner bucket's ``live`` bit with its ``newest`` bit; a
  forwarded bucket (``y - 1`` or ``y - 2``) is live. The new bucket's slot 1 gets valid = the
  old bucket's ``live``.
- In ``C1`` slot 0 is usable when the bucket is live and ``1 <= d0 <= WIN``; slot 1 when the
  bucket is live, slot 1 is valid, slot 0 is usable, slot 0 is at most ``WIN`` positions after
  slot 1 (the gap) and ``1 <= d1 <= WIN``.

Why this is the sequential definition: a live bucket was written in this segment, in epoch
``E - 1`` or ``E`` of the latest written window (``E - 2`` when it is read in the cycle that
clears it), and the read window is at most three windows (of at most ``2W`` positions) ahead
of the written one. So slot 0
is less than ``3*WIN + 6W`` positions old and ``d0`` is exact; slot 1, when it moved to slot 1,
came from a live bucket of the same kind, so the gap is also below ``3*WIN + 6W`` and exact,
and with ``d0 <= WIN`` and the gap at most ``WIN``, ``d1 <= 2*WIN`` is exact too (all below
``4*WIN = 2^POS_W``). A slot 1 that is usable by the definition (``d1 <= WIN``) has a newer,
therefore usable, slot 0 and a gap below ``WIN``, a live bucket, and was valid when it moved
(it was in the segment and within ``WIN`` of the writer), so every test passes; one that is
not usable fails a test: from an earlier segment it is not valid, and otherwise its exact
``d1`` exceeds ``WIN`` or slot 0 is already out of the window. Cleared buckets hold only
unusable slots, as shown above.

History RAM and bypass
~~~~~~~~~~~~~~~~~~~~~~

The history holds the lane's recent bytes for match extension past the ``SB`` stored bytes. It
is written when a beat is taken (word ``y`` = lane positions ``y*W ..``: a segment beat
writes one word, a prime beat a word pair, see *Priming datapath*) and read by the selector. Organisation: four banks of ``amp_ram_1r1w``, each ``HROWS`` x ``8*W`` bits; word
``a`` lives in bank ``a mod 4``, row ``(a div 4) mod HROWS``. ``HWORDS = 4*HROWS =
WIN/W + KMAX`` with ``KMAX = 32`` windows of slack: server 4 x 1032 x 64 bits (33,024 bytes),
bring-up 4 x 264 x 32 bits (4,224 bytes). The word index of a window is a counter that wraps
at ``HWORDS``; no modulo is computed.

A read takes ``2W`` bytes at any byte address ``A``: it needs words ``a, a+1, a+2``
(``a = A div W``), so each bank reads one row (``row(a)`` or ``row(a) + 1``, by bank) and the
selector picks the ``2W`` bytes from the three words with a byte shift by ``A mod W``. For
``W = 8`` that is the 16-byte read at any offset.

Slack: the lane takes a beat only while fewer than ``KMAX`` windows are taken but not yet
consumed by the selector (a credit counter). A read issued for window ``y`` needs addresses
``>= (y + 1) * W - WIN``; the newest word written is at most ``y + KMAX - 1``, and a word is
overwritten only by the word ``HWORDS`` later, so a distance of exactly ``WIN`` with length 258
is always still in the RAM. The lane holds at most 18 windows (four beat buffers, twelve stage
registers, two skid entries), so the credit never limits throughput.

Bypass: a read issued when the selector is at window ``y`` serves window ``y + 2`` with its second
half (its first half falls in window ``y + 1``, which a new match's stored bytes cover and a
continuing match's previous read served). For distances ``d >= W`` every byte it needs is at most in
window ``y + 1``, which was taken (and written) before window ``y`` left the assembler, because it
is ``y``'s look-ahead. For ``d < W`` (1 .. 7 server, 1 .. 3 bring-up) the bytes are in the windows
being compared themselves, not yet written: these compares come from the record's own bytes, a table
``eqd[dd][j] = (S[P+j] == S[P+j-dd])`` for ``dd = 1 .. W-1``, computed per window in ``T0`` and
selected by the distance. Overlapping matches at distances 1 .. 15 are therefore served: below ``W``
by the table, from ``W`` on by the RAM (all such bytes are written before the read).

Selector
~~~~~~~~

The decisions at a position depend only on the matches of that position and the next one, so ``T0``
.. ``T3`` compute, for every start offset ``s`` of the window, the chain of tokens the algorithm
page's loop would produce from a cursor at ``s``: per position ``take`` (greedy: has a match; lazy:
has a match and not "``q+1`` has a match with larger ``L8``"), advance (``L`` for a taken match of
known length, 1 for a literal), and from the last position down the chain mask and exit. A chain
exits either with a start offset into the next window (it may skip a whole window, after a match of
known length up to ``SB``) or with an *open* match: a taken match with ``LS = SB`` and ``R > SB``,
whose length needs the history. A taken match with ``LS < SB``, or with ``R <= SB``, has the known
length ``L = LS`` (``LS`` is the longest common prefix up to ``min(SB, R)``, and ``L8 = min(LS, 8)``
is the algorithm page's compare length, which alone decides the candidate and the lazy rule). The
last window of a segment never exits with an open match. For ``W = 8`` the chain is resolved in two
stages of four positions.

The only loop-carried state is the selector state: either a start offset, or the open match
(distance, bytes already covered, first offset of the window still to compare, the offset where
the length limit ``min(258, R)`` ends it, and its history read position). In each cycle the
selector:

1. If a match is open and the window is not covered by its stored bytes: takes the compare of
   the window's bytes against the bytes at distance ``d`` (registered in the previous window,
   see below) from the first uncompared offset, finds the first mismatch, limited by the
   length limit. A window that the stored bytes cover (the window after the match's start)
   only advances the match. If the match runs through the window, the state
   stays open and no token is emitted. Otherwise it emits the match token (length = bytes
   covered + end offset) and continues with the chain of the end offset.
2. Otherwise picks the chain of the start offset (the segment's first token offset in the
   window that holds ``seg_start``; prime windows emit nothing).
3. Takes the chain's mask as the window's tokens and its exit as the next state.
4. Issues the history read for the match open at the end of the window (address
   ``P_{y+1} - d``, ``2W`` bytes; a continuing match reads the next ``W`` bytes on): its
   second half serves window ``y + 2``.

History data timing: a match that opens in window ``y`` covers window ``y + 1`` with its
stored bytes (``SB = 2W`` bytes from an offset ``x`` reach offset ``x - 1`` of window
``y + 2``). The read issued in window ``y`` returns its data in the selector's next window
(``y + 1``), where the second half is compared with the look-ahead bytes of window ``y + 2``
and the result is registered; window ``y + 2`` (the first one with bytes to compare) then
decides from that register, and so does every later window of the match. The ``eqd`` table
for ``d < W`` is registered the same way. So no decision of the selector depends on RAM data
of the same cycle, and the read address and enable are formed from registers only: a
continuing match's next address (row increment), or the precomputed address of the chain's
open match, chosen by the end offset from the registered compare. The selector takes a record
in every cycle in which one is there and its output skid buffer is ready.

Critical path (estimate, not yet timed): for ``W = 8``, two paths of about the same depth.
The loop: registered compare, first-mismatch priority, 8:1 chain select, next-state and read
address multiplexers into the history RAM address (registered) and the loop registers. The
compare: history RAM output, 4:1 word and 8:1 byte select (both selects registered), 8-bit
compares, the ``eqd`` select, into the compare register. Both end in flops; neither passes a
RAM.

Stored bytes and the selector loop
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``W = 8`` and eight stored bytes per candidate, a match opening in window ``y`` needs the
history for window ``y + 1`` already; that read can only be issued in window ``y``, so its data
decides the match's end in window ``y + 1`` in the same cycle, and the chain from that end can
open the next match, whose read address would then depend on RAM data of that cycle (RAM to
RAM in one cycle, not allowed). Back-to-back matches of 9 to 15 bytes form a loop of match,
read address, RAM data, end, next match, with at least two cycles per step for a step of
less than two windows. Options weighed:

- A second history read port (a second copy of the history RAM, 264 Kbit per lane for
  ``W = 8``, or banking for two independent ``2W``-byte reads per cycle). It does not break the
  loop: the next match is one of up to ``W`` chain exits, chosen by an end offset that is
  known only from the RAM data of the same cycle, so two ports can cover two guesses, not every
  case; a bubble stays on some data.
- Speculative extension reads for every candidate start offset of the window (the first
  extension compare of every position's match, made before the selector). It breaks the loop
  but needs up to ``W`` independent reads per cycle: ``W`` copies of the history, 2.1 Mbit per
  lane for ``W = 8``, and ``W`` more 8-byte compare units.
- ``SB = 2W`` stored bytes per candidate (chosen). The front end computes the compare length up
  to ``2W`` from the hash table data, as the loop-free part of the pipeline, and every match's
  first history compare moves to the window after next, as it was for ``W = 4`` with eight
  bytes. The loop has no RAM data in it and never waits, on any data.

Cost of the choice for ``W = 8`` (bring-up, ``W = 4``, keeps 8 bytes): 15 stored bytes per
slot instead of 7 (byte 2 implied in both), 275-bit buckets instead of 147, 2.25 Mbit instead
of 1.20 Mbit per lane (+1.05 Mbit); ``2W`` byte compares per
candidate in ``C1`` (256 instead of 128 per window); the bucket registers of ``RD``, the
write-back hold and ``CS`` 128 bits wider per bucket (about 7,200 flops); one more look-ahead
beat (``LAW = 2``, records of ``3W`` bytes through ``ASM`` .. ``T3``, about 1,000 flops). The
history RAM is unchanged (one read port); the first half of each read is no longer compared.

Token output and backpressure
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A window gives a group of up to ``W + 1`` tokens: the closed match (if any), then the chain
tokens in position order. ``P2`` computes each token's slot (prefix count of the mask, plus
one when a match closed), ``CP`` compacts them (one-hot select per slot) and ``OUT`` merges
them with a one-token carry register: the beat takes the carry and then the group, at most
``W`` tokens; a ``W + 1``-th token becomes the new carry. The carry never holds more than one
token: the tokens of windows ``k+1 .. y`` start at distinct positions of those windows, except
at most one match opened before, so carry plus group never exceeds ``W + 1`` (checked by an
assertion).
A carry with no group behind it leaves alone; the segment's ``last`` goes on the beat that
empties both. A group with no token and no ``last`` gives no beat.

``tok.ready`` low holds ``OUT``; ``P2`` and ``CP`` then stop, the output skid buffer fills and
the selector stops (no window consumed, no history read issued: the RAM output holds until
the next read). ``bytes_in.valid`` low empties the front into the skid buffers; the selector
simply waits.

Early end
~~~~~~~~~

The assembler's record of window ``y`` carries ``rem``, the bytes from ``P_y`` to the segment's
end (saturated at 511), and ``last``; every later use of ``seg_end`` comes from ``rem``. The
register behind ``rem`` is loaded with ``span`` at the segment's start and drops by ``W`` per
record. When the last beat is taken it is set to the exact count instead: the buffer then holds
only full beats before the last one, so the count is the number of full beats left after the
cycle's shift, times ``W``, plus the last beat's ``nbytes``. ``last`` is "last beat taken and
``rem <= W``". For a stream of ``span`` bytes this gives the same values as before; after an
early end it gives those of a segment with ``seg_end = P0 + D``.

An empty last beat that follows other beats takes no buffer slot, no history word and no
credit: it only marks the end, so the window of the beat before it is the last one
(``rem = W``). Alone (``D = 0``) it takes a slot and is the segment's one empty window
(``rem = 0``), as for ``span = 0``.

Records formed before the last beat was taken: a record of window ``y`` is formed only when
beats ``y .. y + LAW`` are in or the last beat is. Formed earlier, its beats ``y .. y + LAW``
are full and none is the last, so ``D >= P_y + (LAW + 1) * W`` and both the ``span`` count and
the exact count of ``rem`` are at least ``3W``. Every field the stages ``HS`` to ``T0`` derive
from ``rem`` is then the same under both: hashability (needs ``W + 2``), the compare limits
``min(SB, R)`` with ``R > SB``, the positions below ``seg_end``, the open test ``R > SB``. Only
the length limit of a match that opens in such a window, ``min(258, R)``, can be too large.
So the selector ends an open match at the first offset that mismatches, reaches that limit, or
is not below ``seg_end`` (the per-position flags ``vpos`` of ``T0``, exact in the last window,
carried in the selector record), and always in the segment's last window (at its end when the
match runs through it). The last window is never one that the match's stored bytes cover: the
match opened with ``R > SB`` bytes left, which places ``seg_end`` past the window after the
match's start (checked by an assertion). The closed match then has the length limit
``min(258, seg_end - p)`` of the shorter segment.

An early end inside the prime leaves only prime windows, or a last window whose start offset
``start_off`` is at or past ``rem``: no position of it is below ``seg_end``, so no token is
emitted and the last token beat has ``count = 0``. The records of the segment already in the
pipeline when the last beat comes drain as usual; the segment control waits for the last token
beat, the credit counter is back at zero (one credit per buffer slot), the assembler, selector
and token output are back in their start state, and hash slots and history words of the segment
are never usable in the next one (their positions are below its base).

Cost and timing: one more input to the ``rem`` register's multiplexer (a 3-bit count shifted by
``log2(W)`` plus ``nbytes``), ``W`` more bits in the selector record, and one more term in each
offset of the selector's end priority and in its end condition (a registered record bit); the
end condition does not wait for anything. For a stream of ``span`` bytes none of it changes a
value: the exact count equals the ``span`` count, and in the last window the length limit
already ends an open match at or before ``rem``.

Level best: chain passes
~~~~~~~~~~~~~~~~~~~~~~~~

Level best (compression algorithm page, *Level best*) compares every served position against
up to eight candidates of its chain and rates at ``W / 4`` bytes per cycle (the requirement:
at least 2 per lane on server, 1 on bring-up). The lane runs each window through the front in
four *passes* and keeps the chains in the hash table RAMs above.

Structure, options weighed:

- A per-position previous-occurrence table (``WIN`` entries of a position, 480 Kbit per lane
  server) links each position to the previous one of its hash. Reaching the eighth candidate
  walks the table (a loop that searches a RAM, eight dependent reads), and every candidate needs
  its compare bytes from the history: 16 random 8-byte history reads per cycle at 2 B/cycle,
  against the one read port the selector already uses. Rejected.
- Eight-slot buckets at the same ``H`` buckets: four times the table, 9 Mbit per lane server
  (6.8 Mbit more) for one level. Rejected.
- Chosen: *chains in the existing table*. A chain is four buckets of one bank (eight slots,
  each with its position and ``SB`` stored bytes, so every compare is against stored history
  without a history read); there are ``H / 4`` chains (1024 server, 128 bring-up). The four
  buckets are four independent addresses known from the hash alone, read one per pass: no
  walk. Storage per lane is the table above (2,260,992 RAM bits and 12,288 flops server,
  161,792 and 1,536 bring-up), shared with fast and default; no RAM and no read port is added
  (the history RAM keeps its one read port). Level best gives up bucket count (``H / 4``
  chains) for depth; fast and default keep all ``H`` buckets.

Mapping: chain ``(bank, cidx)`` has *part* ``k`` (``k = 0 .. 3``) at bucket index
``idx = k * NBKT / 4 + cidx`` of bank ``bank`` (``NBKT / 4 >= 1`` since ``H >= 4B``); chain
slots ``2k`` and ``2k + 1`` are part ``k``'s slot 0 and slot 1. A debug read of bucket ``h``
(*Debug reads*) therefore shows part ``k = h div (H / 4)`` of chain ``hb = h mod (H / 4)``.

Passes. The assembler presents each record (prime or search) in four consecutive enabled
cycles with a pass number ``k = 0 .. 3`` and removes it after pass 3; fast and default
present it once (``k = 0``). Every pass is a record of its own in ``ASM`` .. ``C2`` (one shift
register, bubbles kept), so pass ``k + 1`` is always one stage behind pass ``k`` of the same
window. ``HS`` computes the chain hash ``hb`` and the index ``{k, cidx}``; the four passes of a
window have the same hashability, banks, winners, served and dropped positions, and only pass 0
counts its drops on ``evt_drop_o``.

RAM schedule. Pass ``k`` reads part ``k`` (``AR``) and writes it two enabled cycles later
(``RD``); the next window's pass ``k`` reads part ``k`` four enabled cycles after the first
read, when the write is in the RAM. The index compares of *Forwarding* include ``k`` and never
hit at level best (the records one and two stages ahead are other parts). Pass ``k``'s write
meets pass ``k + 2``'s read of the same bank in one cycle: the two-copy rule above serves it
unchanged.

Update (the chain's shift by one slot). In ``RA`` the new bucket of part 0 is {slot 0 = the
winner, valid; slot 1 = old part 0's slot 0, valid when part 0 was live and its slot 0 valid},
as at the other levels. The new bucket of part ``k >= 1`` is {slot 0 = old part ``k - 1``'s
slot 1, valid when that part was live and its slot 1 valid; slot 1 = old part ``k``'s slot 0,
valid when part ``k`` was live and its slot 0 valid}. Old part ``k - 1`` is the previous pass's
bucket, in the ``RD`` register of the same bank while pass ``k`` is in ``RA`` (the winners are
the same). All four parts of a chain are written in the same window, so their ``live`` and
epoch bits agree; each part is invalidated as above.

Usable slots (``C1``). Chain slot ``2k`` is usable when the part is live, the slot is
valid, ``1 <= d <= WIN`` and, for ``k >= 1``, chain slot ``2k - 1`` is usable and its distance
is smaller than ``d`` (the usable bit and the 16-bit distance of the ``C1`` register of pass
``k - 1``, one stage ahead); chain slot ``2k + 1`` as slot 1 at the other levels: slot ``2k``
usable, the slot valid, the gap at most ``WIN`` and ``1 <= d <= WIN``. Why this is exact: two
neighbouring slots of a chain were neighbours when the newer one was inserted, and the older
was then slot 0 of a live part 0, so their real gap ``G`` is below ``3 * WIN + 6W``. With the
newer one usable (real distance ``D <= WIN``), the older one's real distance ``D + G`` is below
``4 * WIN + 6W``: below ``4 * WIN = 2^POS_W`` the modular ``d`` is exact; from ``4 * WIN`` on
``d = D + G - 4 * WIN`` is not larger than ``D`` (as ``G < 4 * WIN``), so the test fails, as it
must. So the chained test gives exactly the algorithm page's usable prefix.

Compare and merge (``C2``). The decision length is ``lc = LS`` (``LB`` of the algorithm page,
at most ``SB``) at level best and ``L8`` at the other levels. Per pass, the pass's candidate is
slot 1 when it is usable and its ``lc`` is larger than slot 0's and slot 0's is below
``NICE'``, else slot 0. At level best it is merged with the ``C2`` register, which holds the
previous pass of the same window: the previous candidate stays unless the pass's candidate has
a match and the previous has none, or has a larger ``lc`` while the previous one's ``lc`` is
below ``NICE'``. After pass 3 the ``C2`` register holds the window's candidate, its ``lc``,
``LS`` and distance; ``C2`` offers only pass 3 to ``PR`` (``fe_en = !C2.valid || C2 is not the
last pass || PR takes C2``). The merge is a 5-bit compare and a multiplexer behind the
per-pass pick. ``NICE'`` and ``GOOD'`` are the registers clamped to 3 .. 31 once per segment
(``lc <= 16``), 31 at fast and default.

Selection (``PR``, ``T0``). ``T0``'s take of position ``x``: greedy at fast; at default
"no larger ``lc`` at ``x + 1``"; at best ``lc(x) >= GOOD'`` or no larger ``lc`` at ``x + 1``
or ``x + 2``. Positions ``x + 1`` and ``x + 2`` past the window are positions 0 and 1 of the
next window's record in ``C2`` (its last pass), which ``PR`` waits for as before. The chains,
open matches, selector loop, history reads and token output are those of the other levels; the
selector sees one record every four cycles.

Chain event: in the cycle after a pass of a search window is loaded into ``C2``,
``evt_chain_o`` gives the count of its usable slots (0 .. ``2W``), a popcount of the ``C1``
usable bits.

Timing (estimate, not yet timed): the added logic sits beside the existing paths, none through
a RAM. ``C1``: the 17-bit distance subtract, then a compare with the registered distance of the
previous pass (two carry chains in series, below the 32-bit add of 1.1 ns). ``C2``: the per-pass
pick on 5-bit lengths and the merge (a 5-bit compare and a multiplexer) after the first-mismatch
encode. ``RA``: part ``k``'s slot 0 comes from the ``RD`` register (a 2:1 multiplexer off the RAM
path); slot 1's valid bit adds one AND after the RAM output. ``T0``: the ``+2`` lazy compare and
the good-enough compare in parallel with the existing ``+1`` compare.

Properties for the bound checker (``dv/sva/mlane``): at fast and default every front record
has pass 0; at best the assembler presents pass ``k + 1`` of a record in the enabled cycle
after pass ``k`` (``k < 3``) with the same record, and pass 0 only after pass 3 or a bubble;
at best every ``C2`` record offered to ``PR`` is a pass 3; at best a write of part ``k >= 1``
of a bank is preceded, in the previous enabled cycle, by a write of part ``k - 1`` of the same
bank; ``evt_chain_o <= 2W`` and 0 outside level best; the one-copy-per-access and
different-copies properties of *Hash table RAMs* at every level.

Parameter checks and not built
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The top checks the legal values above at elaboration, and that ``bytes_in`` is
``2 * CLANE_BYTES`` bytes wide. The debug reads are tested at the top level by the debug unit's
tests; the unit bench has a smoke test of both ports only.
