Encoder and bit packer (``amp_enc``)
====================================

The encoder turns one segment's token stream (from the token buffer, with block ends marked)
into the segment's compressed bytes, exactly as the compression algorithm page defines them
("Bit stream of a segment", "Framing"), and writes them through one writer port of the write
DMA. It codes up to ``N_TOK`` tokens per cycle with the fixed Huffman code, packs the bits,
inserts block headers, end-of-block codes, the segment end, the zlib or gzip header on the
first segment and the trailer on the last, and reports the segment done once the write DMA has
made the stream durable.

This page is the unit's specification: the external behaviour (sections *Parameters* to
*Timing*) binds the RTL; the later sections describe the microarchitecture.

Parameters
----------

===============  =======  ========  ============================================================
parameter        server   bring-up  legal values (checked at elaboration)
===============  =======  ========  ============================================================
``N_TOK``        8        4         4 or 8; tokens per beat, ``CLANE_BYTES``
``DATA_BYTES``   32       16        16 or 32; write port width, ``AXI_DATA_W / 8``
``CWIN_BYTES``   32768    4096      power of two, 256 .. 32768; gives the zlib ``CINFO``
===============  =======  ========  ============================================================

Ports
-----

All signals are synchronous to ``clk_i``.

============  ======  ===================  ========================================================
signal        dir     width / type         function
============  ======  ===================  ========================================================
``clk_i``     in      1                    core clock
``rst_ni``    in      1                    synchronous reset, active low
``seg``       --      ``amp_seg_if.dst``   segment command; uses ``tag``, ``fmt``, ``level``,
                                           ``first_seg``, ``last_seg``, ``dst_addr``,
                                           ``dst_cap``
``tok``       --      ``amp_tok_if.dst``   ``N_TOK`` wide: the segment's tokens with ``eob`` and
                                           ``last``, from the token buffer
``cks``       --      ``amp_cks_if.dst``   the segment's CRC-32, Adler-32 and byte count
``wr``        --      ``amp_wr_if.wr``     write DMA writer port, ``DATA_BYTES`` wide
``done``      --      ``amp_done_if.src``  segment done with its result
============  ======  ===================  ========================================================

Behaviour
---------

Segment
~~~~~~~

- ``seg.ready`` is high while the sequencer is idle, that is once the previous segment's last
  beat (trailer or segment end) has entered the bit-packing pipeline and its checksum beat has
  been taken. The stream open is presented while fewer than two earlier streams wait for their
  write status; the write DMA takes it once the previous stream is closed.
- For each command the encoder opens one stream on ``wr``: ``open_addr = dst_addr[47:0]``,
  ``open_cap = dst_cap``, ``open_tag = tag``. It then writes the segment's bytes, packed from
  byte 0, ``DATA_BYTES`` per beat on every beat but the last (the last has 1 .. ``DATA_BYTES``
  bytes and ``dat_last``). ``dat_full`` is not used: bytes past the capacity are sent and the
  DMA drops them.
- It takes exactly one ``cks`` beat per segment, in every format, at any time after the command
  and before the segment end is complete; ``cks.ready`` is high from the command until one is
  taken. Only the last segment of a zlib or gzip job uses the values (the trailer).
- ``done`` is sent once per segment, after the stream's status: ``tag`` of the segment;
  ``bytes_produced = sts_bytes``; ``status``, ``err``: ``ST_AXI_WR_ERR`` with
  ``ERR_AXI_DECERR`` when ``sts_err`` with ``sts_resp = DECERR``, ``ERR_AXI_SLVERR`` for any
  other ``sts_err``; else ``ST_OUTPUT_OVERFLOW`` with ``ERR_OUTPUT_FULL`` when
  ``sts_overflow``; else ``ST_OK`` with ``ERR_NONE``. ``bytes_consumed``, ``checksum`` and
  ``err_bit_offset`` are zero (the segment scheduler fills them). Results leave in segment
  order.

