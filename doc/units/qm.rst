Queue manager (``qm``)
======================

The queue manager runs the job queues. It holds the queue-block registers, fetches descriptors
from the rings in host memory through a read DMA port, keeps them in the shared 16-entry
descriptor cache, validates them, dispatches compress jobs to the segment scheduler and
decompress jobs to free inflate lanes, and writes each job's completion record, then its MSI
write, in ring order per queue. The register map and the queue behaviour are on the register
map page, the descriptor and record formats (with the validation order) on the formats page;
this page describes how the unit implements them.

Parameters
----------

Module ``amp_qm``. Checked at elaboration (``$error`` when violated).

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - legal values
     - meaning
   * - ``NUM_QUEUES``
     - 64
     - 1 .. 64
     - queues (bring-up 4)
   * - ``NUM_ILANES``
     - 2
     - 1 .. 4
     - inflate lanes, one dispatch and one done port each (bring-up 1)
   * - ``DATA_BYTES``
     - 32
     - 16, 32 or 64
     - bytes per beat of the read and write DMA ports (``AXI_DATA_W / 8``)

The cache size is ``amp_pkg::DCACHE_ENTRIES`` (16, job tag ``TAG_W`` = 4 bits).

Ports
-----

.. list-table::
   :header-rows: 1

   * - group
     - port
     - kind
     - meaning
   * - clock, reset
     - ``clk_i``, ``rst_ni``
     - in
     - core clock; synchronous active-low reset (already synchronized)
   * - registers
     - ``csr``
     - ``amp_csr_if.target``
     - queue-block window forwarded by the register file
   * - global control
     - ``enable_i``
     - in
     - ``CONTROL.ENABLE``: descriptor fetch enabled
   * -
     - ``cycle_i[63:0]``
     - in
     - core cycle counter (time base of the record's cycle stamps)
   * - status
     - ``qerr_evt_o``
     - out
     - one-cycle pulse when any queue enters the error state (``IRQ_STATUS.QUEUE_ERROR``)
   * -
     - ``qerr_o[MAX_QUEUES-1:0]``
     - out
     - ``QSTATUS[q].ERROR`` per queue, 0 for ``q >= NUM_QUEUES`` (``QERR_LO/HI``)
   * -
     - ``idle_o``
     - out
     - ``STATUS.IDLE``: no job in the cache and no fetch outstanding (from a flop)
   * - descriptor fetch
     - ``desc_rd``
     - ``amp_rd_if.req``
     - read DMA requester port, ``DATA_BYTES`` wide
   * - completion
     - ``cmpl_wr``
     - ``amp_wr_if.wr``
     - write DMA port of the completion records
   * -
     - ``msi_wr``
     - ``amp_wr_if.wr``
     - write DMA port of the MSI writes
   * - compress
     - ``cjob``, ``cdone``
     - ``amp_job_if.src``, ``amp_done_if.dst``
     - segment scheduler: dispatch and done
   * - decompress
     - ``ijob[NUM_ILANES]``, ``idone[NUM_ILANES]``
     - ``amp_job_if.src``, ``amp_done_if.dst``
     - one dispatch and one done port per inflate lane; ``ijob[l].ready`` is high while
       lane ``l`` is free
   * - abort
     - ``job_abort_o[DCACHE_ENTRIES-1:0]``
     - out
     - bit ``t`` high while job tag ``t`` is being aborted, from its dispatch handshake (or
       from the abort, if later) until its done is accepted (see Abort)
   * - debug
     - see Debug outputs
     -
     - dispatch halt and step inputs, running flag, job events, issued records

Debug outputs
-------------

Ports of ``amp_qm`` for the debug and performance unit (register map, "Halt, step and debug
reads", "Event trace"; formats page, "Job trace record" and "Event trace entry"). Every output
comes from a flop; every ``*_evt_o`` is a one-cycle pulse with its fields valid in that cycle
only. At most one pulse per port per cycle; pulses of different ports may fall in one cycle.
Widths: ``TAG_W`` = 4, ``QID_W`` = 6, ``CYCLE_W`` = 64; ``opcode`` is the descriptor's 4-bit
field (``opcode_e``), ``status`` is ``status_e``.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - meaning
   * - ``dispatch_halt_i``
     - in
     - level (top net ``dispatch_halt``): while 1 the dispatch selection (D0) selects no job,
       except once per step. A job selected before the cycle in which the input is first
       sampled 1 is still handed to its unit (it is already in ``ENT_DISP``).
   * - ``dispatch_step_i``
     - in
     - one-cycle pulse (top net ``dispatch_step``): while ``dispatch_halt_i`` is 1, sets a step
       credit; the next D0 selection consumes it, so exactly one job is dispatched per pulse.
       Further pulses before the credit is used add nothing; a pulse while
       ``dispatch_halt_i`` is 0 is ignored and the credit is cleared when it falls to 0.
   * - ``jobs_running_o``
     - out
     - 1 while an entry is in ``ENT_DISP`` or ``ENT_RUN`` (selected for dispatch or handed to
       a unit, its done not yet accepted). With ``dispatch_halt_i`` = 1 it falls once the
       last dispatched job is done; it does not rise again until a step.
   * - ``evt_cached_o``
     - out
     - ``JOB_CACHED``: a descriptor entered the cache (allocation in R1, pulse one cycle
       later; cancelled allocations of an aborted queue included); fields
       ``evt_cached_tag_o``, ``evt_cached_qid_o``, ``evt_cached_job_id_o`` [31:0],
       ``evt_cached_opcode_o`` [3:0]. Descriptors dropped at allocation (queue in
       fetch discard or record flush) give no event.
   * - ``evt_disp_o``
     - out
     - ``JOB_DISPATCH``: a job was handed to a unit (port handshake, pulse two cycles later);
       fields ``evt_disp_tag_o``, ``evt_disp_qid_o``, ``evt_disp_job_id_o`` [31:0],
       ``evt_disp_opcode_o`` [3:0], ``evt_disp_ilane_o`` [7:0] (inflate lane, 0xFF for the
       compress port). Handshakes of several ports in one cycle are reported one per cycle,
       lowest port first (a port is not offered its next job before its event has been
       sent).
   * - ``evt_done_o``
     - out
     - ``JOB_DONE``: a unit's done was accepted (done intake, pulse two cycles after the done
       handshake); fields ``evt_done_tag_o``, ``evt_done_qid_o``, ``evt_done_opcode_o`` [3:0],
       ``evt_done_status_o`` [7:0]. Jobs completed by the queue manager itself (NOP, invalid
       descriptor, a job cancelled by abort before dispatch) give no ``JOB_DONE``; their
       record (below) gives their status.
   * - ``rec_evt_o``
     - out
     - a completion record was issued: pulse in the cycle after the ``cmpl_wr`` open
       handshake, the cycle the record is loaded for its data beats; fields ``rec_tag_o``,
       ``rec_o`` (``cmpl_t``, the 64-byte record exactly as written: status, err, qid,
       job_id, bytes_consumed, bytes_produced, checksum, desc_index, err_bit_offset,
       start_cycle, end_cycle), ``rec_opcode_o`` [3:0], ``rec_ilane_o`` [7:0] (inflate lane
       that ran the job, 0xFF if none). One per record, in issue order; a record whose write
       later fails is still reported (it was issued).

``RECORD`` trace events and the job trace record are built from ``rec_evt_o``; the
``clane_mask`` field of the job trace record is not known to the queue manager (the segment
scheduler's lane starts give it).

Structure
---------

.. code-block:: text

   csr --> amp_qm_regs ---- per-queue flops: size, tail, head, fetch pointer, control, error,
            |   ^            outstanding fetches; ring-base RAM, MSI RAM
            |   | eligible vector, snapshot, ring base
            v   |
          amp_qm_fetch --(amp_qm_fetch_arb)-- A: arbitrate, B: snapshot + RAM read,
            |                                  C: size, address, issue --> command queue
            |  desc_rd cmd / rsp                --> desc_rd; return queue; beat assembly
            v  descriptor, queue, index, check code (amp_qm_desc_check)
          amp_qm_dcache -- entry flops, order links, credits, done intake,
            |      |        descriptor / meta / result RAMs
            v      v
   amp_qm_dispatch  amp_qm_cmpl -- record engine --> cmpl_wr
   cjob, ijob[]                 -- MSI engine    --> msi_wr
                                -- retire: free entry, advance QHEAD, queue errors

Modules (one per file, all in ``rtl/qm``):

- ``amp_qm``: unit top; parameter checks, interface flattening, connections, ``idle_o``.
- ``amp_qm_regs``: register access, per-queue state, eligibility, configuration RAMs.
- ``amp_qm_wrr_arb``: queue QoS arbiter (classes, weighted round robin, credits), used twice.
- ``amp_qm_fetch_arb``: choice of the next queue to fetch from (``amp_qm_wrr_arb``).
- ``amp_qm_fetch``: fetch pipeline, command and return queues, descriptor assembly.
- ``amp_qm_desc_check``: descriptor validation (combinational).
- ``amp_qm_dcache``: descriptor cache entries and RAMs, per-queue order, credits, done intake.
- ``amp_qm_dispatch``: queue pick (``amp_qm_wrr_arb``), dispatch to the compress port and the
  inflate lanes, halt and step, ``JOB_DISPATCH`` events.
- ``amp_qm_cmpl``: completion records, MSI writes, retirement, issued-record output.

Queue state storage
-------------------

What the eligibility test, the fetch pipeline or the retire step needs every cycle is in flops;
the wide per-queue configuration that is read once per fetch or MSI is in RAM.

.. list-table::
   :header-rows: 1

   * - state
     - storage
     - per queue
     - notes
   * - ``RING_SIZE``
     - flops
     - 4 bits
     - the ring mask ``2^size - 1`` is decoded from it
   * - ``QTAIL``
     - flops
     - 16 bits
     - as written; used modulo the ring size
   * - ``QHEAD``
     - flops
     - 15 bits
     - kept modulo the ring size
   * - fetch pointer
     - flops
     - 15 bits
     - next index to fetch, modulo the ring size
   * - ``QCTRL.ENABLE``, ``MSI_ENABLE``, ``CLASS``, ``WEIGHT``, ``DRAIN``, ``ABORT``
     - flops
     - 9 bits
     - plus one bit: no job in the cache and no fetch in the previous cycle (Drain, Abort)
   * - QoS state, fetch and dispatch
     - flops
     - 2 x 6 bits
     - per arbiter: credit (0 .. 16) and the class taken at the last reload; and one
       round-robin pointer per class
   * - ``ERROR``, ``CAUSE``
     - flops
     - 4 bits
     -
   * - outstanding fetches
     - flops
     - 5 bits
     - commands issued whose return has not ended (0 .. 16)
   * - fetch discard, record flush
     - flops
     - 2 bits
     - error recovery, see Errors
   * - ring base (``RING_BASE_HI/LO``)
     - RAM ``NUM_QUEUES`` x 42 (``amp_ram_1r1w``)
     - bits 47:6
     - read by the fetch pipeline and register reads
   * - MSI address and data
     - RAM ``NUM_QUEUES`` x 78 (``amp_ram_1r1w``)
     - address bits 47:2, data 32
     - read by the MSI engine and register reads
   * - RAM word written
     - flops
     - 2 bits
     - a RAM word never written since reset reads as 0 (the registers' reset value), so the
       RAMs need no clearing pass

Per entry of the cache and per queue of the order lists, see Descriptor cache.

Register access
---------------

``amp_qm_regs`` answers one ``amp_csr_if`` request at a time (``req_ready`` only in the idle
state). States (``csr_state_e``):

- ``CSR_IDLE``: takes a request into flops.
- ``CSR_EXEC``: decodes queue ``addr[11:6]`` and word ``addr[5:2]``. Flop registers are read or
  written in this cycle and the response is registered. RAM registers go on to the RAM states.
  A ``RING_SIZE`` write waits here while the queue is in stage B or C of the fetch pipeline (at
  most two cycles), so that a fetch never mixes an old and a new ring configuration.
- ``CSR_RAM_RD``: issues the read of the queue's RAM word. The ring-base RAM is shared with
  fetch stage B: while the register access waits for it, the fetch arbiter grants nothing, so
  the port is free one cycle later. The MSI RAM is shared with the MSI engine, which waits for a
  register access (register access has priority).
- ``CSR_RAM_DATA``: a read returns its field; a write merges the field into the word read and
  writes the word back (read-modify-write; only register writes write these RAMs).
- The response (``rsp_valid`` pulse, ``rsp_rdata``, ``rsp_err``) comes from flops one cycle
  after the access is performed: 2 cycles after ``req_valid`` for flop registers, 4 for RAM
  registers.

SLVERR (``rsp_err``, no effect, read data 0): an address outside the mapped queue words, a
misaligned address, a write with a partial strobe and a write to ``QHEAD`` (the register file
filters these already; the queue manager checks them again so that it never acts on them); a
``RING_SIZE`` write of a value above 15 (the whole 32-bit value) or while the queue has jobs in
flight (entries in the cache, outstanding fetches, or error recovery not finished). Reserved
bits read 0 and ignore writes. ``QSTATUS.EMPTY`` compares ``QHEAD`` with ``QTAIL`` modulo the
ring size; ``QSTATUS.BUSY`` is set while the queue has entries in the cache.

Ring indices: a ring of ``2^size`` entries holds at most ``2^size - 1`` posted descriptors (a
tail equal to the fetch pointer modulo the ring size means "nothing to fetch").

Fetch arbitration
-----------------

A queue is *eligible* in a cycle when ``enable_i``, ``QCTRL.ENABLE``, ``RING_SIZE != 0``, not
``ERROR``, not ``DRAIN``, not ``ABORT``, neither error-recovery flag, and
``(QTAIL mod 2^size) != fetch pointer``. The vector of eligible queues comes from flops through
a 16-bit compare per queue, and ``amp_qm_fetch`` registers it (``elig_q``) before the arbiter,
so the arbiter sees each queue's eligibility of the previous cycle. A queue is held out of
arbitration while it is in fetch stage B or C and in the cycle after C (D): its fetch pointer
advance, made at the end of C, is in ``elig_q`` only from the cycle after D, so a grant never
rests on the state before the queue's previous fetch. Any other change that ends a queue's
eligibility (``ERROR``, ``DRAIN``, ``ABORT``, disable, a register write) reaches ``elig_q`` one
cycle late; a fetch granted in that cycle is dropped in stage C, which checks the live
eligibility (see Fetch pipeline), so it never fetches past ``QTAIL`` or the wrap and takes no
cache or QoS credit.

``amp_qm_fetch_arb`` picks one queue per cycle among the queues eligible in ``elig_q`` that are
not in fetch stage B, C or D, by the rule of the register map ("Queue QoS"), built in
``amp_qm_wrr_arb``:

- Per queue the arbiter keeps a credit count (0 .. 16) and the class taken at the queue's last
  reload; per class a round-robin mask (the queues after the last granted queue whose grant was
  used, here: whose fetch was issued in stage C).
- The winning class is 1 when a requesting queue's class is 1, else 0 (strict priority).
- *Reload*: when the winning class has a request and no queue of it that requests or is in
  stage B, C or D (and eligible in ``elig_q``) has credit, every queue of the class is loaded
  with ``WEIGHT + 1`` and takes its current ``CLASS`` (so a change of either takes effect at the
  queue's next reload), in the same cycle as the grant. Credits are 0 after reset, so the first
  request reloads.
- The grant goes to the first requesting queue of the class with credit at or after the mask
  (``x & -x`` on the masked vector, else on the whole vector). The mask of the grant's class
  moves past the queue only when the fetch is issued in stage C (the arbiter's ``use``, with the
  class carried from A through B and C); a grant dropped in C moves no mask and takes no credit.
- A fetch dropped in stage C also cancels the grants behind it: the one in B (it does not enter
  C) and the one made in the same cycle (it enters B, holds its queue out of A for that cycle,
  and does not enter C). They were made with the mask still before the dropped queue, so without
  this a younger grant could be issued, and move the mask, ahead of a queue that was dropped only
  for want of a cache credit and still requests. The next grant is again the dropped queue, or
  the next queue after it when the dropped one no longer requests. Because the mask moves two
  cycles after the grant, the grants in those cycles see it before the queues in B and C, which
  are held out; a queue that starts requesting in that window and lies between the mask and a
  queue in B or C can be granted before that queue's successors (the requests are a cycle old
  in any case).
- The granted queue's credit (after a reload in the grant's cycle) is read from the arbiter's
  credit register in stage B and carried into stage C, where it bounds the fetch size; the issue
  in stage C takes ``n`` credits (saturating at 0). In the grant's cycle the queue is not in
  stage C, so no use changes its credit then, and the register holds in B what the grant saw. A
  queue in B or C with credit keeps its class from being reloaded, so the credit it carries is
  still its credit at C, and a fetch never takes more descriptors than the queue has credits.

With ``WEIGHT = 0`` everywhere and one class, every queue has one credit per round and the
arbiter is a plain round robin (a queue with descriptors waits at most ``NUM_QUEUES - 1``
grants). Over a backlogged interval, fetched descriptors are shared in the ratio of
``WEIGHT + 1`` when every fetch takes the full credit (a queue whose fetch is cut short by its
available descriptors, the ring wrap or the cache credits uses fewer descriptors and may be
granted again in the same round). The round costs at most three cycles without a grant while a
queue in B, C or D still holds the class's last credits.

No grant is made while the register access waits for the ring-base RAM, or when in the
previous cycle the cache had no free credit or the command queue could not have taken the
fetches of the next cycle's stages B and C (the start condition is a register, ``start_ok_q``:
``credits != 0`` and ``level + B + C + grant < 4`` in the cycle before, which bounds the level
plus B plus C of the grant's cycle: that cycle's C is the B before, its B the grant before, and
its level at most the level before plus the issue of the C before). A credit freed in the
cycle before is used one cycle late; a grant made on a credit taken meanwhile by an earlier
fetch is sized to zero in stage C and dropped, and the grants behind it are cancelled (above).

Timing: the eligibility compare (the ring mask from ``RING_SIZE``, the masked tail against the
fetch pointer, per queue) ends in ``elig_q`` and the arbitration starts from that register, so
the two are in different cycles; before this split the path from ``u_regs/size_q`` through the
eligibility and the arbiter to ``u_fetch/fb_cred_q`` failed in the unit synthesis (see the
synthesis page, "Unit runs"). With the register (``AMP_UNIT=qm NUM_CORES=2 syn/run_synth.sh``,
slow corner, before placement) the raw worst slack was +63.5 ps with no failing end point (was
-53.8 ps, 5); the buffered view -175.3 ps with 13 failing end points (was -223.7 ps, 21):
``u_dcache`` credits through the fetch start condition and the arbiter to ``u_fetch/fb_cred_q``
(5, 58 levels with the buffers) and to the arbiter's ``mask_q``, and the dispatch arbiter
``u_qos`` from ``u_dispatch/p3_q_q`` to its ``mask_q`` (-34.5 ps). Three changes address these:
the start condition is a register (above), so the cache's credit count and the command queue
level reach the arbiter a cycle apart; the grant's credit is read in stage B from a registered
index instead of through the grant index and a 64-way multiplexer in stage A (``fb_cred_q`` is
gone); and the queues of stages B, C and D (dispatch: P3 and the previous take) are kept one-hot
in registers, so the held-out vector needs no index decoder in front of the arbiter. With them
(commit cd7adb6, the same command) the unit has no failing end point in either view: raw
+248.5 ps, buffered +81.0 ps, both on the completion engine's path to the head pointers
``u_regs/head_q``; the fetch arbiter's worst end points are at +367.5 ps (``credit_q``) and
+443.2 ps (``mask_q``) buffered, the dispatch arbiter's ``credit_q`` at +307.9 ps buffered, and
its ``mask_q`` is not among the 2,000 worst end points (synthesis page, "Unit runs").

The arbiter (the same module picks in dispatch stage P2) is one stage (A): two 64-bit OR
reductions, the candidate vector and two 64-bit lowest-set-bit picks. The lowest-set-bit picks
(``x & ~(prefix_or(x) << 1)``) use log-depth prefix ORs, 6 levels of 2-input ORs for 64 queues,
instead of the 64-bit carry chains of ``x & -x``; the grant index is the OR of the one-hot
grant. The round-robin mask is not behind the grant: at a use it is loaded with the queues above
the used queue's index, a constant compare per bit of the user's registered index (fetch
``fc_q_q``, dispatch ``p3_q_q``), enabled by the use (fetch ``issue_o``, dispatch the P3 take),
which also selects the credit that the use decrements. The figures in the rest of this
paragraph were taken when the mask was loaded at the grant from the pick's prefix OR (the
prefix OR of a vector's lowest set bit equals the prefix OR of the vector). That form was proved
equivalent to the carry-chain form (Yosys
``equiv_make``, ``equiv_simple -seq 2``, ``equiv_induct -seq 2``, ``equiv_status -assert`` on
the module alone, ``NUM_QUEUES`` 64, 4 and 1). Its longest path after mapping to 2-input gates
and multiplexers (Yosys ``synth``, ``abc -g``, ``ltp -noff``, 64 queues) fell from 107 to 85
cells. In the unit synthesis with the eligibility register (above) the dispatch instance
``u_qos`` times at +173.6 ps raw (``u_dispatch/p3_q_q`` to its ``mask_q``, 36 levels) and
-34.5 ps buffered.

QoS arbiter ports
-----------------

``amp_qm_wrr_arb`` (parameter ``NUM_QUEUES``, 1 .. 64; ``QIDX_W = clog2(NUM_QUEUES)``, at
least 1; credits 5 bits, ``CRED_W``). One instance in ``amp_qm_fetch_arb`` (fetch stage A),
one in ``amp_qm_dispatch`` (P2). No handshake: the grant is combinational from the inputs and
the arbiter's registers, and the user reports later, through ``use``, the grants it used.

.. list-table::
   :header-rows: 1

   * - group
     - port
     - dir
     - meaning
   * - clock, reset
     - ``clk_i``, ``rst_ni``
     - in
     - core clock; synchronous active-low reset (credits 0, classes 0, masks all ones)
   * - requests
     - ``req_i[NUM_QUEUES]``
     - in
     - queues that request in this cycle
   * -
     - ``busy_i[NUM_QUEUES]``
     - in
     - queues held out of ``req_i`` whose credit still counts: a queue of the winning class
       that requests or is busy and has credit blocks the reload
   * -
     - ``class_i[NUM_QUEUES]``, ``weight_i[NUM_QUEUES][4]``
     - in
     - ``QCTRL.CLASS`` and ``QCTRL.WEIGHT``, taken at the queue's reload
   * - grant
     - ``gnt_valid_o``, ``gnt_q_o[QIDX_W]``, ``gnt_onehot_o[NUM_QUEUES]``
     - out
     - the granted queue (one-hot or zero); a reload of its class falls in the same cycle
   * -
     - ``gnt_cls_o``
     - out
     - the winning class (the class the grant is made in); the user carries it to the use
   * - credit read
     - ``rd_q_i[QIDX_W]``, ``rd_credit_o[CRED_W]``
     - in, out
     - credit register of queue ``rd_q_i``; in the cycle after a grant, for the granted queue,
       its credit after that grant's reload (unless a use of the queue fell in the grant cycle)
   * - use
     - ``use_i``, ``use_q_i[QIDX_W]``, ``use_n_i[CRED_W]``, ``use_cls_i``
     - in
     - an earlier grant of queue ``use_q_i``, made in class ``use_cls_i``, is used (fetch: the
       issue in stage C, ``n`` descriptors; dispatch: the take in P3, 1): the queue's credit
       drops by ``use_n_i`` (saturating at 0, after a reload in the same cycle) and the
       round-robin mask of class ``use_cls_i`` becomes the queues above ``use_q_i``. A grant
       that is never used changes no credit and no mask.

Fetch pipeline
--------------

Three stages, each registered, after the eligibility register:

- **A** (arbitrate): grant queue ``g`` from ``elig_q`` (eligibility one cycle old).
- **B** (snapshot): the ring mask, tail (masked) and fetch pointer of ``g`` are muxed from the
  per-queue flops into registers; the ring-base RAM is read at ``g``.
- **C** (size and issue): ``n = min(4, available, to_wrap, credits, qos)`` with
  ``available = (tail - fptr) mod 2^size``, ``to_wrap = 2^size - fptr``, the cache's free
  credits and the queue's QoS credit carried from A. The command address is
  ``ring_base + 64 * fptr`` (a 42-bit add on bits 47:6). The fetch is issued when
  ``n != 0`` and ``g`` is still eligible in this cycle (an error or a register write between A
  and C cancels it): ``n`` credits are reserved, the fetch pointer
  advances by ``n`` modulo the ring size, the queue's outstanding-fetch count increments, and
  ``{address, n, queue, first index}`` enters the command queue. A fetch that is not issued
  cancels the grants behind it (Fetch arbitration).

So a fetch is at most four contiguous descriptors (one read of at most 256 bytes), never
crosses the ring wrap, never takes more descriptors than there are free cache entries, and
never includes an index at or past the tail. Because ``g`` is kept out of stage A while it is
in B, C or D, a queue's per-queue state and its eligibility are read after its previous fetch's
update; one queue can issue a fetch every fourth cycle, different queues every cycle. Latency:
a queue that becomes eligible is granted one cycle later at the earliest (the ``elig_q``
register), its command is at ``desc_rd`` three cycles after the grant. The issue also takes
``n`` QoS credits of ``g``.

The command queue (``amp_fifo_sync``, 4 entries) drives ``desc_rd.cmd_*`` (``cmd_len = 64 n``,
``cmd_tag`` 0, no gather). At the command handshake ``{queue, first index, n}`` enters the return
queue (16 entries: every outstanding fetch holds at least one credit). ``desc_rd.abort`` is
held low.

Descriptor receive
------------------

The read DMA returns the commands of the port in order, realigned, ``DATA_BYTES`` per beat. A
beat counter and a descriptor counter place each beat into a 512-bit assembly register
(``64 / DATA_BYTES`` beats per descriptor; ``rsp_ready`` is always high). When the last beat of
a descriptor has arrived, the next cycle (R1) presents the descriptor, its queue, its ring index
(first index plus the descriptor count) and its check code to the cache. The last beat of the
command (``rsp_last``) pops the return queue and decrements the queue's outstanding-fetch
count.

An error beat (``rsp_err``) ends the command: the descriptors received before it are kept, the
partly received one is dropped, the credits of the ``n - received`` descriptors never received
are released, and the error is reported to the queue state with the index of the first
descriptor not received (see Errors).

Descriptor validation
---------------------

``amp_qm_desc_check`` runs in R1 on the assembled descriptor. The first failing check gives the
error code (order and rules of the formats page):

1. ``opcode`` not 0, 1 or 2: ``BAD_OPCODE``. A NOP checks nothing else.
2. Reserved fields (control bits 15:13 and 31:21; without ``flag_dict`` also ``dict_len`` and
   ``dict_addr``) not zero: ``RSVD_NONZERO``.
3. Address bits 63:48 not zero: ``BAD_ADDRESS``. COMPRESS checks ``src_addr``, ``dst_addr``
   and ``cmpl_addr``; DECOMPRESS also ``ctx_addr``; with ``flag_dict`` also ``dict_addr``.
4. ``fmt`` = 3: ``BAD_FORMAT``.
5. COMPRESS, ``level`` above 2: ``BAD_LEVEL``.
6. COMPRESS, ``huff`` = 3: ``BAD_HUFF``.
7. COMPRESS, ``lanes`` not 0, 1, 2 or 4: ``BAD_LANES``.
8. COMPRESS, ``prime`` above 32768: ``BAD_PRIME``.
9. ``flag_gather`` with ``gather_cnt = 0`` and ``src_len != 0``: ``BAD_GATHER``.
10. ``flag_dict`` with ``fmt`` gzip: ``DICT_GZIP``.
11. ``flag_dict`` with ``dict_len`` 0 or above 32768, or DECOMPRESS without ``flag_first``:
    ``BAD_DICT``.

All eleven checks are evaluated in parallel and a priority encoder picks the first. Fields an
opcode does not use are not checked (DECOMPRESS: ``level``, ``huff``, ``lanes``, ``prime``;
COMPRESS: ``ctx_addr``, ``flag_first``, ``flag_last``). A job with a check code completes
with ``INVALID_DESC`` and that code without being dispatched; a NOP completes with ``OK``.
Feature limits of this release (``UNSUPPORTED``) are reported by the units, not here.

Descriptor cache
----------------

16 entries; the entry index is the job tag used by every unit.

RAMs (``amp_ram_1r1w``, 16 words each, written in R1 or at done, each with one reader):

- descriptor RAM, 512 bits: the descriptor as fetched; read by dispatch;
- meta RAM, 144 bits: ``start_cycle`` (``cycle_i`` in R1, the cycle the descriptor enters the
  cache), ``cmpl_addr[47:0]``, ``job_id``; read by the record engine;
- result RAM, 176 bits: ``job_result_t`` from the done port; read by the record engine.

Flops per entry: state (``ent_state_e``), queue, ring index, order link (predecessor tag and a
valid bit), *passed* flag (see Dispatch), compress flag, stateful-continuation flag (DECOMPRESS
without ``flag_first``), ``flag_irq``, local-completion flag with its check code, cancelled flag
(Abort), flush flag, write-error flag (Errors), opcode, the port it was dispatched to, and 16
age bits (bit ``f``: entry ``f`` was allocated earlier and has not been allocated again since).

States (``ent_state_e``):

.. list-table::
   :header-rows: 1

   * - state
     - meaning
     - left by
   * - ``ENT_FREE``
     - unallocated
     - allocation in R1
   * - ``ENT_WAIT``
     - valid, waiting for dispatch
     - dispatch selection
   * - ``ENT_DISP``
     - selected, in the dispatch pipeline or the port register
     - port handshake
   * - ``ENT_RUN``
     - accepted by a unit
     - done
   * - ``ENT_DONE``
     - result written (NOP and invalid descriptors enter it in R1, cancelled jobs at the
       abort)
     - record selection, or flush retirement
   * - ``ENT_REC``
     - record written, status pending
     - record status
   * - ``ENT_MSI``
     - MSI pending or in flight
     - MSI status (or the MSI skipped for a flushed entry)
   * - ``ENT_FIN``
     - record (and MSI) status received; waits until it is the oldest of its queue
     - retirement

**Per-queue order.** Each queue's entries form a list in ring order: an entry records the tag of
its queue's previous entry (the queue's *tail tag* at allocation) and a valid bit; per queue,
a tail tag and an entry count (0 .. 16) are kept in flops. An entry whose link is not valid is
the *oldest outstanding job of its queue*. When an entry is freed, every entry that links to it
clears its valid bit (16 four-bit compares), which makes exactly its successor the oldest. An
allocation in the cycle that frees the queue's only entry starts a new list. The oldest-job test
therefore costs one bit per entry, with no search.

