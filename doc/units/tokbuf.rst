Token buffer (``amp_tokbuf``)
=============================

The token buffer sits between a lane's match selector and its encoder. It cuts the segment's
token sequence into blocks exactly as the compression algorithm page defines them ("Blocks")
and marks the end of each block on the token stream. With ``huff = fixed`` the tokens pass
through (cut-through), so that encoding overlaps the search; with ``huff = dynamic`` or
``huff = auto`` each block is held in one half of a ping-pong token RAM while its literal/length
and distance histograms are counted, the block is handed to the shared Huffman table builder
(request and histogram reads on ``amp_htb_if``), and its tokens are drained to the encoder.

This page is the unit's specification: the external behaviour (sections *Parameters* to
*Timing*) binds the RTL; the later sections describe the microarchitecture.

Parameters
----------

==========  =======  ========  =================================================================
parameter   server   bring-up  legal values (checked at elaboration)
==========  =======  ========  =================================================================
``N_TOK``   8        4         4 or 8; tokens per beat, ``CLANE_BYTES``
``DEPTH``   16384    4096      power of two, 256 .. 32768; tokens per half (``TB``,
                               ``TOKBUF_DEPTH``)
==========  =======  ========  =================================================================

Ports
-----

All signals are synchronous to ``clk_i``.

===============  ======  ==================  ====================================================
signal           dir     width / type        function
===============  ======  ==================  ====================================================
``clk_i``        in      1                   core clock
``rst_ni``       in      1                   synchronous reset, active low
``seg``          --      ``amp_seg_if.dst``  segment command; ``huff`` and ``seg_len`` are used
``tok_in``       --      ``amp_tok_if.dst``  ``N_TOK`` wide: the segment's tokens from the match
                                             selector
``tok_out``      --      ``amp_tok_if.src``  ``N_TOK`` wide: the same tokens, with block ends, to
                                             the encoder
