Huffman table builder (``amp_htb``)
===================================

The table builder is one unit shared by all compression lanes. For every block that a lane's
token buffer closes under ``huff = dynamic`` or ``huff = auto`` it reads the block's symbol
histograms, builds the length-limited canonical codes of the literal/length and distance
alphabets, run-length codes the code lengths, builds the code-length code, computes the exact
stored, fixed and dynamic bit costs, picks the block type and delivers to the lane's encoder
the type, the code table and the header bits of a dynamic block. Everything it produces is
defined bit for bit on the compression algorithm page (sections "Block type", "Symbol
frequencies", "Huffman codes of a block", "Block bit costs" and "Bit stream of a segment"); the
reference model implements the same definitions independently.

This page is the unit's specification: the external behaviour (sections *Parameters* to
*Behaviour*) binds the RTL; the later sections describe the microarchitecture.

Parameters
----------

===============  =======  ========  ===========================================================
parameter        server   bring-up  legal values (checked at elaboration)
===============  =======  ========  ===========================================================
``NUM_CLANES``   4        2         1 .. 4; compression lanes, one ``lane`` port each
===============  =======  ========  ===========================================================

Ports
-----

All signals are synchronous to ``clk_i``.

==================  ======  ======================  ==============================================
signal              dir     width / type            function
==================  ======  ======================  ==============================================
``clk_i``           in      1                       core clock
``rst_ni``          in      1                       synchronous reset, active low
``lane[l]``         --      ``amp_htb_if.htb``      ``NUM_CLANES`` ports: lane ``l``'s requests and
                                                    histogram reads (token buffer) and results
                                                    (encoder)
``evt_block_o``     out     1                       event: a pulse for every result (``res``
                                                    beat) delivered, any lane and block type
==================  ======  ======================  ==============================================

Behaviour
---------

The port contract is the header comment of ``amp_htb_if`` (rtl/pkg); this section states the
builder's side of it.

Requests and arbitration
~~~~~~~~~~~~~~~~~~~~~~~~

- A request is taken (``req_ready``) from one lane at a time, chosen round robin among the
  lanes with ``req_valid`` high (``amp_rr_arb``): a lane that keeps requesting waits for at
  most ``NUM_CLANES - 1`` requests of other lanes. ``req_ready`` is high only for the chosen
  lane and only while the builder can take a request (see *Timing*); it may depend on
  ``req_valid``.
- ``req_huff`` is ``HUFF_DYNAMIC`` or ``HUFF_AUTO``; any other value is treated as
  ``HUFF_DYNAMIC``. ``req_first`` marks a segment's first block, ``req_src_bytes`` the block's
  source bytes ``Bs`` (1 .. 65535; only used for the stored cost).
- Results leave in the order the requests were taken, over all lanes; so per lane in request
  order.

Histogram read
~~~~~~~~~~~~~~

- After taking a request the builder reads that lane's histogram once, in ascending order:
  ``hist_rd_en`` with ``hist_rd_idx`` = 0, 8, .., 312 (40 reads), at most one read per cycle,
  only on the lane whose request was taken. The data of a read is taken from ``hist_rd_data``
  in the next cycle. Index ``s < 286`` is ``f_ll[s]``, ``286 + d`` is ``f_d[d]``; indices 316 to
  319 are ignored.
- ``hist_done`` is pulsed once per request, on that lane, in the cycle after the data of the
  last read was taken; after it the builder does not read that histogram again.
- The counters may take any ``HIST_W``-bit value: internal weights are 24 bits wide, enough
  for the sum of 316 counters of 15 bits, so no histogram overflows the builder, including
  those of full 16K-token blocks. ``f_ll[256]`` is 0 only for a histogram that no token buffer
  sends; the builder then still gives a valid code (two one-bit codes).

Codes, header and costs
~~~~~~~~~~~~~~~~~~~~~~~

- ``len_ll``, ``len_d`` (limit 15), ``HLIT``, ``HDIST``, the run-length coded sequence,
  ``f_cl``, ``len_cl`` (limit 7), ``HCLEN``, the canonical codes and the three costs exactly as
  the compression algorithm page defines them, degenerate cases included: an alphabet with no
  used symbol (``m = 0``: symbols 0 and 1 get one-bit codes) or one used symbol ``s``
  (``s`` and ``s == 0 ? 1 : 0``), histograms whose Huffman tree is deeper than 15 (or 7), a
  single distance symbol, no distance symbol, a single literal.
- Bit position: per lane a register ``pos`` (0 .. 7) is the bit position of the next block's
  header. A request with ``req_first`` uses ``pos = 0``; every request sets ``pos`` to
  ``(pos + cost of the chosen type) mod 8``, under both modes.
- Block type: ``HUFF_DYNAMIC``: ``BT_DYNAMIC``; ``HUFF_AUTO``: ``BT_STORED`` when
  ``cost_stored < min(cost_fixed, cost_dynamic)``, else ``BT_FIXED`` when
  ``cost_fixed <= cost_dynamic``, else ``BT_DYNAMIC``.

Results
~~~~~~~

For each request, on the requesting lane's port, one channel at a time, each beat held until
taken:

