Output placement (amp_seg_place)
================================

The output placement block sits between the compression lanes' encoders and their write DMA
ports. It makes the outputs of a split job's segments one contiguous stream at ``dst``:
segment ``k``'s bytes belong at offset ``off_k = size_0 + ... + size_(k-1)``, which is known
only when every earlier segment has ended, while the segments run at the same time and end out
of order. A segment whose offset is not known yet keeps its output in its lane's holding
buffer and, once that is full, writes the overflow into a provisional region of the
destination, from which the compaction engine reads it back into the segment's final stream.
Its RTL is in ``rtl/seg`` (``amp_seg_place``, ``amp_seg_place_ch``, ``amp_seg_place_rule``,
``amp_seg_hold``, ``amp_seg_comp``); its checkers belong in ``dv/sva/seg``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 22 54

   * - Port
     - Type
     - Use
   * - ``enc_wr[NUM_CLANES]``
     - ``amp_wr_if.dma``
     - writer port of lane ``l``'s encoder (the block acts as the write DMA towards it)
   * - ``dma_wr[NUM_CLANES]``
     - ``amp_wr_if.wr``
     - lane ``l``'s writer port of the write DMA
   * - ``pc_*[NUM_CLANES]``
     - valid/ready, flat
     - placement command of the lane's next segment: job slot, segment index ``k`` (0 to
       ``2 * NUM_CLANES - 1``), job tag,
       ``seg_start``, ``seg_len``, ``huff``, ``dst_addr``, ``dst_cap``
   * - ``slot_start_i[JOB_SLOTS]``
     - pulse
     - a job takes the slot: its placement state is cleared
   * - ``slot_stop_i[JOB_SLOTS]``
     - level
     - the job is stopped: ``dat_full`` to all its encoders
   * - ``slot_full_o[JOB_SLOTS]``
     - level
     - the job's output certainly passes ``dst_cap``
   * - ``hold_o[NUM_CLANES]``
     - level, registered
     - lane ``l``'s segment waits on a nearly full holding buffer and no provisional beat may
       leave: its feeder's read port takes no shared read credits (read DMA ``pool_hold_i``)
   * - ``wr_comp``
     - ``amp_wr_if.wr``
     - the compaction engine's writer port (provisional writes; top-level port ``WR_COMP``)
   * - ``rd_comp``
     - ``amp_rd_if.req``
     - the compaction engine's read port (read-back; top-level port ``RD_COMP``)

Parameters: ``NUM_CLANES``, ``DATA_BYTES``, ``JOB_SLOTS`` (``2 * NUM_CLANES``), ``HOLD_WORDS``
(holding-buffer words per lane, a power of two). The top level gives
``HOLD_WORDS = 4 * CWIN_BYTES / DATA_BYTES``: 4096 words on server (128 KiB per lane), 1024 on
bring-up (16 KiB per lane).

Behaviour
---------

Per job slot the block keeps ``next_seg`` (the lowest segment of the job whose size is not yet
final) and ``next_off`` (its offset: the sum of the sizes of the segments before it), cleared
at slot start. A segment's size is final once its encoder's last beat (``dat_last``) has
entered the block and, if it wrote provisional bytes, their read-back has returned its last
beat (``size_valid``); its size is the number of bytes the encoder gave. When that segment is
``next_seg``, ``next_off`` grows by its size and ``next_seg`` moves on; a segment that ends
earlier than its turn keeps its size until it is ``next_seg``. So segment ``k``'s offset becomes
known, in the block, in the cycle after the sizes of segments ``0 .. k-1`` are all final and the
channel of segment ``k`` holds its placement command.

Per lane a channel (``amp_seg_place_ch``):

1. takes the placement command, then the encoder's open (its address and capacity are not
   used);
2. passes every beat of the encoder through its holding buffer: a FIFO of ``HOLD_WORDS`` beats
   (data, byte count, last; ``amp_seg_hold``) on ``HOLD_WORDS / 512`` groups of
   ``amp_ram_1r1w`` (one group below 1024 words; one write and one read per cycle, registered
   output, the head in the RAM output register). Words go to the groups in turn, each group
   from its address 0 up, and every group has its own write and read address registers,
   advanced only by its own accesses: an address register drives one group's macros (20
   register-file macros on server) instead of all 160 of a lane, the net on which the unit's
   raw synthesis view failed. Beats are stored as the encoder gives them (any byte count; the
   write DMA packs them). In the six cycles after the command, ``amp_seg_place_rule`` computes the segment's
   provisional region (below): its offset ``base_k`` from ``dst`` and its ``room_k`` in bytes;
