Known issues
============

This page lists, a line and a reason each, the features of the requirements that are not built
yet, the targets that are not met or not measured, the tests that fail (they stay in the suite
and are marked as expected failures through ``dv/known_failures.csv``), the checks of the
requirements' sign-off that are not run, and weaknesses found by reasoning or by review. A
release has none of the first three kinds.

Features not built
------------------

- **Pipelined completions**: the queue manager still opens one record (or MSI) per queue at a
  time, so one queue of short jobs is bound by the write-response latency (``tb_cmpl_pipelined``
  prints 2.35 NOP and 2.11 4 KiB compress jobs per 1,000 cycles on server). The rest of the
  pipelined completion engine is built and in use (finished state, age bits, the error rule);
  letting a successor's record open once its predecessor's record is issued is one term of the
  record candidate rule (queue manager page, "Completion engine"), not enabled because four
  properties of ``dv/sva/qm`` and the record-error tests assume one record in flight and must
  be rewritten with it. Measured in a private build with that term: 19.44 NOP and 4.00
  compress jobs per 1,000 cycles.
- **Job trace drop count**: the debug unit counts job trace records dropped by its 4-record
  queue (register map, "Job trace records pass through a queue"), but no register reads the
  count.

Targets not met or not measured
-------------------------------

- 27 input bytes per cycle on 512 KiB, level fast, huff dynamic, prime 8K, lanes 4, 200-cycle
  memory: 21.24 B/cycle (``tb_compress_throughput``, server, ``make test``; ``tb_dbg_overhead``
  measures 21.239 on the same job). The split rule's stagger (``STAGGER_SHIFT = 5``) alone bounds
  the job at 25.9 B/cycle: its last segment does 161,792 bytes of work at 8 B per cycle; each
  later segment's held output drains only once the earlier segments have ended (segment unit
  page, throughput analysis; a stagger of ``STAGGER_SHIFT = 6`` would raise the bound to 28.0,
  not measured, and changes the split rule of the specification and the model). One attempt.
- 500 MHz on ASAP7 (``make synth``): no whole-design figure for the present tree. The first
  whole run (earlier tree) gave a core-clock worst slack of -2,503.1 ps (reg_clk +2,761.3 ps);
  two later whole runs stopped, one at the flow's memory check (the table builder's sorter
  array, since declared packed) and one killed for memory at 11 GB while other builds shared
  the machine. Unit runs: match lane +728.4 ps; inflate lane -877.7 ps (2,774 failing end
  points, all from the bit buffer through the two chained first- and second-level lookups into
  the bit-buffer shift; measured before the lane's 10-bit first-level table, which adds a
  multiplexer level to both lookups); table builder not measured (its run was stopped after
  47 min in technology mapping of the sorter). Two attempts at the whole design; the inflate
  lane's loop is to be pipelined (synthesis page).
- Table builder under ``huff = auto``: about 426 cycles per table sustained, but about 1,220
  cycles of latency for a block that ends dynamic (architecture budget about 900; the
  requirements' 4 KiB dynamic target uses ``huff = dynamic`` and is met).

Failing tests
-------------

Each is a row of ``dv/known_failures.csv``; it runs in ``make test`` and reports as an expected
failure.

- ``tb_compress_throughput`` (server): 21.24 B/cycle against 27 (above).
- ``tb_compress_throughput_fixed`` (bring-up): the 512 KiB fixed-Huffman split job does not
  finish within the test's 400,000 cycles once provisional writes are limited to below the
  output's lower bound (the dynamic job of ``tb_compress_throughput`` finishes in 217,303
  cycles); cause not found.
- ``tb_compress_htb_contend`` (server and bring-up): with the per-lane table credit a lane
  presents no table request while its previous one waits for its result, so all lanes request
  at once only when their requests appear in the same cycle; the test sees at most 3 of 4
  (server) and 1 of 2 (bring-up, as before the credit). The credit removes the deadlock below; allowing two requests per lane (one
  per free table half of the encoder) would bring back the overlap. The outputs match the model.
- ``tb_compress_split_err`` (bring-up): after the AXI read error in a 2-segment job, three
  other compress jobs of the round get no record within the test's 200,000 cycles (time-out).
  The server case passes since the feeder fix (a final beat taken while the feeder waited for
  the checksum engine); the bring-up hang remains, cause not found. A hang after an error.
- ``tb_queue_qos_wrr`` (server and bring-up): the test's own backlog check fails (the weight-3
  queue has 7 jobs left after the measurement window, the check needs 8), so the shares are
  not checked; in the window the queues of weights 0, 1 and 3 completed 18, 27 and 49 jobs
  (server) and 14, 25 and 45 (bring-up) against shares of 1:2:4.
