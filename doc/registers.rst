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
     - [0] QUEUE_ERROR: a queue entered the error state; [1] COUNTER_OVF: a performance
       counter wrapped (its ``PERF_OVF`` bit was set)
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
   * - 0x0038
     - BEST_NICE
     - RW
     - 0x00000102
     - [8:0] NICE_LEN: level best's nice length: the chain scan of a position stops at the
       first candidate whose compare length reaches max(NICE_LEN, 3) (compression algorithm
       page, *Level best*); [31:9] read 0
   * - 0x003C
     - BEST_GOOD
     - RW
     - 0x00000102
     - [8:0] GOOD_LEN: level best's good-enough length: a match whose compare length is at
       least max(GOOD_LEN, 3) is taken without the lazy test; [31:9] read 0

Every address from 0x0040 to 0x0FFF and from 0x3000 to 0xFFFF is
unmapped (DECERR). The debug and performance block occupies 0x2000 to 0x2FFF (below).

- ``IRQ_STATUS`` bits are set by a one-cycle event from their source and cleared by writing 1;
  writing 0 leaves a bit unchanged. An event in the same cycle as the clearing write wins: the
  bit stays set.
- ``irq_o = OR(IRQ_STATUS & IRQ_ENABLE)``, driven from a flop, one ``core_clk`` cycle after the
  status or enable change. It is a level.
- ``QERR_LO`` / ``QERR_HI`` bits of queues ``q >= NUM_QUEUES`` read 0.
- ``BEST_NICE`` and ``BEST_GOOD`` reset to 258, zlib's level-9 ``nice_length`` and
  ``max_lazy``. On the 512 KiB text-and-binary mix (one lane, huff=dynamic) the reset pair
  gives the smallest output of every pair from 3 to the compare-length limit, on both
  configurations (model test ``test_model_best_lengths.py``); a smaller value gains no speed,
  as all slots are compared in parallel. The compare
  length of level best is at most 16 (8 on bring-up), so every value from 16 (8) up has the
  effect of the reset value: a complete scan and the lazy test at every match. A lane reads
  both when it takes a segment; software changes them only while no compress job at level best
  runs.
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
     - [15:0] index of the oldest job that QHEAD has not passed; records of jobs at or after
       it may already be in memory (Queue behaviour)
   * - 0x14
     - QCTRL
     - RW
     - 0
     - [0] ENABLE; [1] MSI_ENABLE; [4] CLASS (1: high-priority class); [11:8] WEIGHT
       (weighted round robin: WEIGHT + 1 grants per round); [16] DRAIN; [17] ABORT (write 1
       starts an abort; reads 1 until the abort is complete, then 0). See "Queue QoS",
       "Drain" and "Abort" below.
   * - 0x18
     - QSTATUS
     - RO/W1C
     - 0x200 (EMPTY)
     - [0] ERROR (W1C); [3:1] CAUSE (``qerr_e``, cleared with ERROR); [8] BUSY (jobs of the
       queue in the descriptor cache, RO); [9] EMPTY (QHEAD == QTAIL, RO); [10] DRAINED
       (``QCTRL.DRAIN`` is 1, no job of the queue is in the descriptor cache and no fetch of
       the queue is in flight, RO)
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
- Completion records: every job (NOP, invalid descriptor and aborted job included) gets one
  64-byte completion record at its ``cmpl_addr``. A job's record is issued only after every
  data write of the job is durable (all its B responses have returned). Per queue the records
  are issued in ring order, and several records and MSI writes of one queue may be in flight
  at once (at most one per descriptor cache entry, 16).
- The MSI write of a job is issued after that job's own record write has received its B
  response (OKAY), when ``QCTRL.MSI_ENABLE = 1`` (sampled at that response) and the
  descriptor's ``flag_irq = 1``. The MSI writes of a queue are issued in ring order; an MSI
  write may be in flight while later records of the queue are issued.
- ``QHEAD`` advances in ring order, one job at a time: it passes a job once the job's record
  write (and its MSI write, if one is sent) has received an OKAY response and ``QHEAD`` has
  passed every earlier job of the queue. A record may be in memory before ``QHEAD`` has passed
  its job; without write errors every record written is the job's final record.