``htb``          --      ``amp_htb_if.tb``   block requests and histogram reads of the table
                                             builder (this lane's port)
``htb_res``      --      ``amp_htb_if.mon``  the same port, observed; not used (the table
                                             credit is counted at ``tok_out``)
``halt_mon``     --      ``amp_halt_if.mon`` the lane encoder's halt port, observed: its
                                             ``stopped`` (debug reads)
``dbg_hist``     --      ``amp_dbgrd_if``    debug reads of the counters (modport ``unit``,
                                             target HIST)
===============  ======  ==================  ====================================================

Behaviour
---------

Segment command
~~~~~~~~~~~~~~~

- One command per segment, before its tokens. ``seg.ready`` is high while no segment is open
  at the input; the command opens one, and the input beat with ``last`` closes it. Tokens are
  taken from ``tok_in`` only while a segment is open.
- ``huff = HUFF_FIXED`` selects the cut-through path; any other value the buffered path.

Input tokens
~~~~~~~~~~~~

- Tokens in slots ``0 .. count-1``, ``count`` 1 .. ``N_TOK``; ``last`` on the segment's final
  beat, which may have ``count = 0`` (always so for a segment of zero bytes). ``eob`` is
  ignored. A beat with ``count = 0`` and without ``last`` is dropped (the match lane does not
  send one; a checker flags it). Token slots at or above ``count`` are ignored.

Output tokens and block ends
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- The same tokens in the same order, in slots ``0 .. count-1`` of each beat.
- Blocks: the tokens are cut greedily as the compression algorithm page says ("Blocks"): a
  block closes before a token that would make it hold more than ``DEPTH`` tokens or cover more
  than 65535 source bytes (a literal covers one byte, a match its length), or whose taper zone
  differs from the block's. The zone of a token is counted back from the segment's end:
  ``zone(u)`` of that page with ``u = seg_len - 1 - q``, where ``q`` is the bytes of the
  segment's tokens before it and ``seg_len`` the segment command's length (so the unit uses the
  command's ``seg_len`` besides its ``huff``, also on the cut-through path, and also when the
  segment ends early). The zone only falls along a segment; its boundaries lie 8192, 24576,
  49152 and ``49152 + 32768 m`` bytes before the segment's end (a token whose ``u`` is below
  a boundary and whose predecessor's is not starts a zone), at least 8192 bytes apart, so an
  input beat (at most ``N_TOK * 258`` bytes) crosses at most one of them; one beat can still
  hold a zone boundary and a ``DEPTH`` or 65535-byte boundary, and then ends two blocks.
- ``eob`` is set on the beat whose last token is the last token of a block; such a beat holds
  only tokens of that block. Every block therefore ends on a beat with ``eob``, and a beat that
  contains a block boundary is split into two beats (the second starts the next block in
  slot 0).
- ``last`` is set on the segment's final beat, which also carries ``eob`` when the segment has
  tokens (the last block closes there). A segment of zero bytes gives one beat with
  ``count = 0``, ``last`` and no ``eob``; no other beat has ``count = 0``.
- Input beats are not merged: an output beat holds the tokens of one input beat, or a part of
  it at a block boundary. A final input beat with ``count = 0`` is merged into the beat before
  it (that beat gets ``last`` and ``eob``).
- The buffered path gives the same tokens, ``eob`` and ``last``, but regroups each block into
  beats of ``N_TOK`` tokens (the block's last beat holds the rest).

Histograms and table-builder requests (buffered path)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- For every block of a buffered segment the unit counts, as the compression algorithm page
  defines them ("Symbol frequencies"), ``f_ll[0..285]`` (the literal or length symbol of each
  token, plus one end-of-block in ``f_ll[256]``) and ``f_d[0..29]`` (the distance symbol of
  each match), in ``HIST_W = 15``-bit counters (at most 16384 tokens and the end-of-block).
- When the block's last token has been counted, one request is presented on ``htb``
  (valid/ready, held until taken): ``req_huff`` the segment's ``huff`` (``HUFF_DYNAMIC`` or
  ``HUFF_AUTO``), ``req_first`` set for the segment's first block, ``req_src_bytes`` the
  source bytes the block covers (1 .. 65535). Requests leave in block order. A segment of zero
  bytes has no block and makes no request.
- Histogram reads: ``hist_rd_en`` with ``hist_rd_idx`` returns, on ``hist_rd_data`` in the next
  cycle, the counters of index ``idx .. idx + 7`` (``idx`` a multiple of 8): index ``s < 286``
  is ``f_ll[s]``, ``286 + d`` is ``f_d[d]``, and indices 316 and above read zero. Reads address
  the oldest request that has been taken and has not yet had its ``hist_done``; ``hist_rd_en``
  is not used while no taken request waits for its ``hist_done``.
- The histogram of a request stays unchanged from the request handshake until ``hist_done``;
  ``hist_done`` (one pulse per taken request, in request order) releases it.
- Table credit (the table builder page, "Table credit", gives the argument): the unit counts
  the lane's requested blocks from their request handshake until their release, the first
  ``tok_out`` handshake after the handshake of the block's ``eob`` beat (the encoder takes no
  beat after an ``eob`` beat with ``cred`` until that block holds no table half and no type
  entry). ``tok_out.cred`` is high on the beats of the drain path (every block there requested
  a table) and low on cut-through beats. The head
  of the request queue is presented (``req_valid``) only while fewer than two blocks are
  counted; once presented it stays presented until taken, since the count only falls
  meanwhile. So a lane can have two requests in the builder, one per table half of its
  encoder. A closed block whose request waits for the credit keeps its half (the fill stalls
  when both halves are held); nothing of another lane waits for it. ``htb_res`` is not used.

Debug reads (target HIST)
~~~~~~~~~~~~~~~~~~~~~~~~~

- ``dbg_hist`` (``amp_dbgrd_if``, register map "Halt, step and debug reads"): ``req_ready`` is
  always high; each request is answered by one ``rsp_valid`` pulse in the next cycle.
- ``req_addr`` 0 .. 315 (``s < 286`` is ``f_ll[s]``, ``286 + d`` is ``f_d[d]``): ``rsp_data`` is
  that counter of the most recently closed buffered block of the lane, zero-extended; 0 before
  the first block has closed since reset.
