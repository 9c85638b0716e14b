Register map
============

The block's registers are reached through the AXI4-Lite subordinate port (``s_axil_*``) on
``reg_clk``: 32-bit registers at 4-byte aligned addresses in a 16-bit byte address space. The
registers live in ``core_clk``; one access at a time crosses from ``reg_clk`` to ``core_clk``
(see the ``csr`` unit page). The address constants are in ``amp_pkg`` (``REG_*`` and
``QREG_*``).

Response rules
--------------

Every access gets exactly one response. The rules are applied in this order:

1. The 4-byte word at ``addr[15:2]`` is not listed below (including unused words of the global
   block and of a queue block, and the blocks of queues ``q >= NUM_QUEUES``): **DECERR**. A read
   returns 0; a write has no effect.
2. ``addr[1:0] != 0``: **SLVERR**, no effect, a read returns 0.
3. A write with ``WSTRB != 4'b1111``, or a write to a read-only register: **SLVERR**, no effect.
4. Otherwise **OKAY**. Reserved bits read as 0 and ignore writes. Reads have no side effect
   except the ``CYCLE_LO`` snapshot.

The queue manager may answer a mapped queue-register access with SLVERR for the reasons given
in the queue block table (``RING_SIZE``). ``AWPROT`` and ``ARPROT`` are ignored. An access that
is cut by a reset of either clock domain, and an access made while the crossing is held in
reset, is answered with SLVERR (see the ``csr`` unit page, "Resets").

Global registers
----------------

Base address 0x0000. "config" resets are the values of the instance's parameters.

.. list-table::
   :header-rows: 1
   :widths: 8 14 8 12 58

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ID
     - RO
     - 0x414D5043
     - [31:0] the ASCII characters "AMPC"
   * - 0x0004
     - VERSION
     - RO
     - 0x00010000
     - [31:16] major version (1); [15:0] minor version (0)
   * - 0x0008
     - CONFIG0
     - RO
     - config
     - [7:0] NUM_CLANES; [15:8] CLANE_BYTES; [23:16] NUM_ILANES; [31:24] NUM_QUEUES
   * - 0x000C
     - CONFIG1
     - RO
     - config
     - [15:0] AXI_DATA_W; [23:16] RD_OUTSTANDING; [31:24] WR_OUTSTANDING
   * - 0x0010
     - CONFIG2
     - RO
     - config
     - [7:0] log2(HASH_BUCKETS); [15:8] HASH_BANKS; [23:16] log2(CWIN_BYTES);
       [31:24] log2(TOKBUF_DEPTH)
   * - 0x0014
     - CONTROL
     - RW
     - 0
     - [0] ENABLE: descriptor fetch enabled for all queues
   * - 0x0018
     - STATUS
     - RO
     - \-
     - [0] IDLE: no job in the descriptor cache and no fetch outstanding
   * - 0x001C
     - SCRATCH
     - RW
     - 0
     - [31:0] free for software
   * - 0x0020
     - IRQ_STATUS
     - W1C
     - 0
     - [0] QUEUE_ERROR: a queue entered the error state; [1] COUNTER_OVF (reserved, never set
       in this release)
   * - 0x0024
     - IRQ_ENABLE
     - RW
     - 0
     - [1:0] enables of the IRQ_STATUS bits
   * - 0x0028
     - QERR_LO
     - RO
     - 0
     - bit q = QSTATUS[q].ERROR, queues 0 to 31
   * - 0x002C
     - QERR_HI
     - RO
     - 0
     - bit q - 32 = QSTATUS[q].ERROR, queues 32 to 63
   * - 0x0030
     - CYCLE_LO
     - RO
     - \-
     - [31:0] low 32 bits of the 64-bit core cycle counter; the read also captures the high
       32 bits into CYCLE_HI
   * - 0x0034
     - CYCLE_HI
     - RO
     - \-
     - [31:0] high 32 bits of the counter as captured by the last CYCLE_LO read (0 after reset)

Words 0x0038 and 0x003C and every address from 0x0040 to 0x0FFF and from 0x2000 to 0xFFFF are
unmapped (DECERR).

- ``IRQ_STATUS`` bits are set by a one-cycle event from their source and cleared by writing 1;
  writing 0 leaves a bit unchanged. An event in the same cycle as the clearing write wins: the
  bit stays set.
- ``irq_o = OR(IRQ_STATUS & IRQ_ENABLE)``, driven from a flop, one ``core_clk`` cycle after the
  status or enable change. It is a level.
