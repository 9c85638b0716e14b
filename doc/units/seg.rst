Segment scheduler, feeder and checksum (seg)
============================================

The ``seg`` unit takes compress jobs from the queue manager, runs each one on a compression lane,
feeds the lane its source bytes, computes the checksums of those bytes, and reports the job's
result. In the current release every compress job runs whole as one segment on one free lane
(the compression page, "Segments"): ``seg_start = 0``, ``seg_len = src_len``, ``prime_len = 0``,
first and last segment; the ``lanes`` and ``prime`` descriptor fields are not used.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Port
     - Type
     - Use
   * - ``job``
     - ``amp_job_if.dst``
     - compress jobs from the queue manager (validated descriptors)
   * - ``done``
     - ``amp_done_if.src``
     - one result per job to the queue manager
   * - ``rd[NUM_CLANES]``
     - ``amp_rd_if.req``
     - source reads of lane ``l``'s feeder, ``DATA_BYTES`` wide
   * - ``mlane_seg[NUM_CLANES]``
     - ``amp_seg_if.src``
     - segment command to the match-search lane
   * - ``mlane_bytes[NUM_CLANES]``
     - ``amp_bs_if.src``
     - the segment's bytes, ``CLANE_BYTES`` wide
   * - ``tokbuf_seg[NUM_CLANES]``
     - ``amp_seg_if.src``
     - segment command to the token buffer
   * - ``enc_seg[NUM_CLANES]``
     - ``amp_seg_if.src``
     - segment command to the encoder
   * - ``enc_cks[NUM_CLANES]``
     - ``amp_cks_if.src``
     - CRC-32, Adler-32 and byte count of the segment's bytes, for the trailer
   * - ``enc_done[NUM_CLANES]``
     - ``amp_done_if.dst``
     - segment done from the lane's encoder

Parameters: ``NUM_CLANES`` (1 to 4), ``CLANE_BYTES`` (4 or 8), ``DATA_BYTES`` (AXI bytes per
beat, 16 or 32, a multiple of ``CLANE_BYTES``), ``CWIN_BYTES`` (a power of two from 256 to 32768;
not used by the logic of this release). They are checked at elaboration.

Structure
---------

.. code-block:: text

   job --> amp_seg_sched --start--> amp_seg_lane[l] --> mlane_seg[l], tokbuf_seg[l], enc_seg[l]
   done <-- (result register,        |   ^   ^  <-- enc_done[l]
             round robin)  <--result-+   |   +----> enc_cks[l]
                                     |   | cks result (lane l)
                              start  v   |
                            amp_seg_feeder[l] --rd[l]--> read DMA
                              |  beats --> mlane_bytes[l]
                              +--beat copy (request/grant)--> amp_seg_cks (one engine)

- ``amp_seg``: unit top; checks the parameters and connects the parts.
- ``amp_seg_sched``: takes jobs, picks the lane, answers unsupported jobs, returns results.
- ``amp_seg_lane`` (one per lane): the lane's job: segment commands, feeder start, checksum and
  encoder results, and the job result.
- ``amp_seg_feeder`` (one per lane): source read and width conversion.
- ``amp_seg_cks``: the checksum engine, ``DATA_BYTES`` per cycle, one context per lane;
  ``amp_seg_cks_fin`` completes a stream's last beat (registers F0 to F5 below).
- ``amp_seg_pkg``: the CRC-32 constants and constant functions (zero-advance matrices, matrix
  product as XOR trees) and the Adler-32 folding and reduction shared by the two.

Scheduler (amp_seg_sched)
-------------------------

- A job with ``huff = dynamic`` or ``huff = auto`` is taken when the unsupported-result register
  is empty and completes at once: status ``UNSUPPORTED``, error ``UNSUP_HUFF``, byte counts,
  checksum and bit offset 0. It reads nothing, writes nothing and uses no lane.
- A job with ``huff = fixed`` is taken when a lane is idle and goes to the idle lane with the
  lowest index. Jobs are taken in dispatch order, one per cycle at most; ``job.ready`` is low
  while every lane is busy (and, for an unsupported job, while its register is full). With
  ``NUM_CLANES`` jobs in flight every lane is in use.
- Results of the lanes and of unsupported jobs are selected round robin (``amp_rr_arb``) into a
  ``done`` output register, which holds tag and result stable until ``done.ready``. A lane is
  idle again in the cycle after its result is moved into that register.

