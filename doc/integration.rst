Integration guide
=================

Module and configurations
-------------------------

The block is ``amp_top`` (file list ``rtl/top/amp_top.f``). Its parameters give the server
configuration by default; ``rtl/top/amp_bringup.f`` holds the bring-up values as ``-G``
options, accepted by Verilator, slang and Yosys ``read_slang``.

.. list-table::
   :header-rows: 1

   * - parameter
     - server
     - bring-up
     - meaning
   * - ``NUM_CLANES``
     - 4
     - 2
     - compression lanes
   * - ``CLANE_BYTES``
     - 8
     - 4
     - input bytes per cycle per compression lane
   * - ``NUM_ILANES``
     - 2
     - 1
     - inflate lanes
   * - ``NUM_QUEUES``
     - 64
     - 4
     - job queues
   * - ``AXI_DATA_W``
     - 256
     - 128
     - AXI4 manager data width
   * - ``HASH_BANKS``
     - 16
     - 4
     - hash banks per lane
   * - ``HASH_BUCKETS``
     - 4096
     - 512
     - hash buckets per lane
   * - ``CWIN_BYTES``
     - 32768
     - 4096
     - compression window
   * - ``TOKBUF_DEPTH``
     - 16384
     - 4096
     - tokens per token-buffer half
   * - ``RD_OUTSTANDING``
     - 64
     - 8
     - AXI read bursts in flight
   * - ``WR_OUTSTANDING``
     - 32
     - 4
     - AXI write bursts in flight
   * - ``NUM_COUNTERS``
     - 48
     - 8
     - performance counters (debug unit, not built yet)
   * - ``TRACE_DEPTH``
     - 512
     - 256
     - on-chip trace entries (debug unit, not built yet)

Illegal combinations stop elaboration with an error message.

Clocks and resets
-----------------

.. list-table::
   :header-rows: 1

   * - port
     - meaning
   * - ``core_clk_i``
     - core and AXI4 manager clock, 500 MHz
   * - ``core_rst_ni``
     - core reset, active low, asynchronous assertion, held low across at least two rising edges
       of ``core_clk_i``; released synchronously inside
   * - ``reg_clk_i``
     - AXI4-Lite clock, 200 MHz, asynchronous to ``core_clk_i``
   * - ``reg_rst_ni``
     - register-port reset, active low, asynchronous assertion, held low across at least two
       rising edges of ``reg_clk_i``; released synchronously inside
   * - ``test_en_i``
     - scan test enable, reserved for the clock gates' override; this release instances no
       clock gate, so it drives nothing; tie low in mission mode

The crossing assumes no ratio between the two clocks (``tb_regs_ratio`` runs it at five pairs
from 500/50 to 125/500 MHz); timing is constrained at 500 MHz and 200 MHz only (synthesis
page; the paths that miss are in the known-issues list), and no other frequency is supported.

Each reset is released through ``amp_cdc_rst_sync`` in its domain; all logic resets synchronously
from the synchronized reset. Each core-clock unit takes its reset from the AND of its own reset
register and the synchronized core reset, so that no single net fans out to every flop: reset
reaches every unit in the cycle the synchronizer asserts it, and is released one ``core_clk`` cycle
after the synchronizer releases it (three ``core_clk`` rising edges after ``core_rst_ni`` rises
instead of two), in the same cycle for all units. The only signals crossing between the domains are
the register access request and response (``amp_cdc_handshake``, bundled data, toggle handshake)
and the levels of a reset handshake (``amp_cdc_sync``) that makes both halves of the register
crossing reset together; an access cut by a reset, or made while the crossing is in reset, gets
SLVERR. Assert both resets together for a full reset. After a reset is released, neither reset may
be asserted again within about 6 ``reg_clk`` plus 6 ``core_clk`` cycles unless the other is
asserted at the time (register unit page, Resets).

Bus ports
---------

- AXI4 manager ``m_axi_*`` (core clock): AMBA signal names, 6-bit IDs, 48-bit addresses,
  ``AXI_DATA_W`` data, INCR bursts of at most 8 beats of full width that never cross 4 KiB,
  ``AxLOCK = 0``. Reads: ``ARCACHE = 0011`` (normal, non-cacheable, bufferable),
  ``ARPROT = 000``, ``ARQOS = 0``. Writes: ``AWCACHE = 0010`` (normal, non-cacheable,
  non-bufferable, so that a B response means the data reached memory), ``AWPROT = 010``,
  ``AWQOS = F`` for completion records and MSI writes and 0 for data. Read and write IDs are
  independent. Reads may return out of order across IDs.
- AXI4-Lite subordinate ``s_axil_*`` (register clock): 16-bit address, 32-bit data; see the
  register map for responses.

Interrupts
----------

- Completion interrupts are message-signaled: after a job's record is durable, a 4-byte write
  of the queue's ``MSI_DATA`` to its ``MSI_ADDR`` when the queue's ``MSI_ENABLE`` and the
  descriptor's ``flag_irq`` are set.
- ``irq_o`` (level, from a flop in the core clock domain) is ``IRQ_STATUS & IRQ_ENABLE``:
  queue errors and counter overflow.

Memory contract with the driver
-------------------------------

1. Program a queue: ``RING_BASE_LO/HI`` (64-byte aligned), ``RING_SIZE`` (log2 entries; this
   also zeroes ``QHEAD`` and ``QTAIL``), ``MSI_ADDR_LO/HI`` and ``MSI_DATA``, then ``QCTRL``
   (``ENABLE``, ``MSI_ENABLE``), and set ``CONTROL.ENABLE`` once.
2. Post jobs: write descriptors at ring indices ``QTAIL, QTAIL+1, ...`` (modulo the ring
   size), make them visible in memory, then write the new ``QTAIL`` (one doorbell may post many
   descriptors). Keep at most ``2^RING_SIZE - 1`` descriptors outstanding.
3. Completion: the 64-byte record at the descriptor's ``cmpl_addr`` has ``done = 1`` once
   written; records of one queue are written in ring order, each after all the job's data
   writes have their B responses; the MSI write follows the record's B response; then
   ``QHEAD`` passes the descriptor. Software may reuse a ring slot once ``QHEAD`` has passed it.
4. Errors without a job (descriptor fetch, record or MSI write) set the queue's
   ``QSTATUS.ERROR``, stop the queue and set ``IRQ_STATUS.QUEUE_ERROR``.
