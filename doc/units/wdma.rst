Write DMA (``wdma``)
====================

The write DMA takes byte streams from a parameterized array of writer ports and writes them to
host memory through the AXI4 write channels (AW, W, B) of the manager port. Each port opens a
stream at a byte address with a capacity, writes bytes at any rate and closes the stream. The
DMA packs the bytes to the destination alignment, assembles INCR bursts of up to 8 beats that
never cross 4 KiB, issues them under IDs from a free list, and returns one status per stream
when every B response of the stream has returned (the stream is *durable*). A stream that would
pass its capacity is cut at the capacity and flagged. The writer port protocol is fixed by the
interface ``amp_wr_if`` (``rtl/pkg/amp_wr_if.sv``); this page adds what the DMA guarantees on
it.

Parameters
----------

Module ``amp_wdma``. Checked at elaboration (``$error`` when violated).

.. list-table::
   :header-rows: 1

   * - parameter
     - type, default
     - legal values
     - meaning
   * - ``NUM_PORTS``
     - ``int unsigned``, 8
     - 1 .. 16
     - writer ports; port index = arbitration index
   * - ``DATA_BYTES``
     - ``int unsigned``, 32
     - 16 or 32
     - AXI data width in bytes (``AXI_DATA_W / 8``) and the writer port width; every
       ``amp_wr_if`` connected must have the same ``DATA_BYTES``
   * - ``OUTSTANDING``
     - ``int unsigned``, 32
     - 1 .. 64
     - AXI write bursts in flight (AW issued, B not yet returned); server 32, bring-up 4
   * - ``PRIORITY_PORTS``
     - ``logic [NUM_PORTS-1:0]``, ``'0``
     - any mask
     - ports that win the next burst slot over the others (completion records, MSI)

Internal sizes (local parameters, not settable): burst buffer ``BUF_BEATS = 16`` words per
port, burst descriptor queue ``DESC_DEPTH = 4`` per port, stream slots (streams open or
awaiting status) ``STREAM_SLOTS = 4`` per port and ``PRIO_STREAM_SLOTS = 16`` per port of
``PRIORITY_PORTS``, W queue ``WQ_DEPTH = 4`` bursts.

The priority ports carry the queue manager's completion records and MSI writes, one 64-byte or
4-byte stream per job, and the queue manager keeps up to one record or MSI write in flight per
descriptor cache entry (16, queue manager page, "Completion engine"). With 4 slots a port
could have only 4 such writes waiting for their B responses, which bounds one queue of short
jobs to about 4 jobs per write round trip; 16 slots let every cache entry have its write in
flight, so the cache, not the write DMA, is the bound. The data ports write one long stream per
job and need no more than 4. The slot index carried in the burst descriptors and the ID table
is ``log2(PRIO_STREAM_SLOTS)`` = 4 bits wide for every port; a port with 4 slots uses the low
2 bits.

Ports
-----

