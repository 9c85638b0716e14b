Descriptor and completion record formats
========================================

All structures are little-endian: byte ``i`` of a structure holds its bits ``[8i+7:8i]``, and a
multi-byte field has its least significant byte at its lowest address. The RTL declarations are
``amp_pkg::desc_t``, ``amp_pkg::gather_entry_t`` and ``amp_pkg::cmpl_t``.

Descriptor (64 bytes)
---------------------

A queue's ring holds 64-byte descriptors at ``ring_base + 64 * index``.

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - bytes
     - field
     - meaning
   * - 0..3
     - ``ctrl``
     - control word, below
   * - 4..7
     - ``job_id``
     - software's job identifier, returned in the record
   * - 8..15
     - ``src_addr``
     - source address, or gather list address when ``flag_gather``; bits 63:48 zero
   * - 16..23
     - ``dst_addr``
     - destination address; bits 63:48 zero
   * - 24..27
     - ``src_len``
     - source length in bytes
   * - 28..31
     - ``dst_cap``
     - destination capacity in bytes; nothing is written at or beyond ``dst_addr + dst_cap``
   * - 32..39
     - ``cmpl_addr``
     - address of the 64-byte completion record, any byte alignment (a record that crosses
       a 4 KiB boundary is written as two bursts); bits 63:48 zero
   * - 40..47
     - ``ctx_addr``
     - context record address (stateful decompress: jobs without both ``flag_first`` and
       ``flag_last``); bits 63:48 zero
   * - 48..51
     - ``prime``
     - dictionary prime of compress segments, 0..32768 bytes
   * - 52..53
     - ``gather_cnt``
     - number of 16-byte gather list entries
   * - 54..55
     - ``dict_len``
     - preset dictionary length in bytes, 1..32768 (``flag_dict``; else zero)
   * - 56..63
     - ``dict_addr``
     - preset dictionary address (``flag_dict``; else zero); bits 63:48 zero

Control word (bytes 0..3):

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - bits
     - field
     - values
   * - 3:0
     - ``opcode``
     - 0 NOP, 1 COMPRESS, 2 DECOMPRESS
   * - 5:4
     - ``fmt``
     - low bits of the format code; with ``fmt_hi`` (bit 13): 0 raw Deflate, 1 zlib, 2 gzip,
       3 LZ4 block (*LZ4 and Zstandard jobs*), 4 Zstandard frames (decompress only); 5 to 7
       are invalid
   * - 7:6
     - ``level``
     - 0 fast (greedy), 1 default (one-position lazy), 2 best (eight-slot hash chains,
       two-position lazy)
   * - 9:8
     - ``huff``
     - 0 fixed, 1 dynamic, 2 auto
   * - 12:10
     - ``lanes``
     - 0 auto, 1, 2 or 4 lanes
   * - 13
     - ``fmt_hi``
     - high bit of the format code (with ``fmt``)
   * - 15:14
     - reserved
     - zero
   * - 16
     - ``flag_first``
     - first job of a stream (decompress)
   * - 17
     - ``flag_last``
     - last job of a stream (decompress)
   * - 18
     - ``flag_irq``
     - issue the queue's MSI write after the record (when the queue's MSI is enabled)
   * - 19
     - ``flag_gather``
     - ``src_addr`` points to a gather list
   * - 20
     - ``flag_dict``
     - the job names a preset dictionary at ``dict_addr``, ``dict_len`` bytes (*Preset
       dictionaries*)
   * - 31:21
     - reserved
     - zero

Gather list entry (16 bytes): bytes 0..7 address (bits 63:48 zero), bytes 8..11 length,
bytes 12..15 reserved. The source is the concatenation of the entries' bytes, ``src_len`` bytes
in all; entries may have any alignment and length, including zero.

Descriptor validation
---------------------

The queue manager checks each descriptor before dispatch. The first failing check, in this
order, completes the job with status ``INVALID_DESC`` and its error code, without any data
access:

1. ``opcode`` is 0, 1 or 2, else ``BAD_OPCODE``. A NOP checks nothing else.
2. The reserved fields are zero, else ``RSVD_NONZERO``; without ``flag_dict``, ``dict_len``
   and ``dict_addr`` count as reserved.
3. Bits 63:48 of ``src_addr``, ``dst_addr`` and ``cmpl_addr`` (and of ``ctx_addr`` for
   DECOMPRESS, the only opcode that uses it, and of ``dict_addr`` with ``flag_dict``) are zero,
   else ``BAD_ADDRESS``.
4. The format code ``{fmt_hi, fmt}`` is at most 4, and 4 (Zstandard) only with DECOMPRESS,
   else ``BAD_FORMAT``. A format that the build does not yet decode or encode ends the same
   way (*LZ4 and Zstandard jobs*). This release builds raw Deflate, zlib and gzip in both
   directions and LZ4 DECOMPRESS only: LZ4 COMPRESS (no LZ4 encoder) and every Zstandard job
   (no Zstandard decoder) are ``BAD_FORMAT``.