**Allocation** (R1): the lowest free entry (a 16-bit priority encoder over the state flops).
A credit was reserved for the descriptor when its fetch was issued, so an entry is always free.
When the queue is in fetch discard or record flush (see Errors) the descriptor is dropped and
its credit released instead. When the queue is being aborted the entry is allocated cancelled
(``ENT_DONE``, see Abort). The new entry's age bits are the allocated entries; its bit is
cleared in every other entry.

**Credits**: ``credits = 16 - allocated - reserved``, one counter. Reserved in fetch stage C;
released at allocation-time drops and error beats; returned when an entry is freed.

**Done intake**: a round robin over ``cdone`` and ``idone[]`` (``ready`` = grant, so one done per
cycle). The accepted done is registered; the next cycle writes the result RAM and moves the
entry from ``ENT_RUN`` to ``ENT_DONE``. A unit sends done only after its data writes are durable.

Dispatch
--------

An entry has *passed* when it and every earlier entry of its queue have been handed to their
units (port handshake done) or need no unit (NOP, invalid descriptor, cancelled job). The flag
is set one cycle after the entry's own handshake, or for a local completion one cycle after its
predecessor has passed, so a run of NOPs passes one entry per cycle. An entry is *dispatchable*
when it is ``ENT_WAIT``, not flushed, its queue is not being aborted, its predecessor (if
linked) has passed, and, for a stateful continuation, it has no predecessor (every earlier job
of its queue has completed). So jobs of a queue are handed over in fetch order, also across a
NOP or an invalid descriptor between them; NOP and invalid descriptors are never dispatched.
Since only the first entry of a queue that has not passed can be dispatchable, **a queue has at
most one dispatchable entry**, and dispatch picks a queue, with the rule of "Queue QoS".

