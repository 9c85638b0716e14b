Segment scheduler, feeder and checksum (seg)
============================================

The ``seg`` unit takes compress jobs from the queue manager, splits each one into segments
(compression page, "Segment split"), runs every segment on a free compression lane, feeds the lane
its prime and segment bytes, computes the checksums of the segment bytes, combines them into the
job's checksum, computes the Adler-32 of a preset dictionary for the zlib header, and reports the
job's result once every segment is done and all its output is durable. The output placement block
(``amp_seg_place``, its own page: *Output placement*) sits between the encoders and the write DMA
and makes the segments' outputs one contiguous stream at the destination.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Port
     - Type
     - Use
   * - ``job``
     - ``amp_job_if.dst``
     - compress jobs from the queue manager (validated descriptors)
   * - ``done``
     - ``amp_done_if.src``
     - one result per job to the queue manager
   * - ``job_abort_i[DCACHE_ENTRIES]``
     - input, level
     - from the queue manager: bit ``t`` high while job tag ``t`` is being aborted (register
       map, "Abort"); it stays high until the unit's done for ``t`` has been taken
   * - ``rd[NUM_CLANES]``
     - ``amp_rd_if.req``
     - source reads of lane ``l``'s feeder, ``DATA_BYTES`` wide
   * - ``mlane_seg[NUM_CLANES]``
     - ``amp_seg_if.src``
     - segment command to the match-search lane
   * - ``mlane_bytes[NUM_CLANES]``
     - ``amp_bs_if.src``
     - the lane's prime and segment bytes, ``PRIME_BYTES`` wide (feeder, below)
   * - ``tokbuf_seg[NUM_CLANES]``
     - ``amp_seg_if.src``
     - segment command to the token buffer
   * - ``enc_seg[NUM_CLANES]``
     - ``amp_seg_if.src``
     - segment command to the encoder
   * - ``enc_cks[NUM_CLANES]``
     - ``amp_cks_if.src``
     - checksums for the trailer: the job's combined values on the last segment
   * - ``enc_done[NUM_CLANES]``
     - ``amp_done_if.dst``
     - segment done from the lane's encoder (after its output is durable)
   * - ``enc_wr[NUM_CLANES]``
     - ``amp_wr_if.dma``
     - the encoder's writer port; the output placement block serves it
   * - ``wr[NUM_CLANES]``
     - ``amp_wr_if.wr``
     - lane ``l``'s writer port of the write DMA (``DATA_BYTES`` wide)
   * - ``wr_comp``, ``rd_comp``
     - ``amp_wr_if.wr``, ``amp_rd_if.req``
     - the output compaction engine's writer and read ports (placement page)
   * - ``rd_hold_o[NUM_CLANES]``
     - output, registered
     - lane ``l``'s segment waits on its full holding buffer: its feeder's read port takes no
       shared read credits (read DMA ``pool_hold_i``)

Parameters: ``NUM_CLANES`` (1 to 4), ``CLANE_BYTES`` (4 or 8), ``DATA_BYTES`` (AXI bytes per
beat, 16 or 32, a multiple of ``CLANE_BYTES``), ``CWIN_BYTES`` (a power of two from 256 to 32768:
the prime clamp), ``HOLD_WORDS`` (holding buffer of the output placement, words of
``DATA_BYTES`` per lane, a power of two), ``PRIME_BYTES`` (``CLANE_BYTES`` or ``2 *
CLANE_BYTES``: the lane byte port and its prime beats). They are checked at elaboration. The
placement block is instantiated inside the unit (``u_place``), between ``enc_wr`` and ``wr``.

Structure
---------

.. code-block:: text

   job --> amp_seg_sched: split (amp_seg_split), job slots, segment issue, job results --> done
             | start (segment command)            ^ segment results      | slot start, stop
             v                                     |                      v  ^ overflow
           amp_seg_lane[l] --> mlane_seg[l], tokbuf_seg[l], enc_seg[l]   amp_seg_place:
             |  placement command ------------------------------------>  enc_wr[l] --> wr[l]
             |   ^  <-- enc_done[l]   --> enc_cks[l] (own or combined)
             v   | feeder end, read error
           amp_seg_feeder[l] --rd[l]--> read DMA (prime command, segment command)
             |  lane packer --> mlane_bytes[l]
             +--segment beats (request/grant)--> amp_seg_cks (one engine, context per lane)
                                                    | per-segment CRC-32, Adler-32
                                                    v
                                                 amp_seg_comb: checksum combine per job slot

- ``amp_seg``: unit top; checks the parameters and connects the parts.
- ``amp_seg_sched``: takes jobs, allocates a job slot, splits, issues segments in order to free
  lanes, answers unsupported jobs, stops jobs, collects the segment results into job results.
- ``amp_seg_split``: the split rule as a short pipeline (segment count, prime, stagger step,
  length of segment 0) and the per-segment sequence (start, length, bytes after the segment).
- ``amp_seg_lane`` (one per lane): up to two segments in two contexts: commands, feeder start,
  checksums to the encoder, encoder done, the segment results in order.
- ``amp_seg_feeder`` (one per lane): prime and segment reads of up to two segments, width
  conversion, lane packer, early end on a read error or a stop.
- ``amp_seg_cks``, ``amp_seg_cks_fin``: the checksum engine (unchanged from the previous
  release; below). It also computes the Adler-32 of a preset dictionary (the zlib ``DICTID``)
  from the feeder's prime beats of segment 0, as one more stream of the lane.
- ``amp_seg_pbuf``: the prime buffer (prime forwarding, below): its entries, the open and
  decision of each boundary, the entries' write and read ports; ``amp_seg_pbuf_rd`` (one per
  feeder) reads a forwarded tail from it.
- ``amp_seg_comb``: combines the segment checksums of a job slot in any arrival order.
- ``amp_seg_pack``: the lane packer of a feeder.
- ``amp_seg_place``, ``amp_seg_place_ch``, ``amp_seg_place_rule``, ``amp_seg_hold``,
  ``amp_seg_comp``: output placement with its holding buffers, provisional regions and
  compaction engine (its own page).
- ``amp_seg_pkg``: CRC-32 constants and constant functions (zero-advance matrices, matrix
  product as XOR trees), Adler-32 folding and reduction.

Scheduler (amp_seg_sched)
-------------------------

Job slots
~~~~~~~~~

A job in flight holds one of ``JOB_SLOTS = 2 * NUM_CLANES`` slots (8 on server, 4 on bring-up)
from the cycle it is taken to the cycle its result enters the ``done`` register. Every lane runs up
to two segments (lane control, below), so ``2 * NUM_CLANES`` segments of as many different jobs
can run at once; with ``2 * NUM_CLANES`` slots a lane that frees up for its second segment never
waits for a slot while a job whose segment it could take is queued behind ones that hold all the
slots (small jobs whole on the lanes a large job leaves free). A slot holds the job tag, format, source length
``N``, segment count ``n``, the count of segments issued and of segments done, the stop flag with
its cause, the sum of the segments' written bytes, and the checksum accumulators
(``amp_seg_comb``). A job is taken (``job.ready``) when a slot is free and the split pipeline is
empty. The slot also holds the job's lane limit ``r`` (below) and its forwarding length ``F``
(prime forwarding, below), both registered two cycles after the job is taken.

Every Huffman mode a valid descriptor names (fixed, dynamic, auto) runs on the lanes; the
queue manager answers any other ``huff`` value as ``BAD_HUFF`` before the job reaches the unit,
so the unit has no unsupported-job result.

Split and issue
~~~~~~~~~~~~~~~

``amp_seg_split`` computes, from ``src_len``, ``lanes``, ``prime``, ``NUM_CLANES`` and
``CWIN_BYTES``, exactly the rule of the compression page: ``r`` (clamped to ``NUM_CLANES``),
``p``, ``n`` (up to ``SEG_MAX = 2 * NUM_CLANES``), ``T`` and each segment's length. The count
rows ``(A, B, n)`` and the weights ``w[n][k]`` are constant tables of ``amp_seg_pkg``
(``SEG_ROW4_*``, ``SEG_ROW2_*``, ``SEG_WGT``, ``WGT_SHIFT = 10``); elaboration checks that every
row that can be selected has at most ``2 * r`` segments and weights that sum to 1024.
Pipeline, one register stage per step:

1. ``r`` and ``p = min(prime, CWIN_BYTES)``;
2. the thresholds ``A * SEG_MIN + B * p`` of every count row (constant ``A`` and ``B``: a
   shift-add of ``p``);
