Encoder and bit packer (``amp_enc``)
====================================

The encoder turns one segment's token stream (from the token buffer, with block ends marked)
into the segment's compressed bytes, exactly as the compression algorithm page defines them
("Bit stream of a segment", "Framing"), and writes them through one writer port of the write
DMA. It codes up to ``N_TOK`` tokens per cycle with the fixed Huffman code or with the dynamic
code of the block that the shared Huffman table builder sends (``amp_htb_if``), writes stored
blocks from the source bytes it re-reads through its own read DMA port, packs the bits, inserts
block headers, end-of-block codes, the segment end, the zlib or gzip header on the first
segment and the trailer on the last, stops producing output early when the stream reaches its
capacity, and reports the segment done once the write DMA has made the stream durable.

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
                                           ``huff``, ``first_seg``, ``last_seg``,
                                           ``src_addr``, ``gather``, ``gather_cnt``,
                                           ``seg_start``, ``dst_addr``, ``dst_cap``
``tok``       --      ``amp_tok_if.dst``   ``N_TOK`` wide: the segment's tokens with ``eob`` and
                                           ``last``, from the token buffer
``cks``       --      ``amp_cks_if.dst``   the segment's CRC-32, Adler-32 and byte count
``htb``       --      ``amp_htb_if.enc``   this lane's table-builder results: block type, code
                                           table beats, header bit beats
``src_rd``    --      ``amp_rd_if.req``    read DMA requester port, ``DATA_BYTES`` wide: source
                                           re-reads of stored blocks
``wr``        --      ``amp_wr_if.wr``     write DMA writer port, ``DATA_BYTES`` wide
``done``      --      ``amp_done_if.src``  segment done with its result
``halt``      --      ``amp_halt_if.unit`` block-boundary halt and step from the debug unit,
                                           ``stopped`` to it
``dbg_code``  --      ``amp_dbgrd_if``     debug reads of the code table (modport ``unit``,
                                           target CODE)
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
  bytes and ``dat_last``).
- Early stop: once ``dat_full`` is seen high while the stream is open (the capacity is
  reached), the encoder sends no further beat of the stream but its final one, which carries
  ``dat_last`` and at least one byte (the write DMA drops it and reports ``sts_overflow``). It
  still takes every remaining token beat of the segment at one beat per cycle, takes the
  builder's results of the remaining blocks (their tables are loaded and released, nothing is
  coded), skips the source re-read of the remaining stored blocks, and ends the segment as
  usual. The overflow is reported in ``done`` (below).
- It takes exactly one ``cks`` beat per segment, in every format, at any time after the command
  and before the segment end is complete; ``cks.ready`` is high from the command until one is
  taken. Only the last segment of a zlib or gzip job uses the values (the trailer).
- ``done`` is sent once per segment, after the stream's status: ``tag`` of the segment;
  ``bytes_produced = sts_bytes``; ``status``, ``err``: ``ST_AXI_WR_ERR`` with
  ``ERR_AXI_DECERR`` when ``sts_err`` with ``sts_resp = DECERR``, ``ERR_AXI_SLVERR`` for any
  other ``sts_err``; else ``ST_AXI_RD_ERR`` (``ERR_AXI_DECERR`` or ``ERR_AXI_SLVERR`` from
  ``rsp_resp``) when a stored block's source re-read of the segment ended with ``rsp_err``;
  else ``ST_OUTPUT_OVERFLOW`` with ``ERR_OUTPUT_FULL`` when ``sts_overflow`` or the early stop
  dropped a beat; else ``ST_OK`` with ``ERR_NONE``. ``bytes_consumed``, ``checksum`` and
  ``err_bit_offset`` are zero (the segment scheduler fills them). Results leave in segment
  order.

Bytes of a segment
~~~~~~~~~~~~~~~~~~

Bits are packed from the least significant bit of each byte. In order:

1. Header, first segment only: zlib ``CMF`` = ``(CINFO << 4) | 8`` with ``CINFO =
   log2(CWIN_BYTES) - 8``, ``FLG`` with ``FLEVEL`` 1 (``level = LVL_FAST``), 2
   (``LVL_DEFAULT``) or 3 (``LVL_BEST``), ``FDICT`` = the command's ``dict`` and ``FCHECK``
   (the six ``FLG`` values are constants computed at elaboration); with ``dict`` the command's
   ``dict_id`` (the preset dictionary's Adler-32, filled in by the segment unit's lane control)
   follows, most significant byte first: one control beat of 16 or 48 bits. gzip
   ``1F 8B 08 00 00 00 00 00 XFL FF`` with ``XFL`` 4 (fast), 0 (default) or 2 (best); raw
   nothing (a raw job's dictionary leaves no trace in the stream).
2. For each block, in the type below: ``BFINAL = 0`` and ``BTYPE`` before its first token.

   - fixed (``BTYPE = 01``, the three bits ``010`` from the least significant): its tokens in
     the fixed code (RFC 1951, section 3.2.6): literal/length code most significant bit
     first, length extra bits, 5-bit distance code most significant bit first, distance extra
     bits, extra bits least significant first; end-of-block (symbol 256, seven zero bits)
     after the beat with ``eob``.
   - dynamic (``BTYPE = 10``): the header bits of the builder's ``hdr`` beats in order, then
     the tokens in the same field order with the codes and lengths of the block's ``tbl``
     beats, then the code of symbol 256.
   - stored (``BTYPE = 00``): zero bits to the byte boundary, ``LEN = Bs`` and ``NLEN = ~Bs``
     (16 bits each, least significant byte first), then the block's ``Bs`` source bytes, where
     ``Bs`` is the number of bytes its tokens cover (a literal 1, a match its length).

   The type: ``huff = fixed`` segments code every block fixed and use no builder result.
   Otherwise each block (each run of tokens up to a beat with ``eob``) takes the next ``res``
   beat of ``htb``: its ``res_btype`` is the block's type; a dynamic ``res`` is followed by
   316 ``tbl`` beats (symbols 0 .. 315) and the ``hdr`` beats up to ``hdr_last``.
3. Segment end. Not the job's last segment: ``BFINAL = 0``, ``BTYPE = 00``, zero bits to the
   byte boundary, ``00 00 FF FF``. Last segment: ``BFINAL = 1``, ``BTYPE = 01``,
   end-of-block, zero bits to the byte boundary.
4. Trailer, last segment only: zlib Adler-32 most significant byte first; gzip CRC-32 then
   ``isize``, each least significant byte first; raw nothing.

Stored-block source: the block's bytes are read with one command on ``src_rd``:
``cmd_addr = src_addr``, ``cmd_gather``, ``cmd_gather_cnt`` from the segment command,
``cmd_skip = seg_start + O`` with ``O`` the source bytes of the segment's earlier blocks,
``cmd_len = Bs``, ``cmd_tag = tag``; the response bytes are the block's payload. A response
with ``rsp_err`` ends the block's payload there (the output is then not defined) and marks the
segment's result (above).

A block begins with the first token after the segment start or after an ``eob`` beat. A beat
with ``last`` also ends an open block (the token buffer always sets ``eob`` there; a checker
flags a ``last`` without it). A segment with no token (one beat, ``count = 0``, ``last``) has no
block: a raw last segment of zero bytes is ``03 00``.

Halt at a block boundary
~~~~~~~~~~~~~~~~~~~~~~~~

``halt`` (``amp_halt_if``, modport ``unit``; register map "Halt, step and debug reads"):

- Block boundary: the sequencer is in ``ENC_TOK`` with no block open and none typed, so its next
  token beat would start a block (after taking its type under ``huff = dynamic`` or ``auto``):
  at a segment's first block, after the stream's zlib or gzip header, and after each block's
  last bit (its end-of-block code, or a stored block's last payload beat).
- While ``halt`` is high and no step is pending, no block starts there: no token beat with tokens
  is taken and no block type is popped. Blocks already started run to their end; the segment's
  final empty beat (a segment of zero bytes) still passes to the segment end, and the segment
  end, trailer and ``done`` are not held (they start no token block). Segment commands are still
  taken while halted; the new segment's stream open and header go out and it stops at its first
  block.
- ``stopped`` (a flop) is high in the cycle after one in which the sequencer was idle without
  taking a command, or held at a block boundary with ``halt`` high and no step pending or
  arriving; it is high after reset. It falls in the cycle after a step pulse.
- ``step`` (a one-cycle pulse while stopped) gives one block credit: the next block starts
  although ``halt`` is high, and the credit is used by that start; the encoder then stops at
  the boundary after that block. A credit is dropped when ``halt`` falls.
- The builder's results are taken while halted (table credit above), so a halted lane never
  holds the table builder.

Debug reads (target CODE)
~~~~~~~~~~~~~~~~~~~~~~~~~

- ``dbg_code`` (``amp_dbgrd_if``): ``req_ready`` is always high; each request is answered by one
  ``rsp_valid`` pulse in the next cycle.
- ``req_addr`` 0 .. 315 (literal/length symbols 0 .. 285, distance symbols at 286 .. 315):
  ``rsp_data[3:0]`` is the code length and ``rsp_data[30:16]`` the code bits in stream order
  (first bit in bit 16), of the table of the last dynamic block the encoder started; other bits
  are 0; all 0 before the first dynamic block since reset.
- Read through the lookup port of code-table copy 0 (its own read port, the one the packer's
  slot 0 uses). ``rsp_err`` (data 0) when ``req_addr`` is above 315, when ``stopped`` is low, when
  stage ``E2`` holds a dynamic token beat (its lookup data are held in that port's output
  register) or a lookup is issued in the same cycle, or when that table's half has since been
  reserved for a later table (the builder's next dynamic result for this lane may arrive while
  the lane is stopped; the old table is then being overwritten).

Timing
------

- Throughput: one token beat per cycle and one output beat per cycle. The packer takes a beat
  whenever fewer than ``8 * DATA_BYTES`` bits wait in it after this cycle's output; a token
  beat holds at most ``48 * N_TOK + 7`` bits (391 server, 199 bring-up: a dynamic match is at
  most 15 + 5 + 15 + 13 bits), so the token input stalls only while the coded bits outrun the
  write port (``8 * DATA_BYTES`` bits per cycle). A lane gives at most about 9 coded bits per
  input byte on typical data, 72 (server) or 36 (bring-up) bits per cycle, far below the port.
- Per dynamic block: one cycle for the 3-bit header with the first 64 header bits, one per
  further 64 header bits (at most 36 in all), one for the end-of-block code. Per stored block:
  its token beats are taken at one per cycle without coding, then about 6 cycles until the read
  command, the read latency, and one cycle per ``DATA_BYTES`` of payload.
- Results from the builder: ``res_ready`` is high only while the loader waits for a result
  (not while it takes ``tbl`` or ``hdr`` beats; it takes the next ``res`` beat again from the
  cycle after a table's last ``hdr`` beat, while that table's last header word is written),
  the block-type queue (two entries) has room and one of the two table halves is free
  (neither reserved, loading, loaded nor in use); a dynamic ``res`` beat reserves that half.
  ``tbl_ready`` and ``hdr_ready`` are then high for the whole table (one ``tbl`` beat and one
  header beat per cycle), while the current block is being coded and whatever the output
  does. A table half is free once the block that used it has ended.
- Block release, the encoder's side of the table credit (table builder page, "Table
  credit"): after the encoder takes a ``tok`` beat with ``eob`` and ``cred`` (a block that
  requested a table) it takes no further ``tok`` beat until the sequencer has passed the end
  of that block: the block's type entry was popped at its start, and a dynamic block's half is
  freed with its end-of-block code, any other block's with its last beat (``blk_end``, raised
  only for a beat with ``cred``, which the skid buffer carries with the beat, so that the end
  of a block without a table never ends the wait of a later block). Blocks without ``cred``
  (``huff = fixed``) cost no wait. ``tok.ready`` stays a function of flops (the
  skid buffer's and the release flag). So the token buffer sees the block released at the
  next ``tok`` handshake and keeps at most two of the lane's blocks between request and
  release, which leaves a free half and type entry for every result the builder presents.
  Cost: the beat after an ``eob`` beat with ``cred`` waits until the ``eob`` beat has left the
  skid buffer and passed the sequencer (about 3 cycles, more while the output stalls).
- Per segment: the header, the segment end (one beat, two for a non-last segment) and the
  trailer each take one pipeline slot; the accumulator takes the next stream's first beat in
  the cycle the previous stream's final beat leaves it.
- Latency, without stalls: a token beat taken on ``tok`` in cycle ``c`` is in the accumulator in
  cycle ``c + 6 + log2(N_TOK)`` (``c + 9`` server, ``c + 8`` bring-up); a full output beat is on
  ``wr`` the cycle after the accumulator holds it, and so is the final beat after the
  accumulator has taken the trailer (or the segment end). ``done`` is valid the cycle after
  the status handshake.

Microarchitecture
-----------------

Pipeline
~~~~~~~~

=======  =====================================================================================
stage    work (logic feeding the stage register)
=======  =====================================================================================
``IN``   ``amp_skid_buffer`` on ``tok`` (registered ready; closed after an ``eob`` beat until
         the block's end, see *Timing*)
``E1``   sequencer: the next pipeline beat, a token beat (with ``hdr``: block header before
         the first token; ``eob``) or a control beat (header, segment end, stored-block bytes,
         trailer) with up to 96 bits of payload
``E2``   per slot the fixed-code lookup (``amp_enc_code``): literal/length code reversed for
         least-significant-first packing and its length (7, 8 or 9), length extra bits and
         count (0 .. 5), distance code reversed (5 bits) and the distance extra bits and count
         (0 .. 13); for a dynamic block the literal/length and distance symbols address the
         slot's copies of the code table RAMs in the same cycle (read data at ``E2``)
``E3``   per slot the token's bit string (at most 48 bits: the four fields shifted by the
         running length, shifts of at most 35 places), the codes from the table RAMs for a
         dynamic block; the fixed block header is put in front of slot 0; control beats cut
         their payload into 32-bit slots
``M1``   merge tree, first level: slot pairs, ``lo | hi << len(lo)``
``M2``   second level (the last one for bring-up)
``M3``   third level (server only)
``MS``   ``amp_skid_buffer`` of the merged beat (value, length, ``align``, ``eos``):
         registered ready towards the packer, so the accumulator's take ends here
``ACC``  bit accumulator: the merged string ``V`` (at most ``48 * N_TOK + 7`` bits) is placed
         above the held bits, full output beats are taken from the bottom
``OUT``  ``amp_skid_buffer`` to ``wr.dat_*``; in early stop every beat but the final one is
         dropped before it
=======  =====================================================================================

The last merge level adds 7 to the length of a beat with an end-of-block (its seven bits are
zero). ``E1`` to the last merge stage move under one enable, ``pipe_en = !P.valid || P.ready``,
where ``P`` is the last merge stage's beat and ``P.ready`` the ready of the merged-beat skid
buffer ``MS``, a flop: the accumulator's take, which depends on its fill and flush state and on
the output skid buffer, stalls ``MS`` only, and the stall of every packer stage, the sequencer
and the code table reads starts from a register. The token skid buffer and the output skid
buffer register the ready signals at both ends, so no ready path leaves the unit
combinationally.

Buffering between ``tok`` and ``wr``: when ``wr.dat_ready`` is held low and the sequencer is in
``ENC_TOK``, the encoder takes token beats until it holds, from the writer port back: 2 output
beats of ``DATA_BYTES`` bytes in the output skid buffer ``OUT``; in the accumulator at least
``8 * DATA_BYTES`` and at most ``8 * DATA_BYTES - 1 + 48 * N_TOK + 7`` bits (it takes no merged
beat once ``8 * DATA_BYTES`` bits remain after the output); 2 merged beats in ``MS``; one beat
in each of ``E1``, ``E2``, ``E3`` and the ``log2(N_TOK)`` merge stages (5 pipeline beats on
server, 4 on bring-up, each the coded form of one token beat); 2 token beats in the token skid
buffer ``IN``. Then ``tok.ready`` falls. So ``log2(N_TOK) + 7`` token beats (server 10,
bring-up 9) are inside the encoder past the accumulator's input when it stops, besides the
beats whose bits are in the accumulator and in ``OUT``: two merged beats more than before the
``MS`` stage. Which token beats these are depends on the coded size of each (one merged beat
per token beat, control beats included: headers, end-of-block codes and stored-block data take
pipeline slots of their own).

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
fills from the least significant bit. A fixed match is at most 8 + 5 + 5 + 13 = 31 bits, a
dynamic one 15 + 5 + 15 + 13 = 48; the slots are 48 bits wide.

Dynamic code tables
~~~~~~~~~~~~~~~~~~~

- Per slot one literal/length table (``amp_ram_1r1w``, 572 x 19 bits: address
  ``{symbol, half}``) and one distance table (60 x 19 bits, ``{distance symbol, half}``); an
  entry is the code reversed over its length (15 bits) and the length (4 bits). ``N_TOK``
  copies give every slot its two lookups per cycle with one read port each; a write goes to
  all copies at once. Server: 8 x (10868 + 1140) bits, bring-up 4 x the same, per lane.
  Banking by symbol instead would need a conflict-free assignment of up to ``N_TOK`` different
  symbols per cycle, which no fixed banking gives.
- Double buffering: the loader (``amp_enc_tbl``) writes the next table into one half
  (``ld_half``) while the sequencer's blocks read the other (``use_half``). A half is
  allocated (reserved) by a dynamic ``res`` beat, counted as loaded after the header's last
  word is written, taken by the sequencer at the start of a dynamic block and freed at that
  block's end; at most two halves are allocated, so the loader never writes a half in use.
- ``tbl`` beats: registered, the code reversed (15-bit reversal and a right shift by
  ``15 - len``), written the next cycle; the code of symbol 256 is also kept in a register per
  half for the end-of-block beat.
- Header: the ``hdr`` beats (1 .. 32 bits each) are repacked into 64-bit words (a 96-bit
  accumulator) and written into a header RAM (``amp_ram_1r1w``, 128 x 64 bits, address
  ``{half, word}``); a flush cycle after ``hdr_last`` writes the last partial word. The word
  count and the bits of the last word are kept per half. A header has at most
  ``14 + 19 * 3 + 316 * 7 = 2283`` bits, 36 words.

Stored blocks
~~~~~~~~~~~~~

- The source bytes are not in the token stream; the encoder re-reads them through its lane's
  read DMA port (``RD_ENC`` ports at the top) rather than keeping a raw-byte buffer beside the
  tokens (which would cost 2 x 64 KiB per lane for the two halves of the largest blocks).
- Byte count (``amp_enc_cnt``): every token beat taken gives, one stage later, the bytes per
  slot, then their sum (a tree of ``N_TOK`` 9-bit adds), then the block's running count; a beat
  with ``eob`` ends the block: its ``Bs`` is registered, and the segment offset ``O`` of the
  next block is updated, then ``seg_start + O`` registered. The sequencer waits until this
  pipeline is empty before using ``Bs`` and the block's offset (about 5 cycles).
- Sequence: the block's token beats are taken at one per cycle and dropped; the read command
  is issued; the control beat with ``BFINAL``, ``BTYPE = 00`` and the alignment, then ``LEN``
  and ``NLEN`` enter the pipeline; then each response beat enters as one control beat of
  ``8 * rsp_nbytes`` bits (``N_TOK * 32 = 8 * DATA_BYTES`` bits of control payload in both
  configurations).
- Bandwidth: a stored block's bytes are read twice, once by the feeder and once by the
  encoder, so a stored block costs its ``Bs`` bytes of extra read bandwidth: at most 100 % of
  the segment's input, reached only when every block is stored (``huff = auto`` on data that
  does not compress). The re-read runs at up to ``DATA_BYTES`` per cycle, four times a server
  lane's input rate; per block it adds the read latency to the encoder's time. On a server
  lane with 200-cycle memory a stored block of 16384 literals takes about 2048 cycles for its
  tokens, 200 for the read and 512 for the payload: about 6 bytes per cycle against the lane's
  8, so a lane that stores every block runs at about three quarters of its search rate.