- ``rsp_err`` (data 0) when ``req_addr`` is above 315, when the lane's encoder is not stopped
  (``halt_mon.stopped`` low), or when a taken request still waits for its ``hist_done`` (the
  builder may read the counters then). The read uses the counters' own read register and
  multiplexer, the one the builder's reads use; a served read never coincides with a builder
  read. A set keeps its counts after ``hist_done`` until the first update of the next block
  filling that half, and that block closes only after the other half's block, so the most
  recently closed set is intact whenever it is read.
- The block's tokens are drained to ``tok_out`` independently of the builder; the encoder
  holds them (``tok_out.ready`` low) until it has the block's type and code table.

Timing
------

- Cut-through: one input beat per cycle, and one output beat per cycle, while ``tok_out`` is
  ready; a beat that is split at a block boundary takes two cycles. A block closed by a cut
  holds ``DEPTH`` tokens or more than ``65535 - 258`` bytes, so at least 254 tokens: the split
  costs at most one cycle per 254 tokens, and far less on real data (a block of 65535 bytes
  takes at least 8192 input cycles of a server lane).
- Cut-through latency: a beat taken on ``tok_in`` in cycle ``c`` leaves on ``tok_out`` in
  cycle ``max(c + 5, c' + 4)`` without stalls, where ``c'`` is the cycle the next beat of the
  segment is taken (the end of a block is only known from the next token, see *Look-ahead*),
  or ``c + 5`` for the segment's final beat.
- Buffered: a block is drained after its last row has been written (at most two cycles after
  its last beat was taken, through the write queue); one output beat of ``N_TOK`` tokens per
  cycle. One half fills while the other drains, so input and output each
  run at ``N_TOK`` tokens per cycle while the blocks alternate; the input stalls when the half
  it would fill still holds a block that has not been drained or a histogram that has not been
  released (``hist_done``), and for one cycle after a close that queued two rows when the next
  beat writes a row (write queue, below).
- Histograms are counted at the fill rate, ``N_TOK`` tokens per cycle whatever the data (a run
  of identical tokens included); the request is presented 3 cycles after the block's last beat
  was written. Clearing a half's histogram costs no cycle.
- A segment's beats leave only after every beat of the previous segment has left, whatever the
  two segments' paths.

Microarchitecture
-----------------

Pipeline
~~~~~~~~

======  ==================================================================================
stage   work (logic feeding the stage register)
======  ==================================================================================
``IN``  ``amp_skid_buffer`` on ``tok_in`` (registered ready); beats leave it only while a
        segment is open, tagged with the segment's path (``buf``)
``S1``  per slot the bytes the token covers: 1 for a literal, ``length`` for a match, 0 at or
        above ``count`` (9 bits)
``S2``  inclusive prefix sums ``P[i]`` and suffix sums ``Q[i]`` (bytes of slots ``i ..
        count-1``) of the slot bytes, each a three-level (server) or two-level (bring-up)
        parallel prefix of 12-bit adds
``X``   block cut (the only loop, see below): the first slot ``k`` that starts a new block;
        the beat, or its first part, with ``sob`` (its first token starts a block)
``H``   look-ahead register: the beat that leaves next, its ``eob`` decided from ``X``
======  ==================================================================================

Stages ``S1`` to ``H`` are registers with a valid bit each; a stage loads when it is empty or
its content moves on, so a stage stalls only its upstream. ``tok_out`` is driven from ``H`` (and
``X`` for ``eob``), or from the drain queue, all registers.

Block cut
~~~~~~~~~

The running state of the open block is kept as what it may still take: ``rem_bytes``
(``65535 -`` bytes covered, 16 bits) and ``rem_tok`` (``DEPTH -`` tokens held). For the beat in
``S2``, slot ``i < count`` has a size cut when ``P[i] > rem_bytes`` or ``rem_tok <= i``;
``k`` is the lowest such slot. A block started inside a beat holds fewer than ``N_TOK`` of its
tokens and at most ``7 * 258`` bytes, so only the beat's first part can have a size cut.

Taper zones (the thresholds of the compression algorithm page, "Blocks"; the distances ``D[j]``
are the constants ``TAPER_DIST`` of ``amp_tokbuf_pkg``, descending): ``amp_tokbuf_taper`` takes
the segment's ``seg_len`` at its command and gives, four cycles later, its first threshold
``seg_len - D[j0]`` (``j0`` the first ``j`` with ``D[j] < seg_len``: a compare per table entry
against a constant, a priority pick, one subtract), whether there is one, and the gaps
``D[j0] - D[j0+1]`` and ``D[j0+1] - D[j0+2]``. The input takes no token before that (the lane's
first token comes a read latency later). These values travel with each beat through ``S1`` and
``S2`` and are used on the segment's first beat; afterwards the cut keeps the next threshold
as a signed distance from the next beat's start (``LEN_W + 2`` bits), its index and its gap.
Slot ``i`` starts ``E[i] = P[i-1]`` bytes after the beat's start (``E[0] = 0``); it is past the
threshold when ``E[i] >= distance``. ``z`` is the lowest such slot; it is a zone cut unless the
block is empty there (``z = 0`` with ``rem_tok = DEPTH``, the segment's first token). Consecutive
thresholds are more than ``2 x N_TOK x 258`` bytes apart (checked at elaboration), so a beat
passes at most one and the gap register, loaded from a multiplexer of the table by the index
register, has a cycle to follow the index. Next state: after the beat the distance is
``distance + gap - P[count-1]`` when it passed the threshold (index + 1, the next gap), else
``distance - P[count-1]``; both are formed from registers beside the compares.

Cuts of the beat: a zone cut at or before the size cut replaces it (the block it starts is too
small for a size cut); a zone cut after a size cut is a second cut. Next block state from the
last cut ``c``: ``rem_bytes = 65535 - Q[c]`` (the bitwise complement of ``Q[c]`` in 16 bits) and
``rem_tok = DEPTH - (count - c)``; without a cut, ``rem_bytes - P[count-1]`` and ``rem_tok -
count``; after a beat with ``last``, the initial values ``65535`` and ``DEPTH`` and the next
segment's first threshold. The loop is therefore a set of parallel compares, priority picks and
multiplexers, with the sums and both next distances formed in parallel.

A beat leaves ``S2`` in one part per block it touches, at most three: first slots ``0 .. a-1``
(``sob = 0``, no ``last``), then ``a .. b-1`` and ``b .. count-1`` moved down to slot 0 (``sob =
1``, ``last`` of the beat on the final part), where ``a`` and ``b`` are its cut slots above 0. The
state is updated in the first of the cycles. A cut at slot 0 only sets ``sob`` on the first part.

Look-ahead
~~~~~~~~~~

A block closes before a token that does not fit, so the beat that ends a block is known only
when the next token is seen (a block that reaches ``DEPTH`` tokens or 65535 bytes exactly is
also closed only by the next token or the segment end). ``H`` therefore waits for the next beat
of its segment in ``X`` before it leaves, except when ``H`` holds the segment's final beat:

- ``H`` with ``last``: leaves alone, ``eob = (count > 0)``.
- otherwise, when ``X`` holds a beat: ``eob = X.sob``; if ``X`` is the segment's final beat
  with ``count = 0``, ``H`` leaves with ``eob`` and ``last`` and that beat is dropped.

This costs one beat of latency on the cut-through path and nothing in throughput.

Ping-pong token RAM (buffered path)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One ``amp_ram_1r1w`` of ``2 * DEPTH / N_TOK`` rows of ``N_TOK`` tokens (``N_TOK x 24`` bits):
server 4096 x 192, bring-up 2048 x 96, in all ``2 x DEPTH x 24`` bits. Address bit ``MSB``
selects the half, the rest the row. Token ``j`` of a block is at position ``j mod N_TOK`` of
row ``j div N_TOK`` of its half. A server row is exactly three 64-bit register-file columns,
so the wrapper's tiles are full (*Storage* of the synthesis page).

- Fill (from ``H``): an assembly register holds the open row of the half being filled, the
  ``wp mod N_TOK`` tokens already in it (``wp`` the block position). A beat of ``count``
  tokens is rotated by ``wp mod N_TOK`` (position ``p`` takes slot ``(p - wp) mod N_TOK``);
  positions below ``wp mod N_TOK`` keep the open row's tokens. When ``wp mod N_TOK + count >=
  N_TOK`` the row is complete and is written; the beat's remainder (the rotated beat) becomes
  the open row. A beat with ``eob`` or ``last`` also writes the partial row it leaves (the
  remainder, or the open row with the beat). So a beat writes at most two rows, and only its
  close can write two.
- Write queue: the rows go through a two-entry queue of flops whose head drives the RAM's
  write port (address, data and enable from flops), one row per cycle. The fill takes a beat
  only when the entries left after the cycle's write plus the beat's rows are at most two; in
  steady state a row is pushed and one written every cycle, so the fill stalls only for one
  cycle after a close that pushed two rows, when the next beat also writes one.
- When the beat with ``eob`` or ``last`` has been taken, the half is closed: its descriptor
  (last row, tokens in the last row, ``eob``, ``last``, empty) is stored, the half is marked
  full, and filling moves to the other half. A segment of zero bytes closes a half with no
  token. The fill stalls (``H`` does not leave) while the half it would write is full.
- Drain: the oldest full half is read one row per cycle once none of its rows waits in the
  write queue, which gives ``N_TOK`` tokens in slot order; the read data enter a three-entry
  queue (``amp_fifo_sync``) whose head drives ``tok_out``. A read is issued only while the
  queue has room for it and for the read in flight, so the queue never overflows and full
  rate needs no combinational path from ``tok_out.ready`` to the RAM. The half is marked
  empty when its last read is issued.
- Hazards: a read and a write in one cycle always address different halves: the drain reads
  only a full half with no queued row, and every queued row belongs to the half being filled
  or to a closed half whose last rows are still queued (which the drain waits for). A half
  freed by the drain is written at the earliest one cycle after its last read was issued, and
  the RAM returns the old data of an address read and written in the same cycle anyway. No RAM
  output feeds another RAM in the same cycle.
- Order: the drain follows the fill from half to half, so blocks leave in order. A cut-through
  beat leaves only when both halves are empty, the write queue is empty and the drain queue
  and read are idle, so a cut-through segment never overtakes a buffered one.
- Macros (the wrapper's rule, synthesis page *Flow*: 128 x 64 register-file tiles, rows of
  tiles by the high address bits): server 32 rows x 3 columns = 96 per lane (256 with the
  former eight 4096 x 24 banks: 8 x 32 x 1, a 24-bit word in a 64-bit column); bring-up 16 x 2
  = 32 per lane (64 before: 4 x 16 x 1), 96 of the 128 bits of a row used.

Histograms
~~~~~~~~~~

Two histogram sets, one per ping-pong half; the set of the half being filled counts, the other
holds the previous block's counts for the builder. ``amp_tokbuf_hist`` is a pipeline beside the
fill writes (it sees every beat written into the token RAM, with its half):

======  ==================================================================================
stage   work (logic feeding the stage register)
======  ==================================================================================
``C1``  per slot the literal/length symbol (9 bits: the literal, or ``257 +`` the length code
        of RFC 1951 section 3.2.5 from the length's leading one and the two bits below it),
        the distance symbol (5 bits, from the leading one of ``distance - 1`` and the bit
        below it), a match flag, and the bytes the token covers; the beat's close (``eob`` or
        ``last``), ``last`` and half
``C2``  merge: for every bin the number of the beat's slots whose symbol is that bin (a
        one-hot decode per slot and a population count of ``N_TOK`` bits per bin, 4 bits), so
        same-bin hits of a beat are one increment; the beat's byte sum (a tree of ``N_TOK``
        9-bit adds)
