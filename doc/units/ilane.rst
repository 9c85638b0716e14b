Inflate lane and copy engine (ilane)
====================================

One ``amp_ilane`` runs one decompress job at a time: it reads the source through its read DMA
port, parses the zlib or gzip framing, decodes the Deflate blocks, rebuilds the output in the
copy engine, writes it through its write DMA port, checks the trailer and reports the result to
the queue manager. The top instantiates ``NUM_ILANES`` lanes. What a job produces and reports is
fixed by the decompression semantics page; this page describes how the lane does it.

Release scope: stored and fixed-Huffman blocks are decoded; a dynamic block completes with
``UNSUPPORTED`` / ``UNSUP_DYN_BLOCK``; stateless jobs only (``UNSUP_STATEFUL`` otherwise). The
lookup-table RAMs, their fill path and the symbol loop are the ones dynamic tables will use.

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
          amp_ilane_fill --writes--> amp_ilane_lut <--candidate reads-- amp_ilane_dec
          (fixed code source,        (L1: LL x 4, D x 17,                | framing: amp_ilane_frame
           entry expander)            L2 per table)                      v
                                                        command FIFO (4 entries)
                                                                         v
                                   amp_ilane_copy (history 16 x 2048 x 8, recent 48 bytes)
                                                                         v 16 B beats
                                   amp_ilane_out --> wr (capacity cut), packer --> amp_seg_cks
   amp_ilane: job control, read command and abort, write open and status, result

Job control (``amp_ilane``)
---------------------------

States: ``IDLE`` (``job.ready`` high), ``RUN``, ``ABORT``, ``WAIT``, ``DONE``. A job taken in
``IDLE`` with both ``flag_first`` and ``flag_last`` goes to ``RUN`` and raises a one-cycle start
pulse to the decoder and the output stage. In ``RUN`` the read command (``src_len`` bytes from
``src_addr``, gather flag and count passed on) and the write open (``dst_addr``, ``dst_cap``) are
presented until each is taken; each is presented once per job. ``RUN`` ends when the output stage
has its checksum result (``fin``): to ``ABORT`` when the read's last beat has not been taken yet,
nor in that cycle (one cycle of ``rd.abort``), else to ``WAIT``. The stream's one write status is
taken whenever it arrives in ``RUN``, ``ABORT`` or ``WAIT`` (it may come after the output stage has
been cleared, when the last B response is slow). ``WAIT`` ends when the write status has been
taken, ``rd.idle`` is high and the command FIFO is empty; ``DONE`` holds ``done.valid`` with the
registered result until ``done.ready``. A job without both flags goes from ``IDLE`` to ``DONE``
with ``UNSUPPORTED`` / ``UNSUP_STATEFUL`` and all counts and the checksum zero; it issues no read
and opens no stream. Outside ``RUN`` the data path units are held cleared (``clr``: the input
buffer takes and drops beats, the command FIFO drains, every control register returns to its reset
value), so after any end, normal or error, the next job starts from a clean state. The fixed-code
table fill is not cleared.

Result priority when the job ends: write error (``AXI_WR_ERR`` with ``sts_resp``), output
overflow (``OUTPUT_OVERFLOW`` / ``OUTPUT_FULL``, bit offset 0), distance too far (detected in
the copy engine), checksum mismatch, ISIZE mismatch, then the decoder's verdict (``OK``, a data
error, ``UNSUPPORTED``, ``TRUNCATED`` or ``AXI_RD_ERR``). The output stage ends at the first
end-of-output event in stream order (the copy engine's end beat, or the beat that passes the
capacity) and ignores later beats, so stream order decides between errors of the stream and the
capacity. For ``AXI_WR_ERR``, ``OUTPUT_OVERFLOW`` and ``AXI_RD_ERR``, ``bytes_consumed`` is the
decoder's byte position when the output ended; for ``DIST_TOO_FAR`` and the trailer mismatches
it is the error's bit offset divided by 8.

Input: read beats to a bit window
---------------------------------

``amp_ilane_inbuf`` holds one read beat and hands it on as 16-byte chunks (two per 32-byte beat,
so a beat every second cycle sustains 16 B/cycle). Bytes at and above the valid count are zeroed.
An error beat becomes a chunk with no bytes, ``last`` and the error flag.