Lane control (amp_seg_lane)
---------------------------

States (``lane_state_e``): ``LANE_IDLE``, ``LANE_RUN``, ``LANE_RESULT``.

- On start the lane loads the segment command (``seg_cmd_t``): ``tag``, ``fmt``, ``level``,
  ``huff`` from the descriptor; ``first_seg = last_seg = 1``; ``gather`` and ``gather_cnt`` from
  ``flag_gather`` and ``gather_cnt``; ``src_addr``; ``job_len = seg_len = src_len``;
  ``seg_start = prime_len = 0``; ``dst_addr`` and ``dst_cap`` from the descriptor. It presents
  the command on ``mlane_seg``, ``tokbuf_seg`` and ``enc_seg`` (each valid until its own ready,
  command stable) and starts the feeder.
- The checksum engine's result for the lane is held and presented on ``enc_cks`` with the job
  tag until taken. The encoder takes exactly one ``enc_cks`` per segment, in every format (raw
  too); the lane also keeps the values for the job result. ``enc_cks`` may become valid before
  the match-search lane has taken the last bytes of the segment (the engine works on the DMA
  beats, which run ahead of the lane by up to two beats).
- ``enc_done`` is taken once per segment, while the lane runs (``ready`` high until then). Its
  result gives ``bytes_produced`` and the encoder's status (``OK``, ``OUTPUT_OVERFLOW`` with
  ``OUTPUT_FULL``, or ``AXI_WR_ERR`` with ``AXI_SLVERR``/``AXI_DECERR``) and error code.
- When all three commands and the feeder start were taken, the feeder has ended the byte
  stream, ``enc_cks`` was taken and ``enc_done`` was received, the lane forms the job result and
  holds it (``LANE_RESULT``) until the scheduler takes it:

  - ``bytes_consumed = src_len``; ``bytes_produced`` from the encoder; ``err_bit_offset = 0``;
  - ``checksum`` = Adler-32 for zlib, CRC-32 for raw and gzip (of the bytes fed to the lane);
  - status, first match wins: a source read error (``AXI_RD_ERR``, ``AXI_DECERR`` for a DECERR
    response, else ``AXI_SLVERR``); the encoder's ``AXI_WR_ERR`` (its error code); the
    encoder's ``OUTPUT_OVERFLOW`` (its error code); else ``OK`` / ``NONE``.

Feeder (amp_seg_feeder)
-----------------------

States (``feed_state_e``): ``FEED_IDLE``, ``FEED_CMD``, ``FEED_DATA``, ``FEED_ZERO``,
``FEED_DRAIN``.

- ``src_len > 0``: one read command on ``rd`` (``cmd_addr`` = source address bits 47:0,
  ``cmd_len = src_len``, ``cmd_tag`` = job tag, ``cmd_gather`` and ``cmd_gather_cnt`` from the
  descriptor, so the DMA walks a gather list itself). ``src_len = 0``: no read.