``C3``  add: every bin of the filling half's set adds its increment (one 15-bit add per bin);
        the block's byte count adds the beat's sum; on the close, the request is queued
======  ==================================================================================

- Clearing: each set has a ``fresh`` flag, set at reset and by the set's ``hist_done``. The
  first update of a fresh set writes ``increment`` instead of ``count + increment`` into
  every bin (``increment + 1`` into bin 256, the end-of-block) and clears the flag. No cycle
  and no pass over the bins is spent on clearing; a bin never counted in a block reads 0
  because the first update wrote its zero increment.
- Storage: the counters are flops (316 x 15 bits per set, 9480 bits per lane), not a RAM.
  Every bin can change in every cycle (``N_TOK`` literal/length and ``N_TOK`` distance
  updates per cycle), which a one- or two-port RAM cannot do; a RAM design needs ``N_TOK``
  private copies per half and a merge pass (server: 2 x 8 x 316 x 15 = 75840 bits plus the
  merged copy), eight times the bits of the counters and a pass over the bins before every
  request.
- Hold: a half's set is held from the block's close (``hist_held``) until its ``hist_done``;
  the fill does not enter a half whose set is held, so a held histogram never changes.
- Requests: a two-entry queue (``amp_fifo_sync``) of closed blocks (half, ``req_first``,
  ``req_src_bytes``, ``req_huff``) feeds ``req_*``; a second two-entry queue holds the halves
  of taken requests until their ``hist_done``; its head selects the set that
  ``hist_rd_idx`` reads. ``req_first`` is set on a block whose previous block (in the lane)
  ended a segment.
