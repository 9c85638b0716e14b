Debug and performance unit (``dbg``)
====================================

The debug and performance unit answers the register window 0x2000 to 0x2FFF (register map,
"Debug and performance block"). It holds the performance counters with their event select,
snapshot, freeze, load and overflow; it measures the AXI read latency; it writes a job trace
record to a ring in host memory for every completion record; it keeps the on-chip event trace
with its triggers; and it drives halt and step to the queue manager and the lanes and issues
the debug reads of the lanes' RAMs. The register fields, the event list and the halt rules are
on the register map page, the record and entry formats on the formats page; this page says how
the unit implements them.

Parameters
----------

Module ``amp_dbg``. Checked at elaboration (``$error`` when violated).

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - legal values
     - meaning
   * - ``NUM_CLANES``
     - 4
     - 1 .. 4
     - compression lanes (bring-up 2)
   * - ``NUM_ILANES``
     - 2
     - 1 .. 2
     - inflate lanes (bring-up 1)
   * - ``DATA_BYTES``
     - 32
     - 16 or 32
     - bytes per beat of the write DMA ports (``AXI_DATA_W / 8``)
   * - ``NUM_COUNTERS``
     - 48
     - 1 .. 48
     - performance counters (bring-up 8)
   * - ``TRACE_DEPTH``
     - 512
     - power of two, 16 .. 4096
     - on-chip event trace entries (bring-up 256)

Ports
-----