- A descriptor-fetch error (SLVERR or DECERR) sets ``ERROR`` with cause FETCH_SLV or FETCH_DEC:
  the queue stops fetching; jobs fetched before the error complete normally.
- A completion-record or MSI write error (SLVERR or DECERR on the record or MSI write of job
  ``t``) follows this rule:

  1. The queue enters ``ERROR`` with cause RECORD_WR or MSI_WR. A queue already in ``ERROR``
     keeps its first cause and gives no second QUEUE_ERROR event.
  2. Jobs of the queue before ``t`` in ring order are not affected: their records are durable
     (the record responses of a queue return in ring order), their MSI writes are still
     issued, and ``QHEAD`` passes them.
  3. ``t`` gets no MSI write after a record error. ``QHEAD`` does not pass ``t``: once the
     earlier jobs are passed, ``QHEAD`` is ``t``'s ring index and stays there (after an MSI
     error ``t``'s record is in memory, and ``QHEAD`` still stops at ``t``).
  4. Every later job of the queue is *dropped*: the jobs in the descriptor cache after ``t``
     and the descriptors of the queue's fetches still in flight. A dropped job that has not
     been handed to its unit is not run; one in a unit runs to its end (its data writes are
     issued and complete). No record is issued for a dropped job after the cycle of the error
     response, but a dropped job whose record was issued by then (while ``t``'s record or MSI
     write was in flight) keeps that record write, which may land in memory with
     ``done = 1``; such a job gets no MSI write unless its MSI write was issued by then. A write
     error on a dropped job's record or MSI is not reported. Every dropped job leaves the
     descriptor cache without advancing ``QHEAD``.
  5. Software treats every record at or after ``QHEAD`` as not written, whatever its ``done``
     bit. A write error of a job before ``t`` that arrives later (an MSI write still in
     flight) applies this rule to that job, so ``QHEAD`` stops at the earliest failing job.
  6. The queue fetches nothing until its dropped jobs have left the cache and its fetches in
     flight have returned (``RING_SIZE`` writes are SLVERR until then); clearing ``ERROR``
     then lets it fetch again from its fetch pointer, past the dropped jobs.

- Entering the error state pulses the QUEUE_ERROR event of ``IRQ_STATUS``.
- Clearing ``ERROR`` (W1C) lets the queue fetch again from its fetch pointer; software normally
  rewrites ``RING_SIZE`` first to restart the ring and posts again the jobs from ``QHEAD`` on.

Queue QoS
---------

Two places pick among queues: descriptor fetch (which queue's descriptors enter the shared
descriptor cache) and dispatch (which cached job goes to a free unit port). Both use the same
rule, with a credit state of their own:

- **Classes.** ``QCTRL.CLASS = 1`` is the high-priority class. A request of class 1 always wins
  over a request of class 0 (strict priority). Jobs already handed to a unit are not preempted.
- **Weighted round robin inside a class.** Each queue has a credit count, loaded with
  ``WEIGHT + 1`` at the start of a round. Among the requesting queues of the winning class that
  have credit, the next one in round-robin order after the last granted queue wins. A dispatch
  grant consumes one credit; a fetch grant consumes one credit per descriptor fetched, and a
  fetch takes at most as many descriptors as the queue has credits. When no requesting queue
  of the class has credit left, every queue of that class is reloaded with ``WEIGHT + 1`` (a
  new round) in the same cycle.
- With ``WEIGHT = 0`` everywhere and one class, the rule is plain round robin. Over an interval
  in which queues of one class are backlogged, their shares of fetched descriptors and
  dispatched jobs are in the ratio of their ``WEIGHT + 1``; a class-0 flood delays a class-1
  job by at most the jobs already in service and one fetch.
- Changing CLASS or WEIGHT takes effect at the queue's next reload.

Drain
-----

``QCTRL.DRAIN = 1`` stops the queue's descriptor fetch: no fetch of the queue is issued after
the write; a fetch in flight completes. Jobs already in the descriptor cache run and complete
normally, in ring order, with their MSIs. ``QSTATUS.DRAINED`` is 1 once no job of the queue is
in the descriptor cache and no fetch of it is in flight. Writing ``DRAIN = 0`` resumes fetching
at the fetch pointer. DRAIN does not change ``QTAIL``; doorbells are accepted while draining.