3. ``n``: the first row of ``r``'s table whose threshold ``N`` reaches (comparisons in
   parallel, a priority select), else 1; ``p`` is kept only when ``n > 1``;
4. ``(n - 1) * p`` (a 4-bit by 16-bit product);
5. ``T = N + (n - 1) * p`` (33 bits); ``k = 0``, ``seg_start = 0``.

Then per segment ``k``, five steps: the two halves of ``T * w[n][k]`` (``T[15:0] * w`` and
``T[32:16] * w``, each a product of at most 17 by 10 bits; ``w`` is a mux of constants); their
sum, shifted right by ``WGT_SHIFT``, is ``work_k``, and ``N - seg_start`` in parallel; the length
(``work_0`` for ``k = 0``, ``work_k - p`` for ``0 < k < n - 1``, ``N - seg_start`` for the
last); ``after_k = N - seg_start - seg_len`` (the bytes that follow the segment, for the
checksum combine); the offer. ``seg_start`` advances by the length when the segment is taken.
Segment 0 is offered ten cycles after the job is taken, each next one five cycles after the
previous one was taken. No divide or modulo is used.

Lane limit. A job holds a lane while one of the lane's two contexts holds a segment of the job
(from its start pulse to its result). ``r`` of the job is ``NUM_CLANES`` for ``lanes = 0``
(auto), else the descriptor's ``lanes`` clamped to ``NUM_CLANES`` (a job of ``lanes = 3`` on
server may hold three lanes, though its split uses the rows of ``r = 2``). Per lane the
scheduler compares the slots of the lane's valid contexts (``ctx_valid_o``, ``ctx_slot_o`` of
lane control) with the current job's slot; ``held`` is the number of lanes that match (a
population count of ``NUM_CLANES`` bits, registered). A lane is *eligible* for the current job's
next segment when it is free for one (``idle_o``) and either already holds the job or
``held < r``. Since segments of a job are offered at least five cycles apart and a start enters
the lane's context in the next cycle, ``held`` always counts the job's previous segment.

The next pending segment goes, one segment per cycle at most, to the lowest-indexed eligible lane
with no segment (``empty_o``), else to the lowest-indexed eligible lane that is free for one more
(``idle_o``: lane control, below). A job never waits for ``n`` lanes at once; a job of
``lanes = 2`` split into four segments runs segments 0 and 1 on two lanes and segments 2 and 3
behind them on the same two lanes, never on a third lane (with all lanes empty: lanes 0, 1, 0,
1). A segment that finds no eligible lane waits; the lanes the job holds free up for it as their
older segments end. With every lane empty and ``r = NUM_CLANES``, a
job's segment ``k`` therefore runs on lane ``k mod NUM_CLANES``, segments ``NUM_CLANES`` and up
behind the lane's first segment (the lane is free for a second one as soon as its first has
started).
After the job's last segment is issued the scheduler takes the next job, so whole small jobs run
on the lanes that free up while a large job's segments still run. A stopped job's segments that
were not yet issued are not issued; they count as done with no output.

Segment command of segment ``k`` (``seg_cmd_t``): ``tag``, ``fmt``, ``level``, ``huff``;
``first_seg = (k = 0)``, ``last_seg = (k = n - 1)``; ``gather``, ``gather_cnt``, ``src_addr``
from the descriptor; ``job_len = N``; ``seg_start``, ``seg_len``; ``prime_len = p`` for
``k > 0``, 0 for ``k = 0``; ``dst_addr``, ``dst_cap`` from the descriptor (the placement block
decides where the segment's bytes land; the encoder's open address and capacity are not used).
Preset dictionary (compression page, *Preset dictionary*): with ``flag_dict``, segment 0 has
``dict = 1``, ``dict_addr = dict_addr[47:0]`` and ``prime_len = dict_len`` (its prime is the
dictionary, whatever ``prime``); every other segment, and every segment without
``flag_dict``, has ``dict = 0`` and ``dict_addr = 0``. The split does not see ``flag_dict``.
``dict_id`` is 0 in the scheduler's command; the lane control fills it in for the encoder
(below). With the command the start carries the job's forwarding length ``F`` (``start_fwd_o``;
prime forwarding, below), the same for every segment of the job.

Stop
~~~~

A job is stopped, at most once, by the first of: the abort line of its tag
(``job_abort_i[tag]``, registered in the slot; cause ``ABORTED``); the placement block reports
that its output certainly passes ``dst_cap`` (cause ``OUTPUT_OVERFLOW``); a feeder of the job ends
its stream on a read error (``AXI_RD_ERR`` with the response); an encoder of the job reports
``AXI_WR_ERR``. A stop:

- raises the slot's stop line to the placement block, which holds ``dat_full`` high to every
  encoder of the job, so the encoders stop producing output and drain their tokens (encoder
  page, early stop);
- raises ``stop`` to the feeders of the job's running segments: a feeder whose oldest segment
  belongs to the job and still has beats due aborts its read port (the read DMA drops its
  commands, the next segment's too, drains the outstanding bursts and frees their IDs only
  after their last beats) and ends the lane's byte stream early (compression page, "Early end
  of a segment"), so the lane and the token buffer finish at once; a stopped segment that is
  the younger one of its lane ends the same way when it becomes the oldest (its reads, already
  queued, are dropped then);
- cancels the job's segments not yet issued. A job aborted before its first segment was issued
  has none: the cancel of its first segment starts the slot (clears its combine count and
  placement state) and marks its split as known with zero segments, so its result is formed at
  once.

Abort (register map, "Abort"). Every segment of the aborted job stops as for an error: the
feeders stop issuing reads and abort their read ports (the read DMA drains the outstanding
bursts, discards their beats and frees each ID only after its last beat; the freed IDs then
serve any port), the encoders stop producing output and close their streams, the placement
channels write no further provisional bytes and skip the read-back, and each segment's done
follows its stream's status (the writes already issued complete). The job's done goes out
once, after every issued segment is done, with status ``ABORTED`` and error ``ABORTED``
(``bytes_consumed``, ``bytes_produced`` and ``checksum`` are undefined). A done already taken
by the queue manager is not repeated: the slot is free then and no slot matches the tag.
Bytes that a segment's holding buffer held at the stop are still written through its stream
when its offset becomes known (the writes of a stopped job are undefined output); this is the
behaviour after an error as well.

The job result is formed when every issued segment is done and the combine unit has
accumulated the checksum of every issued segment (also for a stopped job, so that no
contribution of it is still in the combine pipeline when the slot is reused):

- status: the stop cause when stopped, else ``OK``, with the priority ``ABORTED``,
  ``AXI_RD_ERR``, ``AXI_WR_ERR``, ``OUTPUT_OVERFLOW``; error code ``ABORTED``, ``OUTPUT_FULL``,
  or ``AXI_SLVERR`` / ``AXI_DECERR`` from the response;
- ``bytes_consumed = N``; ``bytes_produced`` = ``dst_cap`` for ``OUTPUT_OVERFLOW``, else the sum
  of the segments' written bytes (the write DMA's ``sts_bytes`` of every stream of the
  segment, passed through the encoder's done);
- ``checksum``: the combined Adler-32 (zlib) or CRC-32 (raw, gzip) of ``S``;
  ``err_bit_offset = 0``.

Results of the slots are selected round robin into the ``done`` register (``amp_rr_arb``), which
holds tag and result until ``done.ready``; the slot is free the next cycle. Since a segment is
done only after its encoder's done, which follows the write DMA status of every stream of the
segment, the record is written only after every data write of every segment is durable.

Lane control (amp_seg_lane)
---------------------------

A lane runs up to two segments at once, in two contexts filled alternately. Each context holds
the segment command, its job slot, its index ``k`` and the bytes after it, and flags for every
handshake of the segment:

- front side: the feeder start, the match-search lane's and the token buffer's commands, the
  feeder's end of stream (with its read error) and the checksum engine's result;
- back side: the encoder's command, the placement command, ``enc_cks``, the encoder's done and
  the segment result.

Every handshake has a one-bit pointer to the context it serves next and moves on when it has
served it, so each unit sees the lane's segments in start order and takes the next command only
when it is ready for it: the match-search lane when idle, the token buffer when its input is
closed, the encoder when idle, the placement channel once the previous segment's stream has
ended (placement page), the feeder whenever one of its two contexts is free. The feeder's end of
stream and the checksum engine's result come in segment order per lane, so they are credited to
the context their pointer names.