Each port has an output register (``valid``, tag, queue, descriptor) that drives its
``amp_job_if`` and is held until ``ready``. The compress port register is free when empty, not
reserved and its ``JOB_DISPATCH`` event has been sent; an inflate lane register likewise and
when the lane's ``ready`` (lane free) is high. An entry *fits* when it is dispatchable and its
port kind has a free register (compress: the compress register; decompress: any free lane).

- **P1**: the 64-bit vector of queues with a fitting entry (a 16-to-64 decode and OR of the
  entries' queues) is registered.
- **P2**: ``amp_qm_wrr_arb`` (as for fetch, with its own credits and pointers) picks a queue of
  the vector, except the queue in P3 and the queue taken in the previous cycle (the vector is
  two cycles old, so they still show in it). Both are *busy* for the reload rule: the one in P3
  has its use pending, the one taken may still have credit, and a queue held out of the request
  with credit must not let its class reload. The pick and its class are registered. Nothing is
  picked while ``dispatch_halt_i`` is high and no step is pending.
- **P3**: the picked queue's fitting entry is looked up in this cycle's state (16 queue
  compares and a priority encoder). If it still fits (and the halt allows), it is *taken*: it
  goes to ``ENT_DISP``, the register is reserved (compress, or the lowest free lane), one QoS
  credit of the queue is used, the round-robin mask of the pick's class moves past the queue
  (the arbiter's ``use``) and a pending step is consumed. Otherwise the pick is dropped and
  uses nothing and moves nothing: after a take, the next one or two picks of the same free-port
  window find the register reserved and are dropped, and the queues they named stay next in
  round-robin order. A pick is dropped only when its queue's entry no longer fits (or the halt
  stops it), so the queue does not request when a later pick is taken past it.
- **D1**: the descriptor RAM is read.
- **D2**: the descriptor, tag and queue are loaded into the register; ``valid`` rises.
- At the handshake the entry goes to ``ENT_RUN`` and the port's event is queued (Debug
  outputs); the lowest port with a queued event sends it in the next cycle.