Bytes of a segment
~~~~~~~~~~~~~~~~~~

Bits are packed from the least significant bit of each byte. In order:

1. Header, first segment only: zlib ``CMF`` = ``(CINFO << 4) | 8`` with ``CINFO =
   log2(CWIN_BYTES) - 8``, ``FLG`` with ``FLEVEL`` 1 (``level = LVL_FAST``) or 2 (any other
   level), ``FDICT = 0`` and ``FCHECK`` (both values computed at elaboration); gzip
   ``1F 8B 08 00 00 00 00 00 XFL FF`` with ``XFL`` 4 (fast) or 0; raw nothing.
2. For each block: ``BFINAL = 0``, ``BTYPE = 01`` (the three bits ``010`` from the least
   significant), before its first token; its tokens in the fixed code (RFC 1951, section
   3.2.6): literal/length code most significant bit first, length extra bits, 5-bit distance
   code most significant bit first, distance extra bits, extra bits least significant first;
   end-of-block (symbol 256, seven zero bits) on the beat with ``eob``.
3. Segment end. Not the job's last segment: ``BFINAL = 0``, ``BTYPE = 00``, zero bits to the
   byte boundary, ``00 00 FF FF``. Last segment: ``BFINAL = 1``, ``BTYPE = 01``,
   end-of-block, zero bits to the byte boundary.
4. Trailer, last segment only: zlib Adler-32 most significant byte first; gzip CRC-32 then
   ``isize``, each least significant byte first; raw nothing.

A block begins with the first token after the segment start or after an ``eob`` beat. A beat
with ``last`` also ends an open block (the token buffer always sets ``eob`` there; a checker
flags a ``last`` without it). A segment with no token (one beat, ``count = 0``, ``last``) has no
block: a raw last segment of zero bytes is ``03 00``.

Timing
------

- Throughput: one token beat per cycle and one output beat per cycle. The packer takes a beat
  whenever fewer than ``8 * DATA_BYTES`` bits wait in it after this cycle's output; a beat
  holds at most ``3 + 32 * N_TOK + 7`` bits (266 server, 138 bring-up), so the token input
  stalls only while the coded bits outrun the write port (``8 * DATA_BYTES`` bits per cycle).
  A lane gives at most about 9 coded bits per input byte, 72 (server) or 36 (bring-up) bits per
  cycle, far below the port.
- Per segment: the header, the segment end (one beat, two for a non-last segment) and the
  trailer each take one pipeline slot; the accumulator takes the next stream's first beat in
  the cycle the previous stream's final beat leaves it.
- Latency, without stalls: a token beat taken on ``tok`` in cycle ``c`` is in the accumulator in
  cycle ``c + 5 + log2(N_TOK)`` (``c + 8`` server, ``c + 7`` bring-up); a full output beat is on
  ``wr`` the cycle after the accumulator holds it, and so is the final beat after the
  accumulator has taken the trailer (or the segment end). ``done`` is valid the cycle after
  the status handshake.

Microarchitecture
-----------------

Pipeline
~~~~~~~~

======  =====================================================================================
stage   work (logic feeding the stage register)
======  =====================================================================================
``IN``  ``amp_skid_buffer`` on ``tok`` (registered ready)
``E1``  sequencer: the next pipeline beat, a token beat (with ``hdr``: block header before
        the first token; ``eob``) or a control beat (header, segment end, stored-block bytes,
        trailer) with up to 96 bits of payload
``E2``  per slot the fixed-code lookup (``amp_enc_code``): literal/length code reversed for
        least-significant-first packing and its length (7, 8 or 9), length extra bits and
        count (0 .. 5), distance code reversed (5 bits) and the distance extra bits and count
        (0 .. 13)
``E3``  per slot the token's bit string (at most 32 bits: the four fields shifted by the
        running length, shifts of at most 18 places); the block header is put in front of
        slot 0 (35 bits); control beats cut their payload into 32-bit slots