- Read: ``hist_rd_idx / 8`` selects a row of 8 counters of the read half (a 40-way multiplexer
  of 120 bits after a 2-way half select), registered on ``hist_rd_en``; rows 40 and above
  and counters past index 315 read zero.
- The segment's ``huff`` travels with every beat through the cut stages, so a segment command
  taken while the previous segment's beats are still in the pipeline does not change them.

Reset
~~~~~

``rst_ni`` resets the valid bits of every stage, the segment and split flags, the block state,
the taper unit's step count and the zone flags (first beat of a segment, threshold ahead),
the ping-pong state (full flags, fill and drain halves, pointers, write queue valid bits), the
drain queue, the histogram pipeline's valid bits, the ``fresh`` and ``hist_held`` flags, the
first-block flag, both request queues, the table-credit count and its release flag (an ``eob`` beat of a
requested block has been taken), the debug response valid and the last-closed-block flags.
Token registers, sums, the assembly register, the write queue's entries, the zone distances,
the taper unit's results, counters and RAM contents are not reset and are never read before
written (a counter is written by its set's first update before any read; a debug read before
the first close answers 0).

Modules
-------

- ``amp_tokbuf``: top, parameter checks, input skid buffer, segment command, RAMs, output
  multiplexer.
- ``amp_tokbuf_pkg``: the taper distances (``TAPER_DIST``) and their constant functions.
- ``amp_tokbuf_taper``: a segment's first taper threshold from its ``seg_len``.
- ``amp_tokbuf_cut``: ``S1`` to ``H``: byte counts, prefix and suffix sums, block cut (size and
  zone), split and look-ahead.