All ports are on ``core_clk``. "mon" ports only observe an interface that connects two other
units; the unit never drives them.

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
     - debug window (0x2000 .. 0x2FFF) forwarded by the register file; full 16-bit address
   * - time base
     - ``cycle_i[63:0]``
     - in
     - core cycle counter of the register file
   * - interrupt
     - ``ovf_evt_o``
     - out
     - one-cycle pulse when any counter wraps (``IRQ_STATUS.COUNTER_OVF``), from a flop
   * - events
     - ``evt``
     - ``amp_evt_if.dst`` (``N_EVT`` = 256)
     - per-cycle amounts of the events that the top derives from interface handshakes and
       unit event outputs; entry ``kind << 3 | instance`` (register map, "Performance
       events"); the entries of the kinds computed inside the unit (below) are 0
   * -
     - ``clane_in_valid_i[NUM_CLANES]``
     - in
     - match lane ``l``'s byte input ``valid``
   * -
     - ``clane_in_end_i[NUM_CLANES]``
     - in
     - match lane ``l``'s byte input handshake with ``last`` (segment input ends)
   * -
     - ``clane_len_bin_i[NUM_CLANES][8][3:0]``
     - in
     - match tokens of lane ``l``'s selector output handshake whose length is in bin ``b``
   * -
     - ``htb_req_valid_i[NUM_CLANES]``, ``htb_req_take_i[NUM_CLANES]``
     - in
     - token buffer ``l``'s table request ``valid``, and its handshake
   * -
     - ``htb_res_valid_i[NUM_CLANES]``, ``htb_res_take_i[NUM_CLANES]``
     - in
     - table builder result (block type beat) of lane ``l``: ``valid``, and its handshake
   * -
     - ``ilane_in_valid_i[NUM_ILANES]``
     - in
     - inflate lane ``l``'s read port return ``rsp_valid``
   * - AXI read channels
     - ``ar_valid_i``, ``ar_ready_i``, ``ar_id_i[5:0]``
     - in
     - the top's ``m_axi_ar*`` (read latency measurement)
   * -
     - ``r_valid_i``, ``r_ready_i``, ``r_id_i[5:0]``, ``r_last_i``
     - in
     - the top's ``m_axi_r*``
   * - queue manager
     - ``qm_jobs_running_i``
     - in
     - the queue manager's ``jobs_running_o``: a job is selected for or running in a unit
   * -
     - ``qm_cached_i``, ``qm_cached_tag_i[3:0]``, ``qm_cached_qid_i[5:0]``,
       ``qm_cached_job_id_i[31:0]``
     - in
     - JOB_CACHED pulse with its fields (queue manager page, "Debug outputs")
   * -
     - ``qm_disp_i``, ``qm_disp_tag_i``, ``qm_disp_qid_i``, ``qm_disp_opcode_i[3:0]``
     - in
     - JOB_DISPATCH pulse
   * -
     - ``qm_done_i``, ``qm_done_tag_i``, ``qm_done_qid_i``, ``qm_done_status_i[7:0]``
     - in
     - JOB_DONE pulse
   * -
     - ``qm_rec_i``, ``qm_rec_tag_i``, ``qm_rec_data_i`` (``cmpl_t``), ``qm_rec_opcode_i``,
       ``qm_rec_ilane_i[7:0]``
     - in
     - completion record issued, with the record, the job's opcode and inflate lane
   * - job interfaces
     - ``cjob``, ``ijob[NUM_ILANES]``
     - ``amp_job_if.mon``
     - dispatch ports (a job offered; an inflate lane starts a job)
   * -
     - ``idone[NUM_ILANES]``
     - ``amp_done_if.mon``
     - done of the inflate lanes (an inflate lane finishes its job)
   * -
     - ``clane_seg[NUM_CLANES]``
     - ``amp_seg_if.mon``
     - segment commands to the match lanes (a compression lane starts a segment)
   * -
     - ``enc_done[NUM_CLANES]``
     - ``amp_done_if.mon``
     - encoder done of a segment (a compression lane finishes it)
   * - job trace
     - ``jtrace_wr``
     - ``amp_wr_if.wr``
     - write DMA port of the job trace records
   * - halt
     - ``dispatch_halt_o``, ``dispatch_step_o``
     - out
     - to the queue manager: dispatch no new job (level); one more job may be dispatched
       (one-cycle pulse); from flops
   * -
     - ``enc_halt[NUM_CLANES]``, ``ilane_halt[NUM_ILANES]``
     - ``amp_halt_if.ctl``
     - block-boundary halt and step of each encoder and inflate lane
   * - debug reads
     - ``dbg_hash[NUM_CLANES]``, ``dbg_chist[NUM_CLANES]``
     - ``amp_dbgrd_if.dbg``
     - match lane hash table and history
   * -
     - ``dbg_hist[NUM_CLANES]``, ``dbg_code[NUM_CLANES]``
     - ``amp_dbgrd_if.dbg``
     - token buffer histogram, encoder code table
   * -
     - ``dbg_ihist[NUM_ILANES]``
     - ``amp_dbgrd_if.dbg``
     - inflate lane history

Structure
---------

.. code-block:: text

   csr --> amp_dbg_regs -- configuration flops, strobes, read mux, response
             |   ^
             v   |
   evt, side inputs --> amp_dbg_evt --(registered event bus, 256 x 8 bits)--> amp_dbg_perf
   ar/r -------------> amp_dbg_rdlat --(RD_LAT_BIN amounts)-----^            counters, shadows,
                                                                             PERF_OVF, ovf_evt_o
   qm debug outputs, ijob, idone, clane_seg, enc_done
        --> amp_dbg_tevt (event slots) --> amp_dbg_trace (queue, ring RAM, trigger)
   qm record, clane_seg --> amp_dbg_jtrace (lane mask per tag, record queue) --> jtrace_wr
   amp_dbg_halt -- dispatch_halt/step, enc_halt[], ilane_halt[], HALTED, debug reads

Modules (one per file, all in ``rtl/dbg``, listed in ``rtl/dbg/dbg.f``):

- ``amp_dbg``: unit top; parameter checks and connections.
- ``amp_dbg_regs``: register decode of the window, configuration registers, write strobes to
  the other parts, read data and response.
- ``amp_dbg_evt``: the event bus register and the events that need state (input starved,
  table wait, inflate input starved, match-length bins summed over lanes).
- ``amp_dbg_rdlat``: AXI read latency per burst, binned.
- ``amp_dbg_perf``: the counters, their selects, shadows and overflow flags.
- ``amp_dbg_tevt``: per-cycle trace event slots from the interfaces.
- ``amp_dbg_trace``: the event trace queue, ring RAM, trigger and post count.
- ``amp_dbg_jtrace``: job trace records.
- ``amp_dbg_halt``: halt, step, HALTED and the debug read engine.

Register access
---------------

The register file forwards every mapped, aligned, full-strobe access of the window that is not
a write to a read-only register over ``csr`` (one outstanding); words not listed in the map and
counter words of ``n >= NUM_COUNTERS`` are answered DECERR by the register file, read-only
writes SLVERR. ``amp_dbg_regs`` answers a request with one ``rsp_valid`` pulse:

- every register but the two below: the cycle after the request handshake;
- ``PERF_CNT_LO[n]`` / ``PERF_CNT_HI[n]`` reads: 5 cycles after the handshake (shadow select,
  the three carry-resolve stages, see "Counters", and the response register);
- ``TRACE_RD_LO`` reads: 2 cycles after the handshake (one RAM read).

``rsp_err`` (SLVERR) only for a ``DBG_HALT`` write with ``MODE = 3`` (no effect). Writes to the
write-only ``DBG_STEP`` and ``DBG_RD_CTRL`` with bit 0 set act as the register map says; reads
of them return 0.

Event bus
---------

``evt.inc[kind << 3 | instance]`` is the amount of event ``kind.instance`` in the cycle. The
top derives the stateless events from what the interfaces show:

.. list-table::
   :header-rows: 1

   * - kind
     - amount at the top
   * - CYCLES
     - 1 (every instance index)
   * - CL_BYTES_IN
     - ``mlane_bytes[l]``: ``nbytes`` at a handshake
   * - CL_BYTES_OUT
     - ``enc_wr[l]`` (the encoder's writer port): ``dat_nbytes`` at a data handshake
   * - LIT_TOKENS, MATCH_TOKENS, HASH_BANK_DROP
     - the match lane's ``evt_lit_o``, ``evt_match_o``, ``evt_drop_o``
   * - STALL_ENC_OUT
     - ``enc_wr[l]``: ``dat_valid & !dat_ready``
   * - STALL_WR
     - group ``g``: OR over its write DMA ports of ``dat_valid & !dat_ready`` (0 records and
       MSI, 1 encoders' DMA ports, 2 inflate lanes, 3 context saves, 4 compaction, 5 job
       trace)
   * - IL_BYTES_IN
     - ``rd[RD_ILANE0 + l]``: ``rsp_nbytes`` at a return handshake
   * - IL_BYTES_OUT
     - the inflate lane's ``evt_out_bytes_o``
   * - STALL_IL_OUT
     - ``wr[WR_ILANE0 + l]``: ``dat_valid & !dat_ready``
   * - RD_BURSTS, WR_BURSTS
     - ``m_axi_arvalid & m_axi_arready``, ``m_axi_awvalid & m_axi_awready``
   * - JOBS_DONE, ERRORS
     - the queue manager's record-issued pulse: 1; ERRORS instance ``s`` when the record's
       status is ``s``, instance 0 when it is not OK
   * - HTB_TABLES
     - the table builder's ``evt_block_o``

Computed inside the unit (``amp_dbg_evt``, ``amp_dbg_rdlat``), from the side inputs:

- STALL_FEED ``l``: a flop ``busy[l]`` is set at the ``clane_seg[l]`` handshake and cleared at
  ``clane_in_end_i[l]``; the event is ``busy[l] & !clane_in_valid_i[l]``.
- STALL_HTB ``l``: a count of taken requests without a result (0 .. 3) is kept per lane; the
  event is ``(htb_req_valid_i[l] | count != 0) & !htb_res_valid_i[l]``.
- STALL_IL_IN ``l``: ``ibusy[l]`` set at the ``ijob[l]`` handshake, cleared at the ``idone[l]``
  handshake; the event is ``ibusy[l] & !ilane_in_valid_i[l]``.

"Instance ignored" kinds (CYCLES, RD_BURSTS, WR_BURSTS, JOBS_DONE, HTB_TABLES) count under
every instance. Per-port burst outputs of the DMAs (``evt_burst_o``) are not used: no listed
event counts them.
- MATCH_LEN_BIN ``b``: the per-lane counts of the top are registered, then summed over lanes.
- RD_LAT_BIN: below.

Bits of the bus that can be non-zero (``EVT_USED``, computed in ``amp_dbg`` from the kinds'
amounts and the configuration): all 8 bits of the byte, token, drop, match-length-bin and
chain-candidate kinds, bit 0 of the other kinds (amounts of 0 or 1), at the instances the
configuration has (lanes, inflate lanes, six write groups, eight bins; every instance of the
"instance ignored" kinds and of ERRORS); no bit of NONE and of the unnamed kinds. The bus
register holds only these bits and each counter's select is built over them alone (the others
are constants), so a select is a multiplexer over the events that exist, not over 256 x 8 bits.
An event added to the bus needs its bits in ``EVT_USED``; until then it counts 0.

Every amount is registered once in ``amp_dbg_evt`` (the bus register); the per-lane match
length counts and the read latency bins take one more cycle. A counter's select picks its
amount from the registered bus into a per-counter increment register, and the counter adds
it the next cycle. So an event is counted 3 cycles after the cycle it happens in (4 for
MATCH_LEN_BIN and 5 for RD_LAT_BIN); FREEZE, SNAPSHOT and CLEAR act on the counters in the
cycle of their register write. A select written in cycle ``t`` applies to the amounts of cycle
``t - 1`` onward.

AXI read latency
----------------

``amp_dbg_rdlat`` keeps an issue stamp per AXI ID in an ``amp_ram_1r1w`` of 64 x 16 bits
(bits 15:0 of ``cycle_i``): written at an AR handshake at ``ar_id_i``, read at an R handshake
with ``r_last_i`` at ``r_id_i``. The next cycle subtracts the stamp from the registered cycle
of the last beat (16-bit difference), the cycle after picks the bin and pulses its amount. An
ID is reissued only after its last beat (read DMA), so the stamp read never meets the write of
the same ID in one cycle. Latencies of 65,536 cycles or more wrap (not expected; the bin of
the 16-bit difference is counted).

Counters
--------

A counter is four 16-bit parts ``p0 .. p3`` with three carry flops ``c0 .. c2``. Each cycle
``p0`` adds the 8-bit increment and sets ``c0`` to its carry; ``p1`` adds ``c0`` and sets
``c1``; and so on. No add is wider than 16 bits. The counter's value is
``p + (c0 << 16) + (c1 << 32) + (c2 << 48)``; a carry out of ``p3`` (the 64-bit wrap) sets the
counter's ``PERF_OVF`` bit and pulses ``ovf_evt_o`` (one cycle later than a single 64-bit add
would, by up to three cycles). FREEZE stops only the increment; the carries keep resolving,
which does not change the value.