1. One ``res`` beat, ``res_btype`` the block type.
2. Only for ``BT_DYNAMIC``: 316 ``tbl`` beats, ``tbl_sym`` = 0 .. 315 in order (literal/length
   symbols 0 .. 285, then distance symbols 0 .. 29 at 286 .. 315), ``tbl_len`` the code length
   (0 for an unused symbol) and ``tbl_code`` the canonical code, most significant code bit in
   bit ``tbl_len - 1``, zero above it (and zero for an unused symbol).
3. Only for ``BT_DYNAMIC``: the header after ``BTYPE`` on ``hdr``: ``HLIT - 257`` (5 bits),
   ``HDIST - 1`` (5), ``HCLEN - 4`` (4), ``len_cl`` of the first ``HCLEN`` symbols of the
   permuted order (3 bits each), then each run-length symbol's code (from its most significant
   bit, as on the stream) and its extra bits (least significant bit first). Bit ``k`` of
   ``hdr_bits`` is the ``k``-th bit on the stream of that beat; ``hdr_nbits`` (1 .. 32) bits are
   valid, the bits above them are zero. Every beat but the last carries 32 bits; ``hdr_last``
   marks the last beat.

The ``tbl`` channel is valid only after the ``res`` beat has been taken, and ``hdr`` only after
the last ``tbl`` beat. While a lane does not take its result, the results of the requests taken
after it wait (one result port is served at a time). The lanes therefore keep the table credit
below, which makes every result beat be taken in the cycle it is presented.

Table credit
~~~~~~~~~~~~

Results leave in request order over all lanes, so one lane that cannot take its result holds
the builder for every lane. Without a bound this deadlocks: a later segment of a split job
whose output waits (its holding buffer is full until segment 0 ends) stops its encoder in the
middle of a block; its token buffer has already read that block out, so it closes and requests
further blocks while both encoder table halves are allocated (one in use, one loaded); the
encoder cannot take the next result's ``res`` beat or its ``tbl`` beats; every later result
waits behind it, segment 0's included, and segment 0 is what the waiting lane needs to end.

A lane may have two requests in the builder at once, one per table half of its encoder. The
credit counts blocks, not one bit; it is kept by the lane's token buffer and encoder (their
unit pages) from what both see on the lane's ``amp_htb_if`` and token port:

- Encoder resources. A lane's results use two table halves (a dynamic result holds one from
  its ``res`` beat until the encoder has sent that block's end-of-block code) and a two-entry
  block-type queue (every result holds an entry from its ``res`` beat until its block starts,
  before the block's first token is coded).
- Encoder, result port: ``res_ready`` is high while the table loader waits for a result (it
  is not taking ``tbl`` or ``hdr`` beats), the type queue has room and one of the two halves
  is neither loading, loaded nor in use; a dynamic ``res`` beat reserves that half, and
  ``tbl_ready`` and ``hdr_ready`` are high for the whole table (the loader writes one beat per
  cycle and waits for nothing else).
- Encoder, token port (block release): after the encoder takes a token beat with ``eob`` and
  ``cred`` on ``tok`` (``cred``: the block requested a table; the token buffer sets it on the
  beats of its drain path, never on cut-through beats), it takes no further beat until it has
  passed the end of that block: its type entry is popped, and for a dynamic block its half is
  freed (end-of-block code sent). A block without ``cred`` (``huff = fixed``) holds no half and
  no type entry, costs no wait and ends no wait. So a ``tok``
  handshake that follows an ``eob`` handshake shows that the block before it holds neither a
  half nor a type entry any more. The block is then *released*.
- Token buffer: ``U`` counts the lane's requests from their request handshake until their
  block is released (the first ``tok`` handshake after the handshake of the block's ``eob``
  beat; every requested block has exactly one ``eob`` beat). The head of the request queue is
  presented (``req_valid``) only while ``U < 2``, and once presented it stays presented, with
  its payload, until taken (``U`` falls only meanwhile). ``U`` does not depend on
  ``res_ready``.
- Back-to-back segments. The release is defined on the ``tok`` beats alone (``eob`` and
  ``cred`` of one handshake, then the next handshake), never from the segment commands: a lane
  can hold segments of two jobs of different ``huff`` modes one after the other, and the
  encoder's token skid buffer takes the next segment's first beats while its sequencer still
  ends the previous segment, before it takes the next segment command. A block short enough to
  fit there (a small job's only block, with ``eob`` and ``last`` on one beat) passes the token
  port before its segment command is taken. The release of a segment's last block is the first
  ``tok`` handshake after it, which is the next segment's first beat, buffered or cut-through,
  whenever that comes; until then that block stays counted in ``U`` and ``H``. A cut-through
  beat between two buffered blocks releases the block before it and ends no wait of its own.

Argument (no result of the builder is ever held by a lane that cannot take it). Per lane let
``P`` be the requests taken whose ``res`` beat has not been taken and ``H`` the results taken
whose block is not released; ``U = P + H <= 2`` (a request raises ``U`` only from ``U < 2``,
a ``res`` beat moves one from ``P`` to ``H``, a release lowers ``H``). Halves allocated and
type-queue entries used are each at most ``H``: only a ``res`` beat allocates them, and both
are given back before the block's release. When the builder presents a result of the lane,
that request is in ``P``, so ``H <= 1``: a half and a type entry are free. The loader writes
only the lane's previous dynamic table, whose last ``hdr`` beat the builder sent before this
``res`` beat; the loader takes a ``res`` beat again from the cycle after that ``hdr`` beat
(the last header word is written beside it), so ``res_ready`` is high. Hence every ``res``,
``tbl`` and ``hdr`` beat is taken in the cycle it is presented, whatever that lane's output
does, and the builder's back end never waits on a lane.

A lane whose request waits (``U = 2``) waits only for the release of its own oldest block.
That block's table has been delivered (previous paragraph), so it ends when that lane's output
moves; its release needs one more token beat, and the next block is closed (it holds a
request), drained at once and offered on ``tok``. So the wait stalls that lane (its token
buffer stops filling when both halves are held) and no other; the arbiter skips a lane that
does not present a request, so the other lanes' requests keep being taken. In the deadlock
above the waiting lane has ``U = 2`` (the stopped block and the loaded one), so its third
block is not requested and the builder serves segment 0. A third credit would let that third
result reach the builder while both halves are held, which is the deadlock again; two is the
most the encoder's two halves allow.

Overlap: a lane requests its next block while its previous request still waits for its
result, so under contention every lane can have a request waiting at the arbiter (the test
plan's four lanes requesting at once); a lane whose two token-buffer halves both hold closed
blocks, with the block before them released, has both requests in the builder. The release
costs the encoder a few cycles per block at the token port (the beat after an ``eob`` beat
waits until the block's end has passed the sequencer); a block that a cut closes holds at
least 254 tokens.

Checks for the bound checkers (on each lane's port at the top level, where all three parties
are present):

- ``res_valid |-> res_ready``, ``tbl_valid |-> tbl_ready``, ``hdr_valid |-> hdr_ready``: no
  result beat ever waits;
- with ``U`` counted at the ports as defined above: ``U <= 2``, ``req_valid |-> U < 2``, and
  ``req_valid`` with its payload held until ``req_ready``;
- at the encoder (internal counts of ``amp_enc_tbl``): ``P`` plus the halves allocated is at
  most 2, and ``P`` plus the type-queue level is at most 2;
- at the token port: after a ``tok`` handshake with ``eob`` the next ``tok`` handshake comes
  only after the encoder's type entry for that block has been popped and, for a dynamic block,
  its half has been freed.
- at the token buffer's output: ``cred`` only on beats of a ``huff = dynamic`` or ``auto``
  segment (the token buffer takes a segment's tokens only after its command, so its own
  segment commands say which segment a beat belongs to; the encoder's do not).

The unit bench of the builder drives its own lane models and does not rely on the credit. The
credit counts hold only while a lane's token buffer, encoder and the builder are reset
together (each unit's reset register follows the core reset in the same cycle: integration
guide, "Clocks and resets").

Timing
------

Figures measured in simulation are in *Measured latency and rate*. The structure:

- The builder holds three requests at once: the front end (histogram, sort, trees, length
  counts) works on one, the cost stage (a symbol scan four symbols per cycle, counts of the
  run-length coding and the code-length code, giving the dynamic and fixed costs and the
  code-length code of the header) on the previous one, and the back end (block type, symbol
  scan with ``tbl`` beats, run-length coding into the header RAM, header, results) on the one
  before or on the same one. A request is taken while the front end is idle, its previous
  result has moved to the cost stage register and one of the three buffers (frequency and rank
  RAM thirds) is free; results move front end to cost stage register to back end in request
  order. Every request runs the cost stage, which starts as soon as it is idle; a
  ``huff = auto`` request moves to the back end when its cost stage is done (the choice needs
  the costs), a ``huff = dynamic`` request in the cycle its cost stage starts, so that the cost
  stage computes its code-length code while the back end sends its ``tbl`` beats. The cost
  stage keeps a copy of its request's context, so the register behind it is free for the next
  request meanwhile.
- Request to the first histogram read: 1 cycle; the reads run at one per cycle while the data
  queue has room. The non-zero counters enter the sorter four per cycle (a read whose counters
  are all zero costs one cycle).
- Front end, for ``m_ll`` used literal/length and ``m_d`` used distance symbols:
  ``8 + sum over the 40 reads of max(1, ceil(k/4))`` cycles of histogram (``k`` non-zero
  counters in the read; 86 cycles for full alphabets), then ``m_ll - 1`` merges of the
  literal/length tree and ``m_d - 1`` of the distance tree, one per cycle, then the length
  counts of the later of the two alphabets: 2 cycles per tree depth, one per length-limit step,
  8 for the length loop (they run beside the other alphabet's merges), then 3 cycles.
- Back end, ``huff = dynamic``: the ``res`` beat 2 cycles after the front end is done, the
  first ``tbl`` beat 3 cycles after it, then one ``tbl`` beat per cycle (316), then the header
  beats at one per cycle, ``ceil(header bits / 32)`` of them, the first two cycles after the
  last ``tbl`` beat. The header is packed while the ``tbl`` beats are sent: its code-length
  code comes from the cost stage, which started with the back end and takes at most about 135
  cycles (79 groups, 5 of pipeline, the code-length code, 2); from then the packer takes the
  run-length coder's words as they are written (one word of four items per cycle) and puts its
  beats into a 32-beat FIFO, which is sent once the last ``tbl`` beat is taken. A header of up
  to 32 beats (1,024 bits; full-alphabet headers are about 300 to 700 bits in the unit bench)
  is therefore complete before the last ``tbl`` beat; a longer one stalls the packer when the
  FIFO is full and continues as the FIFO drains. A run-length item rate above one per symbol
  never stalls the ``tbl`` beats (two items leave the coder per cycle).
- ``huff = auto``: the cost stage takes the cost scan (four symbols per cycle: 79 cycles and
  5 of pipeline), the code-length code and 2 cycles; the back end then takes 3 cycles of
  costs and choice before ``res``, and for a block that ends dynamic the same scan and header
  as under ``huff = dynamic`` but not the code-length code (the cost stage's, computed from
  the same counts, comes with the request). So an ``auto`` block that ends dynamic has the
  cost stage's time less the code-length code's more latency than a ``dynamic`` one (about
  85 to 120 cycles for full alphabets, *Measured latency and rate*), and the cost stage works
  beside the back end: the sustained rate is that of the slowest of the three stages, not
  their sum.
- Backpressure on ``res``, ``tbl`` or ``hdr`` stalls only the back end; the front end goes on
  with the next request.

Latency budget
~~~~~~~~~~~~~~

The architecture's budget for this unit (architecture, "Multi-lane output placement and the
segment conveyor", decision 2, and "Huffman table builder") is 400 cycles from the request to the
end of the result for full alphabets, under ``huff = dynamic`` and ``huff = auto``, and a table
every 512 cycles sustained. This builder meets the rate and not the latency (*Measured latency
and rate*; the known-issues list has the miss). The budget cannot be met behind the present
result port, and the reasons fix what a design that meets it needs:

- The port sends one ``tbl`` beat per cycle, 316 of them, and the header only after the last
  one, 32 bits per beat. For full alphabets the header is about 1,000 to 1,300 bits, so the
  result alone takes about 316 + 40 = 356 cycles after the ``res`` beat, which leaves about 40
  cycles for everything before it. The histogram read alone is 40 cycles (40 reads of 8
  counters, the token buffer's port).
- The literal/length tree of 286 used symbols is 285 merges. At one merge per cycle the front
  end takes at least 40 + 285 = 325 cycles however the rest is built.

So 400 cycles needs both a wider result port (for example four table entries per ``tbl`` beat,
79 beats, with the encoder's table loader writing four entries per cycle; a change of
``amp_htb_if``, ``amp_enc_tbl`` and the unit bench's encoder agent) and a tree of two merges per
cycle or more. A pipeline that fits, for full alphabets:

=========================================================  ==========  =======================
stage                                                      cycles      state in this RTL
=========================================================  ==========  =======================
request, histogram read and sort, 8 counters per cycle     about 45    4 per cycle (86)
literal/length tree, 2 merges per cycle, distance beside   about 143   one per cycle, distance
                                                                       after (314)
length counts, limit, first codes                          about 25    about 25
``res`` beat                                               3           3
``tbl`` beats, four entries per beat                       79          one per beat (316)
header beats, run-length items and code-length code
prepared during the ``tbl`` beats                          about 42    as here (up to 32 beats
                                                                       held; 10 to 19 cycles
                                                                       in the bench)
total                                                      about 340   757 to 764 measured
=========================================================  ==========  =======================

The tree of two merges per cycle: the sorted leaves and the internal nodes are two queues; a
merge takes the two smallest heads, a leaf first on equal weight. Two merges in one cycle select
among the first four leaves, the first internal nodes and the first merge's new node; the
compares of the second merge with that node need its sum, so the sums of every candidate pair
and their compares with the other heads are computed in parallel and the first merge's choice
selects among them (no add followed by a compare in one cycle). New nodes go to a queue in
registers and RAM (first in first out, nondecreasing weights), not into the sorted array, so the
array only sorts and needs no insert of internal nodes; its cells then take leaves only.

Microarchitecture
-----------------

Modules
~~~~~~~

=====================  ========================================================================
module                 function
=====================  ========================================================================
``amp_htb``            lane arbiter, request capture, histogram-read and result multiplexers,
                       buffer rotation, cost stage register, frequency and rank RAMs
``amp_htb_cost``       cost stage of every request: cost scan, code-length code, dynamic and
                       fixed costs
``amp_htb_cscan``      cost scan: four symbols per cycle, code lengths, run-length counts of the
                       code-length sequence, data bits in the dynamic and the fixed code
``amp_htb_front``      histogram read, compaction of non-zero counters (four per cycle), trees
                       of both alphabets, one length counter per alphabet
``amp_htb_sort4``      key sort of the (up to four) leaves inserted in one cycle
``amp_htb_pq``         insertion sorter and Huffman tree in one array of cells (below)
``amp_htb_rank``       rank of every used symbol from the sorter's leaf order, into the rank RAM
``amp_htb_blc``        leaves per depth from the tree, length limit, canonical first codes
``amp_htb_back``       sequence of a request's results, stored cost, block type, per-lane ``pos``
``amp_htb_scan``       symbol scan: length of every symbol, canonical codes, ``tbl`` beats,
                       code-length sequence, cost sums
``amp_htb_rle``        run-length coder of the code-length sequence into the header RAM
``amp_htb_cl``         code-length code (a 19-cell ``amp_htb_pq`` and ``amp_htb_blc``), HCLEN;
                       one instance, in the cost stage
``amp_htb_hdr``        header bit packer into 32-bit ``hdr`` beats, beat FIFO holding them until
                       the table is sent
=====================  ========================================================================

Sort and tree: one array of cells
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``amp_htb_pq`` is a linear array of ``N`` cells (316 for the literal/length and distance
alphabets, 19 for the code-length alphabet), kept sorted in ascending order of the key
``{alphabet, weight}``; a cell holds a valid bit, the key (24-bit weight), an internal-node flag
and a symbol. It replaces both a sort and the two queues of the specification's tree.

- **Insert (sort).** Up to four leaves per cycle, sorted among themselves by ``amp_htb_sort4``
  in the stage before: every cell compares its key with the four new keys in parallel; a cell
  with ``t`` new keys below it moves up by ``t``, and new leaf ``j`` goes ``j`` cells past the
  first cell with a larger key. Leaves enter in ascending symbol order and a new leaf goes after
  every element of equal key, so the order is the key ``(f[s], s)`` of the specification
  without comparing symbols. Both alphabets are sorted in the same pass: the alphabet bit puts
  every distance leaf after every literal/length leaf. No RAM is searched.
- **Tree (two queues in one array).** The specification's two-queue construction takes the two
  smallest of the heads of the leaf queue and the internal-node queue, a leaf first on equal
  weight. The array is both queues: the newest internal node waits in a register ``P``; every
  earlier internal node has been inserted into the array, after every element of equal weight.
  Per cycle one merge: of cells 0 and 1 and ``P``, the two smallest (``P`` only when strictly
  smaller) form the new node; if ``P`` was not taken it is inserted into the array in the same
  cycle (every cell compares with ``P``, a register). Internal nodes are made in non-decreasing
  weight order, so inserting a node after its equals keeps them first in first out, and a leaf
  of equal weight stays ahead of it: the array gives exactly the specification's tree. The
  arithmetic of a merge is two 25-bit compares, two 24-bit sums computed beside them and a
  select.
- Per internal node ``k`` (creation order within its alphabet) the merge writes ``CF(k)``, the
  number of internal children of the nodes made before ``k``, to the alphabet's tree RAM; each
  leaf taken leaves the array in sort order, which gives its rank.
- **Next state of a cell: a one-hot select.** A cell has eleven sources (with four insert
  slots): the four new leaves, the cells 1 to 4 below it (insert), the cells 1 and 2 above it
  (merge) and ``P``. Their selects come straight from the compare vectors: ``g[j][c]`` (cell
  ``c`` larger than slot ``j``, or empty) is a thermometer over the cells, since the array is
  sorted and its empty cells follow the valid ones, and ``g[j+1]`` lies within ``g[j]``, since
  the slots are sorted. So in an insert cell ``c`` moves up by ``t``, the number of slots with
  ``g[j][c]`` set (select of cell ``i`` from cell ``i - t``: ``g[t-1][i-t]`` and not
  ``g[t][i-t]``), slot ``j`` lands in cell ``i`` when ``g[j][i-j]`` is set and ``g[j][i-j-1]``
  is not, and a cell with ``g[0]`` clear keeps its value (its enable is low). In a merge the
  compare with ``P`` (``gt``) selects cell ``i + 2``, ``P`` or cell ``i + 1`` the same way. The
  places an insert or a merge gives are distinct and cover the array, so exactly one select of
  a loaded cell is high and the next state is an AND-OR of the sources, one level of selects
  after the compares; a source beyond the array is the empty cell. The enables do not depend on
  the merge's choice (``P`` taken or not), only the selects do. The bound checker asserts that
  every loaded cell has exactly one select high and none a cell that keeps its value, and that
  the array stays sorted.

Leaves per depth (``amp_htb_blc``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The internal nodes of a two-queue tree are consumed first in first out, so their parents are in
non-decreasing creation order and their depths are non-increasing: the nodes of one depth form
a contiguous range of creation indices, the root's depth the last one. Counting from the root,
``B(d)`` internal nodes lie above depth ``d``; ``B(1) = 1`` and
``B(d+2) = m - 1 - CF(m - 1 - B(d+1))`` (the internal nodes above depth ``d + 2`` are the root
and the internal children of the nodes above depth ``d + 1``). So one RAM read per depth (two
cycles: the data addresses the next read through a register) gives ``I(d) = B(d+1) - B(d)``
internal nodes per depth and ``bl_count[d+1] = 2 I(d) - I(d+1)`` leaves, without a per-node
pass or a tree walk. Then the length limit of the specification, one step per cycle (the level
``j`` is a priority select over the non-empty levels below ``i - 1``), then a loop over the
lengths, two per cycle, for ``cnt_gt[L]`` (leaves longer than ``L``) and the canonical first
code of each length. Depths up to 39 are held: 316 counters of 15 bits sum to less than
``F(36)`` (Fibonacci), which bounds the depth of any Huffman tree of that weight below 34.

Length of a symbol
~~~~~~~~~~~~~~~~~~

With the leaves in sort order taking the lengths from the longest down, the symbol of rank
``r`` has length ``1 + #{L in 1 .. LMAX-1 : r < cnt_gt[L]}``: 14 parallel 9-bit compares in the
scan, so lengths are never written per symbol in sort order. Ranks come from ``amp_htb_rank``:
the tree can take two leaves in one cycle, so the leaves go to two banks (even and odd leaf
index) and move one per cycle, through a register, into the rank RAM indexed by symbol; this
runs during the tree build and ends within three cycles of its last leaf.

Back end
~~~~~~~~

- ``huff = dynamic``: the ``res`` beat, and from its first cycle one scan over the 316 symbols
  that sends the ``tbl`` beats once ``res`` is taken (length from the rank, code from the first
  code of its length, incremented per symbol) and feeds ``len_ll[0 .. HLIT-1]`` and
  ``len_d[0 .. HDIST-1]`` to the run-length coder; the header packer starts once the cost
  stage's code-length code is in and packs the items as the coder writes them (*Timing*); its
  beats leave after the last ``tbl`` beat, beside the three cost cycles and the ``pos`` update
  (the dynamic cost from the cost stage). The back end has no code-length code and no cost
  sums of its own: the cost stage computes them from the same lengths and counts (the scan
  reads the frequency word only for the used bit).
- ``huff = auto``: the cost stage (``amp_htb_cost``: ``amp_htb_cscan`` and ``amp_htb_cl``, on
  the second copy of the frequency RAM and the banked copy of the rank RAM) gives the dynamic
  and fixed costs; the back end computes the stored cost from the lane's ``pos``,
  chooses the type, advances ``pos``, sends ``res`` and, for a dynamic block, runs the scan
  and the header as under ``huff = dynamic`` (without a second ``pos`` update), the header
  with the cost stage's code-length code (``len_cl``, codes and ``HCLEN``, 195 bits copied
  with the request), so the header is packed during the scan as under ``huff = dynamic``.
- The run-length coder emits greedily as the specification's loop does, from the runs of the
  sequence: a run of a non-zero value sends the value first and a ``16`` at every 6 repeats, a
  run of zeros an ``18`` at every 138; at the end of a run the rest gives one ``16``, ``17`` or
  ``18`` or up to two single lengths. Up to three items per entry go into a four-slot buffer
  that sends two per cycle; items go four to a word into the header RAM and are counted into
  ``f_cl``.
- The cost scan (``amp_htb_cscan``) reads four symbols per cycle (a group ``4g .. 4g+3``: one
  read of each bank of the banked rank RAM, bank = symbol mod 4, and the frequency word of the
  group), computes their lengths as the scan does and run-length codes the group's entries of
  the code-length sequence in one cycle, as counts only: the open run's value and held count
  (repeats of a non-zero value, 0 .. 5; zeros, 0 .. 137) are carried from group to group; an
  entry equal to the run's value adds one (a ``16`` at the sixth repeat, an ``18`` at the
  138th zero, and the count starts again); another value first codes the rest of the open
  run (``16`` for 3 .. 5 repeats, else the single lengths; ``18`` for 11 or more zeros, ``17``
  for 3 .. 10, else single zeros) and then sends the new value (a zero is held instead); the
  last entry codes the rest. This is the specification's greedy loop: a non-zero run of ``r``
  gives the value, ``16`` for every full 6 of the ``r - 1`` repeats and the rest as above; a
  zero run gives ``18`` for every full 138 and the rest as above. At most three events per
  symbol (rest of the previous run, value or a full ``16`` / ``18``, rest at the end); the
  next stage counts the group's events per code-length symbol. The held count of a run that
  continues from the previous group is ``rc + n`` (``n`` the group's entries so far, at most
  4) less the limit once it is reached, so the four wide adds ``rc + 1 .. 4`` are parallel,
  not a chain through the group. Products ``f * (len + extra)`` and ``f * (fixed + extra)``
  per symbol, added in pairs, per group and then into the 32-bit sums.
- The code-length code takes the 19 counts four per cycle into its own 19-cell array, then
  computes every symbol's length, code (the first code of its length plus the earlier symbols
  of that length) and header bits in parallel, in three cycles.
- Costs are exact: 32-bit sums of ``f * (len + x)`` products (15 x 5 bits, one stage,
  summed in the next); ``cost_stored`` uses ``pos`` of the lane, 0 for a segment's first
  block.
- The header packer takes one word of four items per cycle through a three-stage pipeline
  (RAM data, each item's bits with its code bit-reversed into stream order, the four joined)
  into a 128-bit accumulator, and moves a 32-bit beat per cycle into its beat FIFO (32 x 39
  bits in flops: bits, count, last flag) while it holds more than 32 bits. It reads a word only
  after the run-length coder has written it (the coder's word count, registered; a word written
  in a cycle is read from the next); the coder writes a partial word only as its last, so a
  word read before the coder is done holds four items. The FIFO's head goes out on ``hdr`` only
  after the scan has sent the last ``tbl`` beat.

RAMs
~~~~

All through ``amp_ram_1r1w``:

==================  ============  ==========================================================
RAM                 words x bits  content
==================  ============  ==========================================================
frequency (x 2)     120 x 120     three buffers x 40 histogram reads (8 counters); two copies
                                  written alike, one read by the cost stage, one by the back end
rank                948 x 9       three buffers x 316 symbols: rank within its alphabet; read
                                  by the back end
rank banks (x 4)    237 x 9       the same, written alike, bank = symbol mod 4 (3 x 79 rows):
                                  read four symbols per cycle by the cost stage
leaf banks          2 x 158 x 18  even / odd leaf index: symbol and rank
tree (ll)           286 x 9       ``CF(k)`` of the literal/length tree
tree (distance)     30 x 9        ``CF(k)`` of the distance tree
header              80 x 48       four run-length items (symbol, extra value) per word
tree (code length)  19 x 5        ``CF(k)`` of the code-length tree
==================  ============  ==========================================================

The sorter cells (316 x 36 bits with four comparators each and an AND-OR of eleven sources per
bit, 19 x 21 bits) are the unit's largest logic; the unit's synthesis is on the synthesis page
(*Unit runs*, "Table builder"), which gives what was and was not measured.

Measured latency and rate
~~~~~~~~~~~~~~~~~~~~~~~~~

Figures of the present structure (*Timing*: every request runs the cost stage, a
``huff = dynamic`` request's code-length code comes from it, and the header is packed while the
table is sent), unit bench (``AMP_HTB_BUILD=... pytest dv/tests/units/htb``, Verilator), no
backpressure, full alphabets, ``tb_htb_rate``:

- The code-length code from the cost stage (commit 1e9b93a, the header still packed after the
  last ``tbl`` beat; 22 of 22 tests pass on both configurations): request to ``res`` / last
  ``tbl`` / last ``hdr`` 427 / 745 / 773 to 781 cycles on server and 427 / 745 / 781 to 816 on
  bring-up (before: 805 to 818 and 814 to 852); sustained 426.0 cycles per table on server
  (four lanes) and 427.2 on bring-up (two lanes); the ``huff = auto`` request 550 cycles to
  ``res`` on server (fixed) and 556 / 923 on bring-up (dynamic), one cycle more than before
  (the cost stage's start waits one cycle for its context copy; removed by the next change).
- The header packed while the table is sent (beat FIFO) and the cost stage started on P's
  context in its first cycle: request to ``res`` / last ``tbl`` / last ``hdr`` 427 / 745 / 755
  to 757 cycles on server and 427 / 745 / 757 to 764 on bring-up, so the header's last beat
  now comes 10 to 19 cycles after the last ``tbl`` beat (its beats are ready in the FIFO);
  sustained 426.0 (server) and 426.1 (bring-up) cycles per table; the ``huff = auto`` request
  549 cycles to ``res`` on server (fixed) and 555 / 890 on bring-up (dynamic; 922 before these
  changes). All 22 tests of the bench pass on both configurations (commit 6b0f5e1, with the
  cost stage hand-over checker bound); ``tb_htb_auto`` (real inputs, backpressure) delivers 15
  results in 5,779 cycles on server and 37 in 14,354 on bring-up (6,037 and 15,059 before).
- Top level, bring-up only (a build of commit 6b0f5e1; ``pytest dv/tests/top/test_top.py -k
  "bringup and (compress_dynamic or compress_htb_contend or compress_huff_corner or
  compress_latency)"``): ``tb_compress_dynamic``, ``_htb_contend``, ``_huff_corner``,
  ``_latency`` and ``_latency_dyn`` pass. ``_latency_dyn``: 2,521, 2,900 and 3,311 cycles from
  doorbell to record (text, binary, mixed; 2,582, 2,992 and 3,382 before); ``_latency``
  (``huff = fixed``) 1,463 to 1,627, as before; ``_htb_contend`` 2 of 2 lanes requesting in one
  cycle in both rounds. The server configuration was not built or run at the top level with
  these changes.

Against the architecture's budget of 400 cycles (*Latency budget*) both miss by about a factor
of two; the rate (512) is met.

Earlier figures, of the structure before these changes (the cost stage only under
``huff = auto``, the back end with its own code-length code after the scan):

Measured in simulation (Verilator) of the unit alone, no backpressure, from the request
handshake to the last beat of the result (last ``hdr`` beat of a dynamic block, the ``res`` beat
otherwise); ``m_ll`` / ``m_d`` used symbols, ``huff = dynamic`` unless stated:

==========================================  ==========  =============  ================  =======
histogram                                   m_ll / m_d  res (cycles)   last tbl          end
==========================================  ==========  =============  ================  =======
end-of-block only                           1 / 0       62             380               413
one literal and end-of-block                2 / 0       63             381               414
literals, one length and distance symbol    88 / 1      169            487               604
skewed (Fibonacci, 15-bit limit applies)    23 / 22     124            443               517
random                                      119 / 14    215            533               643
full alphabets                              286 / 30    430            748               874
full alphabets, ``huff = auto`` (fixed)     286 / 30    796            --                796
==========================================  ==========  =============  ================  =======

The latency is therefore about ``70 + m_ll + m_d + 2 (depth of the deeper tree) + 316 + 40
+ items / 4`` cycles for ``huff = dynamic``, where the first terms (the front end) are at least
about 60 and ``items`` is the number of run-length items of the header (at most 316). The
table above was measured before the cost stage was added; the ``huff = dynamic`` path through
the back end is unchanged by it (the request passes the cost stage register in one cycle).

Measured with the three-stage builder and the cost scan of four symbols per cycle (this
page's *Back end*), unit bench (``AMP_HTB_BUILD=... pytest dv/tests/units/htb``, Verilator,
both configurations; all 22 tests pass), no backpressure, full alphabets:

- ``tb_htb_rate`` (the bench's own full-alphabet histograms, ``huff = dynamic``): latency
  request to ``res`` / last ``tbl`` / last ``hdr`` 427 / 745 / 805 to 818 cycles (server) and
  427 / 745 / 814 to 852 (bring-up), worst 818 and 852 against the budget of about 900;
  sustained 426.0 (server, four lanes requesting) and 427.0 (bring-up, two lanes) cycles per
  table against the budget of 512. These are unchanged by the cost scan: ``huff = dynamic``
  does not use the cost stage. Its one ``huff = auto`` request ended fixed on server (549
  cycles to ``res``, 786 with the former cost stage that scanned one symbol per cycle) and
  dynamic on bring-up (555 to ``res`` and 922 to the end; 792 and 1,198 before).
- ``huff = auto`` with every block ending dynamic (full alphabets with 300 added to each of
  12 random literals, so that the dynamic code is cheapest), measured with a modified copy of
  the bench's rate test that is not in the repository: latency 552 to 555 cycles to ``res``
  and 934 to 943 to the last ``hdr`` beat on server, 550 to 556 and 932 to 941 on bring-up
  (before: 789 to 797 and 1,208 to 1,232); sustained 426.1 cycles per table on server (four
  lanes requesting, 40 of 40 results dynamic) and 426.5 on bring-up (two lanes, 20 of 20),
  against the budget of 512 (before: 426.1 and 423.5). So an ``auto`` block that ends dynamic
  now takes about 935 cycles, 35 over the budget of about 900 (the cost stage adds about 125
  cycles before ``res``, the reused code-length code saves about 40 after the scan); the
  ``huff = dynamic`` latency (about 820 to 850) is not changed.
- The rate is set by the front end (about 425 cycles for full alphabets); the cost stage
  (about 130 with the cost scan) and the back end (about 400 with the header) are each below
  it.
- ``tb_htb_auto`` (real inputs, backpressure on ``res``, ``tbl`` and ``hdr``) passes on both
  configurations with every result equal to the model's: 15 results in 6,037 cycles on
  server, 37 in 15,059 on bring-up (no figure of the former cost stage for this test).
- With the sorter's one-hot select (*Sort and tree*), commit 0890694, the unit bench
  (``AMP_HTB_BUILD=... pytest dv/tests/units/htb``, both configurations, 22 of 22 pass, the
  array's checker bound) printed the same figures as above: ``tb_htb_rate`` 427 / 745 / 805 to
  818 cycles (server) and 427 / 745 / 814 to 852 (bring-up), 426.0 and 427.0 cycles per table,
  ``huff = auto`` 549 (server, fixed) and 555 / 922 (bring-up, dynamic); ``tb_htb_auto`` 15
  results in 6,037 cycles (server) and 37 in 15,059 (bring-up). The select changes the logic,
  not the cycle on which any cell changes.
- Top level with commit 0890694 (a build of its own, ``-k "compress_dyn or compress_huff or
  compress_latency or htb"``, both configurations): all 10 pass (``tb_compress_dynamic``,
  ``_htb_contend``, ``_huff_corner``, ``_latency``, ``_latency_dyn``). ``_htb_contend``: 4 of 4
  lanes requesting in one cycle in both rounds on server, 2 of 2 on bring-up.
  ``_latency_dyn``: 1,711, 2,043 and 2,219 cycles on server (target 2,400) and 2,582, 2,992 and
  3,382 on bring-up; ``_latency`` 947 to 949 (server) and 1,463 to 1,627 (bring-up). These are
  5 cycles above the figures of the earlier run above; the builder's own cycles are unchanged
  (unit bench), and the tree before this change was not run at the top level for comparison.

- Top level (``AMP_TOP_BUILD`` of this change, both configurations, with the two-request
  table credit of *Table credit* and the token buffer's checker of that credit bound):
  ``tb_compress_basic``, ``tb_compress_corner``, ``tb_compress_dynamic``,
  ``tb_compress_huff_corner``, ``tb_compress_lanes``, ``tb_compress_latency_dyn``,
  ``tb_compress_table_credit``, ``tb_dbg_halt_step`` and ``tb_dbg_reads`` pass on both
  (outputs equal to the model's byte for byte, no assertion fired). ``tb_compress_latency_dyn``
  measured 1,706, 2,038 and 2,214 cycles from doorbell to record on server (text, binary,
  mixed 4 KiB, ``huff = dynamic``; target 2,400) and 2,577, 2,987 and 3,377 on bring-up, 2
  cycles more each than before the credit change (the encoder's token port waits at the
  block's end, *Table credit*); ``huff = dynamic`` does not use the cost stage.
- The other compress tests, run with the same build: ``tb_compress_align``, ``_axi_err``,
  ``_compaction``, ``_early_stop``, ``_gather``, ``_invalid``, ``_latency`` (942 to 944 cycles
  on server, 1,458 to 1,622 on bring-up, as before), ``_overflow``, ``_overlap``,
  ``_prime_edge``, ``_random``, ``_size``, ``_split``, ``_split_24``, ``_timing`` and
  ``_unsupported`` pass on both configurations; ``_split_err`` passes on server and fails on
  bring-up as the known-issues list has it. ``tb_compress_throughput``, ``_throughput_fixed``,
  ``_large`` and ``_rate`` were not run.
- ``tb_compress_htb_contend`` passes on server: at most 2 of 4 lanes requesting in one cycle
  in its ``huff = dynamic`` round and 4 of 4 (in 1,363 cycles) in its ``huff = auto`` round.
  It still fails on bring-up: at most 1 of 2 lanes in both rounds. There the builder (about
  430 cycles per full-alphabet table) is faster than a lane closes 4K-token blocks (at least
  1,024 cycles each), and since no result waits on an encoder the builder takes each request
  within its front end's time; the second lane's request waits only while the first lane's
  block is built, and the first lane has no further block closed then. Both lanes request at
  once only when their requests appear in the same cycle; the test's jobs start a few
  register writes apart.