Abort
-----

A write of ``QCTRL`` with ``ABORT = 1`` aborts the queue (a write with ``ABORT = 0`` does not
stop an abort in progress; a write of ``ABORT = 1`` during an abort has no further effect):

1. The queue's descriptor fetch stops at once, as for DRAIN; descriptors of a fetch in flight
   enter the cache and are cancelled like the others.
2. Every job of the queue in the descriptor cache is cancelled. A job not yet handed to its
   unit completes at once with status ``ABORTED``. A job handed to a unit is stopped: the queue
   manager raises the job tag's abort line to the units; the compression lanes (every segment
   of the job) and the inflate lane stop producing output and stop reading their sources,
   their outstanding reads drain in the read DMA and are discarded, each AXI ID is freed only
   after its burst's last beat and may then serve any other port; the writes already issued to
   the write DMA complete (the unit closes its stream; no further write of the job is issued);
   a stateful decompress job writes no context record unless its save had already begun (that
   save runs to its end). The unit then reports the job done with
   status ``ABORTED``. A unit that had already reported the job done keeps its status.
3. Each cancelled job gets a completion record with status ``ABORTED`` and error code
   ``ABORTED`` (``bytes_consumed``, ``bytes_produced`` and ``checksum`` are undefined), in ring
   order with the queue's other records and with its MSI under the usual rule. A job that
   completed before the abort reached it keeps its own record.
4. When no job of the queue remains in the descriptor cache, hardware clears ``QCTRL.ABORT``
   and ``QCTRL.ENABLE``. ``QHEAD`` is then one past the last fetched descriptor; descriptors
   posted and not fetched stay in the ring, untouched. Software restarts the queue by setting
   ``ENABLE`` (it continues at the fetch pointer) or by rewriting ``RING_SIZE``.

Other queues continue throughout. Which jobs complete before the abort reaches them depends on
timing; every record written is either the job's normal record or an ``ABORTED`` one.

Debug and performance block
---------------------------

Base address ``DBG_BASE`` = 0x2000, answered by the debug and performance unit (``dbg``); the
register file forwards the window 0x2000 to 0x2FFF to it under the same response rules as the
queue window. Offsets below are from 0x2000; ``n`` is a counter index below ``NUM_COUNTERS``
(48 server, 8 bring-up). Words not listed, and counter words of ``n >= NUM_COUNTERS``, are
DECERR.

