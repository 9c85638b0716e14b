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
  lane and only while the builder can take a request (see *Pipeline*); it may depend on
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
after it wait (one result port is served at a time): an encoder must take a result whenever it
has a free table buffer, and the token buffer requests a block's table only when the encoder
can hold it (the encoder's double-buffered tables and the token buffer's two halves guarantee
that).

Timing
------

Figures measured in simulation are in *Measured latency and rate*. The structure:

- The builder holds two requests at once: the front end (histogram, sort, trees, length counts)
  works on one while the back end (symbol scan, run-length coding, code-length code, costs,
  results) works on the previous one. A request is taken while the front end is idle and one
  of its two buffers (frequency and rank RAM halves) is free; the back end takes the front
  end's results in request order when it is idle.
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
  first ``tbl`` beat 3 cycles after it, then one ``tbl`` beat per cycle (316), then the
  code-length code (about 20 cycles for small alphabets, 47 for full ones), then the header:
  one word of four run-length items per cycle and one 32-bit beat per cycle, about
  ``8 + ceil(items / 4)`` cycles. A run-length item rate above one per symbol never stalls the
  ``tbl`` beats (two items leave the coder per cycle).
- Back end, ``huff = auto``: the scan without ``tbl`` beats (316 cycles), the code-length code
  and 4 cycles of costs before ``res``; a dynamic block then takes a second scan for its
  ``tbl`` beats and the header, so an ``auto`` block that ends dynamic costs about 360 cycles
  more than a ``dynamic`` one.
- Backpressure on ``res``, ``tbl`` or ``hdr`` stalls only the back end; the front end goes on
  with the next request.

Microarchitecture
-----------------

Modules
~~~~~~~

=====================  ========================================================================
module                 function
=====================  ========================================================================
``amp_htb``            lane arbiter, request capture, histogram-read and result multiplexers,
                       front-to-back hand-off, frequency and rank RAMs
``amp_htb_front``      histogram read, compaction of non-zero counters (four per cycle), trees
                       of both alphabets, one length counter per alphabet
``amp_htb_sort4``      key sort of the (up to four) leaves inserted in one cycle
``amp_htb_pq``         insertion sorter and Huffman tree in one array of cells (below)
``amp_htb_rank``       rank of every used symbol from the sorter's leaf order, into the rank RAM
``amp_htb_blc``        leaves per depth from the tree, length limit, canonical first codes
``amp_htb_back``       sequence of a request's results, costs, block type, per-lane ``pos``
``amp_htb_scan``       symbol scan: length of every symbol, canonical codes, ``tbl`` beats,
                       code-length sequence, cost sums
``amp_htb_rle``        run-length coder of the code-length sequence into the header RAM
``amp_htb_cl``         code-length code (a 19-cell ``amp_htb_pq`` and ``amp_htb_blc``), HCLEN
``amp_htb_hdr``        header bit packer into 32-bit ``hdr`` beats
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
  code of its length, incremented per symbol), feeds ``len_ll[0 .. HLIT-1]`` and
  ``len_d[0 .. HDIST-1]`` to the run-length coder and accumulates ``f * (len + extra)`` and the
  fixed-code cost; then the code-length code; then the header, beside the three cost cycles
  and the ``pos`` update.
- ``huff = auto``: the scan without ``tbl`` beats first, the code-length code and the costs,
  the type; then ``res``; for a dynamic block a second scan for the ``tbl`` beats and the
  header.
- The run-length coder emits greedily as the specification's loop does, from the runs of the
  sequence: a run of a non-zero value sends the value first and a ``16`` at every 6 repeats, a
  run of zeros an ``18`` at every 138; at the end of a run the rest gives one ``16``, ``17`` or
  ``18`` or up to two single lengths. Up to three items per entry go into a four-slot buffer
  that sends two per cycle; items go four to a word into the header RAM and are counted into
  ``f_cl``.
- The code-length code takes the 19 counts four per cycle into its own 19-cell array, then
  computes every symbol's length, code (the first code of its length plus the earlier symbols
  of that length) and header bits in parallel, in three cycles.
- Costs are exact: 32-bit sums of ``f * (len + x)`` products (15 x 5 bits, one stage,
  summed in the next); ``cost_stored`` uses ``pos`` of the lane, 0 for a segment's first
  block.
- The header packer takes one word of four items per cycle through a three-stage pipeline
  (RAM data, each item's bits with its code bit-reversed into stream order, the four joined)
  into a 128-bit accumulator, and sends a 32-bit beat per cycle while it holds more than 32
  bits.

RAMs
~~~~

All through ``amp_ram_1r1w``:

==================  ============  ==========================================================
RAM                 words x bits  content
==================  ============  ==========================================================
frequency           80 x 120      two buffers x 40 histogram reads (8 counters)
rank                632 x 9       two buffers x 316 symbols: rank within its alphabet
leaf banks          2 x 158 x 18  even / odd leaf index: symbol and rank
tree (ll)           286 x 9       ``CF(k)`` of the literal/length tree
tree (distance)     30 x 9        ``CF(k)`` of the distance tree
header              80 x 48       four run-length items (symbol, extra value) per word
tree (code length)  19 x 5        ``CF(k)`` of the code-length tree
==================  ============  ==========================================================

The sorter cells (316 x 36 bits with four comparators each, 19 x 21 bits) are the unit's
largest logic; the unit has not been synthesized yet, so its area and timing at 500 MHz are
not measured.

Measured latency and rate
~~~~~~~~~~~~~~~~~~~~~~~~~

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
about 60 and ``items`` is the number of run-length items of the header (at most 316). The unit
bench's rate test (``tb_htb_rate``, its own full-alphabet histograms) measured 817 (server) and
851 (bring-up) cycles worst case against the budget of about 900, and 425 (server, four lanes
requesting) and 426 (bring-up, two lanes) cycles per table sustained against the budget of 512.
At the top level, with a segment scheduler that passes ``huff = dynamic`` and ``auto`` jobs
(not yet the case in the repository), ``tb_compress_dynamic``, ``tb_compress_htb_contend`` and
``tb_compress_huff_corner`` passed on the server configuration; ``tb_compress_latency_dyn``
was not run against this version of the builder.

``huff = auto``: the type is known only after the scan and the code-length code, so ``res``
comes about 360 cycles later than under ``huff = dynamic``, and a block that ends dynamic then
takes a second scan: the bench measured ``res`` after 784 (server) and 790 (bring-up) cycles and
1,157 cycles to the end for such a full-alphabet block (bring-up). The back end works on one request at a time, so full-alphabet ``auto`` blocks that
end dynamic are limited to about one per 770 cycles; the 512-cycle budget is met for
``huff = dynamic`` and for ``auto`` blocks that end fixed or stored, not for ``auto`` blocks
that end dynamic with large alphabets.