.. list-table::
   :header-rows: 1

   * - group
     - port
     - dir
     - width
     - meaning
   * - clock, reset
     - ``clk_i``
     - in
     - 1
     - core clock
   * -
     - ``rst_ni``
     - in
     - 1
     - synchronous active-low reset (already synchronized)
   * - writer ports
     - ``port[NUM_PORTS]``
     - ``amp_wr_if.dma``
     - array
     - one writer per element
   * - AXI4 AW
     - ``m_axi_awid``
     - out
     - 6
     - write ID, ``0 .. OUTSTANDING-1``
   * -
     - ``m_axi_awaddr``
     - out
     - 48
     - burst address, always aligned to ``DATA_BYTES``
   * -
     - ``m_axi_awlen``
     - out
     - 8
     - beats - 1, ``0 .. 7``
   * -
     - ``m_axi_awsize``
     - out
     - 3
     - ``log2(DATA_BYTES)`` (5 for 32 bytes, 4 for 16 bytes): full width
   * -
     - ``m_axi_awburst``
     - out
     - 2
     - ``2'b01`` INCR
   * -
     - ``m_axi_awlock``
     - out
     - 1
     - ``0`` normal access
   * -
     - ``m_axi_awcache``
     - out
     - 4
     - ``4'b0010`` normal non-cacheable, non-bufferable (the B response comes from the final
       destination, which is what "durable" needs)
   * -
     - ``m_axi_awprot``
     - out
     - 3
     - ``3'b010`` unprivileged, non-secure, data
   * -
     - ``m_axi_awqos``
     - out
     - 4
     - ``4'hF`` for a burst of a priority port, ``4'h0`` otherwise
   * -
     - ``m_axi_awvalid``, ``m_axi_awready``
     - out, in
     - 1, 1
     - AW handshake
   * - AXI4 W
     - ``m_axi_wdata``
     - out
     - ``DATA_BYTES*8``
     - write data, byte ``j`` at address ``awaddr + beat*DATA_BYTES + j``; bytes whose strobe
       is low are zero
   * -
     - ``m_axi_wstrb``
     - out
     - ``DATA_BYTES``
     - byte strobes
   * -
     - ``m_axi_wlast``
     - out
     - 1
     - last beat of the burst
   * -
     - ``m_axi_wvalid``, ``m_axi_wready``
     - out, in
     - 1, 1
     - W handshake
   * - AXI4 B
     - ``m_axi_bid``
     - in
     - 6
     - response ID
   * -
     - ``m_axi_bresp``
     - in
     - 2
     - response
   * -
     - ``m_axi_bvalid``, ``m_axi_bready``
     - in, out
     - 1, 1
     - B handshake; ``m_axi_bready`` is high whenever out of reset
   * - events
     - ``evt_burst_o``
     - out
     - ``NUM_PORTS``
     - bit ``p`` is high for one cycle, the first cycle a burst of port ``p`` is presented on AW
       (registered, with that burst's first ``m_axi_awvalid`` cycle); at most one bit per cycle

``m_axi_awid`` and ``m_axi_bid`` are 6 bits wide in every configuration; only the values
``0 .. OUTSTANDING-1`` are used. A B response whose ID has no write outstanding is a protocol
error of the subordinate (flagged by the bound checker, not handled).

Writer port behaviour
---------------------

The header of ``amp_wr_if`` is binding. In addition:

- **Open.** ``open_ready`` is high when the port has no open stream, no close in progress and a
  free status slot (at most ``STREAM_SLOTS = 4`` streams of the port, ``PRIO_STREAM_SLOTS = 16``
  for a priority port, are open or waiting for their status to be taken). The next open of a
  port is taken at the earliest in the cycle after the handshake of the beat with
  ``dat_last`` (one cycle later when the stream's last word spills into a further word).
  ``open_addr`` is any byte address; ``open_cap`` is the capacity in bytes (0 allowed).
  ``open_tag`` is not used by the DMA (statuses return in open order).
- **Data.** ``dat_ready`` is low while no stream is open; a beat presented in the cycle of the
  open handshake is accepted the cycle after at the earliest. ``dat_nbytes`` may be
  ``0 .. DATA_BYTES`` on any beat (larger values are illegal; the checker flags them); bytes
  ``dat_nbytes .. DATA_BYTES-1`` of ``dat_data`` are ignored. A beat with ``dat_nbytes = 0`` and
  no ``dat_last`` is accepted and has no effect. ``dat_ready`` also drops when the port's burst
  buffer or descriptor queue has no free entry (the port's bursts are waiting for the AXI bus).
  A port sustains one beat (``DATA_BYTES`` bytes) per cycle while its bursts are drained.
- **Close.** The beat with ``dat_last`` closes the stream. When that beat leaves a partly filled
  word after completing another one, the DMA spends one more cycle writing it: ``dat_ready`` is
  low for that cycle. ``open_ready`` returns the cycle after the close (two cycles after when
  that extra cycle is needed), so back-to-back streams of one port lose one or two data cycles.
- **Capacity.** Byte ``k`` of a stream (counting from 0) is written at ``open_addr + k`` when
  ``k < open_cap`` and dropped otherwise; a beat that straddles the capacity is written up to
  it. ``dat_full`` is high from the cycle after the accepted beat that makes the bytes written
  equal the capacity (from the cycle after the open handshake when ``open_cap = 0``) until the
  close is accepted, and low at all other times. Beats keep being accepted while ``dat_full``
  is high. Nothing is ever written at or beyond ``open_addr + open_cap``.
- **Status.** One status per stream, in open order per port, valid/ready. ``sts_valid`` rises
  when the stream is closed and every burst of it has its B response, and all earlier streams
  of the port have had their status taken. ``sts_bytes`` = bytes written = the smaller of the
  bytes given and the capacity. ``sts_overflow`` = at least one byte was dropped (the stream
  gave more bytes than ``open_cap``; exactly filling the capacity is not an overflow).
  ``sts_err`` = at least one B response of the stream was SLVERR or DECERR; ``sts_resp`` is the
  first such response in B arrival order (``2'b00`` when ``sts_err`` is low). OKAY and EXOKAY
  are successes. An error does not stop the stream: its remaining bursts are still written, and
  ``sts_bytes`` still counts every byte issued. An empty stream (no bytes, or capacity 0) issues
  no burst and reports ``sts_bytes = 0`` as soon as it is closed.
- Streams of different ports are independent; a port's status waits only for its own bursts.

Bursts and alignment
--------------------

Let ``W = DATA_BYTES``. A *word* is an aligned ``W``-byte unit of memory; a *block* is an
aligned group of 8 words (``8*W`` bytes: 256 bytes server, 128 bytes bring-up). Every burst
covers consecutive words of one stream inside one block, so it has 1 to 8 beats, an address
aligned to ``W`` and ``m_axi_awsize = log2(W)``. Since 4096 is a multiple of the block size, no
burst crosses a 4 KiB boundary.

A stream's bytes ``[open_addr, open_addr + written)`` are cut at every block boundary; each
piece is one burst. A burst is *closed* (ready to issue) when its last word in the block is
complete, or when the stream closes (then its last word may be partial). The strobes of a beat
are exactly the stream's bytes in that word: the first beat of the stream has strobes from
``open_addr mod W`` upward, the last beat up to the last byte written, all other beats have all
strobes set. A burst waits in the port's buffer until all its beats are there; the DMA never
issues AW before the whole burst is buffered, so W never waits for a producer. There is no
time-out: a burst whose block is not yet complete waits until the producer gives more bytes or
closes the stream.

Example (``W = 32``): ``open_addr = 0x1000_00F0``, 300 bytes. Bursts: ``0x1000_00E0`` len 0
(1 beat, strobes ``0xFFFF_0000``: bytes 16..31); ``0x1000_0100`` len 7 (8 full beats, 256
bytes); ``0x1000_0200`` len 0 (1 beat, strobes ``0x0FFF_FFFF``: 28 bytes). Total
16 + 256 + 28 = 300.

AXI IDs and ordering
--------------------

IDs come from a free list of ``OUTSTANDING`` IDs (initially ``0, 1, 2, ...`` in order, then
reused in the order their B responses returned). An ID is allocated when a burst is granted and
returned to the free list when its B response is taken, so every outstanding write has a
distinct ID and at most ``OUTSTANDING`` writes are in flight. Bursts of one stream may complete
in any order; B responses may return in any order. W data follows AW order (AXI4 has no write
interleaving). The AW of a burst is presented at least two cycles before its first W beat,
but the W beats do not wait for the AW handshake: while ``m_axi_awready`` is low, W beats of
bursts already presented may be accepted first, which AXI4 allows. A subordinate that holds
``m_axi_wready`` low until it has the AW does not deadlock, because AW never waits for W.
AW is driven from a register; W from a three-entry queue of registers. Both stay stable, with
their payloads, until accepted.

Arbitration
-----------

A port requests while its descriptor queue holds a closed burst. One burst is granted per cycle
at most, when an ID is free, the W queue (``WQ_DEPTH = 4`` bursts granted but not yet started on
W) has room and the AW register is empty or being accepted.

- Ports in ``PRIORITY_PORTS`` are served first: when any priority port requests, the grant goes
  to a priority port, round robin among them. Otherwise the grant goes round robin among the
  other ports. Round robin is at burst granularity (a port that keeps requesting waits for at
  most one burst of each other requester of its class); after reset port 0 is first in each
  class.
- When ``PRIORITY_PORTS`` is neither all zeros nor all ones and ``OUTSTANDING >= 2``, one ID is
  reserved: a non-priority port is granted only while at least two IDs are free. A long data
  stream therefore never holds the last ID a record or MSI write needs.
- Latency bound for a priority port: once its burst is closed it waits for at most one burst of
  each other priority port, for the W queue to free one entry (at most ``WQ_DEPTH`` bursts of at
  most 8 beats ahead of it on W) and for ``m_axi_awready``; it never waits behind a second burst
  of a data port and never for a B response unless the priority ports themselves hold all free
  IDs.
- A non-priority port has no bound while priority ports request without pause; priority ports
  are meant for low-rate writers (one record or MSI per job).

Status tracking
---------------

Each port keeps ``STREAM_SLOTS`` (``PRIO_STREAM_SLOTS`` for a priority port) stream slots in a
ring. A slot is taken at the open handshake
and freed when its status is taken. It holds the bytes written, the overflow flag, the error flag
with the first failing response, a *closed* flag and a count of its bursts not yet answered
(incremented when a burst is closed by the packer, decremented when its B response has been
taken). The status of the oldest slot is valid when it is closed and the count is zero. The ID
table maps each outstanding ID to its port and slot.

Durable offset (for far history)
--------------------------------

Specified for the inflate lanes' far history (inflate lane page, "Far history"; architecture,
"Far history"); not built in this release, and no port has the output yet.

Each data writer port gains an output ``dur_bytes`` (``LEN_W`` bits) with ``dur_valid``: for
the port's oldest stream that is open or awaiting its status, the number of its first bytes
whose B responses have all returned. It counts in whole bursts, in issue order: a burst's bytes
(the stream's bytes in its block) are added when its B response has returned and every earlier
burst of the stream has been added, so a burst answered out of order waits for the older ones
(the port's bursts go out under several IDs, whose B responses return in any order). Kept per
stream slot beside the burst count of *Status tracking*: a ring of the port's issued bursts in
issue order (``DESC_DEPTH`` plus the port's IDs outstanding, at most 32 entries), each with its
byte count and a done bit set by its B response; the ring's head retires one done burst per
cycle into ``dur_bytes``. ``dur_bytes`` only grows within a stream, never exceeds the bytes
written so far, and equals ``sts_bytes`` when the status is presented. A reader of the
destination (the lane's far-history port) may read bytes ``[0, dur_bytes)`` of the stream
without a read-after-write hazard. A checker (``dv/sva/wdma``) is to assert that ``dur_bytes``
is monotonic in a stream, at most the bytes whose B responses were counted, and that a burst is
added only after its B response.

Pipeline and latency
--------------------

Per port (``amp_wdma_pack``): stage 1 accepts the beat, cuts it at the capacity and computes the
destination offset, word and burst boundaries; stages 2 and 3 rotate the bytes to the
destination offset (stage 2 by the low two bits of the offset, stage 3 by the rest) and build
the byte masks;
stage 4 merges the bytes into the partial word, writes completed words with their strobes into
the port's burst buffer (``amp_ram_1r1w``, ``BUF_BEATS`` x ``W*9`` bits) and pushes the burst
descriptor. Space in the buffer and the descriptor queue is reserved in stage 1, so stages 2
to 4 never stall. The grant (``amp_wdma_arb``) allocates the ID (``amp_wdma_ids``), loads the AW
register and queues the burst for the W engine (``amp_wdma_wch``), which reads the beats from the
buffer (one per cycle) into a three-entry W output queue. B responses are registered, looked up
in the ID table and applied to the stream slot (``amp_wdma_sts``).

Minimum latencies, with no other traffic and AXI ready signals high (cycle 0 = the data
handshake of the beat that closes the burst):

- ``m_axi_awvalid``: cycle 5; first ``m_axi_wvalid`` of the burst: cycle 7; back-to-back beats
  follow at one per cycle.
- ``sts_valid``: 3 cycles after the B handshake of the stream's last outstanding burst (1 cycle
  after the close for a stream with no burst), when earlier statuses of the port were taken.

Sustained rate: one W beat per cycle across all ports when bursts are full; one AW per cycle at
most. A single stream keeps W busy only while the IDs cover the B latency: with 8-beat bursts
it needs about ``latency / 8 + 1`` IDs (the server's 32 cover 200 cycles; the bring-up's 4 allow
4 bursts, 32 beats, per B round trip).

Modules
-------

- ``amp_wdma``: top, parameter checks, AW register, port array, connection.
- ``amp_wdma_pack``: per port, stream control, capacity cut, rotator, merge, buffer writes.
- ``amp_wdma_buf``: per port, burst buffer RAM, descriptor queue, space reservation.
- ``amp_wdma_sts``: per port, stream slots and status output.
- ``amp_wdma_arb``: priority and round-robin burst arbiter with the reserved ID.
- ``amp_wdma_ids``: ID free list, ID table, B response pipeline, outstanding count.
- ``amp_wdma_wch``: W queue, buffer reads, W output queue.

Assertions (``dv/sva/wdma/``)
-----------------------------

Checker modules bound into every instance (``amp_wdma_bind.sv``, bind directives only):

- ``amp_wdma_sva`` (``amp_wdma``): AW and W payloads stable while valid and not ready;
  ``AWLEN <= 7``; ``AWADDR`` aligned to ``DATA_BYTES``; full-width INCR; no 4 KiB crossing;
  beats per burst = ``AWLEN + 1`` (W burst lengths matched to AW lengths in order, since W may
  lead the AW handshake); WLAST on the last beat; AWID below ``OUTSTANDING``, unique among
  outstanding writes; B only for an outstanding ID; outstanding count in
  ``0 .. OUTSTANDING``; ``m_axi_bready`` high out of reset; one-hot grants; a priority port wins
  the slot whenever it requests and resources allow; the reserved ID; ``evt_burst_o`` one-hot.
  Covers: outstanding limit reached, no free ID while a burst waits, a priority grant while a
  data port requests, AW stalled, W ahead of AW.
- ``amp_wdma_pack_sva`` (per port): writer open and data payloads stable while valid and not
  ready; ``dat_nbytes <= DATA_BYTES``; ``dat_ready`` only inside an open stream; ``dat_full``
  exactly when the open stream has no capacity left; no buffered byte outside
  ``[open_addr, open_addr + open_cap)`` of its stream; no word written without a strobe.
  Covers: overflow, the extra close cycle, a full beat at a non-zero offset, an empty stream.
- ``amp_wdma_buf_sva`` (per port): descriptor queue no overflow or underflow, word ring no
  overflow or underflow, reservations only with space. Covers: buffer and queue full.
- ``amp_wdma_ids_sva``: free list no overflow or underflow, free count consistent, fresh IDs in
  order. Cover: every ID in use.
- ``amp_wdma_wch_sva``: W queue and output queue no overflow or underflow, one-hot buffer
  reads. Covers: W queue full, output queue full.
- ``amp_wdma_sts_sva`` (per port): slot events on used slots, burst count no overflow or
  underflow, status stable until taken. Covers: all slots used, status held.

The latency bound of the priority ports is not an assertion; the unit bench measures it.

Limits
------

- No write time-out: an unfinished block of an open stream is held until more bytes or the
  close arrive.
- No abort on the writer port: a stream always runs to its close; an AXI error is reported in
  the status, not acted upon.
- Throughput for streams of a few bytes is bounded by one burst per stream end and one grant
  per cycle.

Runs
----

With 16 stream slots on the priority ports, the unit bench (``dv/tests/units/wdma``, both
configurations, 16 tests) was run: 11 passed; ``tb_wdma_align``, ``tb_wdma_capacity`` (both
configurations) and ``tb_wdma_random`` (server) failed only on the bench's own check "open
accepted with 4 streams waiting for status" on the priority ports, which still assumes 4 slots
on every port. The same bench with that check taken as 16 slots on the priority ports (a
private copy, not part of the repository) passed all 16 tests. The top-level runs with this
write DMA are listed on the queue manager page ("Runs of this state").
