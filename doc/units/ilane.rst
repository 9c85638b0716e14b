Inflate lane and copy engine (ilane)
====================================

One ``amp_ilane`` runs one decompress job at a time: it reads the source through its read DMA
port, parses the zlib or gzip framing, decodes the Deflate blocks, rebuilds the output in the
copy engine, writes it through its write DMA port, checks the trailer and reports the result to
the queue manager. The top instantiates ``NUM_ILANES`` lanes. What a job produces and reports is
fixed by the decompression semantics page; this page describes how the lane does it.

Release scope: stored, fixed-Huffman and dynamic-Huffman blocks; stateless and stateful jobs
(context record restore and save through the lane's own read and write DMA ports); preset
dictionaries (the history load below, through the context read port); LZ4 blocks with offsets
up to 32,768 (section "LZ4 decoder"; far history, for offsets up to 65,535, is not built).

Ports and parameters
--------------------

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Port
     - Type
     - Use
   * - ``clk_i``, ``rst_ni``
     - in
     - core clock, synchronous active-low reset
   * - ``job``
     - ``amp_job_if.dst``
     - decompress job; ``job.ready`` is high only while the lane is free
   * - ``done``
     - ``amp_done_if.src``
     - one ``job_result_t`` per job, after the output stream's write status returned
   * - ``rd``
     - ``amp_rd_if.req``
     - source read: one command of ``src_len`` bytes from ``src_addr`` (gather list passed on)
   * - ``wr``
     - ``amp_wr_if.wr``
     - output stream opened at ``dst_addr`` with capacity ``dst_cap``
   * - ``ctx_rd``
     - ``amp_rd_if.req``
     - context restore: 512 bytes at ``ctx_addr``, then the ``h`` history bytes at
       ``ctx_addr + 512``; history load of a preset dictionary: ``dict_len`` bytes at
       ``dict_addr``
   * - ``ctx_wr``
     - ``amp_wr_if.wr``
     - context save: one stream of ``512 + h`` bytes at ``ctx_addr``, capacity 33,280
   * - ``job_abort_i``
     - in, ``DCACHE_ENTRIES`` bits
     - bit ``t`` high while job tag ``t`` is being aborted (queue manager; register map,
       "Abort")
   * - ``halt``
     - ``amp_halt_if.unit``
     - block-boundary halt and step from the debug and performance unit; ``stopped`` out
   * - ``dbg``
     - ``amp_dbgrd_if.unit``
     - debug reads of the history (target IHIST)
   * - ``evt_out_bytes_o``
     - out, 8 bits
     - output bytes accepted by the write DMA in this cycle

``DATA_BYTES`` (16 or 32, checked at elaboration) is the width of both DMA ports. Internally
the lane moves 16 bytes per cycle (``LANE_BYTES``).

Structure
---------

.. code-block:: text

   rd --> amp_ilane_inbuf --16 B chunks--> amp_ilane_bitrd (256-bit bit buffer)
                                                 |  window, bit count, position
                                                 v
          amp_ilane_build --writes--> amp_ilane_lut <--reads-- amp_ilane_dec
          (code-length store 320x4,   (L1: LL 1024 entries     framing: amp_ilane_frame,
           counts, canonical build)    in two halves x 2       dynamic header: amp_ilane_dhdr,
                ^ lengths              copies, D 64 x 1;       loop: amp_ilane_loop,
                |                      L2 one entry per long   long-code rank: amp_ilane_l2rank,
                |                      code; loop tables)      record state: amp_ilane_dsav
                |                                                        v
                +-- amp_ilane_dhdr / amp_ilane_ctx            command FIFO (4 entries)
                                                                         v
                                   amp_ilane_copy (history 2 x 1024 x 128, recent 48 bytes)
                                         v 16 B beats                    v save beats
                                   amp_ilane_out --> wr      amp_ilane_ctx <--> ctx_rd, ctx_wr
                                   (capacity cut), packer --> amp_seg_cks
   amp_ilane: job control, read command and abort, job abort, write open and status, running
   checksums (amp_ilane_ckcomb), result, halt; amp_ilane_dbgrd: history debug reads;
   amp_ilane_ctx also loads a preset dictionary into the history (history load, with the
   Adler-32 of the loaded bytes in amp_ilane_adler)

Job control (``amp_ilane``)
---------------------------

States: ``IDLE`` (``job.ready`` high), ``RESTORE``, ``PEEK``, ``LOAD``, ``RUN``, ``COMB``,
``CHECK``, ``SAVE``, ``ABORT``, ``WAIT``, ``DONE``.

- ``IDLE``: a job with ``flag_first`` goes to ``RUN`` with a one-cycle start pulse, or, when it
  has ``flag_dict`` (raw or zlib; gzip never reaches the lane with it), to ``LOAD`` (raw) or
  ``PEEK`` (zlib); one without ``flag_first`` goes to ``RESTORE``.
- Read order: the source read port and the context read port never hold read credits at the
  same time. A context read (restore or history load) starts only while the source port is idle
  (``rd.idle``, no command presented), and the source command is presented only while the
  context port is idle. The reason: the source read's bursts are taken only as fast as the
  decoder consumes them, and the decoder waits for the restore or the load; a source read
  issued before or during one could hold shared read credits that the context port needs (read
  DMA page, "Read credits and waits").
- ``PEEK`` (zlib): one read command of ``min(src_len, 2)`` bytes from the source (gather flag
  and count passed on), taken into the input buffer and the bit reader, which are not held
  cleared here. When its last beat is in (the bit reader's end flag) and the port is idle, FDICT
  (window bit 13, with 16 bits present) decides the load, and the job goes to ``LOAD``. A source
  shorter than two bytes, or one whose first beat is an error, gives no load (FDICT counts as
  clear); the full read in ``RUN`` then decides the record as for a job without a dictionary.
- ``LOAD`` (section "History load"): the input side is held cleared and no source command is
  presented. Raw, and zlib with FDICT set: the history load of D starts (once the source port
  is idle). zlib with FDICT clear: the job goes to ``RUN`` without a load (D not used). When the
  load is done (its last 16 bytes pushed to the command FIFO, the Adler-32 of D formed and the
  context port idle) the job goes to ``RUN`` with the start pulse, and the source is read from
  its first byte, the two bytes of ``PEEK`` again included; a read error on D, or a job abort,
  ends the job instead (``WAIT``, no stream opened, result ``AXI_RD_ERR`` with counts 0, or
  ``ABORTED``). A job abort in ``PEEK`` ends it the same way, after the peek's read has been
  aborted (``ABORT``) or has ended.
- ``RESTORE``: ``amp_ilane_ctx`` reads the record (below). A failed record check ends the job
  with ``UNSUPPORTED`` / ``UNSUP_STATEFUL``, a read error with ``AXI_RD_ERR``, both with counts
  and checksum 0, no source read and no stream opened (to ``DONE``). Else the stream state
  before the job (``in_total``, ``out_total``, CRC-32, Adler-32) is kept and the job goes to
  ``RUN``: the start pulse loads the decoder, framing parser and dynamic header decoder from the
  record's state and the bit reader with the residue bits, at stream bit
  ``8 * in_total - residue_cnt``.
- ``RUN``: the read command (``src_len`` bytes from ``src_addr``, gather flag and count passed on)
  and the write open (``dst_addr``, ``dst_cap``) are presented until each is taken, once per job (a
  zlib job with a dictionary has had its two-byte read of ``PEEK`` before). ``RUN`` ends when the
  output stage has its checksum result (``fin``); the decoder's end record, state and the output
  counts are kept.
- ``COMB`` (not ``first``): the running checksums of the stream from those before the job and
  the job's own (``amp_ilane_ckcomb``, at most 134 cycles). A first job takes its own.
- ``CHECK``: waits for the output stream's write status; the result is formed (priority below).
  A job without ``last`` whose result is ``OK`` goes to ``SAVE`` once the table builder is idle
  (the save reads the code-length store's one read port, which a build in progress owns:
  section "Code-length store and table build"); with the builder idle this costs no cycle. A
  job abort while the save waits for the builder ends the job without a save.
- ``SAVE``: ``amp_ilane_ctx`` writes the record and takes its write status; a save error
  makes the result ``AXI_WR_ERR``.
- Then ``ABORT`` (one cycle of ``rd.abort``) when the read's last beat has not been taken, else
  ``WAIT``; ``WAIT`` ends when ``rd.idle`` is high and the command FIFO is empty; ``DONE`` holds
  ``done.valid`` with the registered result until ``done.ready``.

The input side (input buffer, bit reader, decoder) is held cleared outside ``PEEK`` and ``RUN``
(the input buffer takes and drops beats); the command FIFO, copy engine and output stage outside
``RESTORE`` to ``SAVE``. So after any end the next job starts from a clean state; the tables
and the code-length store are not cleared.

Result priority: write error (``AXI_WR_ERR`` with ``sts_resp``), output overflow
(``OUTPUT_OVERFLOW`` / ``OUTPUT_FULL``, bit offset 0), distance too far (detected in the copy
engine), checksum mismatch (against the stream's running checksum), ISIZE mismatch (against
the stream's output length), then the decoder's verdict (``OK``, a data error, ``UNSUPPORTED``,
``TRUNCATED`` or ``AXI_RD_ERR``). The output stage ends at the first end-of-output event in
stream order and ignores later beats. Offsets are stream bit positions (51 bits: the lane keeps
48-bit stream byte counts); ``bytes_consumed`` is a stream byte count minus the job's
``in_total`` (0 when smaller): for ``AXI_WR_ERR``, ``OUTPUT_OVERFLOW`` and ``AXI_RD_ERR`` the
decoder's position when the output ended, for ``DIST_TOO_FAR`` and the trailer mismatches the
error's bit offset divided by 8, for a suspended job the end of its source (``src_len``).

Job abort
~~~~~~~~~

``job_abort_i[tag]`` (register map, "Abort") is taken while the job is in the lane and its done
is not yet presented (states ``RESTORE`` to ``WAIT``); it sets a flag that holds until the next
job. Then:

- ``RESTORE``: the restore runs to its end (its reads are the context port's own and bounded:
  512 bytes plus the history), then the job goes to ``DONE``: no source read, no stream.
- ``RUN``: the input side (input buffer, bit reader, decoder) is cleared at once, so no further
  command is decoded; the read command, if not yet taken, is still presented until taken (a
  presented command is not withdrawn), then ``rd.abort`` is pulsed once (the read DMA discards
  the outstanding beats and frees each ID after its last beat); the output stage takes no
  further beat (the copy engine drains its commands into beats that are dropped), writes the
  bytes already in its write packer (at most 47) and closes the stream. ``RUN`` then ends as
  usual, without the checksum combine.
- ``COMB``, ``CHECK``: as usual, but no context save follows.
- ``SAVE``: a save that has started runs to its end (its stream is open); the job is still
  reported aborted.
- ``ABORT`` / ``WAIT``: as usual (``ABORT`` waits for the read command to have been taken).

The result is ``ABORTED`` / ``ERR_ABORTED`` with counts, offset and checksum 0 (the register map
leaves them undefined). It is written in every cycle of states ``RESTORE`` to ``WAIT`` while
the flag is set; a line that rises once ``DONE`` presents the result is ignored (the job has
been reported). ``WAIT`` still waits for the stream's status and for ``rd.idle``, so the
writes already issued complete and every ID of the job is free before done.

Halt, step and debug reads
~~~~~~~~~~~~~~~~~~~~~~~~~~

While ``halt.halt`` is high the decoder waits in its block-header state before it looks at the
header's bits (``held``): the next block boundary, after the end of block (or the stored
block's last byte) of the previous block, or after the zlib or gzip header for the first block;
never inside a stream header or a block. ``halt.stopped`` (a flop) is high when the lane is
idle, or held with the command FIFO and the copy engine empty, so that the history RAMs' read
port is free. A ``halt.step`` pulse while held lets exactly one block header through; the lane
stops again at the next boundary (or ends the job and is idle). A step while not held is
ignored. Output stage and write stream keep running while held (they do not use the history).

``amp_ilane_dbgrd`` serves ``dbg`` (target IHIST): index ``i`` below 4,096 returns the 8
bytes at history address ``8i`` (byte ``8i`` in bits 7:0), that is bytes 0 to 7 (even index)
or 8 to 15 (odd index) of history row ``i / 2``, read through the row RAMs' own read port (the
RAM wrapper's debug address; the partial row from the assembly register, "Copy engine") while
the lane is stopped or idle;
the response follows the request by one cycle. A request while the lane is not stopped, or
with an index of 4,096 or more, is answered with ``rsp_err`` and reads nothing. ``req_ready``
is always high. The byte of output position ``p`` of the stream sits at address
``p mod 32768`` (``(dict_len + p) mod 32768`` after a history load, section "History load").

Input: read beats to a bit window
---------------------------------

``amp_ilane_inbuf`` holds one read beat and hands it on as 16-byte chunks (two per 32-byte beat,
so a beat every second cycle sustains 16 B/cycle). Bytes at and above the valid count are zeroed.
An error beat becomes a chunk with no bytes, ``last`` and the error flag.

``amp_ilane_bitrd`` keeps a 256-bit buffer whose bit 0 is the next unread bit of the source, the
count of valid bits and the bit position of bit 0 in the source. Each cycle the decoder consumes
0 to 128 bits and a chunk is appended behind the valid bits when it fits after the consumption
known from registers (``cons_lb``: the stored-block step); the append is computed from registers
(buffer OR chunk shifted by the count, 384 bits). The consumption comes in two parts, ``cons =
cons_lb + cons_late``: ``cons_lb``, whole bytes (the stored-block copy, else 0), known early
from registers; ``cons_late``, 0 to 63 bits (every other step: a loop step, a header field, a
single-step symbol; 0 in the stored-block copy), late, from the symbol loop. The late part takes
no wide shift in its cycle. The buffer register keeps the late bits of the previous cycle in
front of the window (``fine_q``, 6 bits) and drops them in the next cycle by a shift by that
register, then places the chunk behind the window's bits (a shift by the count register) and
drops the early part in whole bytes; the buffer register thus holds ``bcnt + fine_q`` valid
bits, at most 256. The count kept is the exact count the decoder sees, ``bcnt_q``, with two
flags beside it, at least 48 bits present (the loop's step) and at least 28 (the single-step
path), all registers formed in the cycle before from the next count: the buffer's count
``vcnt = bcnt_q + append - cons_lb`` (early), less the late part for the count, and for a
flag ``bcnt >= n`` as ``vcnt - n >= cons_late`` (the borrow and high bits from the early part,
then a 6-bit compare with the late part). So every bits-present decision of the decoder starts
at a flop, and the late part reaches one subtraction and the flags' 6-bit compares, beside the
window's late shift. The first 48 bits of the window, every bit the decoder reads outside the
stored-block copy, are formed exactly in a register of their own (``head_q``), by a late shift
of 111 bits of the buffer before its early shift (the early and the late part are never both
non-zero; with an early part the head is the early-shifted buffer's first bits): 48 outputs, so
the late select lines drive few multiplexers. The late shift takes the late part in two parts
whose sum it is: ``cons_late1`` (0 to 15), the code at offset 0 of a loop step, known as soon
as the loop table's offset-0 read, and ``cons_late2`` (0 to 63), the second code of a pair, a
pending distance, or the whole late part of any other step, known last; the 111 bits are
shifted by the first (111 outputs) while the loop selects the second, then by the second (48
outputs). The window the decoder sees is ``head_q`` followed by the buffer register shifted by
``fine_q`` (bits 48 to 127, used only as stored-block payload). There is no bubble between
chunks: a stored block moves 128 bits per cycle while a chunk of 128 bits arrives per cycle.
``end`` is set when the chunk with ``last`` was appended; then no further bits will come and a
missing bit is ``TRUNCATED`` (or ``AXI_RD_ERR`` when the read ended with an error). The
position register lags one cycle behind the consumption (it is the sum of two registers where it
is used), keeping the 36-bit add off the symbol loop.

Framing (``amp_ilane_frame``)
-----------------------------

Byte-serial parser under the decoder's control, one byte per cycle:

- zlib: with 16 bits present, CM, CINFO, FCHECK (``BAD_ZLIB_HDR`` at 0); with ``FDICT`` set
  the next field is ``DICTID`` (32 bits, record ``hdr_state`` 11): without a dictionary in the
  stream (the dictionary length on the lane's stream-state input is 0) ``DICT_MISSING``, with
  a value other than the Adler-32 of D (from the same input: the history load's, or the
  restored record's ``dict_id``) ``DICT_MISMATCH``, both at the field's offset (bit 16);
  otherwise the 32 bits are consumed. The history load has ended before the decoder starts,
  so the parser never waits for it. With only byte 0 at the end of the source, CM and CINFO
  are checked first, else ``TRUNCATED``. FCHECK: ``CMF * 256 + FLG`` (CMF the first byte) is a
  multiple of 31 when the sum of its 5-bit digits (``2^5 = 1 mod 31``), folded once more, is 0
  or 31; no divider.
- gzip: ID1, ID2, CM, reserved FLG bits (``BAD_GZIP_HDR`` at the offending byte), MTIME, XFL,
  OS, FEXTRA (XLEN and its bytes), FNAME, FCOMMENT, FHCRC. A bit-serial CRC-32 (8 bits per cycle)
  runs over the header bytes before HCRC; a mismatch of its low 16 bits gives ``GZIP_HCRC`` at
  the HCRC field.
- Trailer, after the final block and the alignment to a byte: zlib Adler-32 (big endian), gzip
  CRC-32 and ISIZE (little endian). The parser records the expected values and their bit
  offsets; the comparison happens in ``amp_ilane`` when the checksum engine has the output's
  values. The alignment to a byte (and the stored-block alignment in the decoder) consumes
  ``(0 - position) mod 8`` bits, formed in a 3-bit signal. A field cut off by the end of the
  source gives ``TRUNCATED``; for gzip a cut-off ISIZE still lets a CRC mismatch win, as the
  semantics page orders the checks. The trailer start (the end of the final block, decided in
  the symbol loop or the stored-block copy) is registered in the decoder and reaches the
  parser one cycle later: the parser's state is never a function of the loop's step in the
  same cycle. The decoder waits in its trailer state for that cycle (the parser, idle,
  consumes nothing), one cycle per stream.
- A source that ended with a read error (the bit reader's error flag: the error beat is the
  source's last chunk) is never a suspend point: a header or trailer field cut there, in any
  state of the parser (the zlib header whatever its byte 0 holds, ``DICTID``, every gzip header
  byte, ``HCRC``, the trailer fields) and in a job with or without ``last``, gives
  ``AXI_RD_ERR`` with the beat's error (``AXI_SLVERR`` or ``AXI_DECERR``) at bit offset 0, so
  no context record is saved. At ISIZE the CRC field read in the same job is still compared
  (the lane's result priority puts a checksum mismatch before the decoder's verdict).

Block decoder (``amp_ilane_dec``)
---------------------------------

Block header: 3 bits; ``BTYPE`` 11 ``BAD_BLOCK_TYPE`` at the block's first bit. Stored:
alignment, ``LEN`` and ``NLEN`` (``BAD_STORED_LEN`` at ``LEN``), then the payload as literal
commands of up to 16 bytes per cycle, as many as the buffer holds. Fixed: waits until the
tables hold the fixed code (built on demand, and once after reset), then runs the symbol loop.
Dynamic: the dynamic header decoder runs (below), then the table build; its code errors end the
job at the bit after the last code length; then the symbol loop.

Symbol loop (``amp_ilane_loop``, with the value stages). The loop itself needs only the number
of bits each step consumes, so it runs on two *loop tables* held in flops next to the
first-level RAMs and written with them by the build: for each first-level index of the
literal/length table the kind of its code (literal, length, end of block, or *slow*: a long
code, or no code) and its bits (code length, plus the extra bits for a length; 0 for a pattern
with no code, which tells it from a long code), 1,024 x 7 bits; for each index of the distance
table whether it is a first-level distance code and its bits with the extra bits (0 for no
code), 64 x 6 bits. They are read in the cycle through read ports at fixed offsets of the
registered window, all in parallel: the literal/length loop table at offsets 0 to 10 (11
ports: a first-level literal code has 1 to 10 bits, so the second literal of a pair starts at
one of them), the distance loop table at offsets 0 to 15 (16 ports: a first-level length code
with its extra bits has at most 10 + 5 bits, so the distance of a pair starts at one of them).
Entry ``e0`` is the one at offset 0; beside it, for every offset ``p``, the sum ``p + t`` of
the entry there and whether it fits in the bits present are formed (the fit as a 5-bit compare
of ``t`` with the bits behind ``p``, ``bcnt - p``, formed from the bit count alone in parallel
with the reads: no add in front of the compare); ``e0.t`` then selects the
second literal ``e1`` (offset ``e0.t`` of the literal/length ports) and the distance entry
``ed`` of a pair (offset ``e0.t`` of the distance ports) with their sums; a pending distance
uses the distance entry at offset 0. No read address depends on another read in the same
cycle. One step per cycle:

- two literals, when ``e0`` and ``e1`` are literals and both fit in the bits present;
- one literal;
- a length with its distance, when ``ed`` is a first-level distance code and the pair fits;
- a lone length (the distance is not a first-level code, or does not fit at the end of the
  source), then the pending distance as a step of its own;
- the end of block (once the value stages are empty);
- else the single-step path (below).

A step is taken when at least 48 bits are present (the longest first-level pair, 15 + 19 bits,
fits) or the source has ended (then only steps whose bits are all present), and when the
command FIFO has room for it after every push still in the value stages. The step decided is
the same, cycle for cycle, as with a second table read at offset ``e0.t`` (the structure of the
previous release); only the order of the logic changed. The path from the registered window
to the bit buffer holds no RAM and one table read: the 11 and 16 parallel reads (a 1,024-to-1
and a 64-to-1 multiplexer each), the 5-bit fit compares per offset, a 16-to-1 selection by
``e0.t``, the step's kind and the bits of its second code, then only the second part of the
late shift of the window head (below, "Pipeline and timing"). The consumption is also given in
two parts for that shift: the bits of ``e0`` (or 0) and the bits of the second code, the
pending distance (or 0); the sums ``p + t`` feed only the registers of the consumption.

Value stages. The step's registered window (48 bits), kind, second offset and position go to
``V1``, which reads the first-level RAMs from those registers: literal/length copy 0 at the
step's position, copy 1 at the second literal, the distance RAM at the distance code. ``V2``
forms the values (literal bytes; length base plus extra bits; distance base plus extra bits; the
distance symbol's bit offset) and pushes the command (a literal pair is one 2-byte literal
command). The RAM latency thus adds no bubble to the loop, and no RAM output feeds a RAM address
(the V1 addresses come from registers). Two RAM copies of the literal/length first level and one
of the distance first level remain.

Single-step path. A long code at the current position (a slow loop-table entry with a non-zero
bit count) goes straight to ``L2`` (below). Any other step the loop does not take (no-code
pattern, or the last step at the end of the source that does not fit) waits for the value
stages to drain, reads the first-level RAMs at the
current position (``SLOW``) and decodes one step from the entry (``SLOWU``) as a single-symbol
decoder: literal, length, distance, end of block, a long code, or the errors and the truncation
or suspend in stream order. Then the loop resumes.

Long codes. A first-level entry of kind link marks a code longer than the first level (10 bits
literal/length, 6 bits distance). The code's rank among the table's long codes comes from the
registered window (``amp_ilane_l2rank``: the 15 next bits, most significant first, compared
with the limit of each long code length; the shortest length whose limit exceeds them is the
code's length; rank = rank base of that length plus the code minus the first code of that
length). From the loop (``SYM``), when the loop table marks a long code at the current position,
the rank is registered in that cycle and the lane goes to ``L2`` without waiting for the value
stages: ``L2`` reads the second-level RAM at the rank, ``L2W`` takes the entry (full code
length) as a normal step and pushes its command, two cycles after the last loop step's push
(a step pushes two cycles after it is taken, and no loop step is taken in ``SYM``'s last
cycle), so commands stay in stream order. A long code costs 3 cycles. A link entry found by the
first-level read of ``SLOWU`` goes through ``L2A``, which registers the rank, as before.

Entry (26 bits): kind (literal, length, end of block, bad symbol, link, distance), code length,
extra bits, value (literal byte, length base, distance base).

Per step: truncation when the code length (plus extra bits) exceeds the bits left at the end
of the source; ``BAD_LITLEN_SYM`` / ``BAD_DIST_SYM`` at the symbol's first bit (fixed symbols
286, 287, 30, 31, and the no-code entries of a single one-bit code or an empty distance code);
a lone length stays in a register until its distance is decoded; the copy command carries the
distance symbol's bit offset so that the copy engine can report ``DIST_TOO_FAR`` in stream
order. The single-step path stalls while fewer than 28 bits are present and the source has not
ended, and while the command FIFO is full. The state the context record saves at the end of a
job is formed by ``amp_ilane_dsav`` from the decoder's place and fields.

Suspend. In a job without ``last``, every truncation (a field cut by the end of the source, in
the block decoder, the framing parser or the dynamic header decoder) ends the decoding with a
suspend record (status ``OK``) instead of ``TRUNCATED``; nothing of the cut field is consumed.
A cut at the end of a source that ended with a read error is ``AXI_RD_ERR`` (bit offset 0) in
every job instead, never a suspend: the decoder's truncation path (block header, stored
``LEN``, stored payload, a symbol, the dynamic header decoder's truncation or suspend) tests
the error flag before ``last``, and the framing parser does the same (section "Framing").
The decoder's state at that point (``sav``: phase, flags, pending length, stored remainder,
dynamic header counts, framing state, the window's first 32 bits and the bit count as the
residue, fewer than 32 bits by construction) is registered for the save. The end of the stream
in such a job gives phase ``END``. A restore starts the decoder in the state of the record's
phase (a dynamic Huffman block through a new table build from the restored code lengths).

Dynamic header (``amp_ilane_dhdr``)
-----------------------------------

One field per cycle, each taken when its bits are present (16 bits, or fewer once the source
has ended): ``HLIT``, ``HDIST``, ``HCLEN`` (``BAD_CODE_LENGTHS`` when ``HLIT > 29`` or
``HDIST > 29``, at the field; the code-length store is cleared); the ``HCLEN + 4`` code-length
code lengths, 3 bits each, into flops in symbol order; the code-length code: the count of unused
codes and the first code of each length over 7 cycles (``OVERSUBSCRIBED`` or
``INCOMPLETE_CODE`` at the bit after the last length, also for all lengths 0), then the
bit-reversed code of each of the 19 symbols, one per cycle; then the code-length symbols, each
with its extra bits, in two cycles per symbol:

- match (``H_LENS``): the window's first bits are compared with all 19 codes in parallel (the
  one that matches; the code is complete and prefix-free, so at most one matches, and the
  symbol and its code length are formed as ORs over the matching entries, without a priority
  chain); the symbol's extra bits, its consumption (code length plus extra bits), the checks
  against ``k`` and ``HLIT + HDIST``, the length to write, the repeat count, the next ``k`` and
  ``done`` are formed and registered as the symbol's *decision*, or, when its bits are cut by
  the end of the source, a truncation or a suspend. Nothing is consumed and nothing is written
  in this cycle. The match waits for its bits (16 present, or the end of the source).
- take (``H_LTAKE``), the next cycle: the decision is applied from its registers: the
  consumption, the store write, ``k``, the previous length, ``done``, the error or the suspend.

The window the take consumes from is the one the match decoded: nothing is consumed in the
match cycle (in ``D_DYN`` only the header decoder consumes), and a match is taken only with 16
bits present, which an append leaves in place (it adds bits behind them), or at the end of the
source, after which nothing is appended. The bound checker asserts it (``a_take_window``). A
length 0 .. 15 is written to the store (index ``k``), symbol 16 writes the previous length 3 to
6 times (one write per cycle, the first in the take cycle, the others in ``H_REP``), symbols 17
and 18 only advance ``k`` (lengths not written are 0). ``BAD_CODE_LENGTHS`` at the symbol's
first bit for a 16 at ``k = 0`` and for a repeat past ``HLIT + HDIST``; the error and its
offset are those of the single-cycle decode, one cycle later (the position has not moved).
Header time: 1 + (HCLEN + 4) + 26 cycles, then two cycles per code-length symbol plus 2 to 5
for each symbol 16. The take cycle is the price of the timing cut (section "Pipeline and
timing"): one cycle per code-length symbol, 100 to 200 cycles for the header of a typical
level-6 block, against the about 1,100 cycles of its header and build and the 16,383 symbols
it carries.

Code-length store and table build (``amp_ilane_build``)
-------------------------------------------------------

Code lengths arrive one per cycle (dynamic header decoder, or the context restore) into a
320 x 4 ``amp_ram_1r1w`` with a valid bit per index in flops (cleared in one cycle) and, per
table, a count per length (``bl_count``) incremented on each non-zero write. A build request
(fixed: the counts and the lengths of RFC 1951, section 3.2.6, as constants, so that a fixed
build reads neither the store nor the counts; dynamic: the stored ones) runs:

- ``K``, 15 cycles, both tables in parallel: ``left = 2 * left - bl_count[n]`` (oversubscribed
  when negative), the first code of each length (``next = (next + bl_count[n]) << 1``), for
  lengths above the first level the first code, the limit (first + count) and the rank base
  (long codes of shorter lengths).
- ``CHECK``, 1 cycle, in the semantics page's order: end of block without a code
  (``BAD_CODE_LENGTHS``), literal/length oversubscribed, incomplete (unless one code of length
  1), distance oversubscribed, incomplete (unless one code of length 1 or no code). An error
  ends the build without writing the tables.
- ``WALK``: the lengths in index order, literal/length then distance, read from the store one
  cycle ahead (the read of the next length is issued in the cycle the current symbol finishes).
  A symbol of length ``L`` takes the next code of its length; ``L <= root``: its entry is
  written at every first-level index whose low ``L`` bits are the bit-reversed code, all copies
  and the loop table in the same cycle: ``2^(root - L)`` cycles for a distance code; a
  literal/length code with ``L < root`` (root 10) writes the same row of both halves of its
  table in each cycle, ``2^(root - 1 - L)`` cycles; ``L = root`` one cycle, one half;
  ``L > root``: one cycle, a link entry at its first-level prefix and its entry at its rank in
  the second level (two write ports). A symbol without a code takes one cycle.
- ``PAD``: for a single one-bit code, the no-code entry at the other one-bit pattern (256
  paired writes for literal/length, 32 for distance); for an empty distance code, the no-code
  entry at all 64 indices.

Build time per block: ``17 + sum over the symbols of max(1, fill)`` cycles, ``fill`` as above
(``L = 0`` counts 1), plus the pad; for a complete literal/length code this is at most
``17 + 512 + HLIT`` plus at most ``64 + HDIST`` for the distances, about 900 cycles; the fixed
code takes 593 cycles and is rebuilt only when a dynamic block has overwritten it. The build of
a block overlaps the copy engine's and the output's drain of the previous block (the FIFO and
up to 258-byte copies in the copy engine); it cannot overlap the previous block's decoding,
which ends with the end-of-block symbol just before the new header, and there is one table set.
The header decode and build of a typical zlib level-6 block (286 + 30 lengths, 100 to 200
code-length symbols) took about 1,100 cycles with one cycle per code-length symbol; the take
cycle of the dynamic header adds 100 to 200 to that; such a block carries 16,383 symbols.

Builds in progress and the other users. A build can still run when the lane has other work:
the fixed build that starts after reset (593 cycles, so within about 600 cycles of a reset a
job may already be running), and a build requested by a job that was then aborted (the builder
is not cleared with the decoder). Each port the builder shares serves one user at a time:

- The store's read port: a build's walk reads it (one length ahead, held while a symbol's
  entries are written); the context save's code-length reads are served at their own address
  only while the builder is idle (``idle_o``: no build running and none pending after reset).
  The lane starts a save only then (job control, ``CHECK``); no build starts during a save,
  since the decoder, the only requester, is held cleared outside ``PEEK`` and ``RUN``.
- The store's write port, the valid bits, the counts and their clear: written only by the
  context restore and the dynamic header decoder. A fixed build reads none of them, so such
  writes during a fixed build leave it intact. A dynamic build left by an aborted job may read
  lengths of the next job; the tables it writes are never used: it cleared the fixed-code flag
  when it started, so the next job's fixed block requests a fixed build, and a dynamic block
  requests a build of its own, which starts once the builder is idle (the decoder takes the
  done pulse only after its own request was acknowledged).
- The table write ports belong to the builder; the decoder reads the tables only from the
  cycle after a build it waited for (a fixed block waits for the fixed code and the builder
  idle; a dynamic block for the done of its own build). The lookup RAMs' debug ports are tied
  off: the lane's debug reads (target IHIST) read the history RAMs only, which the builder
  never writes.

Lookup tables (``amp_ilane_lut``)
---------------------------------

First level literal/length: 1,024 entries (10 bits) x 2 copies, each copy two RAMs of 512 x 26
bits (13,312 bits each), the half selected by index bit 9 (registered with the read, then a
2-to-1 multiplexer on the RAM outputs), so that a code shorter than 10 bits fills both halves
at once; distance: 64 entries (6 bits) x 1 copy; second level one entry per long code at its
rank: 288 literal/length, 32 distance entries. All are ``amp_ram_1r1w`` (five literal/length
and distance first-level RAMs in all: 4 x 13,312 + 1,664 bits). The loop tables (1,024 x 7 and
64 x 6 bits, 7,552 flops, each with its write enable from the address decode) are flops with
combinational reads, 11 and 16 read ports at fixed window offsets, written with the first-level
entries; they are the only arrays of the lane outside the RAM wrappers. The address of every
read is window bits of this cycle, and the window of the next cycle depends on this cycle's
step: a synchronous RAM would need the address a cycle ahead, that is the step of this cycle
decided a cycle earlier, which is the loop itself. Behind registered reads they would cost the
loop one cycle per step. The first-level write port writes all copies and the loop table of a
table in the same cycle, from the write registers (one cycle after the build presents the
write).

Cost of the first level at 10 bits instead of 9: the literal/length loop table doubles (3,584 to
7,168 flops, and its read multiplexers gain one level: 1,024-to-1), and the literal/length RAM
bits double (2 x 13,312 to 4 x 13,312). The gain: on the requirements' text-and-binary mix at
zlib level 6, about a sixth of the literals have 10-bit codes (2,155 of 13,815 in one 64 KiB
stream),
which the 9-bit first level sent to the long-code path at 7 cycles each.

Copy engine (``amp_ilane_copy``)
--------------------------------

Commands: literal (1 to 16 bytes), copy (length 3..258, distance 1..32768, bit offset), end;
for the context record also history (1 to 16 restored bytes, written to the history like a
literal but giving no beat) and save (up to 16 history bytes starting ``d`` bytes back: read
like a copy, nothing written, no position or count moved, the beat marked ``ctx``; accepted
also after the end beat). One beat of up to 16 bytes per cycle through three registered
stages:

- S1, beat generation: a copy is split into beats of up to 16 bytes (its first beat straight
  from the command, the rest from a length and distance register; the command is popped with
  its last beat). ``DIST_TOO_FAR`` when the distance exceeds the bytes produced (a count that
  saturates at 32768, so 32768 is always allowed once reached) turns the command into an end
  beat with the error and keeps its bit offset; after any end beat the engine takes no further
  command until ``clr``. The history write position (15 bits, wrapping) and the byte count
  advance by each beat's length as the beat is generated. The history read of a beat is issued
  when it moves from S1 to S2.
- S1 to S2, recent-byte selection: for a copy at distance ``d`` below 48 the index of each of
  the 16 output bytes in the recent-output register is formed from the registered distance and
  registered into S2: ``48 - d + i`` for ``d >= 16``; for ``d < 16`` the pattern of ``d``
  bytes repeats and the index is ``48 - d + phase(d, i)``, the phase ``i mod d`` coming from a
  constant replicate table (15 rows of 16 four-bit phases, built at elaboration by a pattern
  pointer that wraps to 0 at ``d``; no divider or modulo in hardware).
- S2, assembly: literal bytes from the command; distance of 48 or more: the two history rows
  that hold the 16 source bytes from ``a0 = position - d`` (rows ``a0 / 16`` and ``a0 / 16 +
  1``, one even, one odd; the second unused for an aligned ``a0``), read from the two row RAMs
  (below), placed lower row first and rotated by ``a0 mod 16``; distance below 48: one 48-to-1
  byte multiplexer per output byte on the recent-output register (the last 48 output bytes,
  updated with each beat as it leaves S2). For a distance of 48 to 63 the bytes ``i >= d - 48``
  of the beat (less than 48 bytes back) come from the recent-output register too, at the same
  index ``48 - d + i``; S1 registers which bytes (a 16-bit mask from the distance).
- S3, output register; in its first cycle there the beat goes into the history's assembly
  register, and the row it completes, if any, is written (below).

History rows. The 32 KiB history is kept in aligned rows of 16 bytes: history address ``a``
is byte ``a mod 16`` of row ``a / 16`` (2,048 rows), the even rows in one ``amp_ram_1r1w`` of
1,024 x 128 bits and the odd rows in another, so that a 16-byte read at any address reads one
row of each RAM in the same cycle (odd RAM at ``(a0 / 16) / 2``, even RAM at ``(a0 / 16 + 1) /
2``). The history is written in order, so the rows fill in order: the assembly register holds
the bytes of the row being filled (below the write position mod 16); a beat of ``n`` bytes at
write position ``w`` puts its byte ``i`` at byte ``(w + i) mod 16`` of the row ``w / 16``
(a 16-to-1 rotation of the S3 register), the row's bytes below ``w mod 16`` coming from the
assembly register; a beat that reaches the row's end (``w mod 16 + n >= 16``) completes it and
the whole row is written to its RAM, and its bytes past the row's end start the next row in the
assembly register. As ``n <= 16``, a beat completes at most one row: one RAM write per cycle,
never with a write mask. The restored history of a context record enters the same way.

Hazard: when beat ``B`` reads the rows (cycle of S1 to S2), beat ``B-1`` is in S2, beat ``B-2``
may be in its first S3 cycle (its row written at the end of the cycle: a read in the cycle of
the write returns the old row), and the assembly register holds up to 15 bytes before ``B-2``
that are in no row yet: up to 47 bytes before ``B`` are not in the RAMs. Every byte 48 or more
bytes back is. So a distance of 64 or more takes all 16 bytes from the rows, a distance of 48
to 63 only the bytes 48 or more back, and the recent-output register, which holds every byte
before ``B`` when ``B`` is assembled, serves the rest: this is the read-after-write bypass,
and distances 1 to 47 never wait for a write. A copy whose length exceeds its distance reads
bytes of its own earlier beats in the same way. The history RAM output goes only to the S3
register (no RAM-to-RAM path).

A save beat reads ``n <= 16`` bytes starting ``d >= n`` bytes back after the last output beat
(the copy engine is empty, only the assembly register's bytes are outside the rows), with the
same rule; it does not move the recent-output register.

Debug read of the history (``amp_ilane_dbgrd``, target IHIST): row ``r`` of the history is read
through the debug port of its RAM (``r mod 2``) at ``r / 2``; when ``r`` is the row the
assembly register is filling, its bytes below the fill level replace the RAM's. The assembly
register and its position are kept when the copy engine is cleared at the end of a job (reset
only), so a read after the job sees the job's last partial row; the next job's first beat
starts a new row at address 0.

Output (``amp_ilane_out``) and checksum
---------------------------------------

Beats are taken until the capacity: a beat that passes ``dst_cap`` is cut at it and ends the
output with ``OUTPUT_OVERFLOW``; the end beat ends it with no bytes. Taken bytes go to a 48-byte
write packer that hands the write DMA 16-byte beats (so literal commands of 1 or 2 bytes cost
the write port one beat per 16 bytes, not one beat each) and, once the output has ended, the
rest (0 to 15 bytes) with ``dat_last``; a beat is taken while the packer holds at most 32 bytes,
which sustains 16 B/cycle with beats of any length. The same bytes go to a 64-byte packer that
hands 32-byte beats to ``amp_seg_cks`` (one context, ``DATA_BYTES = 32``): that engine takes a
lane's beat every second cycle, which is 16 B/cycle, the lane's rate. The last beat flushes the
packer; CRC-32, Adler-32 and the byte count come 14 cycles after it. ``fin`` rises when the
checksum result is in and the stream is closed.

Context record (``amp_ilane_ctx``)
----------------------------------

Restore, in ``RESTORE``: one read of the 512-byte fixed part at ``ctx_addr``, taken 16 bytes
per cycle through an input buffer of its own; the control block into registers (magic,
version, ``fmt`` and ``phase`` checked after the second 16 bytes), the code-length code lengths
into the decoder state, and, when the phase uses them (``DYN_LENS``, dynamic ``HUFF``), the code
lengths written to the code-length store one per cycle (16 cycles per 16 bytes, which also
counts them); the store is cleared first. Then one read of ``h = min(out_total, 32768)`` bytes
at ``ctx_addr + 512``, each chunk pushed as a history command (the FIFO and the copy engine
write them to the history before any command of the job's own decoding, which follows in FIFO
order). Restore time: about 32 cycles (or 352 with code lengths) plus ``h / 16`` cycles plus two
read latencies. The restore's ``h`` is ``min(out_total + dict_len, 32768)`` with the record's
``dict_len`` (0 for a stream without a preset dictionary), formed when the record's chunk
with ``dict_len`` has been taken; ``dict_len`` and ``dict_id`` go to the lane with the
decoder state.

Save, in ``SAVE``: one write stream at ``ctx_addr``: 32 beats of 16 bytes formed from the
registered decoder state, ``in_total + src_len``, ``out_total + bytes_produced`` and the running
checksums (the code lengths, when the phase uses them, read from the store one per cycle, 18
cycles per 16 bytes; other fields outside their phases are zero), then ``ceil(h / 16)`` save
commands to the copy engine whose beats go straight to the stream, the last with ``dat_last``.
Here ``h = min(out_total + dict_len, 32768)``: the history holds D's bytes before the output
when the stream has a preset dictionary. The lane writes its ``dict_len`` in every record of
the stream, and ``dict_id`` (the Adler-32 of D) while ``DICTID`` is still to be read.
The job's result follows the save's write status. Save time: 32 (or 392) plus ``h / 16`` cycles
plus the write latency. The save starts only with the table builder idle, as its code-length
reads share the store's read port with a build (job control, ``CHECK``).

History load (``amp_ilane_ctx``, ``amp_ilane_adler``)
-----------------------------------------------------

One general operation: *load N bytes at address A into the history before the first symbol*.
A preset dictionary is its user in this release (``N = dict_len``, ``A = dict_addr``, in
``LOAD``); a verifying inflate that loads a segment's primed bytes is the same operation.

It reuses the restore's history path: one read of N bytes at A on the context read port
(``ctx_rd``), taken 16 bytes per cycle through the context unit's input buffer, each chunk
pushed as a history command (``CMD_HIST``) into the command FIFO while the decoder is not yet
started, so every history byte is in the copy engine before any command of the job's own
decoding (FIFO order; the decoder and the context unit never push in the same cycle). The copy
engine writes history commands like literals without an output beat: they fill the history rows
through the assembly register, move the recent-output register (so distances below 48 reach
into D), and advance the write position and the byte count, so that the distance limit counts
D (``DIST_TOO_FAR`` beyond output plus N, saturating at 32768). D starts at history address 0
(the copy engine is cleared before the job); the stream's output byte ``p`` follows at ``(N +
p) mod 32768``.

How it differs from the restore's history read: the address is any byte address (the read DMA
realigns the bytes to lane 0, so the alignment costs nothing; the last chunk may hold fewer
than 16 bytes, and any chunk may, which the history path and the Adler-32 take as they come),
the length is any value from 1 to 32768 (the restore's is ``min(out_total + dict_len, 32768)``),
no fixed part is read before it, and the Adler-32 of the loaded bytes is formed. A read error
ends the load at once (the error chunk is not pushed) and the job with ``AXI_RD_ERR``.

Adler-32 of the loaded bytes (``amp_ilane_adler``): the load's chunks, as they are pushed, go
through three registered stages: the chunk; its byte sum ``S`` (12 bits) and weighted sum ``T
= sum i * x_i`` (15 bits); ``W = n * S - T`` (the weight of each byte in the second sum, ``n -
i`` for byte ``i`` of ``n``). The accumulators are not reduced per chunk: ``a += S`` (24 bits,
at most 32768 x 255) and ``b += n * a + W`` (40 bits: at most 255 x 32768 x 32769 / 2 < 2^37),
a 5-by-24-bit product and a three-input 40-bit add in the cycle. After the last chunk, the
Adler-32 halves are ``(1 + a) mod 65521`` and ``(N + b) mod 65521``, each by a bit-serial
remainder, 40 cycles, one conditional subtraction of 65521 per bit (no divider or modulo
operator). The lane's output checksum engine is not used: it belongs to the output stage,
whose checksum starts with the job's first output byte, and D must be summed before the first
block (the ``DICTID`` check precedes any output).

Rate and time: 16 bytes per cycle, the copy engine's rate for history commands and the context
input buffer's (a 32-byte beat every second cycle on server, a 16-byte beat every cycle on
bring-up); a load takes the read latency, ``ceil(N / 16)`` cycles (more where the read port
delivers less), 3 cycles of the Adler-32 stages and 40 of the remainder, about 2,100 cycles for
32 KiB at full rate. The source read is issued only after the load (job control, "Read
order"), so its read latency follows the load's instead of overlapping it: a raw job waits
one read latency more than with the two reads side by side; a zlib job reads FLG first
(``PEEK``, one read latency, as before the load was ordered) and then waits one read latency
more as well.

Stateful streams: the lane keeps the stream's ``dict_len`` and ``dict_id`` (0 without a
dictionary): set by the load, or restored from the record, written in every save. The
framing parser reads them on the stream-state input (``rs_i``) for every job.

Running checksums (``amp_ilane_ckcomb``)
----------------------------------------

A job without ``first`` combines the stream's CRC-32 and Adler-32 before it with those of its
own output (``len`` bytes), as zlib's ``crc32_combine`` and ``adler32_combine`` define them: the
CRC-32 of the stream so far is multiplied (GF(2), modulo the CRC polynomial) by ``x^(8 len)``,
formed as the product of the constant powers ``x^(8 * 2^i)`` of the set bits of ``len`` (a
table built at elaboration), 8 multiplier bits per cycle, 4 cycles per product, and added to
the job's CRC; Adler-32 takes ``len mod 65521`` by a bit-serial remainder (32 cycles, one
conditional subtraction per bit), its product with the low half (16 cycles), then the sums with
conditional subtractions. At most 4 x 33 + 2 cycles. The trailer compares and the record use
the combined values; ISIZE compares with ``out_total + bytes_produced`` modulo ``2^32``.

LZ4 decoder (``amp_ilane_lz4``)
-------------------------------

Format: the LZ4 block of the formats page (*LZ4 and Zstandard jobs*; "LZ4 Block Format
Description", sections "Compressed block format" and "End of block conditions"). An LZ4 job
(format code 3, ``flag_first`` and ``flag_last``) runs ``amp_ilane_lz4`` in place of the
Deflate decoder: the lane registers the format at the job's start (``lz4_q``), holds the
Deflate decoder cleared through the job (and the LZ4 parser through every other job), and
joins the two decoders' consumptions and command pushes by an OR, so the bit reader's late
path gains no select. Job control, input buffer, bit reader, command FIFO, copy engine,
history, output stage, checksum and result are those of a Deflate job; the job has no context
restore, history load or save. The record's checksum is the CRC-32 of the output (the lane's
``cks`` selects Adler-32 only for zlib).

Fields. The source starts at a byte boundary and every field is whole bytes, so the window
holds ``nb = bcnt / 8`` bytes. One field per cycle, each taken when its bytes are in the
window:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - state
     - step
   * - ``L_TOK``
     - the token (literal nibble, match nibble). With no literals and three bytes present the
       offset behind it is taken in the same cycle (24 bits late); else 8 bits late, to
       ``L_LLEN`` (nibble 15), ``L_LIT`` or ``L_OFF`` (no literals).
   * - ``L_LLEN``
     - one literal-length byte (8 bits late); 255 stays.
   * - ``L_LIT``
     - ``min(left, nb, 16)`` literals as one literal command, consumed as whole bytes known
       from registers (the early part, as the stored-block copy). When the run ends with the
       offset's two bytes in the window behind it (at most 14 literals left), the offset is
       taken in the same cycle (the offset bytes selected by the registered count); else
       ``L_OFF`` follows.
   * - ``L_OFF``
     - the offset (16 bits late); or, with no byte left at the end of the source, the end of
       the block (the last sequence has no match; an end at a read error is ``AXI_RD_ERR``,
       below).
   * - ``L_MLEN``
     - one match-length byte (8 bits late); 255 stays.
   * - ``L_MCPY``
     - a match longer than 258 bytes: copy commands of 256 bytes at the same distance while
       more than 258 are left, then the rest (3 to 258), one a cycle.
   * - ``L_END``
     - the end command, after the pending copy; then nothing until the job ends.

Every decision starts from registers: the window (the bit reader's head and buffer), the count
``bcnt``, the FIFO level, the run's remaining count. The late consumption is 8, 16 or 24 bits
(``cons_late2``; ``cons_late1`` is 0), the early one the literal run's bytes with the two offset
bytes when they are taken with it (at most 16 bytes); the two are never both non-zero.

Pending copy. A match of at most 258 bytes whose last field has been parsed is held for one
cycle in the pending register (length, offset, the offset field's bit position, its sequence's
token position) and pushed in the next cycle (later when the FIFO is full) beside the parse of
the next field: the token of the next sequence, a length byte or an offset. A state that pushes
(``L_LIT``, ``L_MCPY``, ``L_END``) waits while a copy is pending, so the commands stay in
stream order, and a field that would set a new pending copy waits until the register is free.
A sequence of up to 14 literals and a match of up to 18 bytes thus takes two cycles (``L_TOK``,
``L_LIT``), and one without literals one cycle.

Offset checks, at the push of a copy (the pending one, or each part in ``L_MCPY``) against
``prod``, the bytes pushed before it (a 17-bit count saturating at 65,536), in this order:
offset 0 is ``LZ4_OFFSET_ZERO``; an offset above ``prod`` (reaching before the job's first
output byte) is ``LZ4_OFFSET_FAR``, both ``DATA_ERR`` at the offset field's first bit; an
offset above 32,768 that does not reach before the output needs far history (section "Far
history"), which is not built: the job ends with ``UNSUPPORTED`` / ``LZ4_OFFSET_FAR`` at the
offset field's first bit. The copy engine's own distance check (``DIST_TOO_FAR``) therefore
never fires for LZ4. A copy command is pushed only with a distance of 1 to 32,768 and a length
of 3 to 258; overlapping copies (offsets 1 to 15, and any offset below the length) are the copy
engine's replicated and recent-register copies, as for Deflate.

Errors. A failing field pushes the end command in place of its own command; the command FIFO
and the copy engine put the bytes of every earlier command out first. A pending copy's bad
offset precedes any error of a later field parsed beside it. Codes, offsets (bits of the
source) and ``bytes_consumed`` (the position of the failing sequence's token: the source up to
the end of the last complete sequence):

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - error
     - when
     - ``err_bit_offset``
   * - ``LZ4_OFFSET_ZERO``
     - an offset of 0
     - the offset field's first bit
   * - ``LZ4_OFFSET_FAR``
     - an offset above the bytes produced before the match
     - the offset field's first bit
   * - ``LZ4_TRUNCATED``
     - the source ends inside a sequence: inside the literal run, inside the offset, or where
       a literal-length or match-length byte must follow (after a 255 or a nibble of 15); an
       empty source (no token)
     - the literal run's first byte; the offset's first byte; the missing length byte (each
       length byte is a field); 0
   * - ``LZ4_END_RULE``
     - the source ends after a sequence's match, where a token would start (the last sequence
       is not literals only: end condition 1)
     - the end of the source (``8 * src_len``); ``bytes_consumed`` ``src_len``
   * - ``LZ4_LENGTH``
     - a literal or match length that would pass ``2^24 - 1`` (the lane's 24-bit counters;
       the block format sets no limit and recommends at least 4 MB)
     - the length byte that would pass it
   * - ``OUTPUT_OVERFLOW``
     - output past ``dst_cap`` (the output stage, as for Deflate)
     - 0

End conditions 2 and 3 of the block format (the last five bytes are literals; the last match
starts at least twelve bytes before the end) are not checked: decoding can go on where they are
broken, and the output is defined by the sequences alone. A last sequence whose token has a
match nibble other than 0 is accepted (the nibble is not used). An end of the source that
comes from a read that ended with an AXI error (the error beat) is ``AXI_RD_ERR`` with the
beat's response code (``AXI_SLVERR`` or ``AXI_DECERR``), bit offset 0, as for Deflate, in every
parser state: it is neither a truncation nor the block's end (``LZ4_END_RULE``, or ``OK`` after
a literal run). On an error the literals and copies before the failing field are written (for
a cut literal run, the literals present); ``bytes_produced`` counts them.

Rate, by construction (read and write ports at full rate): the parser gives a sequence with up
to 14 literals and a match of 4 to 18 bytes in two cycles, a sequence without literals in one,
a longer literal run 16 bytes per cycle, one cycle per length byte; the copy engine spends one
cycle on each literal command and ``ceil(length / 16)`` on each copy command, which is the limit
on typical blocks (a sequence of ``l`` literals and an ``m``-byte match costs it ``1 +
ceil(m / 16)`` cycles for ``l + m`` output bytes). Measured: ``tb_lz4_inflate`` prints the rate
on 32 KiB jobs (below, "Timing and rates").

Halt: an LZ4 block has no block boundary; the halt request does not stop an LZ4 job (the lane
is stopped only when idle).

Far history
-----------

Not built in this release: an LZ4 match whose offset is above 32,768 and not above the bytes
produced ends the job with ``UNSUPPORTED`` / ``LZ4_OFFSET_FAR`` (section "LZ4 decoder"). The
design below is the one to build (architecture, "Far history").

- Port: one far-history read port of the read DMA per inflate lane (``RD_FAR<l>``, after the
  other ports in the top's port map, with a reserved minimum of at least one burst and its
  reorder-buffer share, read DMA page), commands of 1 to 258 bytes at ``dst_addr + p - offset``
  (``p`` the output position of the match), no gather list.
- Durable offset: the write DMA reports per open stream the number of its first bytes whose B
  responses have all returned (write DMA page, "Durable offset"). A far read of bytes ``[a, a +
  n)`` of the output is issued only when ``a + n`` is at most the durable offset; a
  read-after-write hazard is never left to the memory. A checker bound on the port asserts it.
- Decode ahead: the parser pushes into a far command queue (a RAM of ``FAR_DEPTH`` commands in
  stream order) instead of the 4-entry FIFO; a far copy issues its read when it enters the
  queue (once durable) and its returned bytes wait in a far data buffer; the copy engine takes
  commands from the queue head, a far copy's bytes from the data buffer as literal beats. The
  queue must hold, ahead of a far copy, the copy engine's work for one read latency and the
  read DMA's own cycles (about 250 cycles at 200-cycle memory); every command takes the copy
  engine at least one cycle, so 256 entries hide the latency even for a run of one-cycle
  commands, provided the parser has run that far ahead (it parses faster than the copy engine
  executes on typical blocks: two cycles per sequence against ``1 + ceil(m / 16)``). Depth 256
  (``FAR_DEPTH``), a RAM behind ``amp_ram_1r1w`` of about 256 x 200 bits.
- Bytes 32,768 or more back have been written at least ``32768 / 16`` cycles of output earlier
  and are normally durable; a far copy that is not yet durable waits at the queue head.

Pipeline and timing
-------------------

The lane runs on the core clock, 500 MHz: 2,000 ps at the slow corner of ASAP7. The decoder's
register-to-register paths, each one cycle:

.. list-table::
   :header-rows: 1
   :widths: 20 48 32

   * - Path
     - Logic in the cycle
     - Ends at
   * - Symbol loop
     - from the window (bit buffer bits 0 to 47), the bit count register ``bcnt_q``, its
       flags and the decoder state: 11 literal/length and 16 distance loop-table reads at
       fixed offsets, in parallel; per offset the 5-bit fit compare of ``t`` with ``bcnt_q -
       p`` (formed from the count register beside the reads); the 16-to-1 selection by
       ``e0.t``; the step's kind and ``go``; the consumption in two parts, gated by conditions
       known before the selection (the loop state, the registered flag of 48 bits present,
       FIFO room, an end of block at offset 0 waiting for the value stages), not by ``go``;
       the late shift of 111 bits by the first part (overlapping the selection), then to 48
       bits by the second. The sum ``p + t`` and the total consumption end in ``fine_q``, the
       position's consumption register and the next count (below), with no shift after them
     - window head register, late-bit register ``fine_q``, consumption register; decoder
       state; ``V1`` registers; long-code rank register
   * - Bit buffer
     - from registers: the buffer shifted by ``fine_q`` (the late bits of the previous
       cycle), OR with the chunk shifted by ``bcnt_q`` (384 bits), then shifted by whole bytes
       by ``cons_lb`` (the stored-block step, from ``srem``, ``bcnt_q`` and the FIFO level);
       the append from ``bcnt_q - cons_lb``; no late select on this path
     - buffer register; its first 111 bits before the byte shift join the late shift of the
       symbol loop (``cons_lb`` and the late part are never both non-zero)
   * - Bit count
     - the buffer register's next count ``vcnt = bcnt_q + append - cons_lb`` (early); the
       exact next count ``vcnt - cons_late``; each flag ``bcnt >= n`` (``n`` = 48, the loop's
       step; ``n`` = 28, the single-step path) as ``vcnt - n >= cons_late``: the borrow and
       high bits of ``vcnt - n`` from the early part, then a 6-bit compare with the late part
     - count register ``bcnt_q`` and the flags ``ge_loop``, ``ge_step``: every bits-present
       decision of the next cycle starts at a flop
   * - Window
     - from registers: the buffer register shifted by ``fine_q``, bits 48 to 127
     - stored-block payload into the command FIFO
   * - ``V1``
     - first-level RAM reads at addresses from the ``V1`` registers
     - RAM output registers
   * - ``V2``
     - literal bytes, length and distance values from the RAM outputs and the ``V2`` window
     - command FIFO, pending length
   * - Long code
     - from the window: rank among the long codes (15-bit compares with the limits, in
       ``amp_ilane_l2rank``); then the second-level read (``L2``); then the step (``L2W``)
     - rank register; RAM output registers; as a loop step
   * - Dynamic header, match
     - from the window, the count and ``k``: the code-length symbol (compared with all 19
       codes), its extra bits, its consumption, the checks against ``k`` and ``HLIT +
       HDIST``, the length, repeat count, next ``k`` and ``done``; no consumption
     - the header decoder's decision registers (``tk_*_q``)
   * - Dynamic header, take
     - from the decision registers: the consumption (the decoder's select of its state's
       consumption, the OR of the consumptions, the late shift of the window head and the
       count), the store write, ``k``, ``done``, the error or suspend (the decoder's state and
       end record)
     - window head, ``fine_q``, count and flags; decoder state; the header decoder's write
       registers (``len_*_o``)
   * - Code-length store
     - the registered write: the store RAM, valid bits and per-length counts
     - store, counts
   * - Table build
     - the walk registers: the entry, its index and the write enables
     - the table write registers in ``amp_ilane_lut``
   * - Table write
     - the registered write: every first-level copy, the loop tables (address decode of each
       entry), the second level
     - tables
   * - End of decoding
     - the decision to end (``state_d`` is ``D_END``) sets one flop, ``end_pend_q``; the end
       record and the saved state are captured in every cycle before ``D_END`` (``rec_q``,
       ``sav_c_q``); an error verdict without its bit offset: the offset's select (end of the
       bits present, position, none), the position and the count are captured, and the
       offset (a 51-bit add) and the byte count are formed from those registers in the
       ``end_pend_q`` cycle
     - ``end_rec_o`` and ``sav_o`` one cycle later

Measured by unit synthesis, ``AMP_UNIT=ilane syn/run_synth.sh`` (the steps of ``make synth``
for the lane's flat-port top ``syn/amp_syn_ilane.sv``, server parameters, setup at the slow
corner before placement, data pins only), 2026-12-19:

- Before this pipeline (the lane with the two chained loop-table reads, commit 0ec856f): 195,311
  cells in the lane (2,412 more in the boundary registers), 275 macros, 2,252,800 macro bits;
  worst slack -1,132.6 ps, 10,044 failing end points. By end register: 5,977 in the loop tables
  and 1,490 in the distance first-level RAM's flops, from the build's walk registers through the
  entry and the address decode (worst -57.7 ps); 1,280 in the code-length store's flops, 384 in
  the build's counts and valid bits, from the bit buffer through the dynamic header decoder
  (worst -232.0 ps); 506 in the decoder's end record and saved state (worst -944.0 ps); 107 in
  the value stage registers (worst -342.6 ps); 44 more in the decoder and the bit reader; 256 in
  the bit buffer (worst -1,132.6 ps: bit buffer, first table read to 684 ps, offset multiplexer,
  second table read to 1,625 ps, 5-bit ripple add, step, consumption, the 256-bit shift's select
  buffers and multiplexers to 3,114 ps).
- The first attempt (parallel loop-table reads, the consumption split into an early and a late
  part with the whole 256-bit buffer shifted by the late part, the registers above): 321,916
  cells in the lane (2,412 in the boundary registers), 275 macros, 2,252,800 macro bits; worst
  slack -328.1 ps, 265 failing end points, all in the bit reader (256 bit-buffer flops, 9 of its
  bit count). Every other end point meets 2,000 ps (the decoder's state flops with 1.9 ps to
  spare). The worst path: bit buffer, the dynamic header decoder's code-length symbol match and
  result (to 1,394 ps), the decoder's error decision, which forced the consumption to zero, then
  the late shift, whose select lines reach 384 multiplexers each through five buffer levels
  (1,762 to 2,061 ps). The 126,605 cells more are mostly the 10 extra literal/length and 15
  extra distance read ports.
- This pipeline (the first attempt plus the window head register and the late-bit register
  of the bit reader, the loop's consumption gated without ``go``, no error gate on the
  consumption): 330,506 cells in the lane (2,412 in the boundary registers), 275 macros,
  2,252,800 macro bits; worst slack -112.0 ps, 57 failing end points: the framing parser's
  state (worst -112.0 ps), the bit count (-100.0 ps), the window head register (-66.6 ps) and
  two decoder flops (-4.6 ps), all from the window head through the decoder's step logic.
  The bit buffer register itself now has +218.0 ps, the value stage registers +430 ps.
- Then, against those 57 end points (section "Input: read beats to a bit window" and the
  symbol loop): the bit count kept as the buffer register's count ``vcnt_q`` (no adder after
  the late part), the late shift of the window head in two parts (the offset-0 code first,
  overlapping the selection of the second code), the loop's fit checks as 5-bit compares
  against ``bcnt - p`` formed beside the table reads, the trailer start registered before the
  framing parser, the consumptions of the loop, the stored-block copy and the other states
  joined by an OR, and the dynamic header's symbol match without a priority chain. Measured
  with the history in 16-byte rows (synthesis page, the inflate lane's paragraph): worst slack
  -558.0 ps, 580 failing end points, every one from the count register ``vcnt_q``: its
  subtraction of ``fine_q`` and the fit and bits-present compares (a carry chain), the step
  and the stored-block step's consumption, then the bit buffer's shift by ``cons_lb +
  fine_q`` and the window head's late shift; buffered, -889.8 ps (693), with the window head
  to the end record ``rec_q`` at -89.4 ps.
- Then, against those end points (rows "Bit buffer", "Bit count" and "End of decoding"
  above): the exact count ``bcnt_q`` and the flags of 48 and 28 bits present kept as
  registers, formed in the cycle before from the next count, so that no decision of the
  decoder, the framing parser or the dynamic header decoder starts with a subtraction; the
  buffer's late bits dropped by a shift by the register ``fine_q`` and the chunk placed by
  the register ``bcnt_q``, so that the only select of the bit buffer formed in the cycle is
  the stored-block step's whole bytes; the window head's late shift taken from the buffer
  before that byte shift (the stored-block copy has no late part, the other steps no early
  part); the end record's bit offset added after its capture registers. No cycle is added: a
  flag is what the compare of the count gave in the same cycle, and the end record is loaded
  in the same cycle as before. ``tb_ilane_rate_dynamic`` prints the same cycle counts (level 6
  text 65,536 bytes in 12,142 cycles, binary in 18,212 cycles; 4-bit literals 40,000 symbols
  in 19,993 cycles; matches 12,000 in 12,003 cycles), both configurations, and
  ``tb_ilane_rate_fixed`` and ``tb_ilane_rate_stored`` theirs (fixed text 15,650 cycles first to
  last beat, 6.28 B/cycle; literals 2.00; runs 13.76; stored 8,201 cycles, 15.98 B/cycle).
  Measured by unit synthesis (commit 24e92ab; synthesis page): 322,228 cells in the lane; raw
  worst slack -78.9 ps, 48 failing end points, all the window head to itself through the
  dynamic header decoder's code-length symbol match and consumption, then the late shift; the
  count register, its flags, the bit buffer, the input buffer and the lane's state meet
  2,000 ps. Buffered -253.0 ps, 62 failing end points, all from the window head (the head
  itself, decoder state flops, the count, the end record).
- Then, against those end points: the dynamic header decoder's code-length symbol in two
  cycles, the match and the take (section "Dynamic header"), so that the consumption, the
  store write, ``done`` and the error of a code-length symbol start at the header decoder's
  decision registers; the symbol match ends in those registers. One cycle more per
  code-length symbol; no other step changes. Measured by unit synthesis (commit b033aa0;
  synthesis page): 328,085 cells in the lane; raw worst slack +52.6 ps, no failing end
  point; buffered -138.6 ps, 52 failing end points, all from the window head through the
  symbol loop (the loop-table read, the selection and the consumption, the OR of the
  consumptions, the late shift; 48 in the head itself, 3 decoder flops at -79.2 ps and the
  end flag at -2.6 ps). No path through the header decoder's match is among them. The next
  cut: the loop's second code taken off the late shift (the window head shifted by each
  candidate's ``p + t`` beside the table reads, one selected by ``e0.t``); not built.

The dynamic header's take cycle (section "Dynamic header") adds one cycle per code-length symbol,
outside the symbol loop. Three of the changes above add a cycle of latency where there was none;
none changes a step or the cycle of a step of the symbol loop: the header decoder's store write (the
build reads its counts two cycles after the header decoder's ``done`` at the earliest, after the
last write), the table write (the build's ``done`` follows its last write by one cycle and the
decoder reads the tables from the cycle after ``done``), and the end record (read when the output
stage has its checksum result, at least 14 cycles after the ``END`` command).

Timing and rates
----------------

By construction, with the read port delivering at its full rate and the write port taking
every beat:

- Stored blocks: 16 bytes per cycle from the bit buffer through the copy engine to the write
  port, plus three cycles per block for the header, alignment and ``LEN``/``NLEN``.
- Huffman blocks: one loop step per cycle: two literals (both codes in the first level), one
  literal, or a length with its distance (both first-level codes), so literal runs decode at up
  to two literals and match runs at one match per cycle, sustained; a distance code longer than
  the first level makes the length a step of its own (the distance then takes the long-code
  path); a long code costs 3 cycles (``SYM``, ``L2``, ``L2W``), a no-code pattern or a step cut
  by the end of the source the drain of the value stages (2 cycles) plus 2. The copy engine spends
  ``ceil(length / 16)`` cycles on a match and one on each literal command, overlapped with the
  decoding of the next steps through the 4-entry command FIFO; the loop takes a step only with a
  FIFO entry free for it after the pushes still in the value stages.
- Dynamic block header and table build: see the build section (about 1,100 cycles per
  typical block); the fixed-code build once after reset and after each dynamic block that a
  fixed block follows.
- End of job: checksum result 14 cycles after the last beat, the running-checksum combine
  (stateful jobs), the write status after the last B response, the context save, then the
  result.

Measured on the unit bench (``tb_ilane_rate_dynamic``, ``tb_ilane_rate_fixed``,
``tb_ilane_rate_stored``, server configuration, read and write ports at full rate): dynamic
blocks of 4-bit literal codes 2.00 symbols (2.00 B) per cycle; dynamic blocks of matches of 3 to
6 bytes 1.00 match per cycle (4.50 B/cycle); zlib level 6 text 5.40 B/cycle, zlib level 6
binary 3.55 B/cycle (3.60 before the dynamic header's take cycle, below; 64 KiB each, first
to last output beat; 4.46 and 3.44 with the 9-bit
first level and the 7-cycle long-code path); fixed code: text 6.28, literals 2.00, runs
13.76 B/cycle; stored blocks 15.98 B/cycle. The top-level figure with both lanes busy and
200-cycle memory is below.

Throughput at the top: where the time went. ``tb_inflate_throughput`` measured 1.78 output
B/cycle per lane with the 9-bit first level. A probe of the lane's ports in that test (counts
per cycle of the job's ``RUN`` state, lane 1, 36,176 cycles) showed the read port not to be the
limit: a source beat was waiting for the lane (``rsp_valid`` and not ``rsp_ready``) in 96 % of
the cycles, the bit buffer held 183 bits on average, the command FIFO was empty or held one
command in 98 % of the cycles, and the write port never refused a beat; the decoder consumed
bits in only 52 % of the cycles. The stream (the test's text-and-binary mix, 2 KiB stretches
alternating, zlib level 6; 65,536 bytes in 32,299 and 32,675 for the two lanes) has flat
literal statistics: 2,155 of 13,815 and 2,099 of 13,969 literals have 10-bit codes, and each
took the 7-cycle long-code path. The unit bench
reproduces the figure with the same streams and a 200-cycle read latency (1.80 B/cycle job to
result). With the 10-bit first level and the 3-cycle long-code path the unit bench gives 3.31
and 3.29 B/cycle on those two streams at 200-cycle read latency, job to result (3.54 and 3.51
first to last output beat), and ``tb_inflate_throughput`` (server, fixed seed) 3.21 output
B/cycle per lane with both lanes busy (131,072 bytes in 20,409 cycles, first doorbell to last
record; the two jobs 3.26 and 3.22 B/cycle doorbell to record), against the requirements' 3.
Beside it in the same test, not checked: literals only 1.12 and matches only 2.05 B/cycle per
lane on 4 KiB jobs, where the job's fixed costs (descriptor fetch, read latency, table build,
record) weigh more.