.. list-table::
   :header-rows: 1
   :widths: 9 18 8 7 58

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - PERF_CTRL
     - RW
     - 0
     - [0] FREEZE: counters hold while 1; [1] SNAPSHOT: write 1 copies every counter to its
       shadow in one cycle (reads 0); [2] CLEAR: write 1 sets every counter, shadow and
       ``PERF_OVF`` bit to 0 (reads 0). SNAPSHOT and CLEAR in one write: the snapshot takes
       the values before the clear.
   * - 0x004
     - PERF_INFO
     - RO
     - config
     - [7:0] NUM_COUNTERS; [23:8] TRACE_DEPTH
   * - 0x008
     - PERF_OVF_LO
     - W1C
     - 0
     - bit n: counter n wrapped past 2^64 - 1, counters 0 to 31
   * - 0x00C
     - PERF_OVF_HI
     - W1C
     - 0
     - bit n - 32: counters 32 to 47
   * - 0x020
     - JTRACE_BASE_LO
     - RW
     - 0
     - [31:6] job trace ring base bits 31:6 (64-byte aligned); [5:0] read 0
   * - 0x024
     - JTRACE_BASE_HI
     - RW
     - 0
     - [15:0] base bits 47:32
   * - 0x028
     - JTRACE_SIZE
     - RW
     - 0
     - [3:0] log2 of the ring's record count, 1 to 15; 0: no records written. A write sets
       ``JTRACE_HEAD`` to 0.
   * - 0x02C
     - JTRACE_HEAD
     - RO
     - 0
     - [15:0] records written since the last ``JTRACE_SIZE`` write, modulo 2^16; the next
       record goes to ring index ``JTRACE_HEAD mod 2^JTRACE_SIZE``
   * - 0x030
     - JTRACE_CTRL
     - RW
     - 0
     - [0] ENABLE: write a job trace record for every completion record written
   * - 0x034
     - JTRACE_DROPS
     - RO
     - 0
     - [15:0] job trace records dropped (see below) since the last ``JTRACE_SIZE`` write,
       saturating at 0xFFFF; [31:16] read 0. A ``JTRACE_SIZE`` write sets it to 0
   * - 0x040
     - TRACE_CTRL
     - RW
     - 0
     - [0] ENABLE: capture events into the on-chip trace; [1] ARM: write 1 clears the
       trace (write pointer, TRIGGERED, STOPPED) and starts waiting for the trigger (reads
       1 while armed and not triggered)
   * - 0x044
     - TRACE_TRIG
     - RW
     - 0
     - [1:0] KIND: 0 none (capture runs until ENABLE is cleared), 1 queue (the first event
       whose queue is [13:8]), 2 job ID (the ``JOB_CACHED`` event of the job whose
       ``job_id`` is ``TRACE_TRIG_ID``), 3 error (the first ``JOB_DONE`` event with a status
       other than OK); [13:8] QUEUE
   * - 0x048
     - TRACE_TRIG_ID
     - RW
     - 0
     - [31:0] job ID for KIND 2
   * - 0x04C
     - TRACE_POST
     - RW
     - 0
     - [15:0] entries captured after the trigger entry, then capture stops (clamped to
       TRACE_DEPTH - 1)
   * - 0x050
     - TRACE_STATUS
     - RO
     - 0
     - [0] TRIGGERED; [1] STOPPED; [2] WRAPPED (the ring has been filled at least once since
       ARM); [31:16] WPTR: index of the next entry to be written (the oldest entry once
       WRAPPED)
   * - 0x054
     - TRACE_RD_IDX
     - RW
     - 0
     - [15:0] entry index (modulo TRACE_DEPTH) read by ``TRACE_RD_LO`` / ``HI``
   * - 0x058
     - TRACE_RD_LO
     - RO
     - \-
     - bits 31:0 of the entry at ``TRACE_RD_IDX``; the read also captures bits 63:32
   * - 0x05C
     - TRACE_RD_HI
     - RO
     - \-
     - bits 63:32 of the entry as captured by the last ``TRACE_RD_LO`` read
   * - 0x060
     - DBG_HALT
     - RW
     - 0
     - [1:0] MODE (``halt_mode_e``): 0 RUN, 1 JOB (halt at a job boundary), 2 BLOCK (halt
       at a block boundary); 3 is SLVERR
   * - 0x064
     - DBG_STEP
     - WO
     - \-
     - write 1 while halted: MODE JOB: one more job is dispatched; MODE BLOCK: every lane
       stopped at a block boundary runs one more block. Reads 0.
   * - 0x068
     - DBG_STATUS
     - RO
     - 0
     - [0] HALTED; [1] RD_BUSY (a debug read is in progress); [2] RD_ERR (the last debug
       read was refused)
   * - 0x070
     - DBG_RD_SEL
     - RW
     - 0
     - [3:0] TARGET (``dbg_target_e``); [11:8] LANE
   * - 0x074
     - DBG_RD_ADDR
     - RW
     - 0
     - [19:0] entry index within the target
   * - 0x078
     - DBG_RD_CTRL
     - WO
     - \-
     - write 1: start a debug read of ``DBG_RD_SEL`` at ``DBG_RD_ADDR``. Reads 0.
   * - 0x080
     - DBG_RD_DATA_LO
     - RO
     - 0
     - [31:0] low half of the last debug read's data
   * - 0x084
     - DBG_RD_DATA_HI
     - RO
     - 0
     - [31:0] high half
   * - 0x400 + 4n
     - PERF_SEL[n]
     - RW
     - 0
     - [7:0] event select: [7:3] event kind (``evt_kind_e``), [2:0] instance
   * - 0x800 + 8n
     - PERF_CNT_LO[n]
     - RW
     - 0
     - read: [31:0] counter n's shadow, low half; write: holds the value for the next
       ``PERF_CNT_HI[n]`` write (one held value shared by all counters)
   * - 0x804 + 8n
     - PERF_CNT_HI[n]
     - RW
     - 0
     - read: [31:0] counter n's shadow, high half; write: loads counter n and its shadow with
       {written value, held low value}