- ``amp_tokbuf_pp``: ping-pong control: fill writes, half descriptors, drain reads and the
  drain queue; the fill waits for a half whose histogram is held.
- ``amp_tokbuf_hist``: histogram pipeline ``C1`` to ``C3``, the two counter sets, requests,
  histogram reads and ``hist_done``.
- ``amp_tokbuf_sym``: literal/length and distance symbol and covered bytes of one token
  (combinational, one per slot).

Assertions (``dv/sva/tokbuf/``)
-------------------------------

``amp_tokbuf_chk`` (bound into every ``amp_tokbuf`` by ``amp_tokbuf_bind.sv``):

- handshakes: ``seg``, ``tok_in`` and ``tok_out`` hold valid and payload until ready;
- ``count <= N_TOK`` on both token ports; on ``tok_in``, ``count = 0`` only with ``last``; on
  ``tok_out``, ``count = 0`` only with ``last`` and without ``eob``, and a final beat with
  tokens has ``eob``;
- the block rule on ``tok_out``, from the stream and the commands' ``seg_len``: every block holds
  at most ``DEPTH`` tokens and 65535 bytes, its tokens start in one taper zone, and a block that
  ends before the segment does was closed because its next token would not fit (``DEPTH``
  tokens held, or the next token's bytes pass 65535) or starts in the next zone;
- tokens conserved: each segment's token count on ``tok_out`` equals that on ``tok_in``;
- RAM port use: the RAM has one write and one read port, so one write and one read per cycle
  by construction; the checker checks that a row is written into the fill half (not full) or
  into a full half whose last rows wait in the write queue, reads come from the full drain half
  only and never from a half with a queued row, and a read and a write in one cycle are in
  different halves;
- ping-pong state: fill and drain point at different halves exactly when one half is full (the
  drain's), at the same half otherwise; drain queue level plus the read in flight at most
  three, and the queue has room for every read.
- covers: a block boundary inside a segment, a beat split at a block boundary, both halves
  full, a final empty beat merged.

Properties are disabled in reset and at time 0 (the simulator evaluates clocked properties once
on the random initial values before any reset is applied).

Verification
------------

- The buffered path and the histograms are exercised by the top-level ``huff = dynamic`` and
  ``huff = auto`` tests (``tb_compress_dynamic``, ``tb_compress_huff_corner``,
  ``tb_compress_htb_contend``, ``tb_compress_latency_dyn`` and the split-job tests): the table
  builder builds every block's codes and costs from the histogram it reads, so a count that
  changes a code length or a block type shows as an output that differs from the model's; a
  count error that changes neither is not seen there. They need the segment scheduler to
  dispatch dynamic and auto jobs to the lanes.

- The HIST debug reads: ``tb_dbg_reads`` passed on bring-up (10 reads equal to the model's
  counts) with the debug unit's connection as it stood in the working tree; not run on server.
- The table credit of two requests per lane (table builder page, "Table credit", and its
  measured results there): ``tb_compress_table_credit``, ``tb_compress_dynamic``,
  ``tb_compress_latency_dyn``, ``tb_compress_huff_corner`` and ``tb_dbg_reads`` pass on both
  configurations with the checker of ``dv/sva/tokbuf`` bound (it counts the credit at the
  lane's ports); ``tb_compress_htb_contend`` passes on server and fails on bring-up (1 of 2
  lanes requesting at once).

- The taper zones and the packed token RAM (and the new split tables of the segment unit),
  run against the reference model with the taper and the new weights (the specification's
  commit; the model is not in this tree yet), on simulators built with ``-O0`` from this tree
  (the bound checkers on): ``tb_compress_basic`` passes on bring-up (33 jobs to 70,000 bytes,
  ``huff = fixed``, so zones on the cut-through path); ``tb_compress_throughput`` on server
  gives the model's output byte for byte and 23.97 B/cycle (21,874 cycles; 1,762 from the last
  search input to the record, 3,231 before the taper), below the target 27 (known issues).
  ``tb_dbg_overhead`` passes on server (compress loss -0.05 %, inflate 0.08 %);
  ``tb_compress_split``, ``tb_compress_huff_corner``, ``tb_compress_table_credit`` and
  ``tb_compress_htb_contend`` pass on bring-up, and so does ``tb_compress_conveyor`` as it
  stands in this tree (its forwarding, lane-limit, read-error and abort rounds of the
  specification's commit, which need prime forwarding, were not run) (``tb_compress_htb_contend``: 2 of 2 lanes requesting at once in both rounds, against
  1 of 2 before the taper, below). Not run on this RTL:
  ``tb_compress_dynamic`` and ``tb_compress_large`` on either configuration, and
  ``tb_compress_basic``, ``_split``, ``_conveyor``, ``_huff_corner``, ``_htb_contend`` and
  ``_table_credit`` on server.
  ``make formal``'s ``tokbuf_credit`` proof (SymbiYosys, k-induction) passes on this RTL.

Limits
------

- The token RAM wrappers' debug read ports are tied off (no debug target reads the tokens).
- The encoder-internal checks of the table credit listed on the table builder page (halves
  and type-queue level against the requests without their ``res`` beat) are not bound yet;
  the token buffer's checker covers the counts at the ports.