With the pipeline of this page (section "Pipeline and timing"), measured again: the unit bench
(``AMP_ILANE_BUILD=... python3 -m pytest -n 2 dv/tests/units/ilane``, both configurations, 40
tests) passes on the first attempt and on this pipeline, and ``tb_ilane_rate_dynamic`` prints
the same cycle counts as before (level 6
text 65,536 bytes in 12,142 cycles, 5.40 B/cycle; binary in 18,212 cycles, 3.60 B/cycle;
4-bit literals 2.00 symbols per cycle; matches 1.00 per cycle), as the loop takes the same
step in every cycle. ``tb_inflate_throughput`` (server, run on the first attempt's RTL) printed
3.21 output B/cycle per lane (131,072 bytes in 20,411 cycles; the two jobs 20,106 and 20,386
cycles doorbell to record, 3.26 and 3.21 B/cycle), on a tree whose other units had changed
since the figure above. With the bit count as the buffer register's count, the two-part late
shift, the registered trailer start and the history in 16-byte rows (before the OR of the
consumptions and the header decoder's match without a priority chain), it prints 3.21 output
B/cycle per lane (131,072 bytes in 20,413 cycles), and the unit bench prints the same
``tb_ilane_rate_dynamic`` cycle counts.

LZ4 blocks (``tb_lz4_inflate``, read latency 200, one 32 KiB job of the text-and-binary mix
per lane, lz4 default mode, first doorbell to last record): bring-up 2.69 output B/cycle (32,768
bytes in 12,204 cycles, one lane; its 8 reads outstanding of 128 bytes in a 200-cycle round
trip bound the source read to about 5 B/cycle for all requesters, and the block is 64 % of its
input); server not yet measured. The 6 B/cycle target on the 512 KiB mix is not measured (far
history, known issues). With the LZ4 parser in the lane, run on bring-up only: the unit bench
(20 tests, passed), ``tb_lz4_inflate`` and the top-level inflate tests (``tb_inflate_zlib``,
``tb_inflate_gzip``, ``tb_inflate_errors``, ``tb_inflate_lanes``, ``tb_inflate_stateful``,
``tb_inflate_stateful_err``; passed); the server configuration was not run.
With the dynamic header's take cycle (section "Dynamic header", one cycle more per code-length
symbol): the unit bench (``python3 -m pytest -n 2 dv/tests/units/ilane/test_ilane.py``, both
configurations, 40 tests) passes, and ``tb_ilane_rate_dynamic`` prints, on both
configurations: level 6 text 65,536 bytes in 12,142 cycles, 5.40 B/cycle, as before (the
stream is one block of 11,411 symbols, and its header comes before the first output beat,
where the count starts); binary in 18,458 cycles, 3.55 B/cycle (246 cycles more: the header of
its later block); 4-bit literals 40,000 symbols in 19,993 cycles, 2.00 per cycle; matches
12,000 in 12,003 cycles, 1.00 per cycle. ``tb_inflate_throughput`` (server, fixed seed) prints
3.14 output B/cycle per lane with both lanes busy (131,072 bytes in 20,883 cycles; the two jobs
20,644 and 20,858 cycles doorbell to record, 3.17 and 3.14 B/cycle; 3.21 and 20,413 cycles
before), against the requirements' 3.

Limits of this release
----------------------

- Codes longer than the first level (10 bits literal/length, 6 bits distance) leave the loop
  for 3 cycles each: streams with many such codes decode more slowly.
- A job abort during a context restore, a history load or a context save takes effect when
  that restore, load or save has ended (all are bounded: at most 33,280 bytes).
- A job with a preset dictionary reads its source only after the history load (job control,
  "Read order"): its decoding starts one read latency later than with the source read beside
  the load (zlib: the two-byte read of FLG, the load, then the source again from its first
  byte); a first job whose source is one byte carries no dictionary on (the semantics page,
  "Preset dictionary").
- The history load's rate was stated from the construction, not yet measured.
- The unit bench does not drive ``job_abort_i``, ``halt`` or ``dbg`` (its wrapper holds them
  idle); abort, halt and debug reads are exercised only by top-level tests.
- Timing at 2,000 ps is met only in the raw view: the last unit synthesis (commit 0ceb6ea,
  before placement, under the present port constraints; synthesis page) gives +19.1 ps raw
  and -138.8 ps on 48 end points buffered, all the window head to itself through the symbol
  loop and the late shift.
- The 11 and 16 loop-table read ports cost about 126,000 cells (the lane grew from 195,311 to
  330,506 cells with the bit reader's registers).
- For ``OUTPUT_OVERFLOW`` and AXI errors ``bytes_consumed`` is the decoder's position when the
  job ended (the decoder runs ahead of the output by up to the command FIFO); the specification
  does not predict it.
- A read error is seen when the decoder needs bytes of the failing beat; a read error beyond the
  end of the stream is not reported once the stream has ended.
- A write error of the output stream that returns after ``CHECK`` cannot happen (``CHECK`` waits
  for the status); a save is made only after it.

Assertions (``dv/sva/ilane``)
-----------------------------

Checker ``amp_ilane_chk`` (``dv/sva/ilane/amp_ilane_chk.sv``), bound into every ``amp_ilane``
by ``amp_ilane_bind.sv`` (file list ``ilane.f``):

- handshakes: job, done, read command, read return (except in the abort cycle), write open,
  data and status hold valid and payload while valid and not ready;
- jobs: no job taken while one is in flight; ``done.valid`` only for the job in flight, with its
  tag, and only after the stream's write status was taken (or with no stream opened); at most
  one read command and one write open per job; ``rd.abort`` only while the job's read is
  unfinished; write data only inside the open stream; the status only after the close; write
  beats of at most 16 bytes;
- decoder commands: copy length 3..258 and distance 1..32768, literal commands of 1 to 16
  bytes, no push into a full command FIFO, FIFO level at most 4 (the common FIFO checker adds
  no pop when empty and level tracking);
- bit reader: count at most 256, consumption at most the count and at least its
  register-only lower bound, a chunk appended only when it fits, chunks of at most 16 bytes;
- copy engine: byte count at most 32768 and the history write position equal to it until it
  saturates; a copy beat generated only with a distance of 1 to the bytes produced (it reads
  written history only); recent-output indexes below 48 for every byte of a beat assembled from
  the recent register; output beats of at most 16 bytes; checksum packer level at most 64.

Cover points: a copy of length 258, a copy at distance 32768, a full 16-byte beat from the
recent register, an abort.

Checker ``amp_ilane_hload_chk`` (``dv/sva/ilane/amp_ilane_hload_chk.sv``, bound by
``amp_ilane_hload_bind.sv``, file list ``hload.f``), the history load: a context read of a
first job only with ``flag_dict`` and ``fmt`` raw or zlib, in ``LOAD``, once per job, of
``dict_len`` bytes at ``dict_addr`` without a gather list; a load started only in ``LOAD`` with
none open; the decoder's start pulse never while a load is open; the decoder and the context
unit never push in the same cycle, only history commands in ``LOAD`` and no decoder push there;
the Adler-32 result stable while done. Cover points: a load of 32,768 bytes, a load ended by a
read error, a zlib job with a dictionary and ``FDICT`` clear (no load).

Checker ``amp_ilane_lz4_chk`` (``dv/sva/ilane/amp_ilane_lz4_chk.sv``, bound into every
``amp_ilane_lz4`` by ``amp_ilane_lz4_bind.sv``, file list ``ilane.f``), the LZ4 parser:
consumption in whole bytes, at most the window, never an early and a late part together, none
while idle or after the end command; pushes only with room in the command FIFO; a copy command
only with a distance of 1 to 32,768 that is not above the bytes produced before it, and a length
of 3 to 258; literal commands of 1 to 16 bytes; only literal, copy and end commands, no command
after the end; while a copy is pending the only push is that copy (or the end command that
replaces it). Cover points: a part of a match longer than a copy command, a pending copy pushed
beside a token's parse, each LZ4 error code.
Checker ``amp_ilane_rdord_chk`` (``dv/sva/ilane/amp_ilane_rdord_chk.sv``, bound by
``amp_ilane_rdord_bind.sv``, file list ``rdord.f``), the read order of job control: the source
and context read ports are never busy together (busy: a command presented or the port not
idle), and a history load or a restore starts only with the source port idle. Cover points: a
zlib load after the FLG peek, a raw load, a restore. The lane checker's one-read-command rule
admits the peek: a zlib first job with a dictionary may take a second command after the first
(at most two bytes) has returned its last beat.

Checker ``amp_ilane_build_chk`` (``dv/sva/ilane/amp_ilane_build_chk.sv``, bound into every
``amp_ilane_build`` by ``amp_ilane_build_bind.sv``, file list ``ilane.f``), the code-length
store's read port: a code-length read (``len_re_i``, the context save) only while the builder is
idle (``idle_o``) and no build request is presented in the same cycle, so the read is served at
the index it asks. Cover point: a code-length read.

Two rules of the checkers above predate the history load and reject it: the context-port
checker's restore rules (a context read only for a job without ``flag_first``, inside its
record) and the lane checker's ``a_cmd_hist_restore`` (history commands only in ``RESTORE``,
as connected by ``amp_ilane_bind.sv``). Both are to cover the load: the first for jobs without
``flag_first`` only, the second with ``LOAD`` beside ``RESTORE``.