``M1``  merge tree, first level: slot pairs, ``lo | hi << len(lo)``
``M2``  second level (the last one for bring-up)
``M3``  third level (server only)
``ACC`` bit accumulator: the merged string ``V`` (at most 266 bits) is placed above the held
        bits, full output beats are taken from the bottom
``OUT`` ``amp_skid_buffer`` to ``wr.dat_*``
======  =====================================================================================

The last merge level adds 7 to the length of a beat with an end-of-block (its seven bits are
zero). ``E1`` to the last merge stage move under one enable, ``pipe_en = !V.valid || acc takes V``;
the token skid buffer and the output skid buffer register the ready signals at both ends, so
no ready path leaves the unit combinationally.

Fixed code
~~~~~~~~~~

For a literal ``b``: codes ``0x30 + b`` (8 bits) for ``b < 144`` and ``0x100 + b`` (9 bits)
above. For a match with ``y = length - 3`` and ``x = distance - 1``:

- length symbol: ``257 + y`` for ``y < 8``; 285 for ``y = 255``; otherwise with
  ``n = floor(log2 y)`` (3 .. 7) symbol ``257 + 4 (n - 1) + ((y >> (n - 2)) & 3)`` with
  ``n - 2`` extra bits ``y & (2^(n-2) - 1)``; code ``symbol - 256`` (7 bits) up to 279,
  ``0xC0 + symbol - 280`` (8 bits) above;
- distance code: ``x`` for ``x < 4``; otherwise with ``n = floor(log2 x)`` (2 .. 14) code
  ``2 n + bit n-1 of x`` with ``n - 1`` extra bits ``x & (2^(n-1) - 1)``.

Each code is reversed, since Huffman codes are sent most significant bit first and the packer
fills from the least significant bit. A match is at most 8 + 5 + 5 + 13 = 31 bits; the slots
are 32 bits wide.

Packer
~~~~~~

The merge tree concatenates the slot strings without a wide prefix-sum stage: at each level a
pair becomes ``lo | (hi << len(lo))`` with ``len = len(lo) + len(hi)``, so the prefix sum of the
lengths is built level by level with the shifts (35, 70 and 140 bits wide, shift amounts up to
35, 70 and 140). Every string is zero above its length (unused slots are zero with length 0),
which the ``OR`` needs.

The accumulator holds ``fill`` valid bits (``acc``, ``8 * DATA_BYTES + 35 * N_TOK + 8`` bits
wide). In a cycle:

1. Output: when ``fill >= 8 * DATA_BYTES`` and the output skid buffer has room, the bottom
   ``8 * DATA_BYTES`` bits leave as a full beat and the rest moves down (a fixed shift);
   ``fill_r = fill - 8 * DATA_BYTES``, else ``fill_r = fill``.
2. Input: when ``fill_r < 8 * DATA_BYTES``, ``V`` is taken: ``acc = (acc & mask(fill_r)) |
   (V << fill_r)`` and ``fill = fill_r + len(V)``, rounded up to a multiple of 8 for a beat with
   ``align`` (segment end). ``mask(fill_r)`` clears the bits above the held ones, so padding
   bits are zero and nothing depends on the register's initial value.
3. End of stream: the beat with ``eos`` (trailer, or the segment end without trailer) starts the
   flush: full beats while ``fill > 8 * DATA_BYTES``, then one beat of ``fill / 8`` bytes with
   ``dat_last``; no new beat is taken until it leaves (the next stream's first beat may be
   taken in that cycle). ``fill`` is a multiple of 8 then.

The shift amount ``fill_r`` is a multiplexer of two registered values selected by registered
conditions, so the shifter (``log2(8 * DATA_BYTES)`` levels) starts at the cycle's beginning.
Raw bytes (headers, ``00 00 FF FF``, trailer) are control beats whose slots carry the bytes;
they are byte aligned because each follows a byte-aligned point (stream start, a segment end
with ``align``).