3. while the offset is not known, the FIFO holds ``HOLD_WORDS - 2`` beats or more, the job is
   not stopped, the room has two beats left and ``base_k + pv_bytes`` lies four beats below
   the job's output bound (below), gives its oldest beats to the compaction engine, which
   writes them in order to ``dst + base_k`` onwards (``pv_bytes`` counts them);
4. when the segment's offset is known, opens the write DMA stream at ``dst_addr + off_k`` with
   capacity ``dst_cap - off_k`` (0 when ``off_k >= dst_cap``) and the job's tag (so do the
   compaction engine's streams and reads). Once no provisional beat is
   offered any more, it asks the engine to read the ``pv_bytes`` provisional bytes back (after
   every provisional write of the segment is durable) and passes the returned beats into the
   stream first, then drains the FIFO at one beat per cycle; the beats that follow go through
   the now draining FIFO, at full rate. Segment 0 (``off_0 = 0``) and whole jobs open at once
   and never write provisionally, so their beats go straight through (the buffer adds three
   cycles). The stream therefore carries every byte of the segment in order, at its final
   address; a stopped job's segment skips the read-back (its provisional bytes are not moved);
5. while the offset is not known, the buffer is full and no provisional beat may leave, holds
   ``dat_ready`` low: the encoder and its lane wait until an earlier segment ends. From three
   quarters full in that state ``hold_o`` rises, so the lane's feeder gives its shared read
   credits back as it drains (read DMA page, ``pool_hold_i``) and keeps only its reserved
   minimum while it waits. No provisional beat may leave when the room is used up, when the
   next provisional bytes would not lie below the job's output bound (item 3), or when the job
   is stopped; ``hold_o`` covers all three. Were it to cover only the first, a later segment
   whose region has room but whose bytes lie above the output bound would wait with its feeder
   on the shared credits; on bring-up (a pool of three) that leaves the earlier segment it waits
   for on its one reserved credit: one 128-byte burst per read latency;
6. once the stream's last beat has gone to the write DMA and every provisional write of the
   segment is durable, moves the segment's provisional and read-back errors into a one-entry
   status register and takes the lane's next placement command (a lane runs up to two
   segments: segment unit page, lane control); the write DMA returns a port's statuses in open
   order, so the next status of the port is this segment's, and the channel passes it to the
   encoder (bytes written, overflow, error, with the registered errors added) while the next
   segment runs. A segment that ends while the register still waits for the previous status
   waits too. ``dat_full`` to the encoder is the OR of: the job's stop,
   and the channel's own overflow test ``base + count > dst_cap``, where ``count`` is the bytes
   the encoder gave so far and ``base`` is the segment's offset once known, else the slot's
   ``next_off`` (a lower bound of it), both registered. When that test is true the job's output
   is certain to pass ``dst_cap`` and ``slot_full_o`` rises; the scheduler stops the job.

Nothing is written at or past ``dst + dst_cap``: every stream's capacity ends there, and every
provisional region ends at or below it. ``dst + off_k`` never lies below the bytes of earlier
segments, since ``off_k`` is the exact sum of their sizes. The write DMA's status of the stream
is durable, and the channel waits for the status of every provisional write, so the segment's
done (after that status) and hence the job's record follow every data write of every segment,
provisional ones and moves included.

Deadlock: a channel waits only for segments of a lower index of its own job and for the
compaction engine; a lane's second segment is taken by its channel only after the first one's
stream has ended, so it never delays it (segment unit page, lane control, for the argument over
two segments per lane). Segment 0 never waits; every segment's stream closes (also after a stop,
since the encoder then drains its tokens and closes), so the offsets of all segments become
known in turn. A read-back waits only for the durability of its own segment's provisional
writes (the engine's write port never waits for a channel: a chunk whose lane stops offering is
closed by an empty last beat) and for a read credit: the engine's read port has a reserved
minimum of one (top-level read credits), because a lane whose read-back is pending may hold
the shared pool. A lane that waits holds at most its feeder's reserved minimum once ``hold_o``
has been high long enough for its shared credits to drain (and at most its cap before that);
every other port keeps its reserved minimum. With ``huff = fixed`` no shared unit serves the
waiting lane; with dynamic coding the table builder must not start a table for a lane whose
encoder cannot take it (table-builder and encoder pages), or a waiting lane could hold the
builder.