- ``QERR_LO`` / ``QERR_HI`` bits of queues ``q >= NUM_QUEUES`` read 0.
- The cycle counter starts at 0 when ``core_clk``'s reset is released and counts every
  ``core_clk`` cycle; it is also the time base of the completion record's cycle stamps.
  Reading ``CYCLE_LO`` then ``CYCLE_HI`` gives one consistent 64-bit value.

Queue blocks
------------

Queue ``q`` (``q < NUM_QUEUES``) has a block at ``0x1000 + q * 0x40``; the registers live in the
queue manager (``qm``). The register file decodes the window: offsets 0x28 to 0x3C of a block
and the blocks of queues ``q >= NUM_QUEUES`` are unmapped (DECERR); misaligned accesses,
partial-strobe writes and writes to ``QHEAD`` are answered SLVERR by the register file; every
other access to the window is forwarded to the queue manager, which answers it.

.. list-table::
   :header-rows: 1
   :widths: 7 16 10 7 60

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - RING_BASE_LO
     - RW
     - 0
     - [31:6] ring base address bits 31:6; [5:0] read 0 (the ring is 64-byte aligned)
   * - 0x04
     - RING_BASE_HI
     - RW
     - 0
     - [15:0] ring base address bits 47:32
   * - 0x08
     - RING_SIZE
     - RW
     - 0
     - [3:0] log2 of the ring's descriptor count, 1 to 15; 0 = not configured (no fetch). A
       write of a value above 15 is SLVERR. A write sets QHEAD, QTAIL and the internal fetch
       pointer to 0; it is SLVERR while the queue has jobs in flight.
   * - 0x0C
     - QTAIL
     - RW
     - 0
     - [15:0] index one past the last posted descriptor (doorbell); used modulo the ring size
   * - 0x10
     - QHEAD
     - RO
     - 0
     - [15:0] index of the oldest descriptor whose completion record is not yet written
   * - 0x14
     - QCTRL
     - RW
     - 0
     - [0] ENABLE; [1] MSI_ENABLE; reserved for later releases and read 0 now: [4] CLASS,
       [11:8] WEIGHT, [16] DRAIN, [17] ABORT
   * - 0x18
     - QSTATUS
     - RO/W1C
     - 0x200 (EMPTY)
     - [0] ERROR (W1C); [3:1] CAUSE (``qerr_e``, cleared with ERROR); [8] BUSY (jobs of the
       queue in the descriptor cache, RO); [9] EMPTY (QHEAD == QTAIL, RO)
   * - 0x1C
     - MSI_ADDR_LO
     - RW
     - 0
     - [31:2] MSI address bits 31:2; [1:0] read 0
   * - 0x20
     - MSI_ADDR_HI
     - RW
     - 0
     - [15:0] MSI address bits 47:32
   * - 0x24
     - MSI_DATA
     - RW
     - 0
     - [31:0] value written (4 bytes, little-endian) to the MSI address

``QSTATUS.CAUSE`` encodings (``qerr_e``): 0 NONE, 1 FETCH_SLV, 2 FETCH_DEC, 3 RECORD_WR,
4 MSI_WR.

Queue behaviour
---------------

- A queue fetches descriptors while ``CONTROL.ENABLE``, ``QCTRL.ENABLE``, ``RING_SIZE != 0``,
  ``QSTATUS.ERROR = 0`` and its fetch pointer differs from ``QTAIL``. Descriptor ``i`` of a queue
  is at ``ring_base + 64 * (i mod 2^RING_SIZE)``.
- The MSI write is issued after the completion record's B response when
  ``QCTRL.MSI_ENABLE = 1`` and the descriptor's ``flag_irq = 1``.
- A descriptor-fetch error (SLVERR or DECERR) sets ``ERROR`` with cause FETCH_SLV or FETCH_DEC:
  the queue stops fetching; jobs fetched before the error complete normally.
- A completion-record or MSI write error sets ``ERROR`` with cause RECORD_WR or MSI_WR: ``QHEAD``
  stays at the failing job; the records of that queue's later jobs already in the descriptor
  cache are not written and their entries are freed.
- Entering the error state pulses the QUEUE_ERROR event of ``IRQ_STATUS``.
- Clearing ``ERROR`` (W1C) lets the queue fetch again from its fetch pointer; software normally
  rewrites ``RING_SIZE`` first to restart the ring.
