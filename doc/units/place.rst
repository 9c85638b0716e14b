Output placement (amp_seg_place)
================================

The output placement block sits between the compression lanes' encoders and their write DMA
ports. It makes the outputs of a split job's segments one contiguous stream at ``dst``:
segment ``k``'s bytes belong at offset ``off_k = size_0 + ... + size_(k-1)``, which is known
only when every earlier segment has ended, while the segments run at the same time and end out
of order. Its RTL is in ``rtl/seg`` (``amp_seg_place``, ``amp_seg_place_ch``); its checkers
belong in ``dv/sva/seg``.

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
     - placement command of the lane's segment: job slot, segment index, ``dst_addr``,
       ``dst_cap``
   * - ``slot_start_i[JOB_SLOTS]``
     - pulse
     - a job takes the slot: its placement state is cleared
   * - ``slot_stop_i[JOB_SLOTS]``
     - level
     - the job is stopped: ``dat_full`` to all its encoders
   * - ``slot_full_o[JOB_SLOTS]``
     - level
     - the job's output certainly passes ``dst_cap``

Parameters: ``NUM_CLANES``, ``DATA_BYTES``, ``JOB_SLOTS`` (``NUM_CLANES``), ``HOLD_WORDS``
(holding-buffer words per lane, a power of two). The top level gives
``HOLD_WORDS = 4 * CWIN_BYTES / DATA_BYTES``: 4096 words on server (128 KiB per lane), 1024 on
bring-up (16 KiB per lane).

Behaviour
---------

Per job slot the block keeps ``next_seg`` (the lowest segment of the job whose size is not yet
final) and ``next_off`` (its offset: the sum of the sizes of the segments before it), cleared
at slot start. A segment's size is final in the cycle its encoder's last beat (``dat_last``)
enters the block; its size is the number of bytes the encoder gave. When that segment is
``next_seg``, ``next_off`` grows by its size and ``next_seg`` moves on; a segment that ends
earlier than its turn keeps its size until it is ``next_seg``. So segment ``k``'s offset becomes
known, in the block, in the cycle after the sizes of segments ``0 .. k-1`` are all final and the
channel of segment ``k`` holds its placement command.

Per lane a channel (``amp_seg_place_ch``):

1. takes the placement command, then the encoder's open (its address and capacity are not
   used);
2. passes every beat of the encoder through its holding buffer: a FIFO of ``HOLD_WORDS`` beats
   (data, byte count, last) on ``amp_ram_1r1w`` (one write and one read per cycle, registered
   output). Beats are stored as the encoder gives them (any byte count; the write DMA packs
   them);
3. when the segment's offset is known, opens the write DMA stream at
   ``dst_addr + off_k`` with capacity ``dst_cap - off_k`` (0 when ``off_k >= dst_cap``) and
   drains the buffer to it at one beat per cycle; the beats that follow go through the now
   draining FIFO, at full rate. Segment 0 (``off_0 = 0``) and whole jobs open at once, so their
   beats go straight through (the buffer adds two cycles);
4. while the offset is not known and the buffer is full, holds ``dat_ready`` low: the encoder
   and its lane wait until an earlier segment ends;
5. passes the write DMA's status of the stream to the encoder (bytes written, overflow, error);
   ``dat_full`` to the encoder is the OR of: the job's stop, and the channel's own overflow
   test ``base + count > dst_cap``, where ``count`` is the bytes the encoder gave so far and
   ``base`` is the segment's offset once known, else the slot's ``next_off`` (a lower bound of
   it), both registered. When that test is true the job's output is certain to pass
   ``dst_cap`` and ``slot_full_o`` rises; the scheduler stops the job.

Nothing is written at or past ``dst + dst_cap``: every stream's capacity ends there.
``dst + off_k`` never lies below the bytes of earlier segments, since ``off_k`` is the exact sum
of their sizes. The write DMA's status of the stream is durable, so the segment's done (after
that status) and hence the job's record follow every data write of every segment.

Deadlock: a channel waits only for segments of a lower index of its own job. Segment 0 never
waits; every segment's stream closes (also after a stop, since the encoder then drains its
tokens and closes), so the offsets of all segments become known in turn. A lane that waits
holds its feeder's read credits (at most the feeder's cap); every other port keeps its reserved
minimum. With ``huff = fixed`` no shared unit serves the waiting lane; with dynamic coding the
table builder must not start a table for a lane whose encoder cannot take it (table-builder and
encoder pages), or a waiting lane could hold the builder.

Sizing. The holding buffer of segment ``k`` must hold what the segment writes before segment
``k - 1`` ends. For the requirements' 512 KiB target job (segment unit page, *Throughput and the
stagger*) that is about 87 KB with fixed Huffman (segment 3) and less with dynamic coding, so
128 KiB per lane on server gives the job without a wait and without any read-back. On bring-up
(16 KiB per lane) split jobs whose later segments write more than 16 KiB before their offset is
known wait; a bring-up job of 160 KiB or more, split two ways, makes the holding buffer fill.

Not built in this release: provisional region and compaction
-------------------------------------------------------------

The specified alternative to the wait in step 4 writes the overflow of a full holding buffer
into a provisional region of the destination buffer and moves it to its final place with a
compaction engine that has its own read and write DMA ports. It is not built: no rule for the
provisional region was found that is safe for the capacities jobs use. Bytes written
provisionally must lie where no final byte of any segment lands before they are moved, and
above their own final place (so that the move runs downward). Both need an upper bound of the
segment's offset ``off_k`` while the earlier segments still run, and the only bound is the
worst-case expansion of their remaining input (9/8 with fixed codes, more with dynamic codes
and block headers), which lies past ``dst + dst_cap`` for a capacity near the output size (the
tests give the model's size plus 1 KiB). A region at a fixed fraction of ``dst_cap``
(``dst + k * dst_cap / n``) is overwritten by the final bytes of earlier segments whenever those
exceed ``k * dst_cap / n``. The design kept for it, should a safe rule be fixed (for example one
that uses provisional space only when ``dst_cap`` exceeds such a bound):

- segment ``k``'s provisional bytes are moved by a forward copy (increasing addresses) from
  source ``s`` to destination ``s - delta`` with ``delta > 0``; a destination byte is written
  only with data already read, and reads return in order, so a write to address ``a`` happens
  after the read of every source byte at or below ``a`` and never overwrites a byte not yet
  moved;
- the bytes after the provisional part are written directly only after the copy has read the
  whole provisional part;
- the job completes after every move is durable.

Until it is built, a full holding buffer makes the lane wait (step 4), and the output of a job
is the same either way.

Assertions (``dv/sva/seg``)
---------------------------

Holding FIFO: no push when full, no pop when empty, count within ``HOLD_WORDS``; a channel
opens at most one write DMA stream per segment, and only with its offset known; the stream
address equals ``dst_addr`` plus the sum of the earlier segments' sizes; no byte of the stream
is given to the write DMA before its open; ``dat_ready`` to the encoder low only while the FIFO
is full or no stream is open and the offset is unknown; one status to the encoder per segment;
``next_seg`` of a slot never decreases and never passes the slot's segment count.