Every context's valid bit and job slot leave the lane (``ctx_valid_o``, ``ctx_slot_o``) for the
scheduler's lane limit. The feeder's start carries, besides the command, the context's job slot,
its segment index ``k`` and the job's ``F`` (``feed_slot_o``, ``feed_seg_o``, ``feed_fwd_o``).

The lane is *free* (``idle_o``) when a context is free and the other context, if busy, has had
its feeder start and its match-search and token-buffer commands taken (on an empty lane this
takes one cycle); ``empty_o`` is high when both contexts are free. The second segment's reads
therefore go out right after the first one's read commands (feeder, below), its search starts
when the first one's search ends, and its encode when the encoder has finished the first one.
A lane takes a third segment only when its oldest segment's result has been taken.

For a segment that is not the job's last, ``enc_cks`` carries its own checksum values (the
encoder takes exactly one ``enc_cks`` per segment in every format; only the last segment's
trailer uses it). For the job's last segment ``enc_cks`` carries the slot's combined CRC-32 and
Adler-32 and ``isize = N mod 2^32``, and becomes valid only when the combine unit has every
segment's contribution (``comb_slot_o`` selects the slot of the context that waits for
``enc_cks``). The result of the oldest context (written bytes, encoder status, read error) is
valid once all of its handshakes are done and is held until the scheduler takes it; the context
is then free. ``feed_stop_o[c]`` is the stop line of context ``c``'s job slot.

Preset dictionary. A context whose command has ``dict`` gets two checksum engine results,
in this order: the dictionary's (its prime stream, feeder below) and then the segment's. The
first is not a contribution to the combine: its Adler-32 is held in the context as the
``DICTID``, and a flag records it. The encoder's command of that context is presented only
once the flag is set, with ``dict_id`` = the held value (every other field as started); the
second result is the segment's, as for any segment. The engine's result for the dictionary
comes 14 cycles after its last prime beat, before any segment beat of the context has reached
the lane, so the encoder waits for it only before its first token (the zlib header comes
first in its stream). A context without ``dict`` is unchanged.

Deadlock. On every lane the older context holds the segment issued earlier, and segments are
issued in job order and, inside a job, in segment order. The lowest unfinished segment overall
is therefore the oldest context of its lane: every unit of the lane serves it first (the units
take commands in order, and its feed, tokens and output are ahead of the younger segment's in
every queue), and what it waits for outside the lane is a lower segment of its own job (its
offset, placement page), which is finished, or a shared resource that keeps a reserved share
for it: read credits (each feeder port keeps its reserved minimum; ``hold_o`` returns only the
shared ones), the table builder's credit (given only to a lane whose encoder can take the
table) and the compaction engine (which never waits for a channel). So the lowest unfinished
segment always progresses, and every segment ends. The younger segment of a lane never blocks
the older one: its reads are queued behind the older one's in the same read port, its bytes
behind the older one's last beat, its tokens behind the older one's last block.

Feeder (amp_seg_feeder)
-----------------------

Two contexts, filled alternately and freed oldest first at the end of a stream; a start is taken
whenever a context is free. Each context records the lane's context index (for its stop line)
and whether its prime and segment read commands have been taken.