``amp_ilane_bitrd`` keeps a 256-bit buffer whose bit 0 is the next unread bit of the source, the
count of valid bits and the bit position of bit 0 in the source. Each cycle the decoder consumes
0 to 128 bits and a chunk is appended behind the valid bits when it fits after the consumption
known from registers (``cons_lb``: the stored-block step); the append is computed from registers
(buffer OR chunk shifted by the count, 384 bits) and the late consumption amount only drives the
final right shift. There is no bubble between chunks: a stored block moves 128 bits per cycle
while a chunk of 128 bits arrives per cycle. ``end`` is set when the chunk with ``last`` was
appended; then no further bits will come and a missing bit is ``TRUNCATED`` (or ``AXI_RD_ERR``
when the read ended with an error). The position register lags one cycle behind the consumption
(it is the sum of two registers where it is used), keeping the 36-bit add off the symbol loop.

Framing (``amp_ilane_frame``)
-----------------------------

Byte-serial parser under the decoder's control, one byte per cycle:

- zlib: with 16 bits present, CM, CINFO, FCHECK (``BAD_ZLIB_HDR`` at 0) and FDICT
  (``UNSUP_FDICT`` at 8); with only byte 0 at the end of the source, CM and CINFO are checked
  first, else ``TRUNCATED``. FCHECK: ``CMF * 256 + FLG`` (CMF the first byte) is a multiple of
  31 when the sum of its 5-bit digits (``2^5 = 1 mod 31``), folded once more, is 0 or 31; no
  divider.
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
  semantics page orders the checks.

Block decoder (``amp_ilane_dec``)
---------------------------------

Block header: 3 bits; ``BTYPE`` 11 ``BAD_BLOCK_TYPE`` and 10 ``UNSUP_DYN_BLOCK``, both at the
block's first bit. Stored: alignment, ``LEN`` and ``NLEN`` (``BAD_STORED_LEN`` at ``LEN``), then
the payload as literal commands of up to 16 bytes per cycle, as many as the buffer holds (a
payload cut by the end of the source writes the bytes before the cut, then ``TRUNCATED``). Fixed:
waits until the fixed code is in the tables, then runs the symbol loop.

Symbol loop. One literal, one length with its distance, one lone length or distance, or the
end of block is decoded per cycle when its table entry is at hand. Table RAM reads take one
cycle and no RAM output may feed a RAM address in the same cycle, so the entries for the next
step are prefetched from the registered bit window: every cycle the literal/length first-level
table is read at the current position plus each offset ``{0, 7, 8, 9}`` (one RAM copy per
offset) and the distance first-level table at ``{0, 7, 8, ..., 22}`` (17 copies). In the next
cycle the literal/length entry of the copy whose offset equals the bits consumed is used
(``esel``); when the consumption was 0 (stall) the offset-0 copy serves. A candidate read with
fewer valid bits than it indexes is not used unless the input has ended (then the zero bits
beyond the source make the entry's code length exceed the bits left, which is the
``TRUNCATED`` test).

Length and distance in one step. When the entry is a length, its distance code starts at the
length entry's read offset plus the length's code and extra bits (7 to 13 bits for the fixed
code, so 7 to 22 bits from the position at which the entries were read); the distance copy
read at that offset holds the distance entry. If that offset is one of the distance copies,
its bits were present at the read, the entry is a distance, and the whole pair (at most 31
bits) is in the window, the step consumes the length code, its extra bits, the distance code
and its extra bits and pushes one copy command (length, distance, and the distance symbol's
bit offset). Otherwise the length is consumed alone and the distance follows in a step of its
own, taking the distance copy whose offset equals the bits consumed (this is also how a bad
distance symbol, a truncated distance or a dynamic code too long for the pair is handled, so
errors keep their order and offsets). A consumption that is not a prefetch offset of the table
needed next costs one cycle: the offset-0 read of that cycle serves the next step. A pair
consumes 12 to 31 bits, never a literal/length offset, so every match is followed by one such
cycle.

Consequence for fixed blocks: one literal per cycle; a match in two cycles (the pair step and
the following re-read), independent of its length and distance. The requirements' one
literal/length symbol with its distance per cycle holds for the pair step itself; the cycle
after it is lost (see Limits).

Entry (26 bits): kind (literal, length, end of block, bad symbol, link to second level,
distance), code length, extra bits, value (literal byte, length base, distance base, or
second-level base). A link entry sends the decoder to the second-level RAM at
``base + next bits`` (one read, two extra cycles); the fixed code never needs it.

Per step: truncation when the code length (plus extra bits) exceeds the bits left at the end
of the source; ``BAD_LITLEN_SYM`` / ``BAD_DIST_SYM`` at the symbol's first bit; a lone length
stays in a register until its distance is decoded; the copy command carries the distance
symbol's bit offset so that the copy engine can report ``DIST_TOO_FAR`` in stream order. The
decoder stalls (no consumption) while fewer than 28 bits are present and the source has not
ended, and while the command FIFO is full.

Lookup tables (``amp_ilane_lut``, ``amp_ilane_fill``)
------------------------------------------------------