One take per cycle; a port register waiting for ``ready`` blocks only its own port. A job whose
predecessors have passed is offered on a free port 6 cycles after its allocation (R1 + P1, P2,
P3, D1, D2); the next job of the same queue is offered at the earliest 6 cycles after the
previous one's handshake (passed flag, P1, P2, P3, D1, D2). Among queues whose jobs wait for
the same port kind, dispatched jobs are shared by class and weight as for fetch; a queue whose
job needs a port kind that is busy does not request, so it neither uses nor blocks credits.

**Halt and step** (``dispatch_halt_i``, ``dispatch_step_i``, register map, "Halt, step and debug
reads", MODE JOB): while the halt input is high nothing is taken in P3 and nothing is picked in
P2, except that a step pulse (while halted) sets a step flag that allows exactly one take; a
pick made with the flag and found in P3 after the flag was used is dropped. The flag clears at
the take or when the halt falls. A job already taken when the halt rises is still handed over.
NOP and invalid descriptors complete while halted (they are never dispatched).

Drain
-----

``QCTRL.DRAIN`` (register map, "Drain") removes the queue from the eligible vector, so no fetch
is granted from the cycle after ``elig_q`` has taken it, and a fetch of the queue in stage B or
C (including one granted on the ``elig_q`` of the cycle before) is not issued (the issue checks
the live eligibility in C). A fetch already issued completes and its descriptors enter the
cache. Jobs in the cache run normally. ``QSTATUS.DRAINED`` is ``DRAIN`` and *quiet*: the queue
had no entry in the cache and no outstanding fetch (nor fetch discard or record flush) in this
cycle and the previous one. The second cycle covers the descriptor whose last beat has returned: its
fetch is no longer outstanding in the cycle it is allocated.

Abort
-----

A ``QCTRL`` write with ``ABORT = 1`` sets the queue's abort flag (a write with ``ABORT = 0`` does
not clear it). While it is set:

- The queue is not eligible (as for DRAIN). Descriptors of fetches in flight are allocated
  *cancelled*: ``ENT_DONE``, local, with the cancelled flag.
- Every entry of the queue in ``ENT_WAIT`` (not flushed) becomes cancelled in the same way, in
  the cycle the flag is seen; entries of the queue are not dispatchable, so no take coincides.
  This includes a stateful continuation held back.
- An entry already taken (``ENT_DISP``) is still handed to its unit: its port register holds
  ``valid`` until the handshake.
- ``job_abort_o[t]`` (from a flop) is high while entry ``t`` is ``ENT_RUN`` and its queue's
  abort flag is set: from the cycle after the handshake (or after the flag is set) up to and
  including the cycle after the unit's done handshake (the cycle the done is written). The unit
  stops the job and sends done with ``ST_ABORTED`` / ``ERR_ABORTED``, or had already sent its
  own done, which is kept.
- Entries in ``ENT_DONE`` or later keep their own record.

Cancelled entries get the record ``ABORTED`` / ``ERR_ABORTED`` (byte counts, checksum and bit
offset 0) through the normal completion engine, so records stay in ring order with their MSIs
under the usual rule and ``QHEAD`` advances past them. The abort ends when the queue is quiet
(see Drain): ``QCTRL.ABORT`` and ``QCTRL.ENABLE`` are cleared (this wins over a ``QCTRL`` write
in the same cycle). ``QHEAD`` then equals the fetch pointer (one past the last fetched
descriptor), unless a record or MSI write failed during the abort (Errors). No JOB_DONE event is
given for cancelled entries (Debug outputs).

