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
          (fixed code source,        (L1 x 4 copies,                     | framing: amp_ilane_frame
           entry expander)            L2 per table)                      v
                                                        command FIFO (4 entries)
                                                                         v
                                   amp_ilane_copy (history 16 x 2048 x 8, recent 48 bytes)
                                                                         v 16 B beats
                                   amp_ilane_out --> wr (capacity cut), packer --> amp_seg_cks
   amp_ilane: job control, read command and abort, write open and status, result

Job control (``amp_ilane``)
---------------------------

States: ``IDLE`` (``job.ready`` high), ``START`` (read command and write open presented until
each is taken), ``RUN``, ``ABORT`` (one-cycle ``rd.abort`` when the job ended before the last
source beat was taken), ``WAIT`` (write status taken and ``rd.idle`` high), ``DONE``
(``done.valid`` until taken). A job without both ``flag_first`` and ``flag_last`` goes from
``IDLE`` to ``DONE`` with ``UNSUPPORTED`` / ``UNSUP_STATEFUL`` and all counts and the checksum
zero; it issues no read and opens no stream. Outside ``START`` and ``RUN`` the data path units
are held cleared (``clr``), so after any end, normal or error, the next job starts from a clean
state. The fixed-code table fill is not cleared.

Result priority when the job ends: write error (``AXI_WR_ERR`` with ``sts_resp``), output
overflow (``OUTPUT_OVERFLOW`` / ``OUTPUT_FULL``, bit offset 0), distance too far (detected in
the copy engine), checksum mismatch, ISIZE mismatch, then the decoder's verdict (``OK``, a data
error, ``UNSUPPORTED``, ``TRUNCATED`` or ``AXI_RD_ERR``). Stages after the first failing one are
discarded, so stream order decides between errors of the stream and the capacity.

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
  first, else ``TRUNCATED``.
- gzip: ID1, ID2, CM, reserved FLG bits (``BAD_GZIP_HDR`` at the offending byte), MTIME, XFL,
  OS, FEXTRA (XLEN and its bytes), FNAME, FCOMMENT, FHCRC. A bit-serial CRC-32 (8 bits per cycle)
  runs over the header bytes before HCRC; a mismatch of its low 16 bits gives ``GZIP_HCRC`` at
  the HCRC field.
- Trailer, after the final block and the alignment to a byte: zlib Adler-32 (big endian), gzip
  CRC-32 and ISIZE (little endian). The parser records the expected values and their bit
  offsets; the comparison happens in ``amp_ilane`` when the checksum engine has the output's
  values. A field cut off by the end of the source gives ``TRUNCATED``; for gzip a cut-off ISIZE
  still lets a CRC mismatch win, as the semantics page orders the checks.

Block decoder (``amp_ilane_dec``)
---------------------------------

Block header: 3 bits; ``BTYPE`` 11 ``BAD_BLOCK_TYPE`` and 10 ``UNSUP_DYN_BLOCK``, both at the
block's first bit. Stored: alignment, ``LEN`` and ``NLEN`` (``BAD_STORED_LEN`` at ``LEN``), then
the payload as literal commands of up to 16 bytes per cycle, as many as the buffer holds (a
payload cut by the end of the source writes the bytes before the cut, then ``TRUNCATED``). Fixed:
waits until the fixed code is in the tables, then runs the symbol loop.