Early stop
~~~~~~~~~~

- ``drop`` is set when ``wr.dat_full`` is high while the stream is open (from its open
  handshake to its final beat) and cleared by the next open. While set: the output beats of
  the accumulator are taken and dropped (``dat_valid`` low) except the one with ``last``; the
  sequencer issues no token beat (``tok.ready`` high at every cycle of ``ENC_TOK``), no header
  words, no end-of-block beat, no stored-block read or payload (a payload already being read
  is taken and dropped); it still takes every builder result and the segment end and trailer
  beats go through, so the stream ends with its final beat.
- The segment's result carries ``ST_OUTPUT_OVERFLOW`` when a beat was dropped, also when the
  write DMA's status does not report it.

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

States (``enc_state_e``): ``ENC_IDLE``, ``ENC_OPEN``, ``ENC_HDR``, ``ENC_TOK``, ``ENC_BLK``,
``ENC_DRD``, ``ENC_DHDR``, ``ENC_DEOB``, ``ENC_SDROP``, ``ENC_SWAIT``, ``ENC_SCMD``,
``ENC_SHDR``, ``ENC_SLEN``, ``ENC_SDATA``, ``ENC_END``, ``ENC_STORED``, ``ENC_TRAILER``,
``ENC_CKS``.

- ``ENC_IDLE``: takes the segment command. ``ENC_OPEN``: presents the stream open and records
  the tag in the status queue on the handshake. ``ENC_HDR``: the zlib or gzip header beat (first
  segment, not raw). ``ENC_TOK``: token beats until the one with ``last``; a block is open from
  its first token to the beat with ``eob``; with no block open and none typed it is at a block
  boundary, where ``hold`` (halt) keeps it from taking a beat with tokens or going to
  ``ENC_BLK``. One condition gates both the token handshake and the issue into ``E1``: a token
  beat enters ``E1`` in the cycle the token port takes it, never while a hold or the wait for
  its block's type keeps it waiting (in early stop it is taken and dropped). In a segment that
  is not ``huff = fixed``, the first token beat of a block is not taken before ``ENC_BLK`` has
  taken the block's type from the type queue: fixed goes back to ``ENC_TOK``; dynamic waits for
  a loaded table, then ``ENC_DRD`` reads header word 0 and ``ENC_DHDR`` issues the header words
  (the first with the 3-bit block header in front), then ``ENC_TOK`` codes the block's beats
  with the table half; after the beat with ``eob``, ``ENC_DEOB`` issues the code of symbol 256
  and frees the half.
  Stored: ``ENC_SDROP`` takes the block's beats up to ``eob``, ``ENC_SWAIT`` waits for the byte
  count, ``ENC_SCMD`` presents the read command, ``ENC_SHDR`` and ``ENC_SLEN`` issue the block
  header with alignment and ``LEN``/``NLEN``, ``ENC_SDATA`` the payload beats up to
  ``rsp_last``. ``ENC_END``: the segment-end bits. ``ENC_STORED``:
  ``00 00 FF FF`` (non-last segment, ``eos``). ``ENC_TRAILER``: waits for the checksums, then the
  trailer beat (``eos``). ``ENC_CKS``: waits for the checksums when the trailer does not need
  them. Then ``ENC_IDLE``.
