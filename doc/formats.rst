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
     - address of the 64-byte completion record; bits 63:48 zero
   * - 40..47
     - ``ctx_addr``
     - context record address (stateful decompress; not used yet); bits 63:48 zero
   * - 48..51
     - ``prime``
     - dictionary prime of compress segments, 0..32768 bytes
   * - 52..53
     - ``gather_cnt``
     - number of 16-byte gather list entries
   * - 54..63
     - reserved
     - zero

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
     - 0 raw Deflate, 1 zlib, 2 gzip
   * - 7:6
     - ``level``
     - 0 fast (greedy), 1 default (one-position lazy)
   * - 9:8
     - ``huff``
     - 0 fixed, 1 dynamic, 2 auto
   * - 12:10
     - ``lanes``
     - 0 auto, 1, 2 or 4 lanes
   * - 15:13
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
   * - 31:20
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
2. The reserved fields are zero, else ``RSVD_NONZERO``.
3. Bits 63:48 of ``src_addr``, ``dst_addr`` and ``cmpl_addr`` (and of ``ctx_addr`` for
   DECOMPRESS, the only opcode that uses it) are zero, else ``BAD_ADDRESS``.
4. ``fmt`` is at most 2, else ``BAD_FORMAT``.
5. COMPRESS: ``level`` at most 1, else ``BAD_LEVEL``.
6. COMPRESS: ``huff`` at most 2, else ``BAD_HUFF``.
7. COMPRESS: ``lanes`` is 0, 1, 2 or 4, else ``BAD_LANES``.
8. COMPRESS: ``prime`` at most 32768, else ``BAD_PRIME``.
9. ``flag_gather`` with ``gather_cnt = 0`` and ``src_len != 0``: ``BAD_GATHER``.

Fields that an opcode does not use are not checked. A record is written for an invalid
descriptor at its ``cmpl_addr`` (which therefore must be a valid address); when the failing
check is ``BAD_ADDRESS`` on ``cmpl_addr`` itself, the record goes to its low 48 bits.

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
     - the queue was aborted (not built yet)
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
   * - 0x01 .. 0x09
     - ``BAD_OPCODE``, ``BAD_FORMAT``, ``BAD_LEVEL``, ``BAD_HUFF``, ``BAD_LANES``,
       ``BAD_PRIME``, ``RSVD_NONZERO``, ``BAD_ADDRESS``, ``BAD_GATHER``
     - descriptor validation, in code order 0x01 .. 0x09
   * - 0x10
     - ``UNSUP_HUFF``
     - compress with ``huff`` dynamic or auto
   * - 0x11
     - ``UNSUP_DYN_BLOCK``
     - decompress met a dynamic-Huffman block
   * - 0x12
     - ``UNSUP_FDICT``
     - zlib stream with a preset dictionary
   * - 0x13
     - ``UNSUP_STATEFUL``
     - decompress without both ``flag_first`` and ``flag_last``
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
   * - 0x40
     - ``ABORTED``
     - queue abort