Sizing. The holding buffer of segment ``k`` must hold what the segment writes before segment
``k - 1``'s size is final. For the requirements' 512 KiB target job on the conveyor (six
segments, lane ``l`` running segments ``l`` and ``l + 4``), the project's conveyor timing model
(reference model, timing part) gives as the largest amount held per lane 21.6, 47.1, 54.4 and
63.2 KB for lanes 0 to 3 at the job's 55 % output ratio, and 39.3, 85.6, 98.9 and 114.9 KB on
incompressible data. ``HOLD_WORDS`` therefore stays at ``4 * CWIN_BYTES / DATA_BYTES``: 4096
words of 32 bytes, 128 KiB per lane on server, before and after the conveyor (16 KiB per lane
on bring-up, unchanged). On bring-up a large job split two or more ways makes the holding
buffer fill; its later segments then write provisionally as far as their room goes (below),
and wait after that.

Provisional region
------------------

A segment's provisional region must lie where no final byte of any segment lands before the
region has been read back, above the segment's own final place (so that the read-back and the
final stream only ever write below or at the bytes they read), and inside ``[dst, dst +
dst_cap)``. The rule uses a proven bound of the output of any run of segments.

**Bound of a segment's output.** A segment of ``L`` source bytes is at most ``B(L) = lin(L) +
C`` bytes, by Huffman mode:

.. list-table::
   :header-rows: 1
   :widths: 14 36 10 40

   * - ``huff``
     - ``lin(L)``
     - ``C``
     - reason
   * - fixed
     - ``L + (L >> 3) + (L >> 11)``
     - 64
     - a literal is at most 9 bits; a match of length 3 to 10 at most 7 + 5 + 13 = 25 bits,
       a longer one at most 8 + 5 + 5 + 13 = 31 bits (fewer than 9 bits per byte either way);
       each block adds 10 bits
   * - auto
     - ``L + (L >> 9)``
     - 64
     - the table builder picks the cheapest coding by exact cost, so a block is at most its
       stored form: 8 bits per byte plus 42 bits (3 header bits, 7 pad bits, LEN and NLEN)
   * - dynamic
     - ``2L + (L >> 3)``
     - 1280
     - codes are at most 15 bits and a match costs at most 15 + 5 + 15 + 13 = 48 bits for 3 or
       more bytes, so at most 15 bits per byte; a block header is at most 3 + 14 + 19 x 3 bits
       plus 316 code lengths of at most 7 bits each (symbols 16 to 18 cost at most 14 bits for
       3 or more lengths), with the end-of-block code at most 2,301 bits = 288 bytes

A block holds ``DEPTH`` tokens (at least 4,096, so at least 4,096 source bytes) or more than
65,277 bytes, except the segment's last block, so a segment has at most ``(L >> 12) + 1``
blocks; the constants below allow ``(L >> 12) + 4`` (room for an early block close at up to
three thresholds, which the compression page does not have in this release: the bound is then
looser, still a bound). The per-block cost is then below the ``lin`` terms
above (fixed: ``1.25 * ((L >> 12) + 4)`` bytes of block codes is at most ``(L >> 11) + 5``;
auto: ``5.25`` bytes per block, at most ``(L >> 9)`` plus 21; dynamic: 288 bytes per block, at
most ``(L >> 3)`` plus 4 x 288). ``C`` covers the constant parts: those blocks, the
byte-aligned empty stored block at the segment's end (at most 5 bytes), the final block, the
zlib or gzip header and trailer (at most 18 bytes) and the rounding to whole bytes (dynamic:
4 x 288 + 27 = 1,179 bytes, below 1,280). Prime bytes produce no output,
and an early stop only shortens it. Since ``(a >> s) + (b >> s) <= (a + b) >> s``, segments
``0 .. k-1`` (which together cover ``S_k = seg_start_k`` bytes) write at most ``lin(S_k) + k *
C`` bytes.

**Region.** For segment ``k`` (``amp_seg_place_rule``, one add or compare per cycle, six
cycles, shifts only):

.. code-block:: text

   base_k = round up to 32 of  lin(S_k) + k * C
   end_k  = min(lin(S_k + L_k) + (k + 1) * C, dst_cap)
   room_k = end_k - base_k when positive, else 0;   room_0 = 0

The region is ``[dst + base_k, dst + base_k + room_k)``; the channel writes at most ``room_k``
bytes there (two beats of margin with its registered count) and then waits as before.