- SNAPSHOT copies ``p0 .. p3`` and ``c0 .. c2`` of every counter into its shadow in one cycle.
  A shadow read selects the shadow (48 to 1), then adds its carries in three 16-bit stages;
  the response carries the exact value.
- CLEAR sets parts, carries, shadows and ``PERF_OVF`` to 0; with SNAPSHOT in the same write the
  shadows take the values before the clear.
- A ``PERF_CNT_HI[n]`` write loads counter ``n`` and its shadow with ``{value, held LO}`` and
  clears their carries; the increment of that cycle is dropped.

Counters and shadows are flops: all counters add every cycle and the snapshot writes all
shadows in one cycle, so neither fits a RAM with one access per cycle.

Event trace
-----------

``amp_dbg_tevt`` turns the events of a cycle into event slots in type order (the order of
the trace entries of one cycle):

.. list-table::
   :header-rows: 1

   * - type
     - slots
     - source
   * - JOB_CACHED
     - 1
     - queue manager ``qm_cached_i``; info = ``job_id[13:0]``
   * - JOB_DISPATCH
     - 1
     - queue manager ``qm_disp_i``; info = opcode
   * - LANE_START
     - NUM_CLANES + NUM_ILANES
     - ``clane_seg[l]`` handshake (unit ``l``), ``ijob[l]`` handshake (unit ``4 + l``)
   * - LANE_DONE
     - NUM_CLANES + NUM_ILANES
     - ``enc_done[l]`` handshake (unit ``l``), ``idone[l]`` handshake (unit ``4 + l``)
   * - JOB_DONE
     - 1
     - queue manager ``qm_done_i``; info = status
   * - RECORD
     - 1
     - queue manager ``qm_rec_i``; info = status

