Architecture
============

Block diagram
-------------

::

   AXI4-Lite --> [csr: AXI4-Lite subordinate | clock crossing | register file] --> queue window
                                         |
   [qm: queues, descriptor cache, dispatch, completion] --descriptor fetch--> [rdma] <-- AR/R
      |  cjob / cdone              ijob / idone |                               ^
      v                                         v                               | in-order
   [seg: scheduler, feeders, checksum] ==> [mlane x N: search + selector]      | per port
      --> [tokbuf x N] --> [enc x N] --byte streams--> [wdma] --AW/W/B-->      |
   [ilane x M: inflate + copy engine] ---------------> [wdma]                  |
   records and MSI (qm) -----------------------------> [wdma]

Units
-----

``rtl/csr``
   AXI4-Lite subordinate on ``reg_clk_i``, one request/acknowledge crossing to ``core_clk_i``,
   the global registers, and the decode that forwards queue-block accesses to the queue manager.
``rtl/qm``
   Queue manager: per-queue registers and state, ring fetch of up to four descriptors per read,
   the shared 16-entry descriptor cache (entry index = job tag), validation, dispatch, and the
   completion engine that writes records in ring order per queue, then the MSI write.
``rtl/rdma``
   Read DMA: requester ports with in-order, realigned byte streams; gather lists; bursts split
   at 4 KiB and 8 beats; AXI IDs from a free list; a reorder buffer in RAM; per-port credits.
``rtl/wdma``
   Write DMA: writer ports that open a stream with an address and capacity; packing to any
   alignment with strobes; bursts; per-stream durable status, overflow and error; priority for
   the record and MSI ports.
``rtl/seg``
   Segment scheduler (one segment per job in this release, on a free lane), a feeder per lane,
   and the CRC-32 / Adler-32 engine.
``rtl/mlane``
   Match-search lane and selector: the hash table of banked double copies, bank-indexed
   steering, two-deep chains, candidate compare on stored bytes, the history RAM for match
   extension, greedy and lazy selection; tokens to the token buffer.
``rtl/tokbuf``, ``rtl/enc``
   Token buffer with block cutting, and the encoder and bit packer with framing.
``rtl/ilane``
   Inflate lane and copy engine.
``rtl/common``
   RAM wrappers, clock gate, synchronizers and handshake crossing, FIFO, skid buffer and
   round-robin arbiter, used by every unit.

The compressed stream is a pure function of the input, the descriptor and the configuration
(see the compression algorithm page); memory latency, stalls and other jobs never change it.

Ordering
--------

Descriptors of a queue are fetched and completed in ring order; across queues and lanes there
is no order. A job's record follows all its data B responses; its MSI follows the record's B
response.

Interfaces between units
------------------------

All unit boundaries are SystemVerilog interfaces with modports (``rtl/pkg``): ``amp_rd_if``
(read requester), ``amp_wr_if`` (write stream), ``amp_job_if`` (dispatch), ``amp_done_if``
(job done), ``amp_bs_if`` (byte stream), ``amp_tok_if`` (token stream), ``amp_seg_if``
(segment command), ``amp_cks_if`` (checksums for the trailer), ``amp_csr_if`` (register
window), ``amp_evt_if`` (event bus). The header comment of each interface file is its
specification.