5. COMPRESS: ``level`` at most 2, else ``BAD_LEVEL``.
6. COMPRESS: ``huff`` at most 2, else ``BAD_HUFF``.
7. COMPRESS: ``lanes`` is 0, 1, 2 or 4, else ``BAD_LANES``.
8. COMPRESS: ``prime`` at most 32768, else ``BAD_PRIME``.
9. ``flag_gather`` with ``gather_cnt = 0`` and ``src_len != 0``: ``BAD_GATHER``.
10. ``flag_dict`` with ``fmt`` gzip (which has no field for a dictionary): ``DICT_GZIP``.
11. ``flag_dict`` with ``dict_len`` 0 or above 32768, or with DECOMPRESS and ``flag_first``
    clear (a dictionary starts a stream): ``BAD_DICT``.
12. LZ4 (format 3): ``flag_dict``; or ``flag_first`` or ``flag_last`` clear (a stateful
    stream); or, for COMPRESS, ``lanes`` other than 0 or 1, ``prime`` not zero or ``huff`` not
    0 (its default): ``LZ4_OPTION``.
13. Zstandard (format 4): ``flag_dict``, or ``flag_first`` or ``flag_last`` clear:
    ``ZSTD_OPTION``.

Fields that an opcode does not use are not checked. A record is written for an invalid
descriptor at its ``cmpl_addr`` (which therefore must be a valid address); when the failing
check is ``BAD_ADDRESS`` on ``cmpl_addr`` itself, the record goes to its low 48 bits.

Preset dictionaries
-------------------

A COMPRESS or DECOMPRESS job with ``flag_dict`` names a preset dictionary D: the ``dict_len``
bytes (1 to 32768) at ``dict_addr``, read like the source (any alignment). D is history before
the job's first byte: it is never written to the destination and does not count in
``bytes_consumed``, ``bytes_produced``, the record's checksum or the gzip/zlib trailer. A read
error on D ends the job with ``AXI_RD_ERR`` as a source read does.

Compress:

- Segment 0 is primed with all of D (its prime is ``dict_len`` bytes, whatever the
  descriptor's ``prime``), so its matches may reach into D. A later segment starting at source
  offset ``s`` is primed with the last ``min(prime, s + dict_len)`` bytes of D followed by
  source bytes 0 .. ``s`` - 1: its prime reaches into D's tail where ``prime`` exceeds ``s``.
  Priming, the match rules (distance at most 32768, matches only against primed or earlier
  bytes of the segment) and the block rules are otherwise those of the compression page.
- zlib: FLG has FDICT set, followed by DICTID, the Adler-32 of D, most significant byte first
  (RFC 1950); FCHECK makes CMF x 256 + FLG a multiple of 31. Raw Deflate carries nothing of D.
  gzip cannot carry a dictionary (validation, ``DICT_GZIP``).

Decompress (a job with ``flag_first``; validation, ``BAD_DICT``):

- Raw Deflate: D is loaded into the history before the first block, so that distances may
  reach back over the job's output into D; a distance beyond output plus ``dict_len`` is
  ``DIST_TOO_FAR``.
- zlib with FDICT set: the DICTID is read; without ``flag_dict`` the job ends with
  ``DATA_ERR`` / ``DICT_MISSING``; with a DICTID other than the Adler-32 of D with ``DATA_ERR``
  / ``DICT_MISMATCH``; both with ``err_bit_offset`` 16 (DICTID's first bit). Otherwise D is
  loaded into the history before the first block, as for raw Deflate.
- zlib with FDICT clear: D is not used (zlib asks for a dictionary only when FDICT is set); the
  job runs as without ``flag_dict``.
- A stateful stream's context record holds the history as it stands, D included where the
  window still reaches it, for the stream's later jobs.

LZ4 and Zstandard jobs
----------------------

Formats of the next release, decided here so that the model, the RTL and the tests share one
definition; each section of the unit pages that builds them refers to this one.

- LZ4 (format 3), both directions: the LZ4 block format ("LZ4 Block Format Description"), raw
  blocks with no frame and no size prefix. A job is a whole block: ``flag_first`` and
  ``flag_last`` set, no dictionary. Compress runs a job whole on one lane (``lanes`` 0 or 1,
  no prime); the record's ``checksum`` is the CRC-32 of the input. Decompress accepts offsets
  1 to 65,535; a match that reaches before the job's first output byte is ``LZ4_OFFSET_FAR``;
  the record's ``checksum`` is the CRC-32 of the output. The inflate lane page (*LZ4 decoder*)
  lists each error's condition and the field whose first bit ``err_bit_offset`` gives: the
  offset field for ``LZ4_OFFSET_ZERO`` and ``LZ4_OFFSET_FAR``; for ``LZ4_TRUNCATED`` the field
  the source ends in (the literal run, the offset, a missing length byte; 0 for an empty
  source); the end of the source for ``LZ4_END_RULE`` (the source ends after a match: end
  condition 1 of the block format; conditions 2 and 3 are not checked, as decoding can go on);
  the length byte that passes ``2^24 - 1`` for ``LZ4_LENGTH``. On a data error
  ``bytes_consumed`` is the position of the failing sequence's token, and the literals and
  copies before the failing field (for a cut literal run, the literals present) are written
  and counted in ``bytes_produced``. In this release an offset above 32,768 that does not reach before the
  output (it needs far history, not built) ends the job with ``UNSUPPORTED`` /
  ``LZ4_OFFSET_FAR`` at the offset field.
- Zstandard (format 4), decompress only: one or more frames ("Zstandard Compression Format"),
  skippable frames skipped, dictionary ID zero only, ``Window_Size`` up to 8 MiB. The
  record's ``checksum`` is the low 32 bits of the XXH64 of the output (over all frames, seed
  0); a frame's own content checksum, where present, is checked against its frame's output.
- Both: ``err_bit_offset`` is the bit offset in the source of the first bit of the field that
  is bad; ``bytes_consumed`` counts the source bytes read up to the end of the last complete
  block or sequence; output past ``dst_cap`` ends the job with ``OUTPUT_OVERFLOW`` as for
  Deflate.

Zstandard errors and offsets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A Zstandard job (format 4) decodes its source as a sequence of frames ("Zstandard Compression
Format", sections "Zstandard frames", "Skippable frames", "Blocks", "Compressed Blocks",
"Sequence Execution", "Entropy Encoding"). The reference model is ``dv/model/ampmodel/zstd.py``
(with ``zstd_fse.py`` and ``xxh64.py``); its self-tests are ``dv/model/tests/test_model_zstd.py``.

Scope. The source holds one or more frames back to back, each a Zstandard frame (magic
``0xFD2FB528``) or a skippable frame (magic ``0x184D2A50`` to ``0x184D2A5F``, a 4-byte size,
that many bytes, skipped; it produces no output). An empty source, or bytes after the last
frame that do not start another frame, are errors (below). Each frame starts afresh: its
repeat offsets are 1, 4 and 8, and it has no Huffman table and no FSE tables for
``Treeless_Literals_Block`` and ``Repeat_Mode`` until one of its own blocks defines them; a
match reaches only into its own frame's output. ``Window_Size`` is given by the window
descriptor, or, with ``Single_Segment_flag``, is ``Frame_Content_Size``; ``Block_Maximum_Size``
is the smaller of ``Window_Size`` and 128 KiB and limits both a block's ``Block_Size`` and its
decoded size. Offset codes up to 31 are accepted in tables; the offsets they give are bounded
by the window (below). Blocks are raw, RLE or compressed; literals raw, RLE, Huffman-coded
with a direct or an FSE-coded weight description, or treeless (the frame's last Huffman
table), in one or four streams; the sequence tables of literal lengths, offsets and match
lengths are predefined, RLE, FSE-coded or repeated. The ``Unused_bit`` of the frame header
descriptor is not interpreted.

Bit offsets. ``err_bit_offset`` counts from bit 0 of the job's first source byte: bit ``b``
(0 = least significant) of source byte ``n`` is offset ``8n + b``. A field read forward is
reported at its own first (least significant) bit. A backward bitstream (a Huffman literals
stream, the FSE-coded Huffman weights, the sequences bitstream) is reported at its first
bit, ``8 x`` the source offset of its lowest byte, whatever was wrong inside it; a stream's
lowest byte is the one that ends its reading.

Order. The decoder reads fields in stream order, and the first field found bad ends the job
with status ``DATA_ERR`` and its code; no later condition is looked at. Within a compressed
block the order is: literals section header (``Regenerated_Size``, ``Compressed_Size``, the
four streams' literal count); Huffman tree description; the literals streams,
one after another, each decoded for its literal count and then checked for its end; sequences
section header; ``Symbol_Compression_Modes``; the tables in the order literal lengths,
offsets, match lengths; then sequence by sequence: its extra bits and state updates, then its
execution (literal count, block size, capacity for the literals; offset, block size, capacity
for the match); after the last sequence the bitstream's end; then the literals left after the
last sequence, which are output (leftover literals are not an error). At a frame's end:
content size, then content checksum. Output past ``dst_cap`` is found when a block, a
literal run or a match would write it; it ends the job with ``OUTPUT_OVERFLOW`` /
``OUTPUT_FULL``, offset 0, exactly ``dst_cap`` bytes written (as for Deflate) and
``bytes_consumed`` not defined.

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - code
     - condition
     - ``err_bit_offset``
   * - ``ZSTD_MAGIC`` (0x60)
     - a frame's first four bytes are neither Zstandard's magic nor a skippable frame's
     - the magic's first bit
   * - ``ZSTD_RESERVED`` (0x61)
     - ``Reserved_bit`` (bit 3) of the frame header descriptor set; ``Block_Type`` 3;
       bits 1:0 of ``Symbol_Compression_Modes`` not zero (the literals section header has no
       reserved values)
     - the bit itself (descriptor bit 3); ``Block_Type``'s first bit (header bit 1); the
       modes byte's bit 0
   * - ``ZSTD_DICT_ID`` (0x62)
     - ``Dictionary_ID`` present and not zero (a zero ID is no dictionary)
     - the field's first bit
   * - ``ZSTD_WINDOW`` (0x63)
     - ``Window_Size`` above 8 MiB (8,388,608): from the window descriptor, or
       ``Frame_Content_Size`` above 8 MiB with ``Single_Segment_flag``
     - the window descriptor's first bit, or the content size field's
   * - ``ZSTD_BLOCK_SIZE`` (0x64)
     - ``Block_Size`` above ``Block_Maximum_Size``; a literals ``Regenerated_Size`` above it;
       a compressed block whose decoded size would pass it; a section of a compressed block
       that does not fit in ``Block_Size`` (literals section header, raw or RLE literals,
       sequences section header, an RLE symbol of a table), or bytes left after a sequences
       section of zero sequences; a literals ``Compressed_Size`` past the block's end
     - ``Block_Size``'s first bit (block header bit 3); for ``Regenerated_Size`` and
       ``Compressed_Size``, that field's first bit
   * - ``ZSTD_FSE`` (0x65)
     - an FSE table description (of a sequence table, or of Huffman weights) with
       ``Accuracy_Log`` above its limit (literal and match lengths 9, offsets 8, weights 6),
       probabilities that do not sum to ``1 << Accuracy_Log`` by the last symbol of the
       table's alphabet (a probability above it, a description running past its section),
       or fewer than two symbols of nonzero probability; an RLE symbol above the alphabet;
       ``Repeat_Mode`` with no table before it in the frame. The alphabets end at 35
       (literal lengths), 31 (offsets), 52 (match lengths) and 11 (Huffman weights)
     - the description's first bit (its ``Accuracy_Log``); the RLE byte's; for
       ``Repeat_Mode``, the first bit of that table's 2-bit mode field
   * - ``ZSTD_HUFFMAN`` (0x66)
     - a Huffman tree description past the literals' ``Compressed_Size`` (or an FSE-coded
       one of size 0); more than 255 weights; a weight above 11; weights all zero; a sum
       that no last weight completes to a power of 2; a tree deeper than 11 bits; fewer
       than two symbols or no weight 1; a treeless literals block with no Huffman table in
       the frame; four streams for fewer than 6 literals (the reference library's limit;
       the format document gives none, and below 6 the fourth stream's count, the size less
       three times ``(size + 3) / 4``, may be negative)
     - the description's first bit (its header byte); for treeless literals and four
       streams of too few literals, the literals section header's first bit
   * - ``ZSTD_BITSTREAM`` (0x67)
     - a backward bitstream that is empty or whose last byte is zero (no final 1-bit); a read
       past its start (initial states, extra bits, state updates, Huffman codes; for the
       FSE-coded weights only the two initial states, as their end is a read past the start);
       bits left unread after a literals stream's last literal or after the last sequence; a
       four-stream jump table past the literals or naming streams past them
     - the stream's first bit; the jump table's first bit
   * - ``ZSTD_OFFSET`` (0x68)
     - an offset of zero (``Repeated_Offset1 - 1`` with literals length 0 and offset value
       3); an offset above ``Window_Size`` (an offset equal to it is accepted); an offset
       above the frame's output so far (literals of the sequence included)
     - the sequences bitstream's first bit
   * - ``ZSTD_LIT_COUNT`` (0x69)
     - a sequence's literals length above the literals the section has left
     - the sequences bitstream's first bit
   * - ``ZSTD_CONTENT_SIZE`` (0x6A)
     - ``Frame_Content_Size`` present and other than the frame's output, checked after the
       frame's last block
     - the content size field's first bit
   * - ``ZSTD_CHECKSUM`` (0x6B)
     - the frame's ``Content_Checksum`` other than the low 32 bits of the XXH64 (seed 0) of
       the frame's output
     - the checksum field's first bit
   * - ``TRUNCATED`` (0x39)
     - the source ends inside a frame: a magic, a frame header field, a block header, a
       block's content (checked from the block header before the content is decoded), a
       content checksum, a skippable frame's size or content; an empty source
     - ``8 x src_len`` (the first bit past the source)

Record of a failing job (``DATA_ERR``): ``bytes_consumed`` is the source offset just past the
last complete unit: a frame header, a block, a content checksum or a skippable frame (for
``ZSTD_CHECKSUM``, the end of the last block, before the checksum field);
``bytes_produced`` counts the output of the complete blocks before the failing one (for
``ZSTD_CONTENT_SIZE`` and ``ZSTD_CHECKSUM``, all of the frame's output) and ``checksum`` is
the low 32 bits of the XXH64 of those bytes; destination bytes past ``bytes_produced`` (up to
``dst_cap``) are not defined. A job that completes with ``OK`` has consumed all of
``src_len``.

The error code table's "literals left over" does not arise: literals left after a block's
last sequence are the block's last output ("Sequence Execution"); only missing literals are
``ZSTD_LIT_COUNT``. The window limit is this design's: the ``zstandard`` package's streaming
decoder keeps more than the window and accepts an offset past it within the frame's output,
which this decoder rejects.

Completion record (64 bytes)
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - bytes
     - field
     - meaning
   * - 0
     - ``status``
     - status code, below
   * - 1
     - ``err``
     - error code, below
   * - 2
     - ``qid``
     - queue number
   * - 3
     - ``done``
     - bit 7 (bit 31 of the word) is 1 in every written record; bits 6:0 zero
   * - 4..7
     - ``job_id``
     - from the descriptor
   * - 8..11
     - ``bytes_consumed``
     - source bytes consumed
   * - 12..15
     - ``bytes_produced``
     - destination bytes written
   * - 16..19
     - ``checksum``
     - of the uncompressed data: Adler-32 for zlib, CRC-32 for raw and gzip; 0 for NOP
   * - 20..21
     - ``desc_index``
     - ring index of the descriptor
   * - 22..23
     - reserved
     - zero
   * - 24..31
     - ``err_bit_offset``
     - bit offset in the source of the first bad symbol (decompress errors), else 0
   * - 32..39
     - ``start_cycle``
     - core cycle counter when the descriptor entered the descriptor cache
   * - 40..47
     - ``end_cycle``
     - core cycle counter when the record write was issued
   * - 48..63
     - reserved
     - zero

Status codes
------------

.. list-table::
   :header-rows: 1
   :widths: 10 25 65

   * - code
     - name
     - meaning
   * - 0x00
     - ``OK``
     - the job completed
   * - 0x01
     - ``INVALID_DESC``
     - a validation check failed
   * - 0x02
     - ``UNSUPPORTED``
     - a feature that this release does not build
   * - 0x03
     - ``AXI_RD_ERR``
     - a source read returned SLVERR or DECERR
   * - 0x04
     - ``AXI_WR_ERR``
     - a destination write returned SLVERR or DECERR
   * - 0x05
     - ``OUTPUT_OVERFLOW``
     - the output did not fit ``dst_cap``
   * - 0x06
     - ``ABORTED``
     - the queue was aborted (register map, "Abort")
   * - 0x07
     - ``DATA_ERR``
     - the compressed input is invalid (decompress)

Error codes
-----------

.. list-table::
   :header-rows: 1
   :widths: 10 25 65

   * - code
     - name
     - meaning
   * - 0x00
     - ``NONE``
     -
   * - 0x01 .. 0x0B
     - ``BAD_OPCODE``, ``BAD_FORMAT``, ``BAD_LEVEL``, ``BAD_HUFF``, ``BAD_LANES``,
       ``BAD_PRIME``, ``RSVD_NONZERO``, ``BAD_ADDRESS``, ``BAD_GATHER``, ``BAD_DICT``,
       ``DICT_GZIP``
     - descriptor validation, in code order 0x01 .. 0x0B
   * - 0x0C, 0x0D
     - ``LZ4_OPTION``, ``ZSTD_OPTION``
     - descriptor validation of LZ4 and Zstandard jobs (checks 12 and 13)
   * - 0x10
     - ``UNSUP_HUFF``
     - reserved (no valid ``huff`` value is unsupported)
   * - 0x11
     - ``UNSUP_DYN_BLOCK``
     - reserved (dynamic-Huffman blocks are decoded)
   * - 0x12
     - ``UNSUP_FDICT``
     - reserved (a zlib stream's FDICT ends in ``DICT_MISSING`` or ``DICT_MISMATCH``, or is
       decoded with the job's dictionary)
   * - 0x13
     - ``UNSUP_STATEFUL``
     - stateful decompress whose context record fails the restore checks (context record)
   * - 0x14
     - ``UNSUP_MULTILANE``
     - reserved
   * - 0x20, 0x21
     - ``AXI_SLVERR``, ``AXI_DECERR``
     - response of the failing AXI transfer
   * - 0x28
     - ``OUTPUT_FULL``
     - output overflow
   * - 0x30 .. 0x3D
     - ``BAD_BLOCK_TYPE``, ``BAD_STORED_LEN``, ``BAD_LITLEN_SYM``, ``BAD_DIST_SYM``,
       ``DIST_TOO_FAR``, ``BAD_ZLIB_HDR``, ``BAD_GZIP_HDR``, ``CHECKSUM_MISMATCH``,
       ``ISIZE_MISMATCH``, ``TRUNCATED``, ``OVERSUBSCRIBED``, ``INCOMPLETE_CODE``,
       ``BAD_CODE_LENGTHS``, ``GZIP_HCRC``
     - decompress data errors (see the decompression semantics page), in code order
   * - 0x3E
     - ``DICT_MISSING``
     - zlib stream with FDICT set, job without ``flag_dict`` (*Preset dictionaries*)
   * - 0x3F
     - ``DICT_MISMATCH``
     - zlib stream's DICTID differs from the Adler-32 of the job's dictionary
   * - 0x40
     - ``ABORTED``
     - queue abort
   * - 0x50
     - ``LZ4_OFFSET_ZERO``
     - LZ4 decompress: a match offset of zero
   * - 0x51
     - ``LZ4_OFFSET_FAR``
     - LZ4 decompress: a match offset that reaches before the job's first output byte
   * - 0x52
     - ``LZ4_TRUNCATED``
     - LZ4 decompress: a sequence cut by the end of the input (token, length bytes,
       literals or offset)
   * - 0x53
     - ``LZ4_END_RULE``
     - LZ4 decompress: a block whose end rules are broken where decoding cannot go on (the
       inflate lane page lists which)
   * - 0x54
     - ``LZ4_LENGTH``
     - LZ4 decompress: a literal or match length too large for the lane's counters
   * - 0x60 .. 0x6B
     - ``ZSTD_MAGIC``, ``ZSTD_RESERVED``, ``ZSTD_DICT_ID``, ``ZSTD_WINDOW``,
       ``ZSTD_BLOCK_SIZE``, ``ZSTD_FSE``, ``ZSTD_HUFFMAN``, ``ZSTD_BITSTREAM``,
       ``ZSTD_OFFSET``, ``ZSTD_LIT_COUNT``, ``ZSTD_CONTENT_SIZE``, ``ZSTD_CHECKSUM``
     - Zstandard decompress data errors, in code order: bad frame magic; a reserved bit or
       value set; a nonzero dictionary ID; ``Window_Size`` above 8 MiB; a block larger than
       its ``Block_Maximum_Size``; a corrupt FSE table description; a corrupt Huffman table
       description; a bitstream read past its start or not consumed to its end; an offset of
       zero or past the window or the output; literals left over or missing after the
       sequences; frame content size other than the frame's output; content checksum
       mismatch. A frame cut by the end of the input is ``TRUNCATED`` (0x39).

Job trace record (64 bytes)
---------------------------

Written by the debug and performance unit to the job trace ring (register map, ``JTRACE_*``) for
every completion record written while ``JTRACE_CTRL.ENABLE`` is 1 (but for the drops of the
register map's job trace queue rule), after that record is issued; ring index ``JTRACE_HEAD mod
2^JTRACE_SIZE``, address base + 64 x index.

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - bytes
     - field
     - meaning
   * - 0
     - ``status``
     - as in the completion record
   * - 1
     - ``err``
     - as in the completion record
   * - 2
     - ``qid``
     - queue number
   * - 3
     - ``tag``
     - [3:0] job tag (descriptor cache entry); [7:4] zero
   * - 4..7
     - ``job_id``
     - from the descriptor
   * - 8..11
     - ``bytes_consumed``
     - as in the completion record
   * - 12..15
     - ``bytes_produced``
     - as in the completion record
   * - 16..23
     - ``start_cycle``
     - as in the completion record
   * - 24..31
     - ``end_cycle``
     - as in the completion record
   * - 32
     - ``opcode``
     - the descriptor's opcode
   * - 33
     - ``clane_mask``
     - bit l: compression lane l ran a segment of the job (0 for other opcodes)
   * - 34
     - ``ilane``
     - inflate lane that ran the job; 0xFF if none
   * - 35
     - reserved
     - zero
   * - 36..37
     - ``desc_index``
     - ring index of the descriptor
   * - 38..63
     - reserved
     - zero

Event trace entry (64 bits)
---------------------------

An entry of the on-chip event trace (register map, "Event trace"), read through
``TRACE_RD_LO`` / ``TRACE_RD_HI``.

.. list-table::
   :header-rows: 1
   :widths: 14 18 68

   * - bits
     - field
     - meaning
   * - 63:32
     - ``cycle``
     - the core cycle counter's bits 31:0 when the entry enters the trace, a delay after the
       event that keeps a job's entries in type order (debug unit page, "Event trace"):
       JOB_CACHED the record's ``start_cycle`` + 1; JOB_DISPATCH 1 to 1 + NUM_ILANES cycles
       after the dispatch handshake; LANE_START 1 + NUM_ILANES cycles after the lane's start
       handshake; LANE_DONE and JOB_DONE 1 cycle after the done handshake; RECORD the
       record's ``end_cycle`` + 1
   * - 31:28
     - ``type``
     - ``trace_evt_e``: 0 JOB_CACHED (descriptor entered the cache), 1 JOB_DISPATCH (handed
       to the segment scheduler or an inflate lane), 2 LANE_START (a lane started a segment
       or job), 3 LANE_DONE (a lane finished it), 4 JOB_DONE (the job's done reached the
       queue manager), 5 RECORD (its completion record was issued)
   * - 27
     - ``lost``
     - 1: at least one event was lost before this entry
   * - 26:24
     - ``unit``
     - LANE_START, LANE_DONE: the lane (compression lanes 0..3, inflate lanes 4 + l); else 0
   * - 23:18
     - ``qid``
     - queue of the job
   * - 17:14
     - ``tag``
     - job tag
   * - 13:0
     - ``info``
     - JOB_CACHED: bits 13:0 of ``job_id``; JOB_DISPATCH: the opcode; JOB_DONE and RECORD:
       [7:0] the status; else 0

Context record
--------------

The context record carries a decompress stream from one job to the next (stateful jobs, see the
decompression semantics page). Software allocates 33,280 bytes at ``ctx_addr`` (any byte
alignment) for each stream and never interprets them; the inflate lane writes the record at
the end of every job without ``flag_last`` that completes with ``OK`` and reads it at the
start of every job without ``flag_first``. The record is a function of the stream and of the
job boundaries only: the same stream cut at the same bytes gives the same record bytes.

A job stops before the first field whose bits are not all in the stream so far (the fields are
listed on the decompression semantics page); the record describes that point. *Stream bits*
count from the first bit of the stream's first job; ``in_total`` is the stream's bytes before
the next job, so the next job's first source bit is stream bit ``8 * in_total``.

.. list-table::
   :header-rows: 1
   :widths: 14 8 20 58

   * - bytes
     - size
     - field
     - meaning
   * - 0x000
     - 4
     - ``magic``
     - ``0x58544341`` (the bytes ``A``, ``C``, ``T``, ``X``)
   * - 0x004
     - 1
     - ``version``
     - 1
   * - 0x005
     - 1
     - ``fmt``
     - the stream's format, as the descriptor's ``fmt``
   * - 0x006
     - 1
     - ``phase``
     - the field the stream continues with, below
   * - 0x007
     - 1
     - ``flags``
     - bit 0 ``BFINAL`` of the current block (phases ``STORED_LEN`` to ``HUFF``); bit 1 the
       current block is dynamic (phases ``DYN_COUNTS`` to ``HUFF``; in ``HUFF`` its codes are
       rebuilt from ``code_len``); bit 2 a length is decoded and its distance code is next
       (``pend_len``, phase ``HUFF``); bits 7:3 zero
   * - 0x008
     - 8
     - ``in_total``
     - stream source bytes before the next job (the sum of the jobs' ``src_len``)
   * - 0x010
     - 8
     - ``out_total``
     - stream output bytes so far
   * - 0x018
     - 4
     - ``crc32``
     - CRC-32 of the stream's output so far (0 for none)
   * - 0x01C
     - 4
     - ``adler32``
     - Adler-32 of the stream's output so far (1 for none)
   * - 0x020
     - 8
     - ``residue``
     - the stream bits after the last complete field, bit 0 the first of them; bits at and
       above ``residue_cnt`` zero
   * - 0x028
     - 1
     - ``residue_cnt``
     - number of residue bits, 0 .. 31
   * - 0x029
     - 1
     - ``hdr_state``
     - zlib / gzip header or trailer field that comes next (phases ``STREAM_HDR`` and
       ``TRAILER``), below; else 0
   * - 0x02A
     - 2
     - ``stored_rem``
     - phase ``STORED_DATA``: payload bytes of the stored block still to come (1 .. 65535)
   * - 0x02C
     - 2
     - ``pend_len``
     - ``flags`` bit 2: the decoded match length, 3 .. 258
   * - 0x02E
     - 2
     - ``hlit``
     - phases ``DYN_CLCODE``, ``DYN_LENS`` and ``HUFF`` of a dynamic block: number of
       literal/length code lengths, ``HLIT + 257``; else 0
   * - 0x030
     - 1
     - ``hdist``
     - as ``hlit``: number of distance code lengths, ``HDIST + 1``; else 0
   * - 0x031
     - 1
     - ``hclen``
     - as ``hlit``: number of code-length code lengths, ``HCLEN + 4``; else 0
   * - 0x032
     - 2
     - ``n_read``
     - phase ``DYN_CLCODE``: code-length code lengths read (0 .. ``hclen - 1``); phase
       ``DYN_LENS``: code lengths read (0 .. ``hlit + hdist - 1``); else 0
   * - 0x034
     - 1
     - ``prev_len``
     - phase ``DYN_LENS`` with ``n_read > 0``: the last code length written; else 0
   * - 0x035
     - 1
     - ``gz_flg``
     - gzip: the header's ``FLG`` from its read to the end of the stream (all later phases,
       ``END`` included); else 0
   * - 0x036
     - 2
     - ``hdr_cnt``
     - ``hdr_state`` 4: bytes of ``MTIME``, ``XFL``, ``OS`` still to come (1 .. 6); 6: the
       low byte of ``XLEN``; 7: bytes of the extra field still to come; else 0
   * - 0x038
     - 4
     - ``hdr_crc``
     - gzip header not finished: CRC-32 of the header bytes read so far; else 0
   * - 0x03C
     - 2
     - ``dict_len``
     - the stream's preset dictionary length loaded into the history (*Preset
       dictionaries*); 0 without one, and for zlib with FDICT clear; the same in every record
       of the stream
   * - 0x03E
     - 2
     - reserved
     - zero
   * - 0x040
     - 4
     - ``dict_id``
     - the Adler-32 of the dictionary while DICTID is still to be read (phase
       ``STREAM_HDR``, ``hdr_state`` 11) and ``dict_len`` is not 0; else 0
   * - 0x044
     - 28
     - reserved
     - zero
   * - 0x060
     - 19
     - ``cl_len``
     - phases ``DYN_CLCODE`` and ``DYN_LENS``: byte ``i`` the length (0 .. 7) of code-length
       symbol ``i`` (symbol order, not the order of the stream), 0 for those not read yet;
       else zero
   * - 0x073
     - 13
     - reserved
     - zero
   * - 0x080
     - 316
     - ``code_len``
     - phases ``DYN_LENS`` and ``HUFF`` with a dynamic block: byte ``k`` the ``k``-th code length
       of the header (``k < hlit``: literal/length symbol ``k``; else distance symbol
       ``k - hlit``), 0 for those not read yet and for ``k >= hlit + hdist``; else zero
   * - 0x1BC
     - 68
     - reserved
     - zero
   * - 0x200
     - ``h``
     - ``history``
     - the last ``h = min(out_total + dict_len, 32768)`` bytes of the preset dictionary
       followed by the stream's output, oldest first; the lane writes and reads only these
       ``h`` bytes

``phase``:

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - value
     - name
     - the stream continues with
   * - 0
     - ``STREAM_HDR``
     - the zlib or gzip header field ``hdr_state`` (a raw stream never saves this phase)
   * - 1
     - ``BLOCK_HDR``
     - a block header
   * - 2
     - ``STORED_LEN``
     - ``LEN`` and ``NLEN`` of a stored block (the bits to the byte boundary are consumed)
   * - 3
     - ``STORED_DATA``
     - ``stored_rem`` payload bytes of a stored block
   * - 4
     - ``DYN_COUNTS``
     - the ``HLIT``, ``HDIST``, ``HCLEN`` field of a dynamic block
   * - 5
     - ``DYN_CLCODE``
     - the code-length code length number ``n_read`` (in the order of the stream)
   * - 6
     - ``DYN_LENS``
     - the code-length symbol for code length number ``n_read``
   * - 7
     - ``HUFF``
     - a literal/length symbol, or the distance symbol when ``flags`` bit 2 is set, of a
       fixed (``flags`` bit 1 clear) or dynamic block
   * - 8
     - ``TRAILER``
     - the zlib or gzip trailer field ``hdr_state`` (the bits to the byte boundary are
       consumed)
   * - 9
     - ``END``
     - nothing: the stream has ended

In phase ``END`` every field after ``flags`` is 0 (no residue) except the totals, the
checksums, ``gz_flg``, ``dict_len`` and the history.

``hdr_state``: 0 the zlib header's two bytes or the gzip ``ID1``; 1 ``ID2``; 2 ``CM``;
3 ``FLG``; 4 ``MTIME``, ``XFL``, ``OS``; 5 the low byte of ``XLEN``; 6 its high byte; 7 the
extra field; 8 the file name; 9 the comment; 10 ``HCRC``; 11 the zlib ``DICTID`` (a job
whose source ends inside it continues there; a last job so cut ends ``TRUNCATED``); 16 the zlib
Adler-32; 17 the gzip
CRC-32; 18 the gzip ``ISIZE``.

Restore checks: ``magic``, ``version`` and ``fmt`` (against the job's ``fmt``) must match and
``phase`` must be at most 9, else the job completes with ``UNSUPPORTED`` / ``UNSUP_STATEFUL``.
The lane keeps 48 bits of ``in_total`` and ``out_total`` (it writes bits 63:48 as zero and
ignores them on restore). Reserved bytes are written as zero and not checked.