Job trace records pass through a queue of 4 records in the debug unit. A completion record
issued while that queue is full gets no job trace record and ``JTRACE_HEAD`` does not count it;
it is counted in ``JTRACE_DROPS`` instead. The queue manager is never held back by the trace.
A dropped record is counted in the cycle it is issued; a queued one is counted in
``JTRACE_HEAD`` when its trace write is opened. So, with ``JTRACE_CTRL.ENABLE = 1`` and
``JTRACE_SIZE != 0`` throughout, a ``JTRACE_SIZE`` write made while the trace queue is empty,
and the queue empty again when read, ``JTRACE_HEAD + JTRACE_DROPS`` is the number of completion
records issued since the write (below the 16-bit wrap of ``JTRACE_HEAD`` and the saturation of
``JTRACE_DROPS``). Records issued while ``ENABLE = 0`` or ``JTRACE_SIZE = 0`` count in
neither.

Performance counters
~~~~~~~~~~~~~~~~~~~~

Counter n is 64 bits. Every ``core_clk`` cycle, unless FREEZE is set, it adds the amount its
selected event advanced in that cycle; past 2^64 - 1 it wraps and sets its ``PERF_OVF`` bit,
which pulses ``IRQ_STATUS.COUNTER_OVF``. A write of ``PERF_SEL[n]`` does not clear the counter.
An event is counted 3 cycles after it happens (MATCH_LEN_BIN 4, RD_LAT_BIN 5 cycles): the event
bus and the counters are pipelined. Software reads counters only through their shadows: SNAPSHOT
copies all counters at once, so the 48 values belong to one cycle. A load (``PERF_CNT_LO`` then
``PERF_CNT_HI`` write) sets a counter to a chosen value, for example near 2^64 to check the
overflow path; the event of the load cycle is not counted. The example of the requirements,
PERF_SEL[5] = HASH_BANK_DROP.lane2, is ``PERF_SEL[5] = (7 << 3) | 2 = 0x3A``.

Performance events
~~~~~~~~~~~~~~~~~~