Stateful decompress streams
---------------------------

A decompress stream split over jobs (decompression semantics page, "Stateful jobs") runs its
jobs on any inflate lane, one after the other: a DECOMPRESS descriptor without ``flag_first``
sets the entry's stateful-continuation flag at allocation, and such an entry is dispatchable
only when its order link is not valid, that is when every earlier job of its queue has been
retired (its record written and durable, its MSI issued). The inflate lane sends its done only
after the job's context save is durable, and the record follows the done, so the continuation's
restore reads the record the previous job saved, whichever lane ran it. Jobs with
``flag_first`` (including stateless ones) and jobs of other queues are not held. A stream must
stay on one queue; two streams on one queue are serialized by this rule wherever a
continuation follows.

``ctx_addr`` is carried in the descriptor to the lane; the queue manager only checks its bits
63:48 for DECOMPRESS (``BAD_ADDRESS``). A continuation that follows an invalid descriptor or a
failed job of its stream is still dispatched; the lane then restores whatever record is at
``ctx_addr`` (the previous save, or a record that fails the lane's checks).

Completion engine
-----------------

**Candidate rule.** A record is selected only for an entry in ``ENT_DONE`` that is not flushed
and is the oldest of its queue **or whose predecessor has issued its record** (is in
``ENT_REC``, ``ENT_MSI`` or ``ENT_FIN``; per entry one 16-to-1 mux of the predecessor's
*issued* flag). The successor of an entry becomes a candidate in the cycle after the entry's
selection, so a queue can have a record selected every cycle, and up to 16 records and MSIs
of a queue (one per entry) are in flight at once. A queue's records are selected, and opened,
strictly in ring order. The write DMA returns a port's statuses in open order, so the record
statuses, MSI requests, MSI opens and MSI statuses of one queue are in ring order as well. An
entry whose record (and MSI) status has returned waits in ``ENT_FIN`` until it is the oldest of
its queue, so ``QHEAD`` advances in ring order.

**Record pipeline.** Four stages, each a register with a valid bit; a stage moves into the
next one when that one is empty, every condition taken from the stage flops (no path from the
write DMA's ready to the selection or the RAM reads):

- **S** (select): a round robin over the candidates picks entry ``t`` when stage R is empty;
  the entry goes to ``ENT_REC`` (this is the record's *issue*) and ``t`` enters R.
- **R** (read): when O is empty, the meta and result RAMs are read at ``t`` and ``t`` moves to
  O. The RAMs are read only then, so their outputs stay valid while O waits.
- **O** (open): ``cmpl_wr.open_valid`` while stage D is empty; a 64-byte stream at
  ``cmpl_addr[47:0]`` (capacity 64, tag ``t``). At the open handshake the record is loaded
  into the 512-bit data register with ``end_cycle = cycle_i`` (the cycle the record write is
  opened), ``t`` enters the record status queue, and ``t`` moves to D; the data register is
  also the ``rec_o`` debug output.
- **D** (data): ``64 / DATA_BYTES`` full beats, the last with ``dat_last``. The next open is
  raised once D is empty (the write DMA takes a port's next open only after the stream is
  closed), so the port carries one record per ``1 + 64 / DATA_BYTES`` cycles: 3 in the server
  configuration, 5 in bring-up.

Record fields (``cmpl_t``): ``done = 1``; ``status`` and ``err`` from the result (local
completions: ``OK`` / ``NONE`` for a NOP, ``INVALID_DESC`` and the check code for an invalid
descriptor, ``ABORTED`` / ``ABORTED`` for a cancelled job); ``queue``; ``job_id``,
``start_cycle`` from the meta RAM; ``bytes_consumed``, ``bytes_produced``, ``checksum``,
``err_bit_offset`` from the result (0 for local completions); ``desc_index`` = the entry's ring
index; ``end_cycle``; reserved bytes 0. The address bits 63:48 of ``cmpl_addr`` are not used
(an invalid descriptor with bad ``cmpl_addr`` bits gets its record at the low 48 bits, as for
any address).

**Record status** (one per stream, in open order; not ready in a cycle with an MSI status, so
at most one status and one queue error per cycle): the status queue's head ``t`` is taken. An
error status of an entry that is not flushed reports the queue's error (``RECORD_WR``, see
Errors); with any error status ``t`` is finished with its write-error flag (retired, or
``ENT_FIN``, see Retire). Otherwise, if the queue's
``MSI_ENABLE`` (sampled now) and the entry's ``flag_irq`` are set and the entry is not
flushed, ``t`` goes to ``ENT_MSI`` and into the MSI request queue; else it is finished.

**MSI pipeline.** Three stages after the MSI request queue, each a register with a valid bit:

- **M1** (read): when M1 and M2 are empty, the head of the request queue is popped and the MSI
  RAM is read for its queue (when the register access does not hold the RAM), so M2 is free to
  capture the RAM output in the next cycle. A head entry that is flushed is popped without a
  write and goes to ``ENT_FIN`` (the MSI *skip*); it needs no free stage.
- **M2** (open): the MSI address and data are captured from the RAM output in the cycle after
  the read (a register read may replace the output from the next cycle on). ``msi_wr.open``
  is raised while M3 is empty: a 4-byte stream at the MSI address; at the handshake the tag
  enters the MSI status queue and moves to M3.
- **M3** (data): the four bytes of ``MSI_DATA``, little-endian, one beat with ``dat_last``.

One MSI per 3 cycles (every stage condition is taken from the stage flops, not from the
port's ready). An MSI popped from the request queue (its *issue*) is written even if
its entry is flushed later. An MSI status finishes the entry; an error status of an entry
that is not flushed also reports the queue's error (``MSI_WR``) and sets the entry's
write-error flag.

**Retire** (one per cycle): an entry whose record status (no MSI) or MSI status arrives while
it is the oldest of its queue retires in that cycle; one that still has a predecessor goes to
``ENT_FIN`` instead. Otherwise the lowest entry that is ``ENT_FIN`` and the oldest of its queue,
or flushed, the oldest of its queue and ``ENT_WAIT`` or ``ENT_DONE``, retires. Retiring frees
the entry (its successor becomes the oldest), returns its credit and decrements the queue's
entry count. ``QHEAD`` becomes the entry's ring index plus 1 modulo the ring size when the
entry finished without a write error and is not flushed.

The record pipeline opens one record per ``1 + 64 / DATA_BYTES`` cycles and the MSI pipeline
one MSI per 3 cycles with ready write ports; their statuses overlap with later streams, of the
same queue or of others. An entry is in at most one of the record pipeline, the record status
queue, the MSI request queue, the MSI pipeline and the MSI status queue, so the queues (16
tags each) cannot overflow. The write DMA keeps 16 stream slots on the record and MSI ports
(write DMA page), so every entry can have its record or MSI write open or waiting for its
status at once.

Ordering
--------

- Fetch: per queue, in ring order (the fetch pointer); the read DMA returns commands in order,
  so allocation is in ring order per queue.
- Dispatch: per queue in allocation order; across queues by class and weight; across ports none.
- Completion: per queue, records selected and opened in ring order, up to 16 in flight (see
  Completion engine); MSIs in ring order; ``QHEAD`` in ring order; across queues none.
- Per job: done (data durable) before the record is opened; record durable before the MSI is
  opened; record (and MSI) durable and every earlier job of the queue retired before ``QHEAD``
  passes the job.

Errors
------

**Fetch error** (SLVERR or DECERR beat): unless the queue is already discarding or flushing, it
enters ``ERROR`` with cause ``FETCH_SLV`` or ``FETCH_DEC``, its fetch pointer is set back to
the first descriptor not received, and its *fetch discard* flag is set. While the flag is set,
the queue's later fetches that are still outstanding are discarded when they return (their
credits are released) and the queue is not eligible; the flag clears once the queue has no
outstanding fetch. Jobs fetched before the error run and complete normally. After software
clears ``ERROR`` the queue fetches again from the failing descriptor.

**Record or MSI write error** (the register map's rule, "Queue behaviour"). An error status
(record or MSI) of entry ``t`` of queue ``q`` that is **not flushed**, in cycle ``c``:

- ``q`` enters ``ERROR`` with cause ``RECORD_WR`` or ``MSI_WR`` unless it is already in
  ``ERROR`` (then the first cause stays and no ``qerr_evt_o`` is given).
- ``t`` is finished with its write-error flag: it retires at ``c`` if it is the oldest of its
  queue, else it waits in ``ENT_FIN``; its retirement frees the entry and does not move
  ``QHEAD``, so ``QHEAD`` stops at ``t``'s ring index. After a record error ``t`` gets no MSI.
- From cycle ``c + 1`` every later entry of ``q`` (age bit of ``t`` set, including one
  allocated in cycle ``c``) has its flush flag, and ``q``'s *record flush* flag is set:
  descriptors of ``q`` that still return from outstanding fetches are dropped at allocation;
  a flushed entry is not dispatched and not selected for a record. An entry already
  dispatched finishes in its unit. A flushed entry whose record was selected in or before
  cycle ``c`` (``ENT_REC``) keeps that record write, which completes and may land in memory;
  at its record status it gets no MSI. A flushed entry in ``ENT_MSI`` whose MSI is still in
  the request queue is skipped; one whose MSI was popped in or before cycle ``c`` is written.
  An error status of a flushed entry reports nothing.
- The entries of ``q`` before ``t`` are not affected: their record statuses came before
  ``t``'s, their MSIs are still issued, and they retire and advance ``QHEAD`` up to ``t``. An
  MSI error of one of them that arrives after ``c`` (it is not flushed) applies this rule to
  it: its later entries, ``t`` included, are flushed, and ``QHEAD`` stops at it.
- Freeing: a flushed entry retires when it is the oldest of its queue and is in ``ENT_WAIT``
  or ``ENT_DONE`` (no record), or through ``ENT_FIN`` after the status of its issued record
  or MSI. No flushed entry moves ``QHEAD``.
- The record flush flag clears once ``q`` has no entry and no outstanding fetch; until then
  ``q`` is not eligible and a ``RING_SIZE`` write is SLVERR. Clearing ``ERROR`` then lets
  ``q`` fetch from its fetch pointer (past the dropped jobs); software normally rewrites
  ``RING_SIZE`` first.

So after a write error the records of ``q`` that may be in memory with ``done = 1`` at or past
``QHEAD`` are those of ``t`` (after an MSI error, or a partly written record) and of the later
entries selected in or before cycle ``c``: software treats every record at or after ``QHEAD`` as
not written.

Entering ``ERROR`` pulses ``qerr_evt_o`` (registered, one cycle later). A queue already in
``ERROR`` keeps its first cause. Other queues are not affected by any of these.

Idle
----

``idle_o`` (registered) is high when all 16 credits are free (no entry allocated, no fetch
reserved or outstanding), fetch stages B and C are empty and ``desc_rd.idle`` is high.

Latency
-------

Clock edges from the first event (a handshake, or a beat) to the first edge at which the second
is sampled high, with ready handshakes and no competing traffic, by construction from the RTL
(the unit is not simulated alone; the top-level tests measure the end-to-end figures).

.. list-table::
   :header-rows: 1

   * - from
     - to
     - cycles
   * - ``QTAIL`` write request handshake
     - ``desc_rd.cmd_valid``
     - 5 (register write, A, B, C, command queue)
   * - last beat of a descriptor
     - ``cjob`` / ``ijob`` ``valid``
     - 7 (R1, allocation, P1, P2, P3, D1, D2)
   * - last beat of a NOP or invalid descriptor
     - ``cmpl_wr.open_valid``
     - 4 (R1, select, RAM read)
   * - done handshake
     - ``cmpl_wr.open_valid``
     - 4 (register, result write, select, RAM read)
   * - record status (MSI needed)
     - ``msi_wr.open_valid``
     - 3 (request queue, RAM read, capture)
   * - record or MSI status handshake, entry the oldest of its queue
     - ``QHEAD`` advanced, entry free
     - 1 (retired at the status)
   * - record or MSI status handshake, a predecessor still in flight
     - ``QHEAD`` advanced, entry free
     - 1 after the predecessor's retirement (``ENT_FIN``, then retire)
   * - ``QCTRL`` write with ``ABORT`` (job running)
     - ``job_abort_o[t]``
     - 3 (register write, flag, line flop)

Throughput and limits
---------------------

- Fetch: one command per cycle across queues, every third cycle for one queue, up to four
  descriptors each; descriptors enter the cache at up to one per ``64 / DATA_BYTES`` cycles.
- Dispatch: one take per cycle; per port one job per handshake plus 2 cycles (event).
- Completion: one record per ``1 + 64 / DATA_BYTES`` cycles (3 in the server configuration,
  5 in bring-up) and one MSI per 3 cycles, across all queues. Records of one queue do not wait
  for the previous job's record and MSI to be durable, so one queue of short jobs is bounded by
  the cache: every job holds its entry from the fetch issue to its retirement, so with 16
  entries the rate is about 16 jobs per (fetch latency + time in the unit + record write
  latency + MSI write latency) cycles.

Estimates for one queue by the reasoning above (server configuration), for the conditions of
the top-level test ``tb_cmpl_pipelined`` (one queue, MSIs on, 40-cycle reads, 200-cycle write
responses), which prints the measured figures (see Runs):

- back-to-back NOPs: an entry lives about 50 (descriptor read) + 4 (R1 to record open) + 3
  (record beats) + 200 (record B response) + 3 (MSI open) + 2 + 200 (MSI B response) + 2 =
  about 465 cycles, so about 16 / 465, i.e. 34 jobs per 1,000 cycles, when the queue has 16 or
  more posted descriptors. With one record or MSI in flight per queue the rate would be one
  job per record and MSI round trip (about 420 cycles), 2.4 per 1,000 cycles.
- 4 KiB compress jobs: the lanes bound the rate (a job needs about 512 cycles of search at 8
  B/cycle, plus its source reads and output writes; small jobs go whole to free lanes, four
  lanes), about 4 jobs per (512 + 2 x 200 + about 300) cycles, i.e. about 3 to 4 jobs per
  1,000 cycles; the completion path is not the bound.

Runs of this state
------------------

Top-level tests, both configurations, of this RTL (pipelined record and MSI engines, candidate
rule with the predecessor term, 16 write DMA stream slots on the record and MSI ports) on the
repository's tests and the queue manager checkers as the verification engineer was rewriting
them for this rule (``dv/sva/qm`` with the one-record-in-flight properties removed and a new
ordering checker; no checker fired in any of the runs below):

- ``tb_cmpl_pipelined`` (one queue, MSIs on, 40-cycle reads, 200-cycle write responses; with the
  registered fetch eligibility of *Fetch arbitration*, ``make test`` prints 37.83 and 10.12 NOPs
  per 1,000 cycles, compress unchanged) passed and printed: server, 60 NOPs at **38.12 jobs per
  1,000 cycles** with at most 16 record bursts in flight at once, 12 4 KiB compress jobs at
  **4.00 jobs per 1,000 cycles** (at most 4 record bursts in flight); bring-up, NOPs at 10.13
  and 4 KiB compress jobs at 0.95 jobs per 1,000 cycles, at most 4 record bursts in flight (the
  bring-up write DMA has 4 AXI write IDs, ``WR_OUTSTANDING``). The server NOP figure matches the
  estimate of about 34 per 1,000 cycles above (the cache bound); the compress figure is bound by
  the lanes, as estimated.
- Passed on both configurations: ``tb_nop_single``, ``tb_nop_multi``, ``tb_nop_latency``,
  ``tb_queue_order``, ``tb_queue_control``, ``tb_queue_drain``, ``tb_queue_abort``,
  ``tb_queue_qos_class`` (class-1 jobs 653 to 930 cycles against a bound of 1,994 on server,
  1,744 to 2,593 against 3,198 on bring-up), ``tb_fetch_error``, ``tb_dbg_jtrace``,
  ``tb_dbg_counters``, ``tb_compress_basic``, ``tb_inflate_fixed``; ``tb_qerr_multi`` on
  bring-up.
- ``tb_cmpl_write_error`` and ``tb_cmpl_error_resume`` in their versions for one record in
  flight failed on both configurations (they expected no later record after a failing record
  or MSI, which the error rule above allows for records issued before the error response); in
  the verification engineer's versions for this rule they passed on both configurations
  (server ``tb_cmpl_error_resume``: "2 of 2 later jobs had their record issued before the
  error"). ``tb_queue_abort_err`` failed its construction check in the first run (both
  configurations, a listed known failure) and passed on bring-up in the second run, with the
  repository's version of the test at that time (server not run then).
- Failed: ``tb_qerr_multi`` (server, in two runs) fails its own construction check ("the
  record error came first"): the second NOP's record no longer waits for the first one's B
  response, so its write error comes before the third descriptor's fetch error is seen; the
  test needs a construction that orders the two errors under this rule. It passed on bring-up.

The dispatch and fetch arbiter's prefix-OR form (Fetch arbitration, "Timing") was committed
after these runs; it was proved equivalent to the form that ran, not simulated itself.

With the registered fetch start condition, the fetch credit read in stage B, the one-hot stage
registers and the mask from the pick's prefix OR (commit cd7adb6, which has the prefix-OR form),
the queue tests ran on both configurations and all 32 passed: ``tb_queue_order``,
``tb_queue_control``, ``tb_queue_drain``, ``tb_queue_abort``, ``tb_queue_abort_err``,
``tb_queue_qos_class`` (class-1 jobs 802 to 929 cycles against 2,000 on server, 1,737 to 2,598
against 3,204 on bring-up), ``tb_queue_qos_wrr`` (fetched shares within the 0.06 tolerance on
both), ``tb_nop_single``, ``tb_nop_multi``, ``tb_nop_latency`` (143 and 149 cycles, server and
bring-up), ``tb_cmpl_addr_high``, ``tb_cmpl_error_resume``, ``tb_cmpl_pipelined`` (NOPs 37.76
and 10.12 per 1,000 cycles, 4 KiB compress 3.99 and 0.95), ``tb_cmpl_write_error``,
``tb_fetch_error`` and ``tb_qerr_multi``.

Assertions
----------

Bound checkers (``dv/sva/qm``, written by the verification engineer) as they stand: valid held
with a stable payload until ready on ``desc_rd`` commands, ``cmpl_wr`` and ``msi_wr`` open and
data, ``cjob`` and ``ijob``, and on the inputs (``desc_rd`` returns, ``cdone``, ``idone``, the
write statuses, ``amp_csr_if`` requests); one ``amp_csr_if`` response per request; arbiter
grants one-hot or zero; allocation only of a free entry and only with a credit; a done only for
an ``ENT_RUN`` entry; a port handshake only for an ``ENT_DISP`` entry; credits plus allocated
entries never above 16; per-queue entry counts equal to the allocated entries of the queue,
exactly one oldest entry per queue with entries; outstanding-fetch counts in 0 .. 16 without
underflow; fetch pointer and ``QHEAD`` below the ring size; an issued fetch of 1 to 4
descriptors within the credits, the available descriptors and the wrap; record streams of full
beats with ``dat_last`` on the last, MSI streams of one 4-byte beat; no FIFO push when full or
pop when empty; ``rsp_last`` only on the last beat of a command's last descriptor; the stateful
dispatch rule.

The properties below are bound in ``amp_qm_order_chk`` (``dv/sva/qm``). Properties of the
completion engine for several records in flight per queue (the
one-record-in-flight properties "at most one entry per queue in the record or MSI states", "a
record is opened only for the oldest job of its queue", "the opened record's ring index equals
``QHEAD``" and "retirement only from ``ENT_REC`` or ``ENT_MSI`` or a flush candidate" do not
hold for this design), with the other properties to bind:

- Records in ring order: at a record selection (``ENT_DONE`` to ``ENT_REC``) the entry is not
  flushed and is the oldest of its queue or its predecessor is in ``ENT_REC``, ``ENT_MSI`` or
  ``ENT_FIN``; at a ``cmpl_wr`` open the entry is in ``ENT_REC``; the ring index of a queue's
  record opens (outside the ``ERROR`` window of the queue) is one more, modulo the ring size,
  than that of the queue's previous open, and equals ``QHEAD`` when the entry is the oldest of
  its queue.
- Per queue, the entries in ``ENT_REC``, ``ENT_MSI`` and ``ENT_FIN`` are the oldest ones of
  its list: no entry in one of those states has a predecessor in ``ENT_DONE`` or earlier.
- Record pipeline: stages S, R, O, D hold at most one entry each, distinct; ``cmpl_wr``
  ``open_valid`` only while D is empty; ``dat_valid`` only while D holds an entry; the record
  status queue, MSI request queue and MSI status queue never push when full nor pop when empty.
- MSI: ``msi_wr`` open only for an ``ENT_MSI`` entry; an MSI request is pushed only at an
  OKAY record status of an entry that is not flushed, with ``MSI_ENABLE`` of its queue and
  its ``flag_irq`` set; ``ENT_MSI`` and ``ENT_FIN`` entered only from ``ENT_REC`` /
  ``ENT_MSI`` at a status or an MSI skip; an MSI skip only of a flushed entry.
- Retirement only of an ``ENT_FIN`` entry that is the oldest of its queue, of an entry that is
  the oldest at its own final status, or of a flush candidate; ``QHEAD`` advances only at such
  a retirement of an entry that is not flushed and has no write error, and then to the
  retired ring index plus 1.
- Errors: a queue error report (``cerr``) only at an error status of an entry that is not
  flushed; from the next cycle every later allocated entry of the queue is flushed.
- QoS arbiters (``amp_qm_wrr_arb``, both instances): grant one-hot or zero and only of a
  requester; a grant only of a queue of the winning class (no class-1 request, or the granted
  queue's class is 1); a granted queue has credit or the cycle reloads; credits never above 16;
  a reload only when no requesting or busy queue of the class has credit; a fetch issue of ``n``
  descriptors with ``n`` at most the queue's credit.
- Dispatch: a take only of an entry that is dispatchable and whose queue is the one in P3; at
  most one dispatchable entry per queue; nothing taken while ``dispatch_halt_i`` is high unless
  a step is pending, and at most one take per step pulse; ``evt_disp_o`` once per handshake.
- Abort: ``job_abort_o[t]`` only while entry ``t`` is ``ENT_RUN`` and its queue's ``ABORT`` is
  set, and high in every such cycle after the first; no dispatch take of an entry of an aborted
  queue; ``QCTRL.ABORT`` falls only when the queue has no entry and no outstanding fetch;
  cancelled entries only from ``ENT_WAIT`` or at allocation.
- Drain: no fetch issue for a queue with ``DRAIN`` or ``ABORT`` set.
- Debug outputs: every ``*_evt_o`` one cycle wide per event; ``rec_evt_o`` exactly one cycle
  after each ``cmpl_wr`` open handshake, with ``rec_o`` equal to the record's beats.