Symbol loop. One Huffman code (literal/length or distance) with its extra bits is decoded per
cycle when its table entry is at hand. Table RAM reads take one cycle and no RAM output may feed
a RAM address in the same cycle, so the entry for the next code is prefetched: every cycle both
first-level tables are read at the current position plus each candidate offset ``{0, 7, 8, 9}``
(one RAM copy per candidate), with addresses taken from the registered bit window. In the next
cycle the entry of the copy whose offset equals the bits consumed is used; when the consumption
was 0 (stall) the offset-0 copy serves. A consumption not in the set (a distance code with
other than 2 to 4 extra bits, a length with more than 2 extra bits, a header) costs one cycle:
the offset-0 read of that cycle serves the next. A candidate read with fewer valid bits than
it indexes is not used unless the input has ended (then the zero bits beyond the source make
the entry's code length exceed the bits left, which is the ``TRUNCATED`` test).

Consequence for fixed blocks: literals are decoded at one per cycle; a match takes two to three
cycles (length code, distance code, and a replay when the distance's total length is outside
the candidates). The requirements ask one literal/length symbol with its distance per cycle;
this release does not reach it for matches (see Limits).

Entry (26 bits): kind (literal, length, end of block, bad symbol, link to second level,
distance), code length, extra bits, value (literal byte, length base, distance base, or
second-level base). A link entry sends the decoder to the second-level RAM at
``base + next bits`` (one read, two extra cycles); the fixed code never needs it.

Per step: truncation when the code length (plus extra bits) exceeds the bits left at the end
of the source; ``BAD_LITLEN_SYM`` / ``BAD_DIST_SYM`` at the symbol's first bit; a length stays in
a register until its distance is decoded; the copy command carries the distance symbol's bit
offset so that the copy engine can report ``DIST_TOO_FAR`` in stream order. The decoder stalls
(no consumption) while fewer than 28 bits are present and the source has not ended, and while
the command FIFO is full.

Lookup tables (``amp_ilane_lut``, ``amp_ilane_fill``)
------------------------------------------------------

First level literal/length: 512 entries (9 bits) x 4 copies; distance: 64 entries (6 bits) x 4
copies; second level 1024 entries per table. All are ``amp_ram_1r1w``; one write port per RAM,
the fill writes all copies of a first-level table in the same cycle. The fill path takes
``(table, symbol, code length, code)`` and writes the entry at every index whose low bits are
the bit-reversed code (one write per cycle). The fixed-code source feeds it the 288 literal/length
and 32 distance codes (576 writes) after reset; ``fix_valid`` then stays set (no dynamic table
overwrites the tables in this release), and a fixed block waits for it.

Copy engine (``amp_ilane_copy``)
--------------------------------

Commands: literal (1 to 16 bytes), copy (length 3..258, distance 1..32768, bit offset), end.
Stages:

- S1, beat generation: a copy is split into beats of up to 16 bytes; ``DIST_TOO_FAR`` when the
  distance exceeds the bytes produced (a saturating count, 32768 always allowed once reached)
  turns the command into an end beat. The history read is issued when the beat moves to S2.
- S2, assembly: distance of 48 or more: 16 history banks (byte wide, 2048 rows) read at the
  source address, rotated by its low 4 bits. Distance below 48: bytes from the recent-output
  register (the last 48 bytes, updated with each beat as it leaves S2); distances below 16
  replicate the pattern (byte ``i`` from distance ``d - (i mod d)``).
- S3, output register; the beat's bytes are written to the history banks in its first cycle
  there.

Hazard: when beat ``B`` reads the banks, beats ``B-1`` and ``B-2`` (at most 32 bytes) may not be
written yet; every source byte of a distance of 48 or more lies before them, and every byte
before ``B`` is in the recent-output register when ``B`` is assembled. The history RAM output
goes only to the S3 register (no RAM-to-RAM path).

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

- Stored blocks: 16 B/cycle from the bit buffer to the write port.
- Fixed blocks: one literal per cycle; a match in two to three decode cycles plus
  ``ceil(length / 16)`` copy cycles, overlapped through the command FIFO.
- Fixed table fill: 576 cycles once after reset.
- End of job: checksum result 14 cycles after the last beat, write status after the last B
  response, then the result.

Limits of this release
----------------------

- Dynamic blocks are not decoded (``UNSUP_DYN_BLOCK``); the second-level table path is built but
  not exercised by any fixed block.
- A length and its distance take two decode cycles, not one.
- For ``OUTPUT_OVERFLOW`` and AXI errors ``bytes_consumed`` is the decoder's position when the
  job ended (the decoder runs ahead of the output by up to the command FIFO); the specification
  does not predict it.
- A read error is seen when the decoder needs bytes of the failing beat; a read error beyond the
  end of the stream is not reported once the stream has ended.

Assertions (``dv/sva/ilane``)
-----------------------------

Checker ``amp_ilane_sva`` bound into ``amp_ilane``: job, done, read command and return, write
open, data and status handshakes stable while valid and not ready; ``job.ready`` only when idle;
copy commands with length 3..258 and distance 1..32768; beat byte counts at most 16; history
and recent-output positions in range; command FIFO level at most its depth; bit-buffer count at
most 256 and a chunk appended only when it fits.