Event select ``kind << 3 | instance``. "Lane" instances count lane ``instance`` (an instance at
or above the configuration's lane count never counts); the amounts are per cycle.

.. list-table::
   :header-rows: 1
   :widths: 6 22 72

   * - kind
     - name
     - counts (instance)
   * - 0
     - NONE
     - nothing
   * - 1
     - CYCLES
     - 1 per cycle (instance ignored)
   * - 2
     - CL_BYTES_IN
     - bytes accepted by compression lane *instance*'s match lane (primed bytes included)
   * - 3
     - CL_BYTES_OUT
     - bytes its encoder hands to the write path
   * - 4
     - LIT_TOKENS
     - literal tokens out of its selector
   * - 5
     - MATCH_TOKENS
     - match tokens out of its selector
   * - 6
     - MATCH_LEN_BIN
     - match tokens of all compression lanes whose length is in bin *instance*: 0: 3-4,
       1: 5-8, 2: 9-16, 3: 17-32, 4: 33-64, 5: 65-128, 6: 129-257, 7: 258
   * - 7
     - HASH_BANK_DROP
     - candidates of lane *instance* lost to bank conflicts (the match lane's drop count)
   * - 8
     - STALL_FEED
     - cycles lane *instance* has a segment and its match lane's byte input is not valid
       (input starved)
   * - 9
     - STALL_ENC_OUT
     - cycles lane *instance*'s encoder output is valid and not accepted (output
       backpressure)
   * - 10
     - STALL_HTB
     - cycles lane *instance*'s token buffer requests a table and has no result yet
   * - 11
     - STALL_WR
     - cycles write port group *instance* has data valid and not accepted: 0 records and
       MSI, 1 encoders, 2 inflate lanes, 3 context saves, 4 compaction, 5 job trace
   * - 12
     - IL_BYTES_IN
     - compressed bytes accepted by inflate lane *instance*
   * - 13
     - IL_BYTES_OUT
     - bytes inflate lane *instance* hands to the write path
   * - 14
     - STALL_IL_IN
     - cycles inflate lane *instance* has a job and its input is not valid
   * - 15
     - STALL_IL_OUT
     - cycles inflate lane *instance*'s output is valid and not accepted
   * - 16
     - RD_LAT_BIN
     - AXI read bursts whose latency (AR handshake to the last R beat, cycles) is in bin
       *instance*: 0: below 64, 1: 64-127, 2: 128-191, 3: 192-255, 4: 256-383, 5: 384-511,
       6: 512-1023, 7: 1024 or more; counted in the cycle of the last beat
   * - 17
     - RD_BURSTS
     - AR handshakes (instance ignored)
   * - 18
     - WR_BURSTS
     - AW handshakes (instance ignored)
   * - 19
     - JOBS_DONE
     - completion records written (instance ignored)
   * - 20
     - ERRORS
     - completion records with status *instance* (``status_e`` 1 to 7; instance 0: any
       status other than OK)
   * - 21
     - HTB_TABLES
     - tables delivered by the Huffman table builder (instance ignored)
   * - 22
     - CHAIN_DEPTH
     - level best: chain candidates compared by lane *instance*: the usable chain slots of
       the served positions of its search windows (compression algorithm page, *Level best*);
       0 at the other levels

Kinds 23 to 31 never count.

Event trace
~~~~~~~~~~~

The on-chip event trace is a ring of TRACE_DEPTH entries (512 server, 256 bring-up) of 64 bits,
in the format of the formats page ("Event trace entry"). While ENABLE is 1 and STOPPED is 0,
every trace event is written at WPTR, which then advances. Events of one cycle are written in
the order of their type codes, one entry per cycle, through a queue of at least 8 entries; an
event that finds the queue full is lost, and the next entry written has its LOST bit set. With a
trigger kind set, the first event that matches while ARM is pending (after a ``TRACE_CTRL``
write with ARM = 1, until TRIGGERED) sets TRIGGERED, and capture stops (STOPPED) after
TRACE_POST more entries, so the ring holds up to TRACE_DEPTH - 1 - TRACE_POST entries before the
trigger.

Halt, step and debug reads
~~~~~~~~~~~~~~~~~~~~~~~~~~

- **MODE JOB**: the queue manager dispatches no further job; jobs already dispatched run to
  their end. HALTED is 1 when no job is running in any lane.
- **MODE BLOCK**: no further job is dispatched, and every lane with a job stops at its next
  block boundary (a compression lane's encoder before its next block's header; an inflate
  lane before its next block header). HALTED is 1 when every lane is stopped or idle.
- **DBG_STEP**: see the table. Writing MODE = RUN resumes everything.
- **Debug reads** are served only while HALTED; otherwise RD_ERR is set and no read happens.
  The unit serves a read through the RAM's own port (its users are stopped), with these
  targets, ``LANE`` the lane and ``DBG_RD_ADDR`` the index:

  - HASH (match lane): index = bucket index (the hash value of the algorithm page); data
    [63] bucket live, [62] slot 1 valid, [61:32] slot 1 position, [31:0] slot 0 position,
    each the lane position modulo 2^POS_W as the match lane page defines it. Refused (RD_ERR)
    while the lane has a segment.
  - HIST (token buffer): index 0 to 315 (literal/length 0 to 285, distance 286 to 315): data
    the count of that symbol in the lane's most recently closed block.
  - CODE (encoder): index 0 to 315 as for HIST: data [3:0] code length, [31:16] the code bits
    in stream order (first bit in bit 16), of the last dynamic block the encoder started; 0
    before the first. Refused (RD_ERR) once a later block's table has been written over it;
    the builder's next result for the lane may arrive while the lane is halted.
  - CHIST (match lane history): index i: data = the 8 history bytes at RAM byte address
    8i (byte 8i in bits 7:0). Refused while the lane has a segment.
  - IHIST (inflate lane history): index i: data = the 8 bytes at history RAM address 8i; the
    byte of output position p of the stream sits at address p mod 32768.