- The checksum beat is taken into a register whenever it is valid while a segment is in
  progress and none is held.
- Status and done (``amp_enc_sts``): a two-entry queue of the tags of open streams
  (``amp_fifo_sync``) and a two-entry queue of the stream's own flags (re-read error with its
  response, early-stop drop), pushed when the stream's final beat is sent; each write status
  pops one of each and fills the ``done`` register, which holds until ``done.ready``;
  ``sts_ready`` is high while that register is empty and the flags of the stream are queued.

Reset
~~~~~

``rst_ni`` resets the sequencer state, the valid bits of every stage, ``fill`` and the flush
flag, the checksum-held flag, the status queues and the ``done`` valid, the loader state and
its half pointers and counts, the type queue, the byte-count pipeline's valid bits, the drop
and stream-open flags, the re-read error flag, the block-release flag, the halt step credit
and ``stopped`` (reset to 1), the debug-read response valid and the last-started table's
flags (seen, half, stale). The token, code and bit registers and ``acc`` are datapath
registers with enables and no reset.

Modules
-------

- ``amp_enc``: top, parameter checks, skid buffers (token input, merged beat, output),
  connection.
- ``amp_enc_ctrl``: sequencer, stream open, checksum register, ``E1``.
- ``amp_enc_code``: fixed-code lookup, literal/length and distance symbols and extra bits of
  one token (combinational, one per slot).
