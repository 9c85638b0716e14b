Decompression semantics
=======================

This page defines what a decompress job produces and reports: the output bytes, the completion
record fields and every error with its code and bit offset. The inflate lane implements it; the
Python reference model (``dv/model``) is written from it and from RFC 1950, 1951 and 1952.

Input and stream
----------------

The source is ``src_len`` bytes ``S``. Bit offsets count from the least significant bit of
``S[0]``: bit ``8*i + k`` is bit ``k`` of ``S[i]``, including the zlib or gzip header.
``fmt`` selects raw Deflate, zlib (RFC 1950) or gzip (RFC 1952, one member). The current release
runs stateless jobs only: ``flags.first`` and ``flags.last`` must both be set, else the job
completes with ``UNSUPPORTED`` / ``UNSUP_STATEFUL``.

The stream ends after the final block and, for zlib and gzip, after the trailer. Bytes of ``S``
after the end of the stream are not read into the output and are not an error.

Headers
-------

- **zlib:** ``CM`` must be 8, ``CINFO`` at most 7 and ``CMF * 256 + FLG`` a multiple of 31, else
  ``BAD_ZLIB_HDR`` at bit 0. ``FDICT = 1`` completes with ``UNSUPPORTED`` / ``UNSUP_FDICT`` at
  bit 8.
- **gzip:** ``ID1 = 1F``, ``ID2 = 8B``, ``CM = 8`` and the reserved ``FLG`` bits 5 to 7 zero,
  else ``BAD_GZIP_HDR`` at the bit offset of the first offending byte. ``FEXTRA`` (``XLEN`` and
  its bytes), ``FNAME`` and ``FCOMMENT`` (zero-terminated) are skipped; with ``FHCRC`` the two
  bytes are the low 16 bits of the CRC-32 of the header bytes before them, else ``GZIP_HCRC``
  at the bit offset of the HCRC field. ``FTEXT``, ``MTIME``, ``XFL`` and ``OS`` are ignored.

Blocks
------

- Block header: ``BTYPE = 11`` gives ``BAD_BLOCK_TYPE`` at the offset of the block's first
  (``BFINAL``) bit. ``BTYPE = 10`` (dynamic) completes with ``UNSUPPORTED`` /
  ``UNSUP_DYN_BLOCK`` at the same offset in the current release.
- Stored: after the bits to the byte boundary, ``LEN`` and ``NLEN``; ``NLEN != ~LEN`` gives
  ``BAD_STORED_LEN`` at the offset of ``LEN``.
- Fixed: literal/length symbols 286 and 287 give ``BAD_LITLEN_SYM``, distance symbols 30 and 31
  ``BAD_DIST_SYM``, each at the offset of the symbol's first bit. A distance greater than the
  bytes produced so far in the job gives ``DIST_TOO_FAR`` at the offset of the distance symbol's
  first bit (32768 is always allowed once 32768 bytes exist).

Trailers
--------

- zlib: the Adler-32 of the output, most significant byte first; a mismatch gives
  ``CHECKSUM_MISMATCH`` at the offset of its first byte.
- gzip: CRC-32 then ISIZE (output length mod 2^32), least significant byte first; a CRC mismatch
  gives ``CHECKSUM_MISMATCH`` at the offset of the CRC field, an ISIZE mismatch
  ``ISIZE_MISMATCH`` at the offset of ISIZE. The CRC is checked first.

Truncation and output capacity
------------------------------

- The source ends before the stream does: ``TRUNCATED`` at bit ``8 * src_len``.
- Output beyond ``dst_cap``: exactly ``dst_cap`` bytes are written; status ``OUTPUT_OVERFLOW``
  with ``OUTPUT_FULL``, bit offset 0, and the job stops.

Completion record of a decompress job
-------------------------------------

- Success: status ``OK``; ``bytes_consumed`` is the stream length in bytes (header, blocks
  rounded up to a byte, trailer); ``bytes_produced`` the output length; ``checksum`` the
  Adler-32 of the output for zlib and its CRC-32 for raw and gzip.
- ``DATA_ERR`` and ``UNSUPPORTED`` with a bit offset: ``err_bit_offset`` as above;
  ``bytes_consumed = floor(err_bit_offset / 8)``; ``bytes_produced`` the bytes decoded before
  the offending field, all of them written; ``checksum`` of those bytes.
- ``AXI_RD_ERR`` and ``AXI_WR_ERR``: error ``AXI_SLVERR`` or ``AXI_DECERR``, bit offset 0; byte
  counts are those reached when the job stopped, which the model does not predict. A read
  error on source bytes after the end of the stream is not reported: the lane stops reading at
  the end of the stream and discards the source beats still to come, and the job completes as
  if the error had not occurred.