- Each returned beat (bytes from byte 0; every beat but the last is full) enters a two-entry
  beat FIFO (``amp_fifo_sync``) and, in the same cycle, the checksum engine. A beat is taken from
  the DMA only when the FIFO holds fewer than two entries (a registered condition, so there is
  no combinational path from the lane's ready to the DMA) and the checksum engine grants the
  lane. Two entries cover the engine's round-robin wait at the lane's full rate.
- The FIFO head is cut into ``DATA_BYTES / CLANE_BYTES`` lane beats, byte 0 first: every lane
  beat is full (``CLANE_BYTES``) except the stream's last, which has ``last`` and 0 to
  ``CLANE_BYTES`` bytes. Full rate: one lane beat per cycle.
- ``src_len = 0``: the feeder sends one beat with ``nbytes = 0`` and ``last`` (and an empty beat
  to the checksum engine).
- A read error beat (``rsp_err``) ends the command: the full beats before it have been fed; the
  error beat becomes a final lane beat with ``nbytes = 0`` and ``last``; the lane reports
  ``AXI_RD_ERR`` with the beat's response. The checksums then cover the bytes fed.
- The feeder reports the end of the stream when the final lane beat is taken. ``rd.abort`` is
  not used (held low) in this release.

Checksum engine (amp_seg_cks)
-----------------------------

One engine for all lanes. It takes one beat of up to ``DATA_BYTES`` bytes per cycle from the
feeders, round robin, with one rule: a lane granted in one cycle is not granted in the next, so
the context update of a lane may take two cycles (a lane needs one beat every
``DATA_BYTES / CLANE_BYTES`` cycles). Per lane a context holds the CRC-32 register, the Adler-32
sums ``a`` and ``b`` and the byte count; it resets to CRC ``0xFFFFFFFF``, ``a = 1``, ``b = 0``,
count 0, and again after each stream's last beat.

For a beat of ``n`` bytes (``n = DATA_BYTES`` except on the last beat), with the bytes placed at
the end of a ``DATA_BYTES`` block after ``DATA_BYTES - n`` zero bytes:

- CRC-32 (reflected, polynomial 0xEDB88320): ``crc' = Z_n(crc) ^ G(block)``, where ``G`` is the
  CRC register change of the block from a zero register (leading zeros do not change it) and
  ``Z_n`` the change of the register by ``n`` zero bytes. Both are XOR matrices computed at
  elaboration by constant functions from the polynomial and applied as balanced XOR trees.
- Adler-32: ``a' = a + S``, ``b' = b + n * a + W`` (mod 65521) with ``S`` the byte sum and
  ``W = sum over the block's positions p of (DATA_BYTES - p) * byte[p]``; the leading zeros
  contribute nothing. ``W`` is formed from the sums ``T_j`` of the bytes whose weight has bit
  ``j`` set: ``W = sum_j T_j << j``. ``a`` and ``b`` are kept below 2^17 (not fully reduced) by
  folding, ``x = hi * 2^16 + lo`` becomes ``lo + 15 * hi`` (``2^16 = 15 mod 65521``); the final
  values are reduced by one conditional subtraction of 65521. No modulo operator is used.

Pipeline (one beat per cycle). Each row names the register a stage loads and the logic in
front of it:

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Register
     - Logic in front of it
   * - C0
     - arbitration; input register (lane, data, ``n``, last)
   * - C1
     - mask the bytes at and above ``n`` (the DMA leaves them undefined); shift the bytes up by
       the upper bits of ``DATA_BYTES - n``
   * - C2
     - shift by the lower three bits of ``DATA_BYTES - n``
   * - C3
     - ``G`` (XOR trees); byte sums of each group of 8 bytes for ``S`` and every ``T_j``
   * - C4
     - ``S`` and ``T_j`` over the groups
   * - C5
     - pair sums of ``T_j << j``
   * - C6
     - ``W``
   * - C7
     - read the lane context; full beat: ``Z_DATA_BYTES(crc) ^ G``, ``a + S``,
       ``b + DATA_BYTES * a + W``, count ``+ n``; last beat: ``a + S``, ``b + W``, count ``+ n``
   * - F0
     - fold ``a`` and ``b``; in the same cycle a full beat writes the lane context and a last
       beat resets it (the lane's next beat reads it in C7 two or more cycles later)
   * - F1
     - last beat: ``Z_1``, ``Z_2``, ``Z_4`` by bits 0 to 2 of ``n``; ``n * a`` partial products
       added in pairs
   * - F2
     - ``Z_8`` up to ``Z_DATA_BYTES`` by the upper bits of ``n``, then ``^ G ^ 0xFFFFFFFF``;
       ``n * a``
   * - F3
     - ``b + n * a``; ``a`` reduced by one conditional subtraction
   * - F4
     - ``b`` folded
   * - F5
     - ``b`` reduced; result register (lane, CRC-32, Adler-32 = ``b << 16 | a``, count)

Latency from the grant to the result: 14 cycles. The engine never stalls: a lane's result is a
one-cycle pulse that its lane control registers.

Resets and errors
-----------------

``rst_ni`` resets every control flop (lane states, flags, FIFOs, valid bits of the checksum
pipeline and the contexts); datapath registers are not reset. A read error is reported in the
job result; the stream still ends with ``last`` and the encoder's done is still awaited, so no
unit is left waiting.

Assertions
----------

Bound checkers (``dv/sva/seg``): ``mlane_bytes`` beats stable until ready, ``nbytes`` at most
``CLANE_BYTES`` and equal to it on every beat but the last; read commands and segment commands
stable until ready; one job per lane (no start while a lane is busy, each segment command,
``enc_cks`` and ``enc_done`` once per job, ``enc_done`` tag equal to the lane's tag); ``done``
stable until ready; at most one checksum grant per cycle and never to the lane granted in the
previous cycle; the read return ``rsp_nbytes`` at most ``DATA_BYTES``.