- ``amp_enc_tbl``: builder results: type queue, table loader and its credit (``res_ready``),
  code table RAMs (``N_TOK`` copies, two halves), header repacking and header RAM, debug reads
  of the code table.
- ``amp_enc_cnt``: source byte count per block and segment offset for stored blocks.
- ``amp_enc_pack``: ``E2``, ``E3`` and the merge tree.
- ``amp_enc_acc``: bit accumulator, flush, output beats.
- ``amp_enc_sts``: status queue, result and ``done`` register.
- ``amp_enc_halt``: block-boundary halt: step credit, ``hold`` to the sequencer, ``stopped``.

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

Verification
------------

- The top-level tests that exercise the dynamic and stored paths are ``tb_compress_dynamic``,
  ``tb_compress_huff_corner``, ``tb_compress_htb_contend``, ``tb_compress_latency_dyn``,
  ``tb_compress_early_stop`` and the split-job tests; they need the segment scheduler to
  dispatch ``huff = dynamic`` and ``huff = auto`` jobs to the lanes.
- Measured with ``tb_compress_latency_dyn`` (server, lanes=1, 100-cycle memory, whole-job
  dispatch) at commit 4c32649 (with the merged-beat skid buffer): 1708, 2040 and 2216 cycles
  from the doorbell to the record for the text, binary and mixed 4 KiB inputs (target 2,400);
  bring-up 2579, 2989 and 3379 cycles (no target). ``tb_compress_latency`` (huff = fixed) at the
  same commit: 946, 944 and 945 cycles on server (target 1,200), 1460, 1460 and 1624 on
  bring-up (no target). Each figure is 2 cycles above the README's figure of the same test
  (942 to 944 and 1706 to 2214 cycles on server, 1458 to 1622 and 2577 to 3377 on bring-up),
  which is from an earlier full ``make test`` recorded at commit 0afed1d; the tree just before
  the skid buffer was not run, so the difference is not measured for this change alone. The
  unstalled latency of a token beat through the encoder is one cycle longer (*Timing*).
- ``tb_compress_table_credit_hold`` fails its construction check on both configurations at
  that commit (the lane of the dynamic job's segment 1 does not stop in the table builder
  page's narrow state): its stop point was tuned on the buffering before ``MS``, which holds
  two merged beats more (*Pipeline*). No bound assertion fired in either run. The test was
  rebuilt since on the conveyor split (known issues, "Failing tests").
- The code table RAMs are 5 fake-RAM macros (128 x 64) per literal/length copy under the
  ASAP7 mapping, 40 per server lane, with 19 of 64 bits used; packing three entries per word
  (written on every third ``tbl`` beat, which arrive in symbol order) would cut that to 2 per
  copy.

- Halt and the CODE debug reads were run at the top level on bring-up only, with the debug
  unit's connection as it stood in the working tree (not yet in the repository):
  ``tb_dbg_halt_step`` passed (a 10,192-byte compress job of 4 blocks: 4 halts, 4 steps) and
  ``tb_dbg_reads`` passed (8 CODE reads, all equal to the model's codes). Not run on server.

Limits
------

- The checker (``dv/sva/enc``) does not yet cover the ``htb`` and ``src_rd`` ports.