- Parts: a segment's reads are up to four commands, ``P1``, ``P2`` (the prime), ``S1``, ``S2``
  (the segment's own bytes), split where prime forwarding (below) needs it; the split changes no
  beat, and without forwarding (``F = 0``) ``P1`` is the prime and ``S1`` the segment, as
  described here. The context holds the part lengths, computed at its start from the command
  and ``F`` (``T`` and ``s`` with a 5-bit and a 14-bit subtraction), the boundary's decision and
  entry.
- Command side (the contexts in order): the prime command (``prime_len > 0``): ``cmd_addr`` =
  source or gather-list address, ``cmd_skip = seg_start - prime_len``, ``cmd_len = prime_len``;
  for a segment with ``dict`` (its prime is the preset dictionary) ``cmd_addr = dict_addr``,
  ``cmd_skip = 0``, no gather list; then the segment command (``seg_len > 0``):
  ``cmd_skip = seg_start``, ``cmd_len = seg_len``. Both carry the job tag; the segment command and
  a source prime carry the gather flag and count; the read DMA walks a gather list itself from the
  skip. The next segment's commands follow the previous segment's as soon as those were taken,
  without waiting for the port to be idle: the read DMA returns a port's commands in order, so the
  next segment's beats follow the previous segment's last beat with no read latency between them
  (they wait in the port's share of the reorder buffer until the data side takes them). A segment
  of zero bytes issues no segment command; its prime, if any, is read (only a zero-byte job with a
  preset dictionary has one), so its stream is the prime alone.
- Data side (the oldest context; states ``DAT_IDLE``, ``DAT_TAKE``, ``DAT_END``,
  ``DAT_DRAIN``): a part counter follows the parts of the oldest context (the last beat of each
  part moves it to the next part with bytes; the last beat of the last one is the stream's
  final beat, the last beat of the prime's last part makes later beats segment beats); the
  beats of a forwarded ``S2`` come from the buffer reader, every other beat from the read DMA.
  A writer's data side leaves ``DAT_IDLE`` only once its open is answered. The returned beats
  enter a two-entry beat FIFO, each marked as a prime or a
  segment beat. Segment beats also go to the checksum engine in the same cycle (request/grant);
  prime beats do not, so the checksums cover the segment's own bytes only. A beat is taken from
  the DMA only when the FIFO holds fewer than two entries (registered condition) and, for a
  segment beat, the engine grants. The next segment's beats are taken only after the previous
  segment's final lane beat has been taken.
- Preset dictionary (``dict``): the prime beats go to the checksum engine too, as a stream of
  their own ended by the prime's last beat (``cks_last``), before the segment's stream, so the
  engine gives the dictionary's Adler-32 first (lane control, above). A prime beat is then
  taken only with the engine's grant, at most every other cycle: ``DATA_BYTES / 2`` bytes per
  cycle (16 server, 8 bring-up), the lane's prime rate of ``2 * CLANE_BYTES``. On a read error
  or a stop inside the dictionary the engine gets an empty last beat for each stream not yet
  ended (the error beat ends the dictionary's stream, ``DAT_END`` the segment's), so the lane
  always gets its two results. Without ``dict`` the prime beats bypass the engine as before.
- Width conversion (parameter ``PRIME_BYTES``, the width of the lane byte port): the FIFO head
  is cut into pieces, prime beats into ``PRIME_BYTES`` pieces and segment beats into
  ``CLANE_BYTES`` pieces (a mux of the ``DATA_BYTES / CLANE_BYTES`` aligned positions).

  - ``PRIME_BYTES = 2 * CLANE_BYTES`` (a match-search lane that primes at twice its search
    rate; compression page, "Priming"): the pieces are the lane beats. The prime's beats carry
    ``2 * CLANE_BYTES`` bytes, its last beat the rest (1 to ``2 * CLANE_BYTES``); the segment's
    beats carry ``CLANE_BYTES`` bytes in the low half, its last beat the rest; no beat carries
    prime and segment bytes together, since the two reads are separate commands, each realigned
    to byte 0. The lane tells the boundary by counting ``prime_len``.
  - ``PRIME_BYTES = CLANE_BYTES``: the lane packer joins the prime stream and the segment
    stream into one stream of full ``CLANE_BYTES`` beats: with ``r = prime_len mod
    CLANE_BYTES`` the prime's last piece leaves ``r`` bytes in a residue register and every later
    piece is shifted by ``r`` bytes behind it (a ``2 * CLANE_BYTES`` byte window, one beat per
    cycle); the stream's last beat may take one more cycle when the residue and the last piece
    together exceed ``CLANE_BYTES``. With ``r = 0`` the pieces pass unshifted.

- A read error beat (``rsp_err``) ends the oldest segment's stream: the feeder aborts its read
  port, the packer flushes its residue and sends the final beat with ``last``, the checksum
  engine gets an empty last beat if the segment stream had not ended, and the lane reports
  ``AXI_RD_ERR`` with the beat's response.
- The stop of the oldest segment's job while its beats are still due (``DAT_TAKE``): the same
  early end without an error. A stop of the younger segment's job takes effect when it becomes
  the oldest.
- An abort drops every command of the port, the younger segment's too. The oldest segment's
  reads are then over; the command side takes no command until the port is idle again
  (``rd.idle``: the read DMA has drained the aborted bursts and delivers no beat of them after
  the abort cycle), and then issues the younger segment's commands again from the start.
- ``DAT_END`` waits for the final beat to be in the FIFO and for the checksum engine's last
  beat. The FIFO is first-word fall-through and the packer combinational, so the lane can take
  the final beat in the cycle after it was pushed, while ``DAT_END`` still waits for the
  engine's grant; a flag records that the final beat was taken, and ``DAT_END`` then goes
  straight to ``DAT_IDLE`` instead of ``DAT_DRAIN`` (which waits for a final beat). Without it a
  feeder whose segment ended on a read error could wait in ``DAT_DRAIN`` for ever.

Measured (``tb_compress_throughput`` and ``tb_compress_throughput_fixed``, server, one run each,
on this unit with the match lane priming at ``CLANE_BYTES`` per cycle and the token buffer
without the early close): the target job runs as six segments, lane ``l`` taking segments ``l``
and ``l + 4``; the second segment's first lane input follows the first segment's last input by
21 cycles on lanes 0 and 1 (no read latency between them). Doorbell to record: 22,873 cycles
(22.92 input B/cycle) with ``huff = dynamic`` and 21,004 cycles (24.96) with ``huff = fixed``.

Prime forwarding (amp_seg_pbuf)
-------------------------------

Segment ``k + 1`` of a split job (``k >= 0``) primes with the ``p`` bytes before its start, which
are the last ``p`` bytes of segment ``k`` (``seg_len >= SEG_MIN = 32768 >= p``: the prime lies
inside segment ``k``). Both segments read them. The prime buffer keeps the last bytes of the prime
of ``k + 1``, written as its feeder takes them from the read DMA, and the feeder of segment ``k``
takes the same bytes from the buffer when its stream reaches them, instead of reading them
again. The pair ``(k, k + 1)`` is the *boundary* ``k`` of the job; segment ``k`` is its
*reader*, segment ``k + 1`` its *writer*. The beats each lane receives (data, byte counts,
``last``) are the same whether a range comes from the buffer or from the read DMA, so the
output does not change; only the number of source bytes read changes.

Sizes and ranges
~~~~~~~~~~~~~~~~

``D = DATA_BYTES`` (32 server, 16 bring-up). ``PBUF_BYTES = min(8192, CWIN_BYTES)`` (8192 server,
4096 bring-up) is the size of one entry; ``PBUF_WORDS = PBUF_BYTES / D = 256`` words of ``D``
bytes in both configurations. The job's forwarding length ``F``, from its clamped prime
``p = min(prime, CWIN_BYTES)`` (scheduler, registered two cycles after the job is taken):

.. code-block:: text

   F = 0                                   when p < D        (no boundary is forwarded)
   F = p                                   when D <= p <= PBUF_BYTES
   F = PBUF_BYTES - ((D - p mod D) mod D)  when p > PBUF_BYTES

so ``p - F`` is a multiple of ``D`` (``0`` or ``p - PBUF_BYTES`` rounded up to a multiple of
``D``) and ``PBUF_BYTES - D < F <= PBUF_BYTES`` for long primes. Server, ``p = 8192``: ``F = 8192``;
``p = 32768``: ``F = 8192`` (24,576 bytes re-read); ``p = 10000``: ``F = 8176``. With
``X = seg_start[k + 1]`` (the end of segment ``k``) the boundary's forwarded range is
``[X - F, X)``: entry byte ``i`` is job byte ``X - F + i``, entry word ``w`` holds entry bytes
``w * D .. w * D + D - 1``, ``W = ceil(F / D)`` words.

Reads of a segment, each a read DMA command realigned to byte 0, in this order (a part of zero
bytes issues no command):

.. list-table::
   :header-rows: 1
   :widths: 10 36 54

   * - part
     - bytes (job offsets)
     - when
   * - ``P1``
     - ``[seg_start - p, seg_start - F)``
     - the prime of a writer (segment ``k + 1 >= 1``, no preset dictionary, ``F > 0``); the whole
       prime (``[seg_start - prime_len, seg_start)``, or the dictionary) otherwise
   * - ``P2``
     - ``[seg_start - F, seg_start)``
     - a writer only: the forwarded range of boundary ``k``, from the read DMA, written into the
       entry when the boundary is forwarded
   * - ``S1``
     - ``[seg_start, seg_end - T)``
     - the segment's own bytes; all of them (``T = 0``) for the job's last segment or ``F = 0``
   * - ``S2``
     - ``[seg_end - T, seg_end)``
     - a reader only (not the last segment, ``F > 0``): the tail, from the buffer (forwarded)
       or from the read DMA

with ``s = (F - seg_len) mod D`` (the low ``log2(D)`` bits of ``F - seg_len``) and ``T = F - s``
(``1 <= T <= F``). ``P1``'s length ``p - F`` and ``S1``'s length ``seg_len - T`` are multiples of
``D``, so the beats of ``P1`` then ``P2`` are those of one command of the whole prime, and the beats
of ``S1`` then ``S2`` those of one command of the whole segment: the split into parts changes no
beat. The tail starts at entry byte ``s``: its beat ``j`` (``min(D, T - j * D)`` bytes) is entry
bytes ``s + j * D`` onwards, the upper ``D - s`` bytes of word ``j`` and the lower ``s`` bytes of
word ``j + 1``. A prime longer than ``PBUF_BYTES`` is re-read only in ``P1``, its older part.

The buffer
~~~~~~~~~~

``PBUF_ENTRIES = NUM_CLANES`` entries, each one ``amp_ram_1p`` of ``PBUF_WORDS x 8 * D`` bits:
server 4 entries of 256 x 256 bits (8 KiB each, 32 KiB), four ``fakeram7_256x256`` macros;
bring-up 2 entries of 256 x 128 bits (4 KiB each, 8 KiB), two ``fakeram_256x128`` macros. An entry
has one writer and one reader at a time, so entries are separate RAMs with no arbitration between
lanes: the write and read requests of entry ``e`` come from the lanes its allocation names. Per
entry, in flops: busy, writer lane, reader lane and context, the written word count ``wcnt``
(0 .. 256), the writer's end (with error and response) and the reader's end.

Why ``NUM_CLANES`` entries. An entry is held from its writer's open (below) to the later of the
end of its reader's stream and the end of its writer's ``P2``. On a job whose segment ``k`` runs
on lane ``k mod NUM_CLANES`` (the conveyor on empty lanes with ``r = NUM_CLANES``: every lane
streams its segments in order), let ``m`` be the lowest segment whose stream has not ended.
Boundary ``k`` holds an entry only when segment ``k + 1`` has started its stream, so segment
``k + 1 - NUM_CLANES`` on the same lane has ended (``k <= m + NUM_CLANES - 2``), and either its
reader ``k`` has not ended (``k >= m``) or its writer ``k + 1`` is still in ``P2`` and so has not
ended its stream (``k >= m - 1``). So at most ``NUM_CLANES`` entries are held at once: every
boundary of such a job is forwarded, unless a lane's later segment reaches its deadline first
(below). The requirements' target job (six segments, lanes 0 to 3 taking segments 0 to 3 and
lanes 0 and 1 segments 4 and 5) is such a job. Boundaries of two split jobs at once, or a job
whose lanes were not empty, may want more; a boundary that finds no free entry is read twice:
the number of entries limits forwarding, never correctness.

Source selection
~~~~~~~~~~~~~~~~

Each boundary is decided once, *forwarded* or *read*, by the first of two events:

- *Open*: a writer's context becomes the oldest of its feeder and its data side is about to
  start (``DAT_IDLE`` with the context valid). The feeder requests an open with the key
  ``(slot, k)`` (its job slot, its segment index minus one) and its data side waits for the
  answer. The buffer serves one open per cycle, the lowest-indexed requesting lane first, and
  answers it in the same cycle. Every feeder context that holds a reader with its boundary
  undecided is a *row* with the key ``(slot, k)`` of its own segment (``2 * NUM_CLANES`` rows).
  If a row matches the key and an entry is free (the lowest-indexed), the entry is allocated
  (writer lane, reader lane and context), the row is decided forwarded with the entry, and the
  writer is told to write it. Otherwise the writer writes nothing; its reads are the same.
- *Deadline*: a row whose feeder context is the oldest, in ``S1``, with fewer than
  ``PFWD_LEAD = 4096`` bytes of ``S1`` left to take, is decided read in that cycle, and an open
  of the same cycle does not see it. ``PFWD_LEAD`` is 512 cycles of the lane's search on server
  (1,024 on bring-up), more than the read latency: the ``S2`` beats read from the read DMA are
  back before the lane needs them.

The command side holds a reader's ``S2`` until its boundary is decided; a read one issues ``S2``
to the read DMA, a forwarded one skips it, and the command side goes on to the next context
(the port returns its commands in order, so nothing of the next segment is issued before a held
``S2``). The data side takes the tail of a forwarded boundary from the buffer and every other
part from the read DMA.

Which boundaries are forwarded depends on timing; what each lane receives does not. A boundary
is decided forwarded only when its writer's stream has started, so a waiting reader never waits
for a segment that has not started: the writer is the oldest segment of its feeder and its prime
produces no tokens, so it needs nothing of the reader. A writer that runs on its reader's own
lane starts its stream only after the reader's stream has ended, past the reader's deadline, so
such a boundary is read. Every reader reaches its deadline (it is the oldest of its feeder when
its stream runs, and ``S1`` is longer than ``SEG_MIN - PBUF_BYTES``).

Ordering
~~~~~~~~

- Write: each ``P2`` beat that a writer with an entry takes from the read DMA (not an error
  beat) is registered and written one cycle later into word ``wcnt`` of the entry, and ``wcnt``
  counts it. Words are written in order, each once, only between the entry's allocation and its
  writer's end.
- Read: the feeder's buffer reader reads word ``w`` only when ``w < wcnt``, that is when the word
  was written in an earlier cycle, so the reader never passes a word that is not yet written. A
  read and a write of the same entry share its one port; the write goes first and the read waits
  one cycle.
- Free: the writer's end and the reader's end (each reported by its feeder for one cycle) are
  each recorded in the entry in the cycle after the report. The entry is free from the cycle
  after the first cycle in which both ends are recorded and no write of it is in flight (the
  writer's last word has landed); an open in that first free cycle may allocate it. It is
  allocated again only then, so no word is overwritten before its last read and no write of the
  former writer lands after the new allocation. This holds on every path to the ends: a stream's
  normal end, a read error, a stop and an abort report the same ends (below).

Buffer reader (in the feeder): words ``0 .. W - 1`` in order, one every other cycle (read,
capture): a register holds word ``j``; with word ``j + 1`` it forms tail beat ``j`` by a byte
shift of ``s``; the last beat comes from the last word alone when that word holds all its bytes.
``D / 2`` bytes per cycle (16 server, 8 bring-up), twice the lane's search rate. The beat goes to
the data side like a returned beat (checksum engine, beat FIFO), the last one with ``rsp_last``.

Errors and aborts
~~~~~~~~~~~~~~~~~

- A read error in a writer's prime or earlier: the writer's stream ends as on any read error
  (its lane reports ``AXI_RD_ERR`` with the response), and its entry is ended with the error and
  the response. The reader, at the first word it needs that was not written, takes an error
  beat with that response in its place, so its stream ends the same way and its lane reports
  ``AXI_RD_ERR`` too: the forwarded range ends both segments, each with its status. The job's
  stop (the writer's read error) may end the reader first.
- A writer that ends its stream early without an error (its job's stop) ends its entry without
  an error; its reader, of the same job, waits at the first word not written until its own stop
  ends its stream.
- A reader that ends its stream before or inside its tail (read error, stop) ends its side of the
  entry; the writer goes on to the end of ``P2`` or of its stream, and the entry is then free.
- Abort: every segment of the aborted job stops, so every stream of the job ends, the writer's
  and the reader's side of each of its entries end, and the entries are free before the job's
  segments are done. A row still undecided when its context's stream ends is dropped.
- An abort of a feeder's read port (early end or read error of its oldest segment) drops the
  younger context's commands; they are issued again with their decision: a forwarded ``S2`` is
  not issued, an undecided one is held again.

The unit exposes no count of forwarded or re-read bytes (no event bus line of its own).

Run on this design (bring-up, one run each, top-level tests): ``tb_compress_split``,
``tb_compress_split_24``, ``tb_compress_split_err``, ``tb_compress_prime_edge``,
``tb_compress_conveyor``, ``tb_compress_basic``, ``tb_compress_axi_err`` and
``tb_compress_throughput_fixed`` pass (the last prints 205,482 cycles, 2.55 input B/cycle,
342,255 output bytes; bring-up was not run on the tree before forwarding in this measurement); ``tb_dict_compress`` fails (known
issues). The other tests the segment unit's changes affect, and every server test, were not run
on it: the throughput figures of the feeder section above are from before prime forwarding
(``tb_compress_throughput`` on server measured 22,878 cycles, 22.92 input B/cycle, and
``tb_compress_throughput_fixed`` 21,005 cycles, 24.96, on the tree just before it). Which
boundaries the runs forwarded was not observed (no counter). With the checker's reuse rule above
(bring-up, one run each): ``tb_compress_early_stop``, ``tb_compress_overflow``,
``tb_compress_split``, ``tb_compress_split_24``, ``tb_compress_split_err``,
``tb_compress_axi_err``, ``tb_queue_abort`` and ``tb_queue_abort_err`` pass;
``tb_compress_conveyor`` fails its forwarding round (known issues: a 172,706-byte job of four
segments read 176,914 source bytes against 172,706 +- 176, one boundary read instead of
forwarded).

Checker
~~~~~~~

``amp_seg_pbuf_chk`` (bound at ``amp_seg_pbuf``): an open is allocated only to an entry that is
safe to reuse by the checker's own record (its busy shadow clear, or both of its ends recorded
and no write of it in flight; the busy shadow follows the design's free one cycle late, so it
does not decide this alone; the check is of safety, not of the exact first free cycle), and
the row it decides has the open's key; every write of an entry is to a busy entry, by its writer
lane, at the address ``wcnt`` counted since its allocation (in order), and never after its
writer's end; every read is of a busy entry, by its reader lane, at an address below ``wcnt``, and
never after its reader's end; an entry becomes free only after both ends; at most one decision
per row (a row is never decided forwarded and read).

Checksum engine (amp_seg_cks)
-----------------------------

Unchanged: one engine for all lanes, one beat of up to ``DATA_BYTES`` bytes per cycle, round
robin with no lane granted in two consecutive cycles; per lane a context with the CRC-32
register, the Adler-32 sums and the byte count; result 14 cycles after the grant of the last
beat (CRC-32 final value, Adler-32 ``b << 16 | a``, count). Its pipeline registers C0 to C7 and
F0 to F5 are as in the previous release: masks and shifts of the beat, ``G`` and the zero-advance
matrices ``Z_n`` as XOR trees of constant matrices, Adler-32 by folding (``2^16 = 15 mod
65521``) and conditional subtraction.

Checksum combine (amp_seg_comb)
-------------------------------

For segments ``k`` of lengths ``l_k`` with values ``crc_k``, ``a_k``, ``b_k`` and
``after_k = N - seg_start_k - l_k`` bytes after them (known from the split, so the combine does
not wait for earlier segments and takes the segments in any order):

.. code-block:: text

   CRC-32:   crc(S) = XOR over k of  Z_after_k (crc_k)
   Adler-32: A = 1 + sum over k of (a_k - 1)                       (mod 65521)
             B =     sum over k of (b_k + after_k * (a_k - 1))     (mod 65521)

``Z_m`` is the change of a CRC register by ``m`` zero bytes (linear; the final XOR of the CRC
cancels, as in the usual combine). The ``B`` form follows from the definition of Adler-32: a
byte at job position ``i`` weighs ``N - i``, which is its weight in its segment plus
``after_k``, and the segment lengths add up to ``N``. With one segment both give the segment's
own values.

Pipeline (one contribution per cycle, 33 cycles):

- CRC-32: stage ``j`` (``j = 0 .. 31``) applies ``Z_(2^j)`` when bit ``j`` of ``after_k`` is set:
  a constant 32 x 32 XOR matrix (``crc_zero_pow(j)`` in ``amp_seg_pkg``, from the polynomial
  at elaboration), applied as 32 XOR trees of at most 32 inputs and a 2:1 mux, one stage per
  bit. There is no loop over bytes.
- Adler-32 in parallel: ``c = a_k - 1`` (``65520`` when ``a_k = 0``); ``after_k mod 65521`` by
  two folds (``x = hi * 2^16 + lo`` becomes ``lo + 15 * hi``) and one conditional subtraction;
  the 16 x 16 product ``after * c`` in its own stage; the product folded twice and reduced;
  ``+ b_k`` and one conditional subtraction. The Adler-32 result is delayed to the CRC-32
  result's stage.
- Accumulate: the slot's accumulators ``crc ^= v``, ``A += c``, ``B += x`` with one conditional
  subtraction each (values below ``2 * 65521``); at slot start ``crc = 0``, ``A = 1``,
  ``B = 0``. The slot counts its contributions; when the count equals ``n`` the combined values
  are valid for the last segment's ``enc_cks`` and for the job result.

No modulo or divide operator is used.

Throughput and the segment conveyor
-----------------------------------

This section gives, for the requirements' compression target job (512 KiB text-and-binary mix,
level fast, ``huff = dynamic``, prime 8K, lanes 4, server, 200-cycle memory: at least 27 input
bytes per cycle from doorbell to completion), the rules the conveyor is built to: the split
(compression page, "Segment split"), the block taper (compression page, "Blocks"), prime
forwarding and the holding buffer's size (below), and the timing model they were chosen on.
Figures of the rules are model figures (``dv/model/timing``, ``rate_rules.py``); measured ones
come from ``tb_compress_throughput`` once the forwarding, the table builder within its budget
and the taper are in the build.

**Split of the target job** (compression page, "Segment split"): ``N = 524288``,
``p = 8192``: row ``(12, 7, 6)`` of ``COUNTS[4]``, ``T = 565248``, six segments of 69,552,
98,896, 111,592, 129,808, 72,952 and 41,488 bytes; segments 0 to 3 start together on lanes 0 to
3, segments 4 and 5 on lanes 0 and 1 when their first segments' searches end. A job holds at
most ``r`` lanes at once (``r`` of the split's step 1: the ``lanes`` field, or ``NUM_CLANES``
for auto, clamped to ``NUM_CLANES``): a job of ``lanes = 2`` runs its segments on at most two
lanes at a time, whatever lanes are free; the model rates it so. The former row
``(13, 8, 6)`` with weights ``(170, 194, 223, 256, 98, 83)`` gave 93,840, 98,896, 114,904,
133,120, 45,904 and 37,624 bytes (the measured runs below).

Prime forwarding
~~~~~~~~~~~~~~~~

Segment ``k >= 1`` is primed with the ``prime_len = p`` bytes before it, which are the last
``p`` bytes of segment ``k - 1`` (``p <= WIN <= SEG_MIN <= seg_len``). Of these, the last
``F_k = min(prime_len, FWD_BYTES)`` bytes, ``FWD_BYTES = 8192`` in both configurations, cross
the read port once per job: whichever of the two lanes needs them first (segment ``k``'s prime
or segment ``k - 1``'s search) has them read, and the other takes them from the segment unit's
prime buffer. The older ``prime_len - F_k`` bytes of a prime are read again for it. The bytes
each lane sees, and so every output bit, are unchanged. So the bytes a compress job of ``n``
segments reads from its source (``src_addr`` or its gather list) are

.. code-block:: text

   N + sum over k = 1 .. n-1 of (prime_len_k - F_k)  =  N + (n - 1) * max(0, p - 8192)

for a job that completes with ``OK`` (a stopped job reads less). A preset dictionary is read
from ``dict_addr`` besides (compression page, *Preset dictionary*): it is segment 0's prime,
not part of another segment, and is not forwarded. Target job: 524,288 bytes (40,960 fewer
than with every prime re-read); with prime 32K and six segments, 524,288 + 5 x 24,576 =
647,168 bytes. The prime buffer's organisation (it holds the forwarded part of every prime the
split can leave open at once, up to ``2 * NUM_CLANES - 1`` of them) is the feeder's.

Block taper
~~~~~~~~~~~

The token buffer closes blocks on taper zones counted back from each segment's end
(compression page, "Blocks"): the segment's last 8 KiB, the 16 KiB and the 24 KiB before them,
then zones of 32 KiB back to its start. So the last block covers at most 8 KiB (about 3,500
tokens on the target data: a table and an encode of about 880 cycles after the last search
cycle), each block before it is long enough for its table and encode to end while the next one
fills (the next block's search of ``b`` bytes takes ``b / 8`` cycles; a block of ``t`` tokens
needs its table, 400 cycles, and ``40 + t / 8`` cycles of encode), and the 32 KiB zones stay
below ``TB`` tokens on this data (about 14,000), so ``TB`` rarely cuts a zone into a long block
and a short one (a short block lets the next block's fill wait for the long one's encode).
On the target job the zones make 27 blocks instead of 16, and the output (the model's block
costs) is 289,852 bytes against 289,874 without them: the shorter blocks' codes fit their data
better than the extra headers cost.

Timing model
~~~~~~~~~~~~

``dv/model/timing/conveyor.py``, ``simulate_blocks``: a model of the design's timing, stepped
in cycles, with the blocks of every segment (from the reference model's tokens and the table
builder's exact costs, ``blockrate.py``). It models:

- the first segment start 250 cycles after the doorbell; a lane's first data 200 cycles after it
  takes its first segment, a later segment's data when the lane's previous search ends (the
  feeder queues the next segment's reads; ``gap`` 0);
- one read channel of 31.9 B/cycle (``tb_rd_throughput``), shared max-min fair by the lanes,
  each asking 16 B/cycle while it primes and 8 B/cycle while it searches; prime forwarding as
  above (the forwarded bytes are read once, by whichever lane reaches them first; the other lane
  takes them at its own rate without the read channel); compaction read-back on the same
  channel;
- segments issued in order, each to the lowest lane whose search side is free and that has
  fewer than two segments not done (for these splits, segment ``k`` on lane ``k mod 4``);
- per lane the token buffer's two halves: block ``j`` of the lane (over its segments in order)
  fills only after block ``j - 2``'s encode has ended (the search stalls meanwhile), and its
  table request goes at its last search cycle;
- one table builder for all lanes, round robin between the lanes with a request: a table's
  result (to its last header beat) 400 cycles after it starts, the next table 512 cycles after
  it (the architecture's budgets);
- per lane the encoder: block ``j`` after its table and after block ``j - 1``'s encode, 40 cycles
  plus 8 tokens per cycle, its output bytes spread evenly over that time; a lane's next segment
  produces only after its previous segment's stream has ended (the placement channel takes one
  segment at a time);
- the placement: a segment's size is final at its last encode end (and after the read-back of
  its provisional bytes); its offset is known when segments ``0 .. k-1`` are final; until then
  its output is held in the lane's holding buffer, past which it is written provisionally
  (write channel) and read back once the offset is known; the write channel of 32 B/cycle is
  shared max-min fair by the streams and the provisional writes;
- a segment done 220 cycles after its last byte (last B response), the record 9 cycles after
  the last done.

**Calibration** (``rate_rules.py calib``): the model with the design of the two measured runs
(priming at 8 B/cycle, no forwarding, no taper, the builder of ``tb_htb_rate``: 818 cycles to
the last header beat, 426 cycles per table sustained) against ``tb_compress_throughput`` on
server:

.. list-table::
   :header-rows: 1
   :widths: 30 16 16 38

   * - run
     - measured (cycles)
     - model (cycles)
     - detail
   * - former rule (four segments, one per lane, ``gap`` 200)
     - 24,685 (21.24 B/cycle)
     - 24,653 (21.27)
     - search ends 14,325, 16,375, 18,423, 20,471 after the first start (measured 14,292,
       16,374, 18,461, 20,544), sizes final 17,055, 18,928, 20,321, 23,257 (measured 17,082,
       18,975, 20,417, 23,395)
   * - conveyor split above, priming 8, no taper
     - 22,873 (22.92 B/cycle)
     - 22,773 (23.02)
     - search ends 12,218, 13,880, 15,888, 18,165, 18,994, 19,615 after the doorbell
       (measured 12,193, 13,892, 15,943, 18,284, 18,979, 19,642); last search to record 3,158
       (measured 3,231)
   * - the same, ``huff = fixed`` (cut-through, ``tb_compress_throughput_fixed``)
     - 21,004 (24.96 B/cycle)
     - 20,995 (24.97)
     - no table; output as searched

The model is 0.4 % optimistic on the conveyor run, 0.1 % on the former rule and on the
``huff = fixed`` run; the figures below carry that optimism (the architecture allows about 1 %).
``dv/model/tests/test_timing_calib.py`` keeps all three within 2 % and the search ends within
1 %. The builder at its budget, forwarding and the taper are not in any measured run: their
effect is the model's alone.

The rated rule
~~~~~~~~~~~~~~

Design point: the split above, the taper, prime forwarding of 8 KiB, the builder at its
budgets (400 cycles, one table per 512), round robin, 64 KiB holding buffers
(``rate_rules.py table``; data seed 401 of ``tb_compress_throughput``):

.. list-table::
   :header-rows: 1
   :widths: 44 14 14 28

   * - scenario
     - cycles
     - B/cycle
     - last search to record (cycles)
   * - design point
     - 21,121
     - 24.82
     - 1,263
   * - builder at 426 cycles per table (``tb_htb_rate`` today)
     - 21,103
     - 24.84
     - 1,245
   * - builder latency 600
     - 21,402
     - 24.50
     - 1,542
   * - builder latency 818, 426 per table (today's builder)
     - 21,840
     - 24.01
     - 1,827
   * - builder serves the lowest segment first
     - 21,121
     - 24.82
     - 1,263
   * - no prime forwarding
     - 21,360
     - 24.55
     - 1,263
   * - priming 8 B/cycle
     - 21,350
     - 24.56
     - 1,263
   * - feeder gap 200 (no read-ahead)
     - 21,458
     - 24.43
     - 1,501
   * - holding buffers of 128 KiB
     - 21,121
     - 24.82
     - 1,263
   * - holding buffers of 32 KiB (41,437 bytes written provisionally)
     - 22,616
     - 23.18
     - 2,751
   * - no taper (blocks at ``TB`` tokens only)
     - 22,797
     - 23.00
     - 2,940

On two other data seeds of the same mix (402, 403) the design point gives 24.78 and 24.77
B/cycle, 24.80 and 24.79 with the builder at 426 cycles per table. The former weights rate
24.38 at the design point (24.51, 24.38 on the other seeds) but 24.99 with the builder at 426
(25.07, 25.03): they lose more when the builder is at its budget, the new ones are nearly
independent of it. The weights are the best of a random search on the model (``rate_rules.py
search 6``, quick blocks from the whole job's tokens, which rate within 0.03 B/cycle of the
exact blocks here); the same searches of five, seven and eight segments found weights of at
most 24.0, 24.2 and 24.4 B/cycle in the quick rating.

Timeline at the design point (cycles after the doorbell; blocks in source bytes):

.. list-table::
   :header-rows: 1
   :widths: 20 9 11 11 11 11 27

   * - segment (lane)
     - start
     - search end
     - size final
     - offset known
     - last byte written
     - blocks
   * - 0 (0), 69,552 B
     - 250
     - 9,170
     - 10,271
     - 250
     - 10,271
     - 20,400, 24,605, 16,358, 8,189
   * - 1 (1), 98,896 B
     - 250
     - 13,875
     - 14,733
     - 10,270
     - 14,734
     - 16,981, 32,763, 24,576, 16,386, 8,190
   * - 2 (2), 111,592 B
     - 250
     - 15,463
     - 16,303
     - 14,733
     - 17,061
     - 29,673, 32,767, 24,576, 16,384, 8,192
   * - 3 (3), 129,808 B
     - 250
     - 17,741
     - 18,604
     - 16,302
     - 19,227
     - 15,120, 32,771, 32,765, 24,576, 16,385, 8,191
   * - 4 (0), 72,952 B
     - 9,170
     - 19,328
     - 20,160
     - 18,604
     - 20,161
     - 23,800, 24,577, 16,383, 8,192
   * - 5 (1), 41,488 B
     - 13,875
     - 19,858
     - 20,769
     - 19,328
     - 20,892
     - 16,912, 16,384, 8,192

The record follows 229 cycles after the last byte. Block sizes are within a few bytes of the
zones because a match belongs to the zone of its first byte (segment 0's first block is the
20,400 bytes left of a 32 KiB zone at its start).

**The taper** (``rate_rules.py tapers``, the same split, input B/cycle with the builder at 512
and at 426 cycles per table, last search to record in brackets): the chosen zones 24.82 (1,263)
/ 24.84; none 23.00 (2,940) / 23.09; 8K, 16K, then 32K zones 24.09 / 24.43 (the search stalls
2,159 cycles: the 16 KiB block cannot fill while the 32 KiB block before the one before it is
still encoded); 8K, then 32K 22.87 / 22.96; 8K, 16K, 24K, then 48K 22.93 / 23.32 (48 KiB zones
pass ``TB`` tokens and leave short blocks). The last search to record, 1,263 cycles, is the
last segment's last block (8,192 bytes: its wait at the builder, its table and its encode) and
the write tail and record; an unqueued 8 KiB last block of 3,500 tokens would take 400 + 40 +
3,500 / 8 + 229 = 1,107 (the architecture's budget is 1,200).

**The chosen rule rates 24.82 B/cycle** at the design point (24.01 to 24.84 under the
scenarios above), against the 28 asked of the model.

**Other lengths** (quick blocks from each whole job's tokens, the same mix, design point, input
B/cycle; ``rate_rules.py lengths`` rates the rule over lengths, primes and lanes). The row
``(19, 4, 8)`` and the eight-segment weights ``(109, 130, 118, 197, 106, 138, 143, 83)`` (from
the same search at 512 KiB) replace ``(15, 8, 8)`` and ``(158, 141, 175, 197, 100, 93, 87, 73)``:

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - job (prime)
     - six segments (``w[6]``)
     - eight, former weights
     - eight, new weights
   * - 512 KiB (0)
     - 25.80
     - 21.45
     - 24.47
   * - 576 KiB (0 / 8K)
     - 25.58 / 24.65
     - \-
     - 24.51 / 23.77
   * - 640 KiB (0 / 8K)
     - 25.26 / 24.82
     - \-
     - 25.44 / 24.85
   * - 768 KiB (0 / 8K)
     - 24.86 / 24.37
     - 25.05 / 24.48
     - 26.15 / 24.73
   * - 1 MiB (0 / 8K)
     - 23.46 / 23.39
     - 22.97 / 22.86
     - 26.64 / 25.92

So eight segments start at 622,592 bytes without a prime and 655,360 with 8K (near where they
overtake six), and 753,664 with 32K (at 704 KiB six segments still rate 22.53 against 21.09).
The former ``(15, 8, 8)`` gave 512 KiB without a prime eight segments (21.45). With ``lanes = 2``
(at most four segments on two lanes) 512 KiB rates 14.06 (prime 8K) to 14.19 (prime 0), about
the two lanes' 16 B/cycle.

**27 and 28 B/cycle are not reached in this model.** The required 27 B/cycle allow 19,418
cycles and the 28 B/cycle that the architecture asks of the model (for its 1 % optimism) 18,724.
A lower bound of any split of this form (``rate_rules.py bound``): the lanes' work, the search
of ``N`` bytes at 8 B/cycle and ``n - 1`` primes of 8 KiB at 16 B/cycle, spread evenly over four
lanes, plus the first data (450 cycles) and the shortest tail (an 8 KiB last block's table and
encode and the write tail and record, 1,130):

.. list-table::
   :header-rows: 1
   :widths: 20 16 16 16 16 16

   * - segments ``n``
     - 4
     - 5
     - 6
     - 7
     - 8
   * - lane work per lane (cycles)
     - 16,768
     - 16,896
     - 17,024
     - 17,152
     - 17,280
   * - bound (cycles)
     - 18,348
     - 18,476
     - 18,604
     - 18,732
     - 18,860
   * - at most (B/cycle)
     - 28.57
     - 28.38
     - 28.18
     - 27.99
     - 27.80

So 28 B/cycle needs a split that keeps all four lanes busy to within about 120 to 380 cycles of
each other up to the end, with no builder queue. The conveyor cannot: segments must become
final in order and each one's held output crosses the 32 B/cycle write port only after the
previous one is final, so lanes that end their last segment early idle (at the design point
lanes 2, 3 and 0 end 4,395, 2,117 and 530 cycles before the last search ends, about 1,760 cycles
of the four lanes' time), besides the first segments' primes, which run at about 8 B/cycle
while the read channel is shared by four lanes. With forwarding the read channel is no longer
the limit (the lanes' 17,024 cycles exceed the 16,435 cycles of 512 KiB at 31.9 B/cycle), which
is why forwarding gains only 0.27 B/cycle in the model (24.55 to 24.82). The shortfall is a
missed target (known issues); the levers left are outside the split and the taper: a segment's
size final at its last table result (the builder's exact cost gives it) so that the next
segment's output drains sooner, priming faster than 16 B/cycle, and a write port above 32
B/cycle for the drain.

**Holding buffer.** The largest amounts held per lane at the design point are 26.9, 27.1,
48.8 and 54.3 KB (lanes 0 to 3); over the scenarios above and the two other data seeds the
largest is 56.2 KB (today's builder). The server holding buffer is 64 KiB per lane
(``HOLD_WORDS = 2048`` words of 32 bytes): 17 % above the largest held amount of the target job
found (56.2 KB), 21 % above the design point's. A job that holds more writes provisionally and
reads back (place page), which costs time, not bytes: 32 KiB writes 41,437 bytes provisionally on
the target job and rates 23.18 B/cycle, and 128 KiB rates the same as 64 KiB. With ``huff =
fixed`` (cut-through, more output) the same job holds up to 71.4 KB per lane: 64 KiB writes
5,984 bytes provisionally and rates 24.53 B/cycle against 24.74 with 96 or 128 KiB. (On the
former split with the measured design the model gives 20,995 cycles for that job against the
21,004 that ``tb_compress_throughput_fixed`` measured, a third calibration point.) Bring-up
keeps 16 KiB per lane (``HOLD_WORDS = 1024`` words of 16 bytes): its large split jobs are bound
by the read port (below) and write provisionally.

**Bring-up** (model: two 4 B/cycle lanes; 8 reads outstanding of 128-byte bursts, of which the
two feeders hold five together and one feeder at most four, at about 213 cycles per burst:
3.0 B/cycle for both, 2.4 for one; 16 B/cycle writes; 16 KiB holding buffers). The bring-up
configuration is bound by its reads.

Measured on the former rule
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The timing model's calibration data. ``tb_compress_throughput``'s job (``huff = dynamic``, data
seed 401, server) was run once on a build with the former rule with a private copy of the test
module that samples the lanes', feeders', placement channels' and table-builder ports' state
every cycle through VPI (not committed; the RTL is unchanged by it). It reproduced the test's
figure: 24,685 cycles from doorbell to record, 21.24 input B/cycle, 289,828 output bytes. Times
below are cycles after the first segment's start (about 250 cycles after the doorbell):

.. list-table::
   :header-rows: 1
   :widths: 16 12 12 14 12 12 11 11

   * - segment (lane)
     - prime read done
     - search end
     - last table (request, result)
     - size final (encoder's last beat)
     - offset known
     - stream's last beat
     - done (last B)
   * - 0 (112,640 B)
     - none
     - 14,292
     - 14,326, 14,750
     - 17,082
     - 2
     - 17,084
     - 17,297
   * - 1 (120,832 B)
     - 1,267
     - 16,374
     - 16,538, 17,422
     - 18,975
     - 17,084
     - 19,402
     - 19,639
   * - 2 (137,216 B)
     - 1,307
     - 18,461
     - 18,495, 18,913
     - 20,417
     - 18,977
     - 22,675
     - 22,912
   * - 3 (153,600 B)
     - 1,339
     - 20,544
     - 20,578, 21,003
     - 23,395
     - 20,419
     - 24,204
     - 24,426

The job's record follows the last done by a few cycles. Per step:

- Prime and search: every lane searches at 7.9 to 8.0 input bytes per cycle after its first
  data (about 200 cycles after its start); the prime of a later segment takes about 1,030
  cycles of it. The search ends match the segments' work (own bytes plus prime) at 8 B/cycle.
- Last block: each segment's size is final 1,950 to 2,850 cycles after its search ends: the
  last block's table takes 420 to 880 cycles (request to result; 880 where the builder was busy
  with another lane) and its encode about 1,500 to 2,400 cycles (the last block of these
  segments holds up to 16K tokens, encoded at about 8 tokens per cycle).
- Held output and drain: segment ``k``'s held output drains once segment ``k - 1``'s size is
  final. From segment 0's size (cycle 17,084) to the last stream beat (24,204) the write channel
  carries segments 1 to 3: 227,806 bytes in 7,120 cycles, 32.0 B/cycle, the write channel's
  full rate. Segments 2 and 3 are still draining 2,258 and 809 cycles after their own sizes are
  final.
- Write tail and record: 213 to 237 cycles from a stream's last beat to its done (the last B
  response), then the record.

So that job was bound by the write channel from the end of segment 0 on: 78.6 % of the output
(segments 1 to 3) cannot be written before segment 0's size is final, and then crosses the
32 B/cycle write channel. That rule's own bound (the last segment's 20,224 cycles of work,
``N / 20224 = 25.9`` B/cycle) is not what limited the job.

Measured with the feeder hold covering every case in which no provisional beat may leave
(output placement page, channel item 5), top-level tests, one run each, on a build with the
former rule: ``tb_compress_split_err`` on bring-up passes (round 0, read error: the
failed job read 7.3 % of its source; round 1, write error: 171,192 bytes produced; every other
job OK); without the change it timed out in round 1, where segment 1 of the 2-segment job
waited on its full holding buffer with its feeder on the shared read credits and segment 0 ran
on its one reserved credit, about 0.6 output bytes per cycle (VPI samples of the placement
channels every 10,000 cycles). ``tb_compress_throughput_fixed`` on bring-up passes: 215,082
cycles, 2.44 input B/cycle, 342,217 output bytes (before, it did not finish in 400,000 cycles,
for the same reason). With the same change, on server: ``tb_compress_split_err`` passes (round 0:
the failed 4-segment job read 24.2 % of its source; round 1: 165,776 bytes produced; every other
job OK), and ``tb_compress_basic``, ``tb_compress_large``, ``tb_compress_split``,
``tb_compress_lanes``, ``tb_compress_compaction`` (no read-back on server) and
``tb_queue_abort`` pass; ``tb_compress_throughput`` prints 24,685 cycles, 21.24 input B/cycle
and fails its 27 B/cycle check (above). On bring-up ``tb_compress_large``, ``tb_compress_basic``,
``tb_queue_abort``, ``tb_compress_split``, ``tb_compress_lanes`` and ``tb_compress_compaction``
(17,504 and 9,184 bytes read back) pass as well. The server tests after ``tb_compress_basic`` and
``tb_compress_large``, and the bring-up tests after the first two, ran the test modules on the
same simulator builds through cocotb's runner directly (the pytest runner rebuilt the simulator
whenever another file of the tree changed).

Resets and errors
-----------------

``rst_ni`` resets every control flop (slot and lane states, counters, flags, FIFOs, valid bits
of the checksum and combine pipelines and the contexts, the prime buffer's entry states and the
buffer readers' states); datapath registers and the buffer's RAMs are not reset (a word is read
only after it was written). Every
segment ends with ``last`` on its byte stream and a done from its encoder, also after a read
error or a stop, so no unit is left waiting.

Assertions
----------

Bound checkers (``dv/sva/seg``), properties the design relies on: ``mlane_bytes`` beats stable
until ready; ``nbytes`` at most ``PRIME_BYTES``; with ``PRIME_BYTES = CLANE_BYTES`` every beat
but the last full; with ``PRIME_BYTES = 2 * CLANE_BYTES`` the first ``ceil(prime_len / (2 *
CLANE_BYTES))`` beats of a segment are prime beats (full but the last) and the others carry at
most ``CLANE_BYTES`` (full but the stream's last); read commands and segment commands stable
until ready; per lane at most two segments started and not yet resulted, a start only while
``idle_o``; per lane and per handshake (match-lane, token-buffer and encoder commands, feeder
start, placement command, ``enc_cks``, ``enc_done``, feeder end, checksum result) one per
segment, in start order (the tags of the commands follow the tags of the starts; each command
equals the started one, the encoder's but for its ``dict_id``, which is zero without a preset
dictionary); ``enc_done``
tag equal to the tag of the oldest segment without one; results in start order; ``done`` stable
until ready; at most one checksum grant per cycle and never to the lane granted in the previous
cycle; the read return ``rsp_nbytes`` at most ``DATA_BYTES``; segments of a job issued in order
(``seg_start`` increasing, the first with ``first_seg``, the last with ``last_seg``, lengths
adding up to ``src_len``, at most ``2 * NUM_CLANES`` of them); a job slot's combine count at
most its segment count; per job slot, the lanes holding a segment of the slot at most the
slot's lane limit ``r``, and a start only to a lane that holds the job or with fewer than ``r``
lanes held; the prime buffer's properties (prime forwarding, *Checker*); a feeder read command only after the previous segment's commands were
taken and, after an abort, only once ``rd.idle`` has been seen; no beat of a segment before its
previous segment's final beat.