- ``tb_queue_abort_err`` (server and bring-up): the test's construction check fails: the
  injected read-error range is never read, because the jobs that would read it are cancelled by
  the abort first, so the abort-with-error case is not reached (``tb_queue_abort`` passes).

Sign-off checks not run
-----------------------

The requirements add coverage (90 % lines and branches and the test plan's cover points),
formal (SymbiYosys proofs of small control blocks) and mutants (30 one-line faults) once every
unit runs at the top level, and ``make pnr`` for a release. None of them is built or run. The
cover points of the test plan are descriptions; no coverage data is collected. ``make synth``
exists and was run as the synthesis page records; it is not part of CI.

Weaknesses
----------

- Output compaction uses a per-segment provisional region computed from a proven bound of a
  segment's output and the room the capacity leaves, with provisional bytes only below a lower
  bound of the job's output size (output placement page), not the architecture's ``dst + k x
  cap / N`` region, which would never apply to a capacity close to the output size. Where no
  room is left the lane waits, as before. A read error during a read-back is reported as an
  AXI write error; bytes held in a holding buffer when a job is stopped are still written.
- The per-lane table credit fixes the deadlock by reasoning found earlier (a waiting lane could
  take a result while both table halves were in use and hold the builder's in-order results);
  ``tb_compress_table_credit`` provokes the full-holding-buffer case and passes, but it did not
  reproduce the deadlock on the earlier design either, so it guards the fix without having
  shown the failure. The credit limits a lane to one table per result latency (about 850
  cycles dynamic, 1,220 auto): below a server lane's fastest block rate (one block per 2,048
  cycles), above a bring-up lane's (one per 1,024 cycles) for auto blocks that end dynamic.
- Table builder: the frequency and rank RAMs are duplicated (two readers) for the cost stage;
  the 316-cell sort and tree array is the unit's largest logic; neither is synthesized.
- Token buffer: the histograms are flops (9,480 bits per lane), not RAM: every bin can change
  in every cycle (the unit page argues it).
- Encoder: a lane whose blocks are all stored runs at about 6 B/cycle (the source re-read),
  against 8; each literal/length code-table copy is 5 fake-RAM macros with 19 of 64 bits used.
  ``res_ready`` of the table credit depends on the type queue's pop without a register.
- Inflate lane: the symbol loop's tables (1,024 x 7 and 64 x 6 bits) are flops outside the RAM
  wrappers, read in the cycle at a data-dependent offset; ``amp_ilane_dec.sv`` (721 lines) and
  ``amp_ilane.sv`` (843 lines) are past 600 lines in total, with 396 and 298 lines of logic;
  codes longer than 10 bits (literal/length) or 6 bits (distance) leave the one-step loop and
  cost 3 cycles each.
- Debug unit: read latencies of 65,536 cycles or more wrap; after a block step HALTED is held
  low for a fixed 4 cycles while the lanes' ``stopped`` falls; job trace write statuses are not
  checked; no unit bench; not synthesized (about 9,700 flops and 35,072 RAM bits on server,
  counted from the RTL).
- Queue QoS: the dispatch pick over the 64-bit queue vector is one pipeline stage, not timed.
- Bring-up: a 4,096-token block cannot reach a code deeper than 15 bits (that needs a total
  weight of 4,180), so the length limit is exercised there only by the table builder's unit
  bench with synthetic histograms.
- Bring-up: with 8 reads outstanding and nine read ports the descriptor fetch has no reserved
  read credit (the compaction read port takes it) and waits for the pool when it is busy.
- ``.ci/run`` took 38 minutes on an 8-core machine (``make test`` 33 minutes, 254 CPU minutes),
  past the half hour the project keeps it under; the longest tests and the top-level builds set
  it (the longest modules are scheduled first).
- Several top-level tests run past two minutes of wall time on server (``tb_compress_large``,
  ``tb_compress_rate``, ``tb_inflate_stateful``, ``tb_inflate_zlib``, ``tb_dbg_overhead``,
  ``tb_regs_ratio``, ``tb_compress_table_credit``).
- Read gather lists with many short entries run below the read DMA's full rate: the walker is
  bound by the list latency, about four entries per read latency.
- The bring-up configuration's bandwidth is bounded by its 8 reads and 4 writes outstanding.
- The integration guide does not say what a core-domain reset does to AXI transfers in flight;
  the tests' memory drops them.
- ``make elab`` finds undriven nets through slang's diagnostics (Yosys imports an undriven
  variable as driven by ``'x``).
- Verilator does not check ``or``, ``within`` and ``[->N]`` in concurrent assertions; the
  checkers avoid them, so some properties are written in a weaker, stepwise form.