First level literal/length: 512 entries (9 bits) x 4 copies; distance: 64 entries (6 bits) x 17
copies (1,664 bits each, below the wrapper's macro threshold); second level 1024 entries per
table. All are ``amp_ram_1r1w``; one write port per RAM,
the fill writes all copies of a first-level table in the same cycle. The fill path takes
``(table, symbol, code length, code)`` and writes the entry at every index whose low bits are
the bit-reversed code (one write per cycle). The fixed-code source feeds it the 288 literal/length
and 32 distance codes (576 writes) after reset; ``fix_valid`` then stays set (no dynamic table
overwrites the tables in this release), and a fixed block waits for it.

Copy engine (``amp_ilane_copy``)
--------------------------------

Commands: literal (1 to 16 bytes), copy (length 3..258, distance 1..32768, bit offset), end.
One beat of up to 16 bytes per cycle through three registered stages:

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
- S2, assembly: literal bytes from the command; distance of 48 or more: 16 history banks (byte
  wide, 2048 rows, ``amp_ram_1r1w``) read at the source address ``a0 = position - d``, bank
  ``b`` at row ``(a0 + ((b - a0) mod 16)) / 16``, and the 16 bank outputs rotated by ``a0 mod
  16``; distance below 48: one 48-to-1 byte multiplexer per output byte on the recent-output
  register (the last 48 output bytes, updated with each beat as it leaves S2).
- S3, output register; the beat's bytes are written to the history banks in its first cycle
  there (bank ``b`` takes byte ``(b - position) mod 16`` when it is inside the beat).

Hazard: when beat ``B`` reads the banks (cycle of S1 to S2), beat ``B-1`` is in S2 and beat
``B-2`` is in its first S3 cycle, writing (a read in the cycle of the write returns the old
byte), so up to 32 bytes before ``B`` are not yet in the banks. Every source byte of a distance
of 48 or more lies before them. The recent-output register holds every byte before ``B`` when
``B`` is assembled, so distances 1 to 47 never wait for a write: this is the read-after-write
bypass. A copy whose length exceeds its distance reads bytes of its own earlier beats in the
same way. The history RAM output goes only to the S3 register (no RAM-to-RAM path).

Output (``amp_ilane_out``) and checksum
---------------------------------------

Beats go to the write DMA unchanged (``dat_nbytes`` up to 16) until the capacity: a beat that
passes ``dst_cap`` is cut at it, closes the stream and ends the job with ``OUTPUT_OVERFLOW``.
The end beat closes the stream (zero bytes, ``dat_last``). The same bytes go to a 64-byte packer
that hands 32-byte beats to ``amp_seg_cks`` (one context, ``DATA_BYTES = 32``): that engine takes a
lane's beat every second cycle, which is 16 B/cycle, the lane's rate. The last beat flushes the
packer; CRC-32, Adler-32 and the byte count come 14 cycles after it.

Timing and rates
----------------

By construction, with the read port delivering at its full rate and the write port taking
every beat:

- Stored blocks: 16 bytes per cycle from the bit buffer through the copy engine to the write
  port, plus three cycles per block for the header, alignment and ``LEN``/``NLEN``.
- Fixed blocks: one literal per decode cycle (one byte per cycle for literal runs); a match in
  two decode cycles (the length-and-distance step and the re-read after it). The copy engine
  spends ``ceil(length / 16)`` cycles on the match, overlapped with the decoding of the next
  symbols through the 4-entry command FIFO. Literal-heavy streams therefore run near one byte
  per cycle, match-heavy ones up to the copy engine's 16 bytes per cycle.
- Fixed table fill: 576 cycles once after reset; a fixed block that starts earlier waits.
- End of job: checksum result 14 cycles after the last beat, write status after the last B
  response, then the result.

Limits of this release
----------------------

- Dynamic blocks are not decoded (``UNSUP_DYN_BLOCK``); the second-level table path is built but
  not exercised by any fixed block.
- A match costs two decode cycles: the length-and-distance step, then one cycle in which the
  next literal/length entry is read at the new position (no prefetch offset covers the 12 to
  31 bits a pair consumes). Literals decode at one per cycle. The requirements' rate of one
  literal/length symbol with its distance per cycle is therefore reached by the pair step but
  not sustained across consecutive matches.
- For ``OUTPUT_OVERFLOW`` and AXI errors ``bytes_consumed`` is the decoder's position when the
  job ended (the decoder runs ahead of the output by up to the command FIFO); the specification
  does not predict it.
- A read error is seen when the decoder needs bytes of the failing beat; a read error beyond the
  end of the stream is not reported once the stream has ended.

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