The queue manager's pulses come after the handshakes they report: a done pulse one cycle
after, a dispatch pulse one to 1 + NUM_ILANES cycles after (simultaneous dispatches are
reported one per cycle). The lane handshakes are therefore delayed before they enter their
slots, LANE_DONE by one cycle and LANE_START by 1 + NUM_ILANES cycles, so that a job's entries
keep their type order (CACHED, DISPATCH, lane events, JOB_DONE, RECORD); an entry carries the
cycle it enters its slot. The queue of a LANE_START or LANE_DONE entry of a compression lane,
and of a LANE_DONE entry of an inflate lane, comes from a tag-to-queue table (16 x 6 flops)
written at JOB_CACHED.

The slots are registered with the cycle stamp (``cycle_i[31:0]``), a "trigger match" bit per
slot (the trigger rule of ``TRACE_TRIG`` evaluated on the slot, with the full 32-bit job ID
for KIND 2) and the entry's low 32 bits. The next cycle writes the valid slots, in slot order,
into an 8-entry queue of flops (an entry is written by any slot, so it is no RAM): the slot of
rank ``k`` among the valid ones goes to queue position ``write pointer + k`` if the queue has
``k + 1`` free entries, else it is lost and the LOST flag is set. Slots are captured only while
ENABLE is 1 and STOPPED is 0. The queue's head is written to the ring RAM
(``amp_ram_1r1w``, TRACE_DEPTH x 64) at WPTR, one entry per cycle, with the LOST bit of the
entry set when the LOST flag is set (which clears it). The head's trigger-match bit, while
ARM is pending (armed, not triggered), sets TRIGGERED; after the trigger entry, TRACE_POST
(clamped to TRACE_DEPTH - 1) more entries are written, then STOPPED is set and the queue is
flushed. WRAPPED is set when WPTR wraps to 0. ARM clears the queue, WPTR, TRIGGERED, STOPPED,
WRAPPED and the LOST flag.