**Nothing left past the stream.** A provisional byte is written only at an offset below a lower
bound of the job's final output size: the sum of the byte counts of the job's active channels
(each count is at most its segment's final size, and each active channel holds a different
segment of the job), summed in three register stages from one snapshot of the counts, and
compared with ``base_k + pv_bytes`` (two cycles old, four beats of margin). Every byte of
``[dst, dst + total)`` is written by some segment's final stream, after the read-back of any
region it lies in (below), so every provisional byte is overwritten with its final value and
nothing is written past the job's output. In practice a later segment writes provisionally
only once the earlier segments have produced most of their output (the bound lags the region's
base by the earlier segments' worst-case excess), so the wait is shortened, not removed.

**Why it is safe.** (a) The earlier segments' final bytes end at ``off_k <= lin(S_k) + k * C <=
base_k``: they never reach the region. (b) Segment ``k``'s final bytes end at ``off_k + size_k
<= lin(S_k + L_k) + (k + 1) * C``, which is at most the unrounded start of region ``k + 1``, and
the regions are disjoint and in order, so no final byte of segment ``k`` reaches a later
segment's region. (c) Final bytes of a later segment ``j > k`` can lie inside region ``k``;
they are written only after the offset of ``j`` is known, which needs the size of ``k`` to be
final, which (above) includes the end of ``k``'s read-back. (d) Inside segment ``k``, the
stream writes byte ``i`` at ``dst + off_k + i`` only after it has received the read-back of
provisional byte ``i`` (at ``dst + base_k + i``, not lower than its final place since ``off_k <=
base_k``), and reads return in order, so every provisional byte that a write can overwrite (at
``base_k + m`` with ``m <= i``) has already been read; the bytes that follow the provisional part
are written after the whole read-back. When ``off_k = base_k`` the stream rewrites the bytes in
place. (e) The read-back starts only when every provisional write of the segment is durable
(its status returned), so it never reads a byte before it is written. (f) Every region ends at
``dst + dst_cap`` or below, and the stream's capacity ends there too.

This rule needs no minimum capacity for a job: a capacity near the output size gives the later
segments of a job little or no room, and they wait as before; a larger capacity gives every
later segment room of about one segment's worst-case output. The architecture's rule (region
``k`` at ``dst + k * dst_cap / N``, used only when ``dst_cap`` covers ``N`` worst-case segment
outputs) is a special case of the same argument with a coarser bound; the rule above accepts
every capacity and uses the room there is. The output bytes are the same either way; only the
time differs.

Compaction engine (amp_seg_comp)
--------------------------------

One engine for all lanes, with its own writer port (``WR_COMP``) and read port (``RD_COMP``):

- Provisional writes: the lanes offer beats (held until taken) with the address of their next
  provisional byte (``dst + base_k + pv_bytes``); round robin, the engine takes one lane and
  writes up to 8 of its beats as one stream at that address with a capacity of 8 beats; the
  chunk closes with its 8th beat, or with an empty last beat when the lane stops offering. A
  four-entry FIFO keeps the lane of every chunk whose status has not returned; per lane the
  engine counts its chunks not yet durable (``pv_durable``) and keeps their error.
- Read-back: a lane whose offset is known asks to read its ``pv_bytes`` bytes back; the engine
  takes the request once that lane's chunks are all durable, one read-back at a time, issues one
  read command at ``dst + base_k`` and passes the returned beats to the lane's channel, which
  puts them into its final stream (never with ``dat_last``). A read error ends the read-back
  with an empty beat; the channel reports it in its status as an AXI error with its response.
- No move waits for another lane: a read-back needs only its own segment's writes durable.

Measured (top-level tests on a snapshot of this release, one run each, seeds of the tests):
``tb_compress_compaction`` on bring-up passes with 17,504 bytes (random bytes, ``huff = auto``) and
10,384 bytes (random bytes, ``huff = fixed``; 9,184 with ``hold_o`` as in item 5) read back and none
for the dynamic text job, every output equal to the model's and nothing written past it; on server
no read-back (the holding buffers suffice). Before the output bound was added the same test read
back 58,144 and 63,264 bytes, but ``tb_compress_throughput_fixed`` on bring-up then found
provisional bytes past the job's output. With the bound, and ``hold_o`` raised whenever no
provisional beat may leave (item 5 above), that test passes on bring-up in 215,082 cycles (one run);
with the bound alone it ran out of its 400,000 cycles, segment 0 reading on its one reserved credit.

Cost: every provisional byte crosses the write port twice and the read port once. The 512 KiB
target job on server keeps its held output within the 128 KiB holding buffers (sizing above)
and writes nothing provisionally; on bring-up the 16 KiB buffers overflow on large split jobs
(``tb_compress_compaction``, ``tb_compress_throughput`` on bring-up), where the capacity
allows.

Assertions (``dv/sva/seg``)
---------------------------

Holding FIFO: no push when full, no pop when empty, count within ``HOLD_WORDS``; a channel
opens at most one write DMA stream per segment, and only with its offset known; the stream
address equals ``dst_addr`` plus the sum of the earlier segments' sizes; no byte of the stream
is given to the write DMA before its open; ``dat_ready`` to the encoder low only while the FIFO
is full or no stream is open and the offset is unknown; one status to the encoder per segment;
``next_seg`` of a slot never decreases and never passes the slot's segment count.
