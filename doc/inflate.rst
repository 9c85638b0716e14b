Decompression semantics
=======================

This page defines what a decompress job produces and reports: the output bytes, the completion
record fields and every error with its code and bit offset. The inflate lane implements it; the
Python reference model (``dv/model``) is written from it and from RFC 1950, 1951 and 1952.

Input and stream
----------------

The source of a job is ``src_len`` bytes ``S``. A stream is decoded by one job (``flags.first``
and ``flags.last`` both set, a *stateless* job) or by a sequence of jobs of one queue (*stateful*
jobs, see "Stateful jobs" below): the stream is then the concatenation of the jobs' sources, each
``src_len`` bytes in full. Bit offsets count from the least significant bit of the first byte of
the stream: bit ``8*i + k`` is bit ``k`` of stream byte ``i``, including the zlib or gzip header.
For a stateless job stream byte ``i`` is ``S[i]``. ``fmt`` selects raw Deflate, zlib (RFC 1950)
or gzip (RFC 1952, one member).

The stream ends after the final block and, for zlib and gzip, after the trailer. Bytes after the
end of the stream are not read into the output and are not an error.

Headers
-------

- **zlib:** ``CM`` must be 8, ``CINFO`` at most 7 and ``CMF * 256 + FLG`` a multiple of 31, else
  ``BAD_ZLIB_HDR`` at bit 0. With ``FDICT = 1`` the four bytes ``DICTID`` follow (one field,
  bits 16 to 47): see "Preset dictionary" below.
- **gzip:** ``ID1 = 1F``, ``ID2 = 8B``, ``CM = 8`` and the reserved ``FLG`` bits 5 to 7 zero,
  else ``BAD_GZIP_HDR`` at the bit offset of the first offending byte. ``FEXTRA`` (``XLEN`` and
  its bytes), ``FNAME`` and ``FCOMMENT`` (zero-terminated) are skipped; with ``FHCRC`` the two
  bytes are the low 16 bits of the CRC-32 of the header bytes before them, else ``GZIP_HCRC``
  at the bit offset of the HCRC field. ``FTEXT``, ``MTIME``, ``XFL`` and ``OS`` are ignored.

Preset dictionary
-----------------

A first job (``flags.first``) with ``flag_dict`` names a dictionary D, ``dict_len`` bytes at
``dict_addr`` (formats page, "Preset dictionaries"). When D is used, it is history before the
stream's first output byte: a distance may reach back over the output into D, and the
distance limit of "Blocks" below counts D's bytes with the output (the bytes of D and of the
stream produced so far, counted up to 32768). D is never output and does not count in the byte
counts, the checksum or the trailer.

- Raw Deflate: D is used.
- zlib with ``FDICT = 1``: ``DICTID`` is one field of four bytes, most significant byte first,
  taken when its 32 bits are present. A job without a dictionary (no ``flag_dict`` in the
  stream's first job) completes with ``DATA_ERR`` / ``DICT_MISSING``; a ``DICTID`` other than
  the Adler-32 of D (RFC 1950) with ``DATA_ERR`` / ``DICT_MISMATCH``; both at bit 16 (the
  field's first bit), nothing produced (``bytes_consumed`` 2 in the stream's first job).
  Otherwise D is used and the first block follows at bit 48. A source that ends inside
  ``DICTID`` gives ``TRUNCATED`` (last job) or suspends before the field (a job without
  ``last``).
- zlib with ``FDICT = 0``: D is not used; the job runs as without ``flag_dict`` (a distance
  beyond the output is ``DIST_TOO_FAR``).
- gzip: refused by the descriptor validation (``DICT_GZIP``).
- A read error on D: ``AXI_RD_ERR`` with the error of the failing read, bit offset 0, counts 0,
  nothing written.
- Stateful streams: the context record carries the dictionary's length (``dict_len``) and the
  history as it stands, the last ``min(out_total + dict_len, 32768)`` bytes of D followed by the
  output, so that later jobs reach into D where the window still covers it. D is taken into the
  history when the zlib ``FLG`` byte has been read: a first job whose source ends before it
  (one byte of source) carries no dictionary on, and the stream's next job completes with
  ``DICT_MISSING`` when ``FDICT = 1``. A first job cut inside ``DICTID`` saves ``dict_id``, the
  Adler-32 of D, and the next job compares ``DICTID`` with it.

Blocks
------

- Block header: ``BTYPE = 11`` gives ``BAD_BLOCK_TYPE`` at the offset of the block's first
  (``BFINAL``) bit.
- Stored: after the bits to the byte boundary, ``LEN`` and ``NLEN``; ``NLEN != ~LEN`` gives
  ``BAD_STORED_LEN`` at the offset of ``LEN``.
- Fixed: literal/length symbols 286 and 287 give ``BAD_LITLEN_SYM``, distance symbols 30 and 31
  ``BAD_DIST_SYM``, each at the offset of the symbol's first bit.
- Dynamic: the block header is followed by the code description of RFC 1951, section 3.2.7,
  checked as in "Dynamic block header" below; then the symbols as in a fixed block, decoded
  with the block's codes. A bit pattern that is no code of the block (possible only with the
  single one-bit code allowed below, or a distance code with no codes at all) gives
  ``BAD_LITLEN_SYM`` or ``BAD_DIST_SYM`` at the offset of its first bit.