``TRACE_RD_LO`` reads the RAM at ``TRACE_RD_IDX`` through the RAM's read port; a read in the
cycle the same index is written returns the old entry.

Job trace
---------

``amp_dbg_jtrace`` takes the queue manager's record-issued pulse (``qm_rec_i``): the record
(status, error, queue, job ID, byte counts, ring index, cycle stamps), the job's opcode and
inflate lane come with it. The compression lane mask is kept per tag in flops (16 x
NUM_CLANES): cleared at JOB_CACHED, bit ``l`` set at a ``clane_seg[l]`` handshake of the tag.
With ``JTRACE_CTRL.ENABLE`` and ``JTRACE_SIZE != 0`` the trace record's first 40 bytes (the rest
is zero) are pushed into a 4-entry record queue (``amp_ram_1r1w``, 4 x 320). The writer takes
the oldest entry, opens a 64-byte stream at ``JTRACE_BASE + 64 x (JTRACE_HEAD mod
2^JTRACE_SIZE)`` with capacity 64 and the record's tag, sends ``64 / DATA_BYTES`` beats (the
last with ``dat_last``), and increments ``JTRACE_HEAD`` at the open handshake. The entry stays
in the record queue, and counts toward its four, until the trace port takes its last data
beat. Stream statuses are accepted and not checked.

The trace port never holds the queue manager back: its record pulse is only observed. When a
record is issued while the record queue is full (the trace port has fallen four records
behind), its trace record is dropped: nothing is written for it and ``JTRACE_HEAD`` does not
count it.
Dropped records are counted in a 16-bit count, saturating at 0xFFFF and cleared by a
``JTRACE_SIZE`` write (the write that clears ``JTRACE_HEAD``); software reads it as
``JTRACE_DROPS`` (register map, debug block, offset 0x034).