Sequencer
~~~~~~~~~

States (``enc_state_e``): ``ENC_IDLE``, ``ENC_OPEN``, ``ENC_HDR``, ``ENC_TOK``, ``ENC_END``,
``ENC_STORED``, ``ENC_TRAILER``, ``ENC_CKS``.

- ``ENC_IDLE``: takes the segment command. ``ENC_OPEN``: presents the stream open and records
  the tag in the status queue on the handshake. ``ENC_HDR``: the zlib or gzip header beat (first
  segment, not raw). ``ENC_TOK``: token beats until the one with ``last``; a block is open from
  its first token to the beat with ``eob``. ``ENC_END``: the segment-end bits. ``ENC_STORED``:
  ``00 00 FF FF`` (non-last segment, ``eos``). ``ENC_TRAILER``: waits for the checksums, then the
  trailer beat (``eos``). ``ENC_CKS``: waits for the checksums when the trailer does not need
  them. Then ``ENC_IDLE``.
- The checksum beat is taken into a register whenever it is valid while a segment is in
  progress and none is held.
- Status and done (``amp_enc_sts``): a two-entry queue of the tags of open streams
  (``amp_fifo_sync``); each write status pops one and fills the ``done`` register, which holds
  until ``done.ready``; ``sts_ready`` is high while that register is empty.

Reset
~~~~~

``rst_ni`` resets the sequencer state, the valid bits of every stage, ``fill`` and the flush
flag, the checksum-held flag, the status queue and the ``done`` valid. The token, code and bit
registers and ``acc`` are datapath registers with enables and no reset.

Modules
-------

- ``amp_enc``: top, parameter checks, skid buffers, connection.
- ``amp_enc_ctrl``: sequencer, stream open, checksum register, ``E1``.
- ``amp_enc_code``: fixed-code lookup of one token (combinational, one per slot).
- ``amp_enc_pack``: ``E2``, ``E3`` and the merge tree.
- ``amp_enc_acc``: bit accumulator, flush, output beats.
- ``amp_enc_sts``: status queue, result and ``done`` register.

Assertions (``dv/sva/enc/``)
----------------------------

``amp_enc_chk`` (bound into every ``amp_enc`` by ``amp_enc_bind.sv``):

- handshakes: ``seg``, ``tok``, ``cks``, ``wr`` open, data and status, and ``done`` hold valid
  and payload until ready (the inputs as assumptions on the neighbours, the outputs as checks
  of the unit);
- ``tok.count <= N_TOK``; ``count = 0`` only with ``last``; a final beat with tokens has
  ``eob``; ``wr.dat_nbytes`` in ``1 .. DATA_BYTES`` and ``DATA_BYTES`` on every beat but the
  last;
- packer: every merged beat is at most ``V_W`` bits long and zero above its length; ``fill`` at
  most ``8 * DATA_BYTES - 1 + V_W + 7``, below ``2 * 8 * DATA_BYTES`` when a beat is taken,
  non-zero and a whole number of bytes while flushing; no beat taken during a flush except in
  the cycle the flush ends;
- streams: one open per segment command, presented with the segment's tag, only after the
  previous stream closed; data only inside an open stream; one status per closed stream; one
  ``done`` per status, with the tags in segment order and the fields the scheduler fills at
  zero; one checksum beat per segment, with the segment's tag, before the next command.
- covers: a full final beat, a merged beat longer than an output beat, the accumulator holding
  two output beats, the status queue full.

Properties are disabled in reset and at time 0 (the simulator evaluates clocked properties once
on the random initial values before any reset is applied).

Limits
------

- Fixed-Huffman blocks only; the dynamic tables and stored blocks of the table builder are not
  built.
- ``dat_full`` is not used to stop early: the stream always runs to its end.