- Every Huffman block: a distance greater than the bytes of the stream produced so far (all
  jobs of the stream, with the preset dictionary's bytes when it is used, counted up to 32768)
  gives ``DIST_TOO_FAR`` at the offset of the distance symbol's first bit (32768 is always
  allowed once 32768 bytes exist).

Dynamic block header
--------------------

Fields in stream order, each taken only when all its bits are present: ``HLIT``, ``HDIST`` and
``HCLEN`` (14 bits, one field); ``HCLEN + 4`` code-length code lengths of 3 bits in the order
16, 17, 18, 0, 8, 7, 9, 6, 10, 5, 11, 4, 12, 3, 13, 2, 14, 1, 15 (the others 0); then
``HLIT + 257`` literal/length code lengths followed by ``HDIST + 1`` distance code lengths, one
sequence, coded with the code-length code: symbols 0 to 15 are a length; 16 repeats the previous
length 3 to 6 times (2 extra bits), 17 writes 3 to 10 zero lengths (3 extra bits), 18 writes 11
to 138 zero lengths (7 extra bits). A code-length symbol with its extra bits is one field. A
repeat may cross from the literal/length lengths into the distance lengths, and symbol 16 after
that boundary repeats the last literal/length length.

Codes are canonical (RFC 1951, section 3.2.2). For a code with ``bl_count[n]`` codes of length
``n``, the code is *oversubscribed* when the count of unused codes, ``left = 1`` and for ``n``
from 1 to the maximum length ``left = 2 * left - bl_count[n]``, becomes negative at some ``n``,
and *incomplete* when ``left > 0`` at the end. Checks and errors, in stream order, the first
one found ending the job:

.. list-table::
   :header-rows: 1
   :widths: 40 22 38

   * - condition
     - error
     - bit offset
   * - ``HLIT + 257 > 286`` or ``HDIST + 1 > 30``
     - ``BAD_CODE_LENGTHS``
     - the ``HLIT`` field (block start + 3)
   * - code-length code oversubscribed
     - ``OVERSUBSCRIBED``
     - the bit after the last code-length code length (block start + 17 + 3 * (HCLEN + 4))
   * - code-length code incomplete (also when all its lengths are 0)
     - ``INCOMPLETE_CODE``
     - as above
   * - symbol 16 as the first length of the sequence (no previous length)
     - ``BAD_CODE_LENGTHS``
     - the first bit of the symbol 16
   * - a repeat that would write past ``HLIT + 257 + HDIST + 1`` lengths (too many lengths)
     - ``BAD_CODE_LENGTHS``
     - the first bit of the repeat symbol
   * - after the last length: the length of symbol 256 (end of block) is 0
     - ``BAD_CODE_LENGTHS``
     - the bit after the last code length (the block's first symbol)
   * - literal/length code oversubscribed
     - ``OVERSUBSCRIBED``
     - as above
   * - literal/length code incomplete, unless it is one code of length 1
     - ``INCOMPLETE_CODE``
     - as above
   * - distance code oversubscribed
     - ``OVERSUBSCRIBED``
     - as above
   * - distance code incomplete, unless it is one code of length 1 or has no code at all
     - ``INCOMPLETE_CODE``
     - as above

The exceptions follow RFC 1951 (one distance code coded with one bit) and zlib's inflate,
which accepts an incomplete code only when it is a single code of length 1, for either alphabet
(the literal/length code of that form codes only the end of block), and a distance code of
zero lengths. In a block whose distance code has a single code, the other one-bit pattern is no
code; in a block with no distance code every length symbol is followed by ``BAD_DIST_SYM``.
Code lengths are never longer than 15 by construction. A source that ends inside the header
gives ``TRUNCATED`` as below (last job of a stream only).

Trailers
--------

- zlib: the Adler-32 of the output, most significant byte first; a mismatch gives
  ``CHECKSUM_MISMATCH`` at the offset of its first byte.
- gzip: CRC-32 then ISIZE (output length mod 2^32), least significant byte first; a CRC mismatch
  gives ``CHECKSUM_MISMATCH`` at the offset of the CRC field, an ISIZE mismatch
  ``ISIZE_MISMATCH`` at the offset of ISIZE. The CRC is checked first.

Truncation and output capacity
------------------------------

- The stream's last job ends before the stream does: ``TRUNCATED`` at bit ``8 * n``, ``n`` the
  stream's bytes (all jobs).
- Output beyond ``dst_cap``: exactly ``dst_cap`` bytes are written; status ``OUTPUT_OVERFLOW``
  with ``OUTPUT_FULL``, bit offset 0, and the job stops. ``dst_cap`` limits each job's output.

Completion record of a decompress job
-------------------------------------

- Success: status ``OK``; ``bytes_consumed`` the job's source bytes up to the end of the stream
  (header, blocks rounded up to a byte, trailer), or ``src_len`` when the stream continues in a
  later job; ``bytes_produced`` the job's output length; ``checksum`` the Adler-32 (zlib) or
  CRC-32 (raw and gzip) of the stream's output from its first job up to the end of this one
  (for a stateless job: of the job's output).
- ``DATA_ERR`` and ``UNSUPPORTED`` with a bit offset: ``err_bit_offset`` as above (counted from
  the stream's first bit); ``bytes_consumed = floor(err_bit_offset / 8) - b``, with ``b`` the
  stream bytes of the earlier jobs, or 0 when that is negative (the offending field began in an
  earlier job); ``bytes_produced`` the job's bytes decoded before the offending field, all of
  them written; ``checksum`` of the stream's output up to them.
- ``AXI_RD_ERR`` and ``AXI_WR_ERR``: error ``AXI_SLVERR`` or ``AXI_DECERR``, bit offset 0; byte
  counts are those reached when the job stopped, which the model does not predict. A read
  error on source bytes after the end of the stream is not reported: the lane stops reading at
  the end of the stream and discards the source beats still to come, and the job completes as
  if the error had not occurred. A read error on the context record (restore) or a write error
  on it (save) is reported the same way, with bytes consumed and produced 0 for a restore
  error.
- ``ABORTED`` (queue abort, register map "Abort"): error ``ABORTED``; counts, bit offset and
  checksum are undefined (the lane reports 0). The output written before the abort (a prefix
  of the job's output) stays in the destination; a stateful job writes no context record for
  it unless its save had already begun. A job that had completed before the abort reached it
  keeps its own record.

Stateful jobs
-------------

A stream may be split over jobs of one queue at any byte: ``flags.first`` on its first job,
``flags.last`` on its last (one job may carry both), the same ``fmt`` and ``ctx_addr`` on all.
``ctx_addr`` points to the stream's context record (see the context record format), which
software allocates (33,280 bytes) and does not interpret.

- A job without ``first`` restores the record at ``ctx_addr`` before it reads its source: the
  history, the bit position with the residue bits, the block state, the code lengths of a
  dynamic block, the header parse state, the stream's byte counts and running checksums. A
  record whose magic, version or ``fmt`` does not match completes the job with
  ``UNSUPPORTED`` / ``UNSUP_STATEFUL``, bit offset 0, counts 0 and nothing written.
- A job with ``first`` starts a new stream and reads no record.
- A job decodes every field whose bits are all present in the stream so far. A job without
  ``last`` whose source ends before the stream does stops before the first field that is not
  complete (a field is one of: the zlib header's two bytes, a gzip header byte (each byte of
  ``XLEN`` is one), the gzip ``HCRC`` and trailer fields, a zlib or gzip trailer field of four
  bytes, a block
  header's three bits, ``LEN`` with ``NLEN``, one stored byte, a dynamic header field as listed
  above, a literal/length code with its extra bits, a distance code with its extra bits); the
  bits after the last complete field (fewer than 32) are the *residue*, kept in the record and
  placed before the next job's source. The bits to a byte boundary before ``LEN`` and before a
  trailer are always in the same byte as the field before them and are consumed with it. The
  truncation checks of a cut-off header apply to the last job only.
- A job without ``last`` that completes with ``OK`` saves its record to ``ctx_addr``
  (overwriting it); its completion record is written after the save is durable, and the queue
  manager dispatches the stream's next job (no ``first``) only after every earlier job of its
  queue has completed, so the next job reads the saved record. A job with ``last`` saves
  nothing. A job that ends with an error saves nothing (except an ``ABORTED`` job whose save
  had begun, above); the stream cannot be continued.
- The stream may end inside a job without ``last``: the job completes with ``OK`` and the
  record it saves says the stream has ended; a later job of the stream then produces nothing,
  consumes 0 bytes and completes with ``OK`` (saving the record again when it is not ``last``).
- A distance may reach into the output of earlier jobs (up to 32768 bytes back); the trailer
  checks compare with the checksum and length of the whole stream's output; a trailer field is
  compared in the job in which its last byte is read.

Counts across jobs: ``bytes_consumed`` and ``bytes_produced`` are per job, ``checksum`` and
``err_bit_offset`` per stream, as in the completion record above. A stateless job is the case
of one job with both flags and no earlier bytes.