Halt, step and debug reads
--------------------------

``amp_dbg_halt``:

- ``dispatch_halt_o`` = ``MODE != RUN``. ``dispatch_step_o`` pulses for one cycle on a
  ``DBG_STEP`` write of 1 while MODE is JOB and HALTED is 1.
- MODE BLOCK also drives ``halt = 1`` on every ``enc_halt[l]`` and ``ilane_halt[l]``; a
  ``DBG_STEP`` write of 1 while MODE is BLOCK and HALTED is 1 pulses ``step`` on all of them.
- HALTED (a flop): MODE JOB: the queue manager's ``jobs_running`` is 0, no dispatch port
  (``cjob``, ``ijob[l]``) shows ``valid`` and no job step is pending (a step is pending from
  its ``DBG_STEP`` write until the queue manager reports a dispatch, or the mode changes);
  MODE BLOCK: every ``enc_halt[l].stopped`` and ``ilane_halt[l].stopped`` is 1, no dispatch
  port shows ``valid``, and the last block step is at least 4 cycles old (the lanes' stopped
  flops fall after a step); RUN: 0.
- A ``DBG_RD_CTRL`` write of 1 while RD_BUSY is ignored. Otherwise, while HALTED is 0, for a
  target above IHIST or a lane at or above the target's lane count, RD_ERR is set and no
  request is made.
  Otherwise RD_ERR clears, RD_BUSY sets, ``req_valid`` is raised on the selected port with
  ``DBG_RD_ADDR`` until ``req_ready``; the ``rsp_valid`` pulse loads ``DBG_RD_DATA`` (when
  ``rsp_err`` is 0) or sets RD_ERR, and clears RD_BUSY. A read outstanding when MODE returns to
  RUN completes normally.

Area (estimate, not synthesized)
--------------------------------

Flops, server configuration: counters 48 x 67 and shadows 48 x 67 (6,432), increment
registers 48 x 8 (384), selects 48 x 8 (384), overflow flags 48, registered event bus about
250 (constant and never-counting entries are removed by synthesis), trace slots 16 x 65 and
queue 8 x 65 (1,560), tag tables 16 x 10, registers, halt and read engine about 450: about
9,700 flops. RAM bits: event trace 512 x 64 (32,768), read stamps 64 x 16 (1,024), job trace
queue 4 x 320 (1,280). Bring-up: 8 counters (about 1,300 counter and
shadow flops), trace 256 x 64 (16,384 bits).

Tests run
---------

Top-level tests on the server configuration, on a copy of the tree taken during integration
(every unit's state of that time): ``tb_regs_basic``, ``tb_regs_ratio``, ``tb_dbg_counters``,
``tb_dbg_jtrace``, ``tb_dbg_reads``, ``tb_dbg_snapshot_freeze``, ``tb_dbg_trace_trigger``
and ``tb_dbg_overhead`` passed; ``tb_dbg_overhead``
measured a throughput loss with counters and traces enabled of 0.00 % on the 512 KiB
four-lane dynamic compress job (21.239 input bytes per cycle with and without) and -0.13 % on
two 16 KiB zlib level-6 inflate jobs (2.643 and 2.646 output bytes per cycle per lane), against
the requirements' limit of 1 %. ``tb_dbg_halt_step`` fails: the halts and steps themselves
follow the blocks, but when HALTED is 1 the bytes written lag the block boundary by more than
the test's slack (87 bytes on the compress job, up to 220 on the inflate job), bytes still held
in the write path of the stopped lane. On bring-up only ``tb_regs_basic`` and
``tb_regs_ratio`` were run (passed).

Not built or not measured
-------------------------

The unit has no unit testbench; its tests are the top-level tests. The debug tests on the
bring-up configuration were not run. Synthesis of the unit has not been run; the figures above
are counts from the RTL. ``JTRACE_DROPS`` is answered by ``amp_dbg_regs`` (local offset constant
until the package has it), but the register file does not forward offset 0x2034 to the unit
yet (it answers DECERR there), and no test reads it yet. A
trigger fires only after ARM (TRACE_CTRL bit 1).
